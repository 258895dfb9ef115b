/* Narmada-DBF reference model: covariance, capture rows, playback and calibration firmware */
#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_dpi.h"
#include "ndb_model.h"
#include "ndb_scene.h"

#define HISTORY 65536
#define COV_ELEM 16
#define COV_ENTRIES 136
#define CAP_WORDS 32768
#define PLAY_BEATS 1024
#define FIT_SAMPLES 8192
#define FIT_TAPS 8
#define EQ_UNITY 16384.0

typedef struct {
  int64_t index;
  int16_t raw[NDB_MODEL_MAX_ELEM][2][2];
  int16_t cal[NDB_MODEL_MAX_ELEM][2][2];
  uint64_t beam[NDB_MODEL_MAX_BEAM];
  int have_beam;
} beat_t;

static beat_t *history;
static int num_elem = 16;
static int num_beam = 4;

static int64_t cov_re[COV_ENTRIES];
static int64_t cov_im[COV_ENTRIES];
static int64_t cov_cleared = INT64_MIN;
static uint32_t expected[CAP_WORDS];

static ndb_model *play;
static uint32_t play_words[PLAY_BEATS * 32];
static int play_count;
static uint64_t play_out[PLAY_BEATS][NDB_MODEL_MAX_BEAM];
static int play_shift[NDB_MODEL_MAX_BEAM] = {15, 15, 15, 15};

static double complex fit_x[NDB_MODEL_MAX_ELEM][FIT_SAMPLES];
static int fit_words[FIT_TAPS];

static double mis_gain_db[NDB_MODEL_MAX_ELEM];
static double mis_phase_deg[NDB_MODEL_MAX_ELEM];
static double mis_fir_re[NDB_MODEL_MAX_ELEM][NDB_LANE_TAPS];
static double mis_fir_im[NDB_MODEL_MAX_ELEM][NDB_LANE_TAPS];
static int mis_on;

static int traj_count;

static uint32_t pack(int re, int im) { return (uint32_t)(re & 0xFFFF) | ((uint32_t)(im & 0xFFFF) << 16); }

static int sign_extend(uint32_t value, int width) {
  uint32_t sign = 1u << (width - 1);
  value &= (sign << 1) - 1u;
  return (int)(value ^ sign) - (int)sign;
}

static int64_t rnd(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int64_t sat32(int64_t value) {
  if (value > INT32_MAX) return INT32_MAX;
  if (value < INT32_MIN) return INT32_MIN;
  return value;
}

static const beat_t *find(int64_t index) {
  if (!history || index < 0) return NULL;
  const beat_t *b = &history[(index >> 1) % HISTORY];
  return b->index == (index & ~(int64_t)1) ? b : NULL;
}

/* Recorder */

void ndb_cal_setup(int elems, int beams) {
  num_elem = elems;
  num_beam = beams;
  if (!history) history = (beat_t *)malloc(sizeof(beat_t) * HISTORY);
  for (int i = 0; i < HISTORY; i++) history[i].index = -1;
  traj_count = 0;
  cov_cleared = INT64_MIN;
}

static void record_beat(ndb_model *m, int64_t index, int64_t u) {
  ndb_beat_in in;
  if (!history || index < 0 || (index & 1)) return;
  beat_t *b = &history[(index >> 1) % HISTORY];
  ndb_dpi_beat_in(u, &in);
  b->index = index;
  for (int e = 0; e < NDB_MODEL_MAX_ELEM; e++) {
    for (int s = 0; s < 2; s++) {
      ndb_cint z = ndb_model_z(m, e, 1 - s);
      int live = e < num_elem && !(ndb_model_elem_mask(m) >> e & 1u);
      b->raw[e][s][0] = (int16_t)(live ? in.x[e][s].re : 0);
      b->raw[e][s][1] = (int16_t)(live ? in.x[e][s].im : 0);
      b->cal[e][s][0] = (int16_t)z.re;
      b->cal[e][s][1] = (int16_t)z.im;
    }
  }
  b->have_beam = 0;
  for (int k = 0; k < num_beam; k++) {
    const ndb_beat_out *out = ndb_model_out_beat(m, k);
    if (ndb_model_out_full(m, k) && out->index == (uint64_t)index) {
      b->beam[k] = ndb_model_pack_beam(out, k);
      b->have_beam |= 1 << k;
    }
  }
}

/*
 * Called once the scoreboard has run the model on the beat at stream
 * position u: raw samples from the stimulus, calibrated ones from the
 * model's delay line and the beam beat from the model's holding register.
 */
void ndb_cal_record(int64_t index, int64_t u) { record_beat(ndb_dpi_model(), index, u); }

/*
 * A soft reset flushes the beats inside the datapath, so the scoreboard never
 * runs the model on them, although the ingest took them before the soft
 * reset. They are run on a copy of the model, as valid beats of the same
 * stream, and recorded up to the beat before index end, without beam beats.
 * Returns the number of beats recorded.
 */
int ndb_cal_record_flushed(int64_t index, int64_t u, int64_t end) {
  ndb_model *m = ndb_model_clone(ndb_dpi_model());
  int count = 0;
  if (!m) return -1;
  for (int64_t n = index + 2; n < end; n += 2) {
    ndb_beat_in in;
    ndb_dpi_beat_in(u + (n - index) / 2, &in);
    ndb_model_beat(m, (uint64_t)n, 1, &in, NULL);
    record_beat(m, n, u + (n - index) / 2);
    count++;
  }
  ndb_model_free(m);
  return count;
}

int ndb_cal_has(int64_t index) { return find(index) != NULL; }

/* Sample word, I low and Q high, raw values sign-extended */
static int sample_word(const beat_t *b, int source, int elem, int s) {
  const int16_t *v = source ? b->cal[elem][s] : b->raw[elem][s];
  return (int)pack(v[0], v[1]);
}

int ndb_cal_sample(int source, int elem, int64_t sample) {
  const beat_t *b = find(sample);
  if (!b) return 0;
  return sample_word(b, source, elem, (int)(sample & 1));
}

/* Capture rows */

/*
 * Expected buffer words of an element capture from sample first (source 0
 * raw, 1 calibrated) or a beam capture from the beat at first (source 2).
 * Returns the number of beats used, or -1 when a beat is missing.
 */
int ndb_cal_capture_expect(int source, int lanes, int64_t first, int words) {
  int w = 0;
  int beats = 0;
  int64_t index = first & ~(int64_t)1;
  if (words > CAP_WORDS) words = CAP_WORDS;
  while (w < words) {
    const beat_t *b = find(index);
    if (!b) return -1;
    if (source == 2) {
      for (int k = 0; k < num_beam && w < words; k++) {
        if (!(b->have_beam >> k & 1)) return -1;
        expected[w++] = (uint32_t)b->beam[k];
        if (w < words) expected[w++] = (uint32_t)(b->beam[k] >> 32);
      }
    } else {
      for (int s = (index < first) ? 1 : 0; s < 2; s++) {
        for (int e = 0; e < num_elem && w < words; e++) {
          if (lanes >> e & 1) expected[w++] = (uint32_t)sample_word(b, source, e, s);
        }
      }
    }
    index += 2;
    beats++;
  }
  return beats;
}

int ndb_cal_expected(int w) { return w >= 0 && w < CAP_WORDS ? (int)expected[w] : 0; }

/* Covariance */

static void products(const beat_t *b, int source, int64_t *p_re, int64_t *p_im) {
  int q = 0;
  for (int i = 0; i < COV_ELEM; i++) {
    for (int j = i; j < COV_ELEM; j++) {
      int64_t xr = 0, xi = 0, yr = 0, yi = 0;
      if (i < num_elem && j < num_elem) {
        const int16_t *x = source ? b->cal[i][0] : b->raw[i][0];
        const int16_t *y = source ? b->cal[j][0] : b->raw[j][0];
        xr = x[0];
        xi = x[1];
        yr = y[0];
        yi = y[1];
      }
      p_re[q] = xr * yr + xi * yi;
      p_im[q] = xi * yr - xr * yi;
      q++;
    }
  }
}

static int64_t period(int interval) {
  if (interval < 5) interval = 5;
  return (int64_t)1 << (interval + 1);
}

/* Block ending with the snapshot at last: R = sat32(rnd(sum P, N)) */
int ndb_cal_cov_block(int source, int interval, int log2_block, int64_t last) {
  int64_t step = period(interval);
  int64_t p_re[COV_ENTRIES];
  int64_t p_im[COV_ENTRIES];
  int64_t count = (int64_t)1 << log2_block;
  if (last % step != 0 || ((last / step) + 1) % count != 0) return -2;
  if (last - (count - 1) * step < cov_cleared) return -3;
  memset(cov_re, 0, sizeof cov_re);
  memset(cov_im, 0, sizeof cov_im);
  for (int64_t k = 0; k < count; k++) {
    const beat_t *b = find(last - k * step);
    if (!b) return -1;
    products(b, source, p_re, p_im);
    for (int q = 0; q < COV_ENTRIES; q++) {
      cov_re[q] += p_re[q];
      cov_im[q] += p_im[q];
    }
  }
  for (int q = 0; q < COV_ENTRIES; q++) {
    cov_re[q] = sat32(rnd(cov_re[q], log2_block));
    cov_im[q] = sat32(rnd(cov_im[q], log2_block));
  }
  return 0;
}

/* Exponential average over the snapshots first to last, latched at last */
int ndb_cal_cov_exp(int source, int interval, int shift, int64_t first, int64_t last) {
  int64_t step = period(interval);
  int64_t a_re[COV_ENTRIES] = {0};
  int64_t a_im[COV_ENTRIES] = {0};
  int64_t p_re[COV_ENTRIES];
  int64_t p_im[COV_ENTRIES];
  if (first % step != 0 || last % step != 0 || last < first) return -2;
  if (first < cov_cleared) return -3;
  for (int64_t n = first; n <= last; n += step) {
    const beat_t *b = find(n);
    if (!b) return -1;
    products(b, source, p_re, p_im);
    for (int q = 0; q < COV_ENTRIES; q++) {
      a_re[q] += (p_re[q] * 65536 - a_re[q]) >> shift;
      a_im[q] += (p_im[q] * 65536 - a_im[q]) >> shift;
    }
  }
  for (int q = 0; q < COV_ENTRIES; q++) {
    cov_re[q] = sat32(rnd(a_re[q], 16));
    cov_im[q] = sat32(rnd(a_im[q], 16));
  }
  return 0;
}

/*
 * Soft reset in the clock in which sample index is at the ingest output. It
 * clears the accumulation, so no result may use a snapshot below index.
 */
void ndb_cal_cov_clear(int64_t index) { cov_cleared = index; }

/* First snapshot from sample from on that is recorded and not cleared, or -1 */
static int64_t first_snapshot(int64_t step, int64_t from, int64_t last) {
  if (from < cov_cleared) from = cov_cleared;
  if (from < 0) from = 0;
  for (int64_t n = (from + step - 1) / step * step; n <= last; n += step) {
    if (find(n)) return n;
  }
  return -1;
}

/*
 * Last snapshot of the first block from sample from on that the estimator
 * can complete: every snapshot of it on a recorded (valid) beat and none
 * cleared. Returns -1 when no such block ends by sample limit.
 */
int64_t ndb_cal_cov_first_block(int interval, int log2_block, int64_t from, int64_t limit) {
  int64_t step = period(interval);
  int64_t samples = step << log2_block;
  if (from < cov_cleared) from = cov_cleared;
  if (from < 0) from = 0;
  for (int64_t start = (from + samples - 1) / samples * samples; start + samples - step <= limit;
       start += samples) {
    int whole = 1;
    for (int64_t n = start; n < start + samples && whole; n += step) whole = find(n) != NULL;
    if (whole) return start + samples - step;
  }
  return -1;
}

/*
 * Exponential average since the last clear, latched at snapshot last. The
 * average starts at the first recorded snapshot after the clear, and every
 * snapshot from there to last must be recorded. Returns the first snapshot,
 * or -1.
 */
int64_t ndb_cal_cov_exp_cleared(int source, int interval, int shift, int64_t last) {
  int64_t first = first_snapshot(period(interval), cov_cleared, last);
  if (first < 0) return -1;
  return ndb_cal_cov_exp(source, interval, shift, first, last) == 0 ? first : -1;
}

/* WIN_COV word: 2q real, 2q + 1 imaginary */
int ndb_cal_cov_word(int word) {
  if (word < 0 || word >= 2 * COV_ENTRIES) return 0;
  return (int)(uint32_t)(word & 1 ? cov_im[word >> 1] : cov_re[word >> 1]);
}

/* Playback */

void ndb_cal_play_word(int w, int value) {
  if (w >= 0 && w < PLAY_BEATS * 32) play_words[w] = (uint32_t)value;
  if (w + 1 > play_count) play_count = w + 1;
}

/*
 * Runs a model of its own on the looped buffer (rows of the raw all-lane
 * format) with the active banks and shifts of the scoreboard's model, and
 * keeps the beam beats of the last loop. Returns the beats per loop.
 */
int ndb_cal_play_run(int words, int loops) {
  ndb_model *m = ndb_dpi_model();
  int per_beat = 2 * num_elem;
  int beats = words / per_beat;
  if (beats < 1 || beats > PLAY_BEATS) return -1;
  ndb_model_free(play);
  play = ndb_model_new(num_elem, num_beam);
  if (!play) return -1;
  for (int b = 0; b < num_beam; b++) {
    for (int k = 0; k < NDB_MODEL_WEIGHTS; k++) {
      ndb_cint w = ndb_model_weight(m, b, k, 1);
      ndb_model_write_weight(play, b, k, w.re, w.im);
    }
  }
  for (int e = 0; e < num_elem; e++) {
    for (int t = 0; t < NDB_MODEL_EQ_TAPS; t++) {
      ndb_cint c = ndb_model_coef(m, e, t, 1);
      ndb_model_write_coef(play, e, t, c.re, c.im);
    }
  }
  ndb_model_event(play, 0, NDB_MODEL_OP_BANK_SWAP | ((uint32_t)((1 << num_beam) - 1) << 16));
  ndb_model_event(play, 0, NDB_MODEL_OP_EQ_SWAP);
  for (int b = 0; b < num_beam; b++) ndb_model_set_shift(play, b, play_shift[b]);
  ndb_model_set_lanes(play, (1u << num_elem) - 1u);
  ndb_model_set_elem_mask(play, 0);
  for (int loop = 0; loop < loops; loop++) {
    for (int i = 0; i < beats; i++) {
      ndb_beat_in in;
      ndb_beat_out out;
      memset(&in, 0, sizeof in);
      for (int s = 0; s < 2; s++) {
        for (int e = 0; e < num_elem; e++) {
          uint32_t word = play_words[i * per_beat + s * num_elem + e];
          in.x[e][s].re = sign_extend(word, 12);
          in.x[e][s].im = sign_extend(word >> 16, 12);
        }
      }
      uint64_t index = 2 * (uint64_t)(loop * beats + i);
      ndb_model_beat(play, index, 1, &in, &out);
      for (int b = 0; b < num_beam; b++) play_out[i][b] = ndb_model_pack_beam(&out, b);
    }
  }
  return beats;
}

/* The shift of the scoreboard's model is not readable, so the test passes it */
void ndb_cal_play_shift(int beam, int shift) {
  if (beam >= 0 && beam < NDB_MODEL_MAX_BEAM) play_shift[beam] = shift;
}

int64_t ndb_cal_play_out(int position, int beam) {
  if (position < 0 || position >= PLAY_BEATS || beam < 0 || beam >= NDB_MODEL_MAX_BEAM) return 0;
  return (int64_t)play_out[position][beam];
}

/* Calibration firmware */

void ndb_cal_fit_sample(int lane, int n, int word) {
  if (lane < 0 || lane >= NDB_MODEL_MAX_ELEM || n < 0 || n >= FIT_SAMPLES) return;
  fit_x[lane][n] = sign_extend((uint32_t)word, 16) + I * sign_extend((uint32_t)word >> 16, 16);
}

static double complex fit_h[FIT_TAPS];
static double complex fit_gain;

/*
 * Least-squares FIR h with sum_t h[t] x_lane[n - t] closest to x_ref[n]
 * over n = taps - 1 .. count - 1, from the normal equations by Gaussian
 * elimination with partial pivoting. Returns 0, or -1 for a singular system.
 */
static int solve_fit(int lane, int ref, int count, int taps) {
  double complex a[FIT_TAPS][FIT_TAPS + 1];
  if (taps < 1 || taps > FIT_TAPS || count > FIT_SAMPLES || count <= taps) return -1;
  memset(a, 0, sizeof a);
  for (int n = taps - 1; n < count; n++) {
    for (int r = 0; r < taps; r++) {
      double complex xr = conj(fit_x[lane][n - r]);
      for (int c = 0; c < taps; c++) a[r][c] += xr * fit_x[lane][n - c];
      a[r][taps] += xr * fit_x[ref][n];
    }
  }
  for (int c = 0; c < taps; c++) {
    int pivot = c;
    for (int r = c + 1; r < taps; r++)
      if (cabs(a[r][c]) > cabs(a[pivot][c])) pivot = r;
    if (!(cabs(a[pivot][c]) > 0.0)) return -1;
    if (pivot != c) {
      for (int k = 0; k <= taps; k++) {
        double complex t = a[c][k];
        a[c][k] = a[pivot][k];
        a[pivot][k] = t;
      }
    }
    for (int r = c + 1; r < taps; r++) {
      double complex f = a[r][c] / a[c][c];
      for (int k = c; k <= taps; k++) a[r][k] -= f * a[c][k];
    }
  }
  for (int t = 0; t < FIT_TAPS; t++) fit_h[t] = 0.0;
  for (int r = taps - 1; r >= 0; r--) {
    double complex s = a[r][taps];
    for (int k = r + 1; k < taps; k++) s -= a[r][k] * fit_h[k];
    fit_h[r] = s / a[r][r];
  }
  return 0;
}

/* Taps quantized with unity at 16384 */
static void quantize_fit(void) {
  for (int t = 0; t < FIT_TAPS; t++) {
    double re = floor(creal(fit_h[t]) * EQ_UNITY + 0.5);
    double im = floor(cimag(fit_h[t]) * EQ_UNITY + 0.5);
    if (re > 32767.0) re = 32767.0;
    if (re < -32768.0) re = -32768.0;
    if (im > 32767.0) im = 32767.0;
    if (im < -32768.0) im = -32768.0;
    fit_words[t] = (int)pack((int)re, (int)im);
  }
}

int ndb_cal_fit(int lane, int ref, int count, int taps) {
  if (solve_fit(lane, ref, count, taps) != 0) return -1;
  quantize_fit();
  return 0;
}

/*
 * The fitted FIR split into a gain and a shape. The gain is the one that the
 * lane's own samples see through the FIR (the scalar that maps x to h*x best),
 * so it estimates the same ratio R_ref,lane / R_lane,lane as the covariance.
 * The shape h / gain is then scaled by the spatial gain given.
 */
int ndb_cal_fit_shaped(int lane, int ref, int count, int taps, double gain_re, double gain_im) {
  double complex cross = 0.0;
  double power = 0.0;
  if (solve_fit(lane, ref, count, taps) != 0) return -1;
  for (int n = taps - 1; n < count; n++) {
    double complex y = 0.0;
    for (int t = 0; t < taps; t++) y += fit_h[t] * fit_x[lane][n - t];
    cross += y * conj(fit_x[lane][n]);
    power += creal(fit_x[lane][n] * conj(fit_x[lane][n]));
  }
  if (!(power > 0.0) || !(cabs(cross) > 0.0)) return -1;
  fit_gain = cross / power;
  for (int t = 0; t < taps; t++) fit_h[t] = fit_h[t] / fit_gain * (gain_re + I * gain_im);
  quantize_fit();
  return 0;
}

/* Gain of the last shaped fit, part 0 real and 1 imaginary */
double ndb_cal_fit_gain(int part) { return part ? cimag(fit_gain) : creal(fit_gain); }

int ndb_cal_fit_word(int tap) { return tap >= 0 && tap < FIT_TAPS ? fit_words[tap] : 0; }

/* Trajectory records */

typedef struct {
  int beam;
  uint32_t passes;
  int64_t index;
  int32_t w_re[NDB_MODEL_WEIGHTS];
  int32_t w_im[NDB_MODEL_WEIGHTS];
} traj_t;

static traj_t *traj;
static int traj_cap;

void ndb_cal_traj_note(int beam, uint32_t passes, int64_t index, const int32_t *w_re,
                       const int32_t *w_im) {
  if (traj_count == traj_cap) {
    int cap = traj_cap ? 2 * traj_cap : 1024;
    traj_t *grown = (traj_t *)realloc(traj, (size_t)cap * sizeof(traj_t));
    if (!grown) {
      fprintf(stderr, "ndb_cal_model: out of memory\n");
      exit(2);
    }
    traj = grown;
    traj_cap = cap;
  }
  traj_t *t = &traj[traj_count++];
  t->beam = beam;
  t->passes = passes;
  t->index = index;
  memcpy(t->w_re, w_re, sizeof t->w_re);
  memcpy(t->w_im, w_im, sizeof t->w_im);
}

int ndb_cal_traj_count(void) { return traj_count; }

int ndb_cal_traj_beam(int id) { return id >= 0 && id < traj_count ? traj[id].beam : -1; }

int64_t ndb_cal_traj_index(int id) { return id >= 0 && id < traj_count ? traj[id].index : -1; }

/* Record of a beam at a snapshot index, or -1 */
int ndb_cal_traj_find(int beam, int64_t index) {
  for (int id = traj_count - 1; id >= 0; id--) {
    if (traj[id].beam == beam && traj[id].index == index) return id;
    if (traj[id].index < index) break;
  }
  return -1;
}

/*
 * Word w of the record's row: 0 beam in [1:0], 1 update count, 2 and 3 the
 * snapshot index, then weight k in word 4 + k (I low, Q high).
 */
int ndb_cal_traj_word(int id, int w) {
  if (id < 0 || id >= traj_count) return 0;
  const traj_t *t = &traj[id];
  if (w == 0) return t->beam & 3;
  if (w == 1) return (int)t->passes;
  if (w == 2) return (int)(uint32_t)t->index;
  if (w == 3) return (int)(uint32_t)((uint64_t)t->index >> 32);
  if (w >= 4 && w < 4 + NDB_MODEL_WEIGHTS) return (int)pack(t->w_re[w - 4], t->w_im[w - 4]);
  return 0;
}

/* Lane mismatch and scenes through it */

static double uniform(uint64_t *state) {
  *state = *state * 6364136223846793005ull + 1442695040888963407ull;
  return (double)(*state >> 11) / 9007199254740992.0;
}

/*
 * Gain within +-gain_db, phase within +-phase_deg and a three-tap response
 * with echo taps up to echo in magnitude on every lane, or none.
 */
void ndb_cal_mismatch(int seed, double gain_db, double phase_deg, double echo) {
  uint64_t state = 0x5DEECE66Dull ^ (uint64_t)(uint32_t)seed;
  mis_on = gain_db > 0.0 || phase_deg > 0.0 || echo > 0.0;
  for (int e = 0; e < NDB_MODEL_MAX_ELEM; e++) {
    mis_gain_db[e] = gain_db * (2.0 * uniform(&state) - 1.0);
    mis_phase_deg[e] = phase_deg * (2.0 * uniform(&state) - 1.0);
    for (int m = 0; m < NDB_LANE_TAPS; m++) {
      mis_fir_re[e][m] = m == 0 ? 1.0 : m < 3 ? echo * (2.0 * uniform(&state) - 1.0) : 0.0;
      mis_fir_im[e][m] = m == 0 ? 0.0 : m < 3 ? echo * (2.0 * uniform(&state) - 1.0) : 0.0;
    }
  }
}

/* One wideband 16-QAM plane wave through the lane mismatch; returns clipped samples or -1 */
int ndb_cal_stim_scene(int64_t u0, int64_t u1, double angle_deg, double backoff_db, int seed) {
  int64_t words = u1 - u0;
  int i12[NDB_MODEL_MAX_ELEM];
  int q12[NDB_MODEL_MAX_ELEM];
  int clipped = 0;
  if (words <= 0) return -1;
  ndb_scene *scene = ndb_scene_new(num_elem, seed);
  if (!scene) return -1;
  if (ndb_scene_add_source(scene, NDB_SOURCE_QAM16, angle_deg, 0.0, NDB_DEFAULT_SYMBOL_RATE_HZ,
                           NDB_DEFAULT_ROLLOFF) < 0) {
    ndb_scene_free(scene);
    return -1;
  }
  ndb_scene_set_snr(scene, 300.0);
  ndb_scene_set_backoff(scene, backoff_db);
  if (mis_on) {
    for (int e = 0; e < num_elem; e++)
      ndb_scene_set_lane(scene, e, mis_gain_db[e], mis_phase_deg[e], 3, mis_fir_re[e], mis_fir_im[e]);
  }
  ndb_scene_reset(scene);
  int16_t *samples = (int16_t *)calloc((size_t)(num_elem * words * 4), sizeof(int16_t));
  if (!samples) {
    ndb_scene_free(scene);
    return -1;
  }
  for (int64_t n = 0; n < 2 * words; n++) {
    clipped += ndb_scene_next(scene, NULL, NULL, i12, q12);
    for (int e = 0; e < num_elem; e++) {
      int16_t *s = samples + ((size_t)e * (size_t)words * 4 + (size_t)n * 2);
      s[0] = (int16_t)i12[e];
      s[1] = (int16_t)q12[e];
    }
  }
  ndb_scene_free(scene);
  if (ndb_dpi_stim_samples(u0, u1, samples) != 0) return -1;
  return clipped;
}
