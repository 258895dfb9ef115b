/* Finite-precision study of null depth for the space-time combiner */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_scene.h"

#define PI 3.14159265358979323846
#define NUM_ELEM 16
#define DIM (NUM_ELEM * NDB_TAPS)
#define NUM_FREQ 33
#define HALF_BAND_HZ 300.0e6
#define EQ_TAPS 8
#define EQ_SHIFT 11
#define EQ_UNITY 16384
#define CAL_BITS 16
#define BEAM_BITS 16
#define BEAM_SHIFT_RESET 15

/*
 * With the equalizer at unity gain (z = 8x) and the weights scaled to full
 * scale, the reset shift saturates the beam in this scenario. The study
 * therefore runs at 17, the first shift that leaves 6 dB of headroom.
 */
#define BEAM_SHIFT 17
#define MAX_HISTORY (NDB_TAPS - 1 + EQ_TAPS - 1)
#define REQUIRED_NULL_DB 50.0

/*
 * 24576 samples put the 33 frequencies (18.75 MHz apart) exactly on DFT
 * bins, so a tone record holds whole periods and its bin needs no window.
 */
#define TONE_SAMPLES 24576
#define SCENE_SAMPLES 32768

/* Scenario */
#define USER_DEG 10.0
#define FIRST_DEG -30.0
#define SECOND_DEG 45.0
#define INTERFERER_DB 10.0
#define STUDY_SNR_DB 20.0
#define BACKOFF_DB 12.0
#define SEED 1

enum { ROUND_FLOOR, ROUND_ZERO, ROUND_HALF_UP, ROUND_CONVERGENT, NUM_MODES };
static const char *mode_name[NUM_MODES] = {"toward -inf", "toward zero", "half up",
                                           "convergent"};

typedef struct {
  int ingest;       /* 12-bit samples through the equalizer, else direct */
  int data_bits;    /* combiner input width on the direct path */
  int weight_bits;
  int product_bits; /* 0 keeps full products */
  int mode;
  int shift;
} datapath_t;

typedef struct {
  double null_db[2];    /* below the main lobe, worst over the band */
  double weights_db[2]; /* the same for the quantized weights alone */
  double floor_db[2];   /* datapath response error below the main lobe, worst over the band */
  double weights_floor_db[2];
  double loss_db;
  double offset_lsb;
  int64_t peak; /* largest beam sample magnitude before saturation */
  long long saturated;
  long long clipped;
} result_t;

typedef struct {
  double scale;
  double rs_re[DIM * DIM], rs_im[DIM * DIM];
  double rin_re[DIM * DIM], rin_im[DIM * DIM];
  double w_re[DIM], w_im[DIM];
  double sinr;
  double power[3];
  double angle[3];
  double *data_re;
  double *data_im;
} study_t;

/*
 * Integer arithmetic. These rely on >> of a negative int64_t being an
 * arithmetic shift, which GCC guarantees and main() checks, because the
 * branching forms were the slowest part of the study.
 */
static int64_t floor_shift(int64_t value, int bits) { return bits > 0 ? value >> bits : value; }

static int64_t saturate(int64_t value, int bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -high - 1;
  return value > high ? high : value < low ? low : value;
}

/* product truncation, one macro per mode so that the inner loop has no switch */
#define DROP_FLOOR(value) (((value) >> drop) * unit)
#define DROP_ZERO(value) ((((value) + (((value) >> 63) & mask)) >> drop) * unit)
#define DROP_HALF_UP(value) ((((value) + half) >> drop) * unit)
#define DROP_CONVERGENT(value) (convergent((value), drop, mask, half) * unit)
#define KEEP(value) (value)

/* conj(w) x over the elements of one tap */
#define ACCUMULATE(ROUND)                         \
  for (int e = 0; e < NUM_ELEM; e++) {            \
    int64_t real = wr[e] * xr[e] + wi[e] * xi[e]; \
    int64_t imag = wr[e] * xi[e] - wi[e] * xr[e]; \
    acc_re += ROUND(real);                        \
    acc_im += ROUND(imag);                        \
  }

static int64_t convergent(int64_t value, int bits, int64_t mask, int64_t half) {
  int64_t rest = value & mask;
  int64_t kept = value >> bits;
  return kept + ((rest > half) | ((rest == half) & (kept & 1)));
}

static int64_t max64(int64_t a, int64_t b) { return a > b ? a : b; }

/* round half up and saturate, without a libm call per sample */
static int64_t quantize(double value, int bits, long long *clipped) {
  double high = (double)(((int64_t)1 << (bits - 1)) - 1);
  double shifted = value + 0.5;
  if (shifted >= high + 1.0) {
    (*clipped)++;
    return (int64_t)high;
  }
  if (shifted < -high - 1.0) {
    (*clipped)++;
    return (int64_t)(-high - 1.0);
  }
  int64_t r = (int64_t)shifted;
  return r - ((double)r > shifted);
}

static int path_history(const datapath_t *path) {
  return NDB_TAPS - 1 + (path->ingest ? EQ_TAPS - 1 : 0);
}

/* Datapath */
typedef struct {
  const datapath_t *path;
  double scale;       /* element LSBs per unit amplitude */
  double input_scale; /* combiner input LSBs per unit amplitude */
  double weight_scale;
  int full_bits;
  int64_t weight_re[DIM], weight_im[DIM];
} combiner_t;

static void combiner_setup(combiner_t *comb, const datapath_t *path, const double *w_re,
                           const double *w_im, double raw_scale) {
  double largest = 0.0;
  long long unused = 0;
  for (int k = 0; k < DIM; k++) largest = fmax(largest, fmax(fabs(w_re[k]), fabs(w_im[k])));
  comb->path = path;
  comb->weight_scale = (double)(((int64_t)1 << (path->weight_bits - 1)) - 1) / largest;
  for (int k = 0; k < DIM; k++) {
    comb->weight_re[k] = quantize(w_re[k] * comb->weight_scale, path->weight_bits, &unused);
    comb->weight_im[k] = quantize(w_im[k] * comb->weight_scale, path->weight_bits, &unused);
  }
  if (path->ingest) {
    comb->scale = raw_scale;
    comb->input_scale = raw_scale * EQ_UNITY / ((int64_t)1 << EQ_SHIFT);
    comb->full_bits = CAL_BITS + path->weight_bits + 1;
  } else {
    comb->scale = raw_scale * (double)(((int64_t)1 << (path->data_bits - 1)) - 1) /
                  NDB_RAW_FULL_SCALE;
    comb->input_scale = comb->scale;
    comb->full_bits = path->data_bits + path->weight_bits + 1;
  }
}

/*
 * Runs count beam samples. x holds the path history and then count element
 * samples in physical units, all elements of one sample together. y gets
 * the beam samples scaled back to physical units.
 */
static long long combiner_run(const combiner_t *comb, const double *x_re, const double *x_im,
                              int count, double *y_re, double *y_im, long long *clipped,
                              int64_t *peak) {
  static int64_t raw_re[(SCENE_SAMPLES + MAX_HISTORY) * NUM_ELEM];
  static int64_t raw_im[(SCENE_SAMPLES + MAX_HISTORY) * NUM_ELEM];
  static int64_t cal_re[(SCENE_SAMPLES + MAX_HISTORY) * NUM_ELEM];
  static int64_t cal_im[(SCENE_SAMPLES + MAX_HISTORY) * NUM_ELEM];
  static const int64_t coef_re[EQ_TAPS] = {EQ_UNITY, 0, 0, 0, 0, 0, 0, 0};
  static const int64_t coef_im[EQ_TAPS] = {0};
  const datapath_t *path = comb->path;
  int history = path_history(path);
  int total = count + history;
  int bits = path->ingest ? 12 : path->data_bits;
  int drop = path->product_bits ? comb->full_bits - path->product_bits : 0;
  int64_t unit = (int64_t)1 << drop;
  int64_t mask = unit - 1;
  int64_t half = drop ? unit >> 1 : 0;
  double back = ldexp(1.0, path->shift) / (comb->input_scale * comb->weight_scale);
  long long saturated = 0;
  if (count > SCENE_SAMPLES) exit(2);

  for (int i = 0; i < total * NUM_ELEM; i++) {
    raw_re[i] = quantize(comb->scale * x_re[i], bits, clipped);
    raw_im[i] = quantize(comb->scale * x_im[i], bits, clipped);
  }

  /* equalizer at its reset coefficients (unity gain, z = 8x), zero taps skipped */
  if (path->ingest) {
    int64_t eq_half = (int64_t)1 << (EQ_SHIFT - 1);
    int used[EQ_TAPS];
    int num_used = 0;
    for (int k = 0; k < EQ_TAPS; k++) {
      if (coef_re[k] || coef_im[k]) used[num_used++] = k;
    }
    for (int n = EQ_TAPS - 1; n < total; n++) {
      for (int e = 0; e < NUM_ELEM; e++) {
        int64_t acc_re = 0, acc_im = 0;
        for (int u = 0; u < num_used; u++) {
          int k = used[u];
          int64_t xr = raw_re[(n - k) * NUM_ELEM + e], xi = raw_im[(n - k) * NUM_ELEM + e];
          acc_re += coef_re[k] * xr - coef_im[k] * xi;
          acc_im += coef_re[k] * xi + coef_im[k] * xr;
        }
        cal_re[n * NUM_ELEM + e] = saturate(floor_shift(acc_re + eq_half, EQ_SHIFT), CAL_BITS);
        cal_im[n * NUM_ELEM + e] = saturate(floor_shift(acc_im + eq_half, EQ_SHIFT), CAL_BITS);
      }
    }
  } else {
    memcpy(cal_re, raw_re, sizeof(int64_t) * (size_t)total * NUM_ELEM);
    memcpy(cal_im, raw_im, sizeof(int64_t) * (size_t)total * NUM_ELEM);
  }

  /* y = sum conj(w) x, one rounding after the shift */
  int64_t out_half = path->shift ? (int64_t)1 << (path->shift - 1) : 0;
  int64_t tap_re[NDB_TAPS][NUM_ELEM], tap_im[NDB_TAPS][NUM_ELEM];
  for (int e = 0; e < NUM_ELEM; e++) {
    for (int t = 0; t < NDB_TAPS; t++) {
      tap_re[t][e] = comb->weight_re[NDB_TAPS * e + t];
      tap_im[t][e] = comb->weight_im[NDB_TAPS * e + t];
    }
  }
  for (int n = 0; n < count; n++) {
    int now = n + history;
    int64_t acc_re = 0, acc_im = 0;
    for (int t = 0; t < NDB_TAPS; t++) {
      const int64_t *xr = cal_re + (now - t) * NUM_ELEM;
      const int64_t *xi = cal_im + (now - t) * NUM_ELEM;
      const int64_t *wr = tap_re[t];
      const int64_t *wi = tap_im[t];
      if (!drop) {
        ACCUMULATE(KEEP)
      } else if (path->mode == ROUND_FLOOR) {
        ACCUMULATE(DROP_FLOOR)
      } else if (path->mode == ROUND_ZERO) {
        ACCUMULATE(DROP_ZERO)
      } else if (path->mode == ROUND_HALF_UP) {
        ACCUMULATE(DROP_HALF_UP)
      } else {
        ACCUMULATE(DROP_CONVERGENT)
      }
    }
    int64_t out_re = floor_shift(acc_re + out_half, path->shift);
    int64_t out_im = floor_shift(acc_im + out_half, path->shift);
    int64_t sat_re = saturate(out_re, BEAM_BITS), sat_im = saturate(out_im, BEAM_BITS);
    saturated += (sat_re != out_re) + (sat_im != out_im);
    if (peak) *peak = max64(*peak, max64(llabs(out_re), llabs(out_im)));
    y_re[n] = (double)sat_re * back;
    y_im[n] = (double)sat_im * back;
  }
  return saturated;
}

/* Response at one frequency to a plane-wave tone through the datapath */
static void tone_response(const combiner_t *comb, double angle, double amplitude, double freq,
                          double *out_re, double *out_im, long long *saturated) {
  static double x_re[(TONE_SAMPLES + MAX_HISTORY) * NUM_ELEM];
  static double x_im[(TONE_SAMPLES + MAX_HISTORY) * NUM_ELEM];
  static double y_re[TONE_SAMPLES], y_im[TONE_SAMPLES];
  double v_re[DIM], v_im[DIM];
  int history = path_history(comb->path);
  long long clipped = 0;
  double omega = 2.0 * PI * freq / NDB_SAMPLE_RATE_HZ;

  ndb_steering(NUM_ELEM, angle, freq, v_re, v_im);
  for (int i = 0; i < TONE_SAMPLES + history; i++) {
    double c = cos(omega * (i - history)), s = sin(omega * (i - history));
    for (int e = 0; e < NUM_ELEM; e++) {
      double a_re = amplitude * v_re[NDB_TAPS * e], a_im = amplitude * v_im[NDB_TAPS * e];
      x_re[i * NUM_ELEM + e] = a_re * c - a_im * s;
      x_im[i * NUM_ELEM + e] = a_re * s + a_im * c;
    }
  }
  *saturated += combiner_run(comb, x_re, x_im, TONE_SAMPLES, y_re, y_im, &clipped, NULL);

  double acc_re = 0.0, acc_im = 0.0;
  for (int n = 0; n < TONE_SAMPLES; n++) {
    double c = cos(omega * n), s = sin(omega * n);
    acc_re += y_re[n] * c + y_im[n] * s;
    acc_im += y_im[n] * c - y_re[n] * s;
  }
  *out_re = acc_re / TONE_SAMPLES;
  *out_im = acc_im / TONE_SAMPLES;
}

static double worst(const double *pair) { return fmin(pair[0], pair[1]); }

static double band_freq(int i) { return -HALF_BAND_HZ + 2.0 * HALF_BAND_HZ * i / (NUM_FREQ - 1); }

static double quadratic_form(const double *r_re, const double *r_im, const double *w_re,
                             const double *w_im) {
  double acc = 0.0;
  for (int i = 0; i < DIM; i++) {
    double row_re = 0.0, row_im = 0.0;
    for (int k = 0; k < DIM; k++) {
      row_re += r_re[i * DIM + k] * w_re[k] - r_im[i * DIM + k] * w_im[k];
      row_im += r_re[i * DIM + k] * w_im[k] + r_im[i * DIM + k] * w_re[k];
    }
    acc += w_re[i] * row_re + w_im[i] * row_im;
  }
  return acc;
}

static result_t evaluate(const study_t *study, const datapath_t *path) {
  static double y_re[SCENE_SAMPLES], y_im[SCENE_SAMPLES];
  combiner_t comb;
  result_t result;
  memset(&result, 0, sizeof result);
  combiner_setup(&comb, path, study->w_re, study->w_im, study->scale);

  double wq_re[DIM], wq_im[DIM];
  for (int k = 0; k < DIM; k++) {
    wq_re[k] = (double)comb.weight_re[k] / comb.weight_scale;
    wq_im[k] = (double)comb.weight_im[k] / comb.weight_scale;
  }

  /*
   * Nulls through the datapath and for the quantized weights alone, and the
   * floor: the arithmetic's own error in the response, which bounds the null
   * that the datapath could hold whatever the double-precision weights do.
   */
  for (int j = 0; j < 2; j++) {
    result.null_db[j] = INFINITY;
    result.weights_db[j] = INFINITY;
    result.floor_db[j] = INFINITY;
    result.weights_floor_db[j] = INFINITY;
  }
  for (int i = 0; i < NUM_FREQ; i++) {
    double freq = band_freq(i);
    double main_re, main_im, quant_main_re, quant_main_im, exact_main_re, exact_main_im;
    double main_amplitude = sqrt(study->power[0]);
    tone_response(&comb, study->angle[0], main_amplitude, freq, &main_re, &main_im,
                  &result.saturated);
    double main = hypot(main_re, main_im) / main_amplitude;
    ndb_response(NUM_ELEM, wq_re, wq_im, study->angle[0], freq, &quant_main_re, &quant_main_im);
    ndb_response(NUM_ELEM, study->w_re, study->w_im, study->angle[0], freq, &exact_main_re,
                 &exact_main_im);
    double exact_main = hypot(exact_main_re, exact_main_im);

    for (int j = 0; j < 2; j++) {
      double null_re, null_im, quant_re, quant_im, exact_re, exact_im;
      double amplitude = sqrt(study->power[j + 1]);
      tone_response(&comb, study->angle[j + 1], amplitude, freq, &null_re, &null_im,
                    &result.saturated);
      null_re /= amplitude;
      null_im /= amplitude;
      ndb_response(NUM_ELEM, wq_re, wq_im, study->angle[j + 1], freq, &quant_re, &quant_im);
      ndb_response(NUM_ELEM, study->w_re, study->w_im, study->angle[j + 1], freq, &exact_re,
                   &exact_im);

      double depth = -20.0 * log10(hypot(null_re, null_im) / main);
      double alone = -20.0 * log10(hypot(quant_re, quant_im) / hypot(quant_main_re, quant_main_im));
      double floor_dp = -20.0 * log10(hypot(null_re - exact_re, null_im - exact_im) / exact_main);
      double floor_w = -20.0 * log10(hypot(quant_re - exact_re, quant_im - exact_im) / exact_main);
      result.null_db[j] = fmin(result.null_db[j], depth);
      result.weights_db[j] = fmin(result.weights_db[j], alone);
      result.floor_db[j] = fmin(result.floor_db[j], floor_dp);
      result.weights_floor_db[j] = fmin(result.weights_floor_db[j], floor_w);
    }
  }

  /* SINR: exact covariance for the quantized weights, plus the measured datapath error */
  int history = path_history(path);
  const double *start_re = study->data_re + (MAX_HISTORY - history) * NUM_ELEM;
  const double *start_im = study->data_im + (MAX_HISTORY - history) * NUM_ELEM;
  result.saturated +=
      combiner_run(&comb, start_re, start_im, SCENE_SAMPLES, y_re, y_im, &result.clipped,
                   &result.peak);
  double error = 0.0, mean_re = 0.0, mean_im = 0.0;
  for (int n = 0; n < SCENE_SAMPLES; n++) {
    int now = n + MAX_HISTORY;
    double ideal_re = 0.0, ideal_im = 0.0;
    for (int e = 0; e < NUM_ELEM; e++) {
      for (int t = 0; t < NDB_TAPS; t++) {
        int k = NDB_TAPS * e + t;
        double xr = study->data_re[(now - t) * NUM_ELEM + e];
        double xi = study->data_im[(now - t) * NUM_ELEM + e];
        ideal_re += wq_re[k] * xr + wq_im[k] * xi;
        ideal_im += wq_re[k] * xi - wq_im[k] * xr;
      }
    }
    double dr = y_re[n] - ideal_re, di = y_im[n] - ideal_im;
    error += dr * dr + di * di;
    mean_re += dr;
    mean_im += di;
  }
  error /= SCENE_SAMPLES;
  result.offset_lsb = hypot(mean_re, mean_im) / SCENE_SAMPLES * comb.input_scale *
                      comb.weight_scale / ldexp(1.0, path->shift);
  double signal = quadratic_form(study->rs_re, study->rs_im, wq_re, wq_im);
  double rest = quadratic_form(study->rin_re, study->rin_im, wq_re, wq_im);
  result.loss_db = 10.0 * log10(study->sinr * (rest + error) / signal);
  return result;
}

/* Scenario and optimum weights */
static ndb_scene *make_scene(double snr_db) {
  ndb_scene *scene = ndb_scene_new(NUM_ELEM, SEED);
  if (!scene) exit(2);
  ndb_scene_set_snr(scene, snr_db);
  ndb_scene_set_backoff(scene, BACKOFF_DB);
  if (ndb_scene_add_source(scene, NDB_SOURCE_QAM16, USER_DEG, 0.0, NDB_DEFAULT_SYMBOL_RATE_HZ,
                           NDB_DEFAULT_ROLLOFF) < 0 ||
      ndb_scene_add_source(scene, NDB_SOURCE_NOISE, FIRST_DEG, INTERFERER_DB,
                           NDB_DEFAULT_SYMBOL_RATE_HZ, NDB_DEFAULT_ROLLOFF) < 0 ||
      ndb_scene_add_source(scene, NDB_SOURCE_NOISE, SECOND_DEG, INTERFERER_DB,
                           NDB_DEFAULT_SYMBOL_RATE_HZ, NDB_DEFAULT_ROLLOFF) < 0) {
    exit(2);
  }
  return scene;
}

static const double look_freqs[3] = {-200.0e6, 0.0, 200.0e6};
static const int look_kinds[3] = {NDB_CONSTRAINT_LOOK, NDB_CONSTRAINT_LOOK, NDB_CONSTRAINT_LOOK};

/* LCMV weights from the interference-plus-noise or the total covariance */
static void optimum(ndb_scene *scene, int num, int clean, double *rs_re, double *rs_im,
                    double *rin_re, double *rin_im, double *w_re, double *w_im) {
  static double r_re[DIM * DIM], r_im[DIM * DIM];
  double c_re[DIM * 3], c_im[DIM * 3], f_re[3], f_im[3];
  const double *freqs = num == 1 ? &look_freqs[1] : look_freqs;
  ndb_scene_covariance(scene, 1u, 0, rs_re, rs_im);
  ndb_scene_covariance(scene, 6u, 1, rin_re, rin_im);
  ndb_scene_covariance(scene, 7u, 1, r_re, r_im);
  ndb_constraints(NUM_ELEM, USER_DEG, num, look_kinds, freqs, c_re, c_im, f_re, f_im);
  if (ndb_lcmv(DIM, clean ? rin_re : r_re, clean ? rin_im : r_im, num, c_re, c_im, f_re, f_im,
               w_re, w_im)) {
    fprintf(stderr, "precision_study: optimum failed\n");
    exit(2);
  }
}

/* reStructuredText simple tables */
static void rule(int columns, const int *width) {
  printf("  ");
  for (int c = 0; c < columns; c++) {
    printf(" ");
    for (int i = 0; i < width[c]; i++) putchar('=');
    if (c + 1 < columns) printf(" ");
  }
  printf("\n");
}

static void table_start(const char *title, int columns, const int *width, const char **head) {
  printf(".. table:: %s\n\n", title);
  rule(columns, width);
  printf("  ");
  for (int c = 0; c + 1 < columns; c++) printf(" %-*s ", width[c], head[c]);
  printf(" %s\n", head[columns - 1]);
  rule(columns, width);
}

static void reference_table(void) {
  static double rs_re[DIM * DIM], rs_im[DIM * DIM], rin_re[DIM * DIM], rin_im[DIM * DIM];
  static const int width[7] = {4, 14, 18, 6, 6, 6, 6};
  static const char *head[7] = {"SNR", "look, MHz", "covariance", "null 1", "null 2",
                                "SINR", "bound"};
  double w_re[DIM], w_im[DIM];
  table_start("Double-precision optimum (nulls in dB below the main lobe, SINR in dB)", 7, width,
              head);
  for (int snr_index = 0; snr_index < 2; snr_index++) {
    double snr = snr_index ? STUDY_SNR_DB : 5.0;
    ndb_scene *scene = make_scene(snr);
    for (int num = 1; num <= 3; num += 2) {
      for (int clean = 1; clean >= 0; clean--) {
        optimum(scene, num, clean, rs_re, rs_im, rin_re, rin_im, w_re, w_im);
        double null1 = ndb_null_depth(NUM_ELEM, w_re, w_im, USER_DEG, FIRST_DEG, NUM_FREQ,
                                      HALF_BAND_HZ, NULL);
        double null2 = ndb_null_depth(NUM_ELEM, w_re, w_im, USER_DEG, SECOND_DEG, NUM_FREQ,
                                      HALF_BAND_HZ, NULL);
        double sinr = ndb_sinr(DIM, rs_re, rs_im, rin_re, rin_im, w_re, w_im);
        double bound = ndb_sinr_bound(DIM, rs_re, rs_im, rin_re, rin_im);
        printf("   %-4.0f  %-14s  %-18s  %6.1f  %6.1f  %6.2f  %6.2f\n", snr,
               num == 1 ? "0" : "-200, 0, 200", clean ? "interference+noise" : "total", -null1,
               -null2, 10.0 * log10(sinr), 10.0 * log10(bound));
      }
    }
    ndb_scene_free(scene);
  }
  rule(7, width);
  printf("\n");
}

int main(void) {
  static study_t study;
  int failures = 0;
  volatile int64_t probe = -3;
  if ((probe >> 1) != -2) {
    fprintf(stderr, "precision_study: needs an arithmetic right shift\n");
    return 2;
  }

  reference_table();

  /* study weights and scene record */
  ndb_scene *scene = make_scene(STUDY_SNR_DB);
  optimum(scene, 3, 1, study.rs_re, study.rs_im, study.rin_re, study.rin_im, study.w_re,
          study.w_im);
  study.sinr = quadratic_form(study.rs_re, study.rs_im, study.w_re, study.w_im) /
               quadratic_form(study.rin_re, study.rin_im, study.w_re, study.w_im);
  study.scale = ndb_scene_scale(scene);
  study.angle[0] = USER_DEG;
  study.angle[1] = FIRST_DEG;
  study.angle[2] = SECOND_DEG;
  study.power[0] = 1.0;
  study.power[1] = study.power[2] = pow(10.0, INTERFERER_DB / 10.0);
  int record = SCENE_SAMPLES + MAX_HISTORY;
  study.data_re = malloc(sizeof(double) * (size_t)record * NUM_ELEM);
  study.data_im = malloc(sizeof(double) * (size_t)record * NUM_ELEM);
  if (!study.data_re || !study.data_im) return 2;
  for (int n = 0; n < record; n++) {
    ndb_scene_next(scene, study.data_re + n * NUM_ELEM, study.data_im + n * NUM_ELEM, NULL, NULL);
  }
  ndb_scene_free(scene);
  double null1 = -ndb_null_depth(NUM_ELEM, study.w_re, study.w_im, USER_DEG, FIRST_DEG, NUM_FREQ,
                                 HALF_BAND_HZ, NULL);
  double null2 = -ndb_null_depth(NUM_ELEM, study.w_re, study.w_im, USER_DEG, SECOND_DEG,
                                 NUM_FREQ, HALF_BAND_HZ, NULL);

  /* beam shift */
  {
    static const int width[7] = {5, 9, 12, 6, 6, 5, 9};
    static const char *head[7] = {"shift",  "saturated", "largest beam", "null 1",
                                  "null 2", "floor",     "SINR loss"};
    table_start("Beam shift, as designed", 7, width, head);
    for (int shift = BEAM_SHIFT_RESET; shift <= BEAM_SHIFT_RESET + 4; shift++) {
      datapath_t path = {1, CAL_BITS, 16, 0, ROUND_HALF_UP, shift};
      result_t r = evaluate(&study, &path);
      printf("   %-5d  %9lld  %12lld  %6.1f  %6.1f  %5.1f  %9.3f\n", shift, r.saturated,
             (long long)r.peak, r.null_db[0], r.null_db[1], worst(r.floor_db), r.loss_db);
    }
    rule(7, width);
    printf("\n");
  }

  /* as designed */
  {
    static const int width[5] = {30, 6, 6, 5, 9};
    static const char *head[5] = {"weights", "null 1", "null 2", "floor", "SINR loss"};
    char title[96];
    datapath_t design = {1, CAL_BITS, 16, 0, ROUND_HALF_UP, BEAM_SHIFT};
    result_t base = evaluate(&study, &design);
    snprintf(title, sizeof title, "As designed, shift %d", BEAM_SHIFT);
    table_start(title, 5, width, head);
    printf("   %-30s  %6.1f  %6.1f  %5s  %9s\n", "double precision", null1, null2, "", "0");
    printf("   %-30s  %6.1f  %6.1f  %5.1f\n", "16-bit weights alone", base.weights_db[0],
           base.weights_db[1], worst(base.weights_floor_db));
    printf("   %-30s  %6.1f  %6.1f  %5.1f  %9.3f\n", "16-bit weights in the datapath",
           base.null_db[0], base.null_db[1], worst(base.floor_db), base.loss_db);
    rule(5, width);
    printf("\n");
    printf("Saturated beam samples: %lld. Largest beam sample: %lld. Clipped element samples: "
           "%lld of %d.\n\n",
           base.saturated, (long long)base.peak, base.clipped, 2 * SCENE_SAMPLES * NUM_ELEM);
    double nulls = fmin(base.null_db[0], base.null_db[1]);
    int met = nulls >= REQUIRED_NULL_DB && base.saturated == 0;
    failures += !met;
    printf("Requirement, nulls at least %.0f dB below the main lobe: %s (worst %.1f dB).\n\n",
           REQUIRED_NULL_DB, met ? "met" : "NOT MET", nulls);
  }

  /* input backoff */
  {
    static const int width[6] = {7, 7, 6, 6, 5, 9};
    static const char *head[6] = {"backoff", "clipped", "null 1", "null 2", "floor", "SINR loss"};
    char title[64];
    double scale = study.scale;
    snprintf(title, sizeof title, "Input backoff, as designed, shift %d", BEAM_SHIFT);
    table_start(title, 6, width, head);
    for (int backoff = 6; backoff <= 21; backoff += 3) {
      datapath_t design = {1, CAL_BITS, 16, 0, ROUND_HALF_UP, BEAM_SHIFT};
      study.scale = scale * pow(10.0, -(backoff - BACKOFF_DB) / 20.0);
      result_t r = evaluate(&study, &design);
      printf("   %-7d  %7lld  %6.1f  %6.1f  %5.1f  %9.3f\n", backoff, r.clipped, r.null_db[0],
             r.null_db[1], worst(r.floor_db), r.loss_db);
    }
    study.scale = scale;
    rule(6, width);
    printf("\n");
  }

  /* weight width */
  {
    static const int width[7] = {4, 13, 13, 6, 6, 5, 9};
    static const char *head[7] = {"bits",   "weights alone", "floor, alone", "null 1",
                                  "null 2", "floor",         "SINR loss"};
    table_start("Weight width, full products", 7, width, head);
    for (int bits = 8; bits <= 18; bits++) {
      datapath_t path = {1, CAL_BITS, bits, 0, ROUND_HALF_UP, BEAM_SHIFT + bits - 16};
      result_t r = evaluate(&study, &path);
      printf("   %-4d  %13.1f  %13.1f  %6.1f  %6.1f  %5.1f  %9.3f\n", bits, worst(r.weights_db),
             worst(r.weights_floor_db), r.null_db[0], r.null_db[1], worst(r.floor_db), r.loss_db);
      if (r.saturated) fprintf(stderr, "precision_study: %d-bit weights saturate\n", bits);
    }
    rule(7, width);
    printf("\n");
  }

  /* data width */
  {
    static const int width[5] = {4, 6, 6, 5, 9};
    static const char *head[5] = {"bits", "null 1", "null 2", "floor", "SINR loss"};
    table_start("Data width at the combiner input, 16-bit weights, full products", 5, width,
                head);
    for (int bits = 10; bits <= 18; bits++) {
      datapath_t path = {0, bits, 16, 0, ROUND_HALF_UP, BEAM_SHIFT + bits - 15};
      result_t r = evaluate(&study, &path);
      printf("   %-4d  %6.1f  %6.1f  %5.1f  %9.3f\n", bits, r.null_db[0], r.null_db[1],
             worst(r.floor_db), r.loss_db);
      if (r.saturated) fprintf(stderr, "precision_study: %d-bit data saturate\n", bits);
    }
    rule(5, width);
    printf("\n");
  }

  /* product width and rounding */
  {
    static result_t grid[34][NUM_MODES];
    static const int width[5] = {4, 11, 11, 11, 11};
    const char *head[5] = {"bits", mode_name[0], mode_name[1], mode_name[2], mode_name[3]};
    for (int bits = 16; bits <= 33; bits++) {
      for (int mode = 0; mode < NUM_MODES; mode++) {
        datapath_t path = {1, CAL_BITS, 16, bits, mode, BEAM_SHIFT};
        grid[bits][mode] = evaluate(&study, &path);
        if (grid[bits][mode].saturated) {
          fprintf(stderr, "precision_study: %d-bit products (%s) saturate\n", bits,
                  mode_name[mode]);
        }
      }
    }
    table_start("Product width and rounding, worst null in dB below the main lobe", 5, width,
                head);
    for (int bits = 16; bits <= 33; bits++) {
      printf("   %-4d", bits);
      for (int mode = 0; mode < NUM_MODES; mode++) {
        printf("  %11.1f", fmin(grid[bits][mode].null_db[0], grid[bits][mode].null_db[1]));
      }
      printf("\n");
    }
    rule(5, width);
    printf("\n");
    table_start("Product width and rounding, floor in dB below the main lobe", 5, width, head);
    for (int bits = 16; bits <= 33; bits++) {
      printf("   %-4d", bits);
      for (int mode = 0; mode < NUM_MODES; mode++) printf("  %11.1f", worst(grid[bits][mode].floor_db));
      printf("\n");
    }
    rule(5, width);
    printf("\n");
    table_start("Product width and rounding, SINR loss in dB", 5, width, head);
    for (int bits = 16; bits <= 33; bits++) {
      printf("   %-4d", bits);
      for (int mode = 0; mode < NUM_MODES; mode++) printf("  %11.3f", grid[bits][mode].loss_db);
      printf("\n");
    }
    rule(5, width);
    printf("\n");
    table_start("Product width and rounding, mean beam error in output LSB", 5, width, head);
    for (int bits = 16; bits <= 33; bits++) {
      printf("   %-4d", bits);
      for (int mode = 0; mode < NUM_MODES; mode++) printf("  %11.2f", grid[bits][mode].offset_lsb);
      printf("\n");
    }
    rule(5, width);
    printf("\n");
  }

  free(study.data_re);
  free(study.data_im);
  return failures ? 1 : 0;
}
