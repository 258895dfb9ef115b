/* Narmada-DBF DPI-C glue: reference model, lane stimulus, optimum weights */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_dpi.h"
#include "ndb_model.h"
#include "ndb_scene.h"

#define PI 3.14159265358979323846
#define MAX_SEGMENTS 64
#define MAX_GAPS 64
#define CARRIER_HZ 28.0e9
#define SAMPLE_RATE_HZ 737.28e6

enum { SEG_ZERO = 0, SEG_SATURATE = 1, SEG_TONE = 2, SEG_SCENE = 3 };

typedef struct {
  int kind;
  uint32_t lanes;
  int64_t u0;
  int64_t u1;
  double angle_deg;
  double freq_hz;
  double amplitude;
  int16_t *samples; /* scene: [elem][2 * word + sample][re, im] */
} segment_t;

typedef struct {
  int lane;
  int64_t u0;
  int64_t u1;
} gap_t;

static ndb_model *model;
static int num_elem = 16;
static int num_beam = 4;
static ndb_beat_out offer;

static uint64_t stim_seed;
static int stim_amplitude = 2047;
static segment_t segments[MAX_SEGMENTS];
static int num_segments;
static gap_t gaps[MAX_GAPS];
static int num_gaps;
static int64_t driven_u = INT64_MIN;

static double opt_w_re[NDB_MODEL_WEIGHTS];
static double opt_w_im[NDB_MODEL_WEIGHTS];
static int opt_words[NDB_MODEL_WEIGHTS];
static double opt_depth[4];

static uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static int32_t pack_word(int re, int im) {
  return (int32_t)((uint32_t)(re & 0xFFFF) | ((uint32_t)(im & 0xFFFF) << 16));
}

static int word_re(int word) { return (int16_t)(word & 0xFFFF); }

static int word_im(int word) { return (int16_t)((uint32_t)word >> 16); }

static int clamp12(double value) {
  double r = floor(value + 0.5);
  if (r > 2047.0) return 2047;
  if (r < -2048.0) return -2048;
  return (int)r;
}

/* Model */

void ndb_dpi_init(int elems, int beams, int seed) {
  num_elem = elems;
  num_beam = beams;
  ndb_model_free(model);
  model = ndb_model_new(elems, beams);
  if (!model) {
    fprintf(stderr, "ndb_dpi_init: bad sizes %d %d\n", elems, beams);
    exit(2);
  }
  stim_seed = mix((uint64_t)(uint32_t)seed);
  stim_amplitude = 2047;
  for (int s = 0; s < num_segments; s++) free(segments[s].samples);
  num_segments = 0;
  num_gaps = 0;
  driven_u = INT64_MIN;
}

/* A change to words already on the lanes would split the model from the DUT */
static void check_future(int64_t u0, const char *what) {
  if (u0 <= driven_u) {
    fprintf(stderr, "ndb_dpi: %s starts at stream position %lld, already driven up to %lld\n", what,
            (long long)u0, (long long)driven_u);
    exit(2);
  }
}

void ndb_dpi_model_reset(void) { ndb_model_reset(model); }

void ndb_dpi_clear_pipeline(void) { ndb_model_clear_pipeline(model); }

void ndb_dpi_clear_counts(void) { ndb_model_clear_counts(model); }

void ndb_dpi_set_shift(int beam, int shift) { ndb_model_set_shift(model, beam, shift); }

void ndb_dpi_set_mask(int mask) { ndb_model_set_elem_mask(model, (uint32_t)mask); }

int ndb_dpi_mask(void) { return (int)ndb_model_elem_mask(model); }

void ndb_dpi_set_lanes(int lanes) { ndb_model_set_lanes(model, (uint32_t)lanes); }

void ndb_dpi_write_weight(int beam, int k, int word) {
  ndb_model_write_weight(model, beam, k, word_re(word), word_im(word));
}

void ndb_dpi_write_coef(int elem, int tap, int word) {
  ndb_model_write_coef(model, elem, tap, word_re(word), word_im(word));
}

int ndb_dpi_weight(int beam, int k, int active) {
  ndb_cint w = ndb_model_weight(model, beam, k, active);
  return pack_word(w.re, w.im);
}

int ndb_dpi_coef(int elem, int tap, int active) {
  ndb_cint c = ndb_model_coef(model, elem, tap, active);
  return pack_word(c.re, c.im);
}

int ndb_dpi_event(int64_t index, int op) { return ndb_model_event(model, (uint64_t)index, (uint32_t)op); }

void ndb_dpi_soft_reset(int64_t start_index) { ndb_model_soft_reset(model, (uint64_t)start_index); }

/* Stimulus */

void ndb_dpi_stim_amplitude(int amplitude) {
  stim_amplitude = amplitude < 1 ? 1 : amplitude > 2048 ? 2048 : amplitude;
}

static segment_t *add_segment(int kind, uint32_t lanes, int64_t u0, int64_t u1) {
  if (num_segments >= MAX_SEGMENTS) {
    fprintf(stderr, "ndb_dpi: too many stimulus segments\n");
    exit(2);
  }
  check_future(u0, "stimulus segment");
  segment_t *seg = &segments[num_segments++];
  memset(seg, 0, sizeof *seg);
  seg->kind = kind;
  seg->lanes = lanes;
  seg->u0 = u0;
  seg->u1 = u1;
  return seg;
}

void ndb_dpi_stim_zero(int lanes, int64_t u0, int64_t u1) { add_segment(SEG_ZERO, (uint32_t)lanes, u0, u1); }

void ndb_dpi_stim_saturate(int lane, int64_t u0, int64_t u1) {
  add_segment(SEG_SATURATE, 1u << lane, u0, u1);
}

void ndb_dpi_stim_tone(int64_t u0, int64_t u1, double angle_deg, double freq_hz, double amplitude) {
  segment_t *seg = add_segment(SEG_TONE, 0xFFFFu, u0, u1);
  seg->angle_deg = angle_deg;
  seg->freq_hz = freq_hz;
  seg->amplitude = amplitude;
}

/* Plane wave of one wideband 16-QAM source, quantized by the scene */
int ndb_dpi_stim_scene(int64_t u0, int64_t u1, double angle_deg, double backoff_db, int seed) {
  int64_t words = u1 - u0;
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
  ndb_scene_reset(scene);

  segment_t *seg = add_segment(SEG_SCENE, 0xFFFFu, u0, u1);
  seg->angle_deg = angle_deg;
  seg->samples = (int16_t *)calloc((size_t)(num_elem * words * 4), sizeof(int16_t));
  int clipped = 0;
  int i12[NDB_MODEL_MAX_ELEM];
  int q12[NDB_MODEL_MAX_ELEM];
  for (int64_t n = 0; n < 2 * words; n++) {
    clipped += ndb_scene_next(scene, NULL, NULL, i12, q12);
    for (int e = 0; e < num_elem; e++) {
      int16_t *s = seg->samples + ((size_t)e * (size_t)words * 4 + (size_t)n * 2);
      s[0] = (int16_t)i12[e];
      s[1] = (int16_t)q12[e];
    }
  }
  ndb_scene_free(scene);
  return clipped;
}

/* Samples made elsewhere, in the scene segment layout; the segment takes them over */
int ndb_dpi_stim_samples(int64_t u0, int64_t u1, int16_t *samples) {
  if (u1 <= u0 || !samples) return -1;
  segment_t *seg = add_segment(SEG_SCENE, 0xFFFFu, u0, u1);
  seg->samples = samples;
  return 0;
}

void ndb_dpi_stim_gap(int lane, int64_t u0, int64_t u1) {
  if (num_gaps >= MAX_GAPS) {
    fprintf(stderr, "ndb_dpi: too many valid gaps\n");
    exit(2);
  }
  check_future(u0, "valid gap");
  gaps[num_gaps].lane = lane;
  gaps[num_gaps].u0 = u0;
  gaps[num_gaps].u1 = u1;
  num_gaps++;
}

int ndb_dpi_stim_valid(int lane, int64_t u) {
  for (int g = 0; g < num_gaps; g++) {
    if (gaps[g].lane == lane && u >= gaps[g].u0 && u < gaps[g].u1) return 0;
  }
  return 1;
}

static int sign_extend12(uint32_t value) { return (int)((value & 0xFFFu) ^ 0x800u) - 0x800; }

static int random_value(uint64_t bits) {
  if (stim_amplitude >= 2048) return sign_extend12((uint32_t)bits);
  return (int)(bits % (uint64_t)(2 * stim_amplitude + 1)) - stim_amplitude;
}

static void segment_sample(const segment_t *seg, int lane, int64_t u, int s, ndb_cint *x,
                           uint64_t bits) {
  int64_t offset = u - seg->u0;
  switch (seg->kind) {
    case SEG_ZERO:
      x->re = 0;
      x->im = 0;
      break;
    case SEG_SATURATE:
      x->re = (bits >> 40) & 1u ? 2047 : -2048;
      x->im = random_value(bits >> 16);
      break;
    case SEG_TONE: {
      double n = (double)(2 * offset + s);
      double delay = (double)lane * sin(seg->angle_deg * PI / 180.0) / (2.0 * CARRIER_HZ);
      double phase = 2.0 * PI * seg->freq_hz * n / SAMPLE_RATE_HZ -
                     2.0 * PI * (CARRIER_HZ + seg->freq_hz) * delay;
      x->re = clamp12(seg->amplitude * cos(phase));
      x->im = clamp12(seg->amplitude * sin(phase));
      break;
    }
    case SEG_SCENE: {
      int64_t words = seg->u1 - seg->u0;
      const int16_t *p = seg->samples + ((size_t)lane * (size_t)words * 4 + (size_t)(2 * offset + s) * 2);
      x->re = p[0];
      x->im = p[1];
      break;
    }
    default:
      break;
  }
}

static void stim_samples(int lane, int64_t u, ndb_cint *x0, ndb_cint *x1) {
  ndb_cint x[2];
  for (int s = 0; s < 2; s++) {
    uint64_t bits = mix(stim_seed ^ mix(((uint64_t)u << 6) ^ ((uint64_t)lane << 1) ^ (uint64_t)s));
    x[s].re = random_value(bits);
    x[s].im = random_value(bits >> 24);
    for (int g = num_segments - 1; g >= 0; g--) {
      const segment_t *seg = &segments[g];
      if ((seg->lanes >> lane & 1u) && u >= seg->u0 && u < seg->u1) {
        segment_sample(seg, lane, u, s, &x[s], bits);
        break;
      }
    }
  }
  *x0 = x[0];
  *x1 = x[1];
}

int64_t ndb_dpi_stim_word(int lane, int64_t u) {
  ndb_cint x0;
  ndb_cint x1;
  if (u > driven_u) driven_u = u;
  stim_samples(lane, u, &x0, &x1);
  return (int64_t)ndb_model_pack_lane(x0, x1);
}

/* Scoreboard side */

/*
 * Runs the model on the beat that the aligned lanes give at stream position
 * u. A word written while its lane_valid was low is zero.
 */
void ndb_dpi_beat_in(int64_t u, ndb_beat_in *in) {
  memset(in, 0, sizeof *in);
  for (int e = 0; e < num_elem; e++) {
    if (!ndb_dpi_stim_valid(e, u)) continue;
    stim_samples(e, u, &in->x[e][0], &in->x[e][1]);
  }
}

void ndb_dpi_feed(int64_t index, int64_t u) {
  ndb_beat_in in;
  ndb_dpi_beat_in(u, &in);
  ndb_model_beat(model, (uint64_t)index, 1, &in, &offer);
  offer.tag = u;
}

ndb_model *ndb_dpi_model(void) { return model; }

int ndb_dpi_out_step(int beam, int has_offer, int tready) {
  return ndb_model_out_step(model, beam, has_offer ? &offer : NULL, tready);
}

int ndb_dpi_out_full(int beam) { return ndb_model_out_full(model, beam); }

int64_t ndb_dpi_out_data(int beam) { return (int64_t)ndb_model_pack_beam(ndb_model_out_beat(model, beam), beam); }

int ndb_dpi_out_user(int beam) { return ndb_model_out_beat(model, beam)->tuser[beam]; }

int64_t ndb_dpi_out_u(int beam) { return ndb_model_out_beat(model, beam)->tag; }

int64_t ndb_dpi_out_index(int beam) { return (int64_t)ndb_model_out_beat(model, beam)->index; }

int64_t ndb_dpi_count(int which, int n) { return (int64_t)ndb_model_count(model, which, n); }

int ndb_dpi_lane_ovr(void) { return (int)ndb_model_lane_ovr(model); }

const char *ndb_dpi_error(void) { return ndb_model_error(model); }

/* Optimum weights for the null-depth test */

/*
 * Optimum weights for a user at look_deg and two interferers: minimum
 * interference-plus-noise power, distortionless toward the user at
 * NUM_LOOK frequencies across the band, quantized to 16 bits. Returns the
 * power-of-two scale of the quantized weights, or -1.
 */
#define NUM_LOOK 5

/* null depth is taken over the 660 MHz the scene's sources occupy */
#define DEPTH_HALF_BAND_HZ 330.0e6

int ndb_dpi_optimum(double look_deg, double int1_deg, double int2_deg, double int_db,
                    double snr_db, double half_band_hz) {
  const int dim = NDB_MODEL_ST_TAPS * num_elem;
  const int num = NUM_LOOK;
  static double r_re[NDB_MODEL_WEIGHTS * NDB_MODEL_WEIGHTS];
  static double r_im[NDB_MODEL_WEIGHTS * NDB_MODEL_WEIGHTS];
  double c_re[NDB_MODEL_WEIGHTS * NUM_LOOK];
  double c_im[NDB_MODEL_WEIGHTS * NUM_LOOK];
  double f_re[NUM_LOOK];
  double f_im[NUM_LOOK];
  int kinds[NUM_LOOK];
  double freqs[NUM_LOOK];
  double q_re[NDB_MODEL_WEIGHTS];
  double q_im[NDB_MODEL_WEIGHTS];

  for (int m = 0; m < num; m++) {
    kinds[m] = NDB_CONSTRAINT_LOOK;
    freqs[m] = -half_band_hz + 2.0 * half_band_hz * m / (num - 1);
  }

  ndb_scene *scene = ndb_scene_new(num_elem, 1);
  if (!scene) return -1;
  ndb_scene_add_source(scene, NDB_SOURCE_QAM16, look_deg, 0.0, NDB_DEFAULT_SYMBOL_RATE_HZ,
                       NDB_DEFAULT_ROLLOFF);
  ndb_scene_add_source(scene, NDB_SOURCE_QAM16, int1_deg, int_db, NDB_DEFAULT_SYMBOL_RATE_HZ,
                       NDB_DEFAULT_ROLLOFF);
  ndb_scene_add_source(scene, NDB_SOURCE_QAM16, int2_deg, int_db, NDB_DEFAULT_SYMBOL_RATE_HZ,
                       NDB_DEFAULT_ROLLOFF);
  ndb_scene_set_snr(scene, snr_db);
  /* sources 1 and 2 are the interferers */
  ndb_scene_covariance(scene, 6u, 1, r_re, r_im);
  ndb_scene_free(scene);

  if (ndb_constraints(num_elem, look_deg, num, kinds, freqs, c_re, c_im, f_re, f_im) != num) return -1;
  if (ndb_lcmv(dim, r_re, r_im, num, c_re, c_im, f_re, f_im, opt_w_re, opt_w_im)) return -1;

  double largest = 0.0;
  for (int k = 0; k < dim; k++) {
    if (fabs(opt_w_re[k]) > largest) largest = fabs(opt_w_re[k]);
    if (fabs(opt_w_im[k]) > largest) largest = fabs(opt_w_im[k]);
  }
  if (!(largest > 0.0)) return -1;
  int scale = (int)floor(log2(32767.0 / largest));
  for (int k = 0; k < NDB_MODEL_WEIGHTS; k++) {
    int re = 0;
    int im = 0;
    if (k < dim) {
      re = (int)floor(ldexp(opt_w_re[k], scale) + 0.5);
      im = (int)floor(ldexp(opt_w_im[k], scale) + 0.5);
    }
    q_re[k] = re;
    q_im[k] = im;
    opt_words[k] = pack_word(re, im);
  }

  opt_depth[0] = ndb_null_depth(num_elem, opt_w_re, opt_w_im, look_deg, int1_deg, 41, DEPTH_HALF_BAND_HZ, NULL);
  opt_depth[1] = ndb_null_depth(num_elem, opt_w_re, opt_w_im, look_deg, int2_deg, 41, DEPTH_HALF_BAND_HZ, NULL);
  opt_depth[2] = ndb_null_depth(num_elem, q_re, q_im, look_deg, int1_deg, 41, DEPTH_HALF_BAND_HZ, NULL);
  opt_depth[3] = ndb_null_depth(num_elem, q_re, q_im, look_deg, int2_deg, 41, DEPTH_HALF_BAND_HZ, NULL);
  return scale;
}

int ndb_dpi_optimum_word(int k) { return k >= 0 && k < NDB_MODEL_WEIGHTS ? opt_words[k] : 0; }

double ndb_dpi_optimum_depth(int which) { return which >= 0 && which < 4 ? opt_depth[which] : 0.0; }
