/* Narmada-DBF reference model, double-precision scene and optimum */
#include "ndb_scene.h"

#include <complex.h>
#include <math.h>
#include <stdlib.h>
#include <string.h>

#define PI 3.14159265358979323846

/* Pulse shaping: windowed root-raised cosine, tabulated */
#define PULSE_SPAN 48
#define PULSE_STEPS 1024
#define PULSE_POINTS (2 * PULSE_SPAN * PULSE_STEPS + 1)
#define PULSE_BETA 6.0
#define SYMBOL_RING 128

/*
 * Fractional delay: 47-tap windowed sinc (Kaiser, beta 7), unit DC gain.
 * We took 47 taps rather than 31 because the sources reach 330 MHz, where
 * 31 taps leave a delay error near -35 dB. At 47 taps the error stays under
 * -72 dB up to 330 MHz for the largest element delay (0.2 samples).
 */
#define FD_TAPS 47
#define FD_CENTER 23
#define FD_BETA 7.0

typedef double complex cplx;

/* Random numbers */
static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

void ndb_rng_seed(ndb_rng *rng, uint64_t seed, uint64_t stream) {
  uint64_t x = seed ^ (stream * 0xd1b54a32d192ed03ULL);
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&x);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

uint64_t ndb_rng_next(ndb_rng *rng) {
  uint64_t *s = rng->s;
  uint64_t result = rotl(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double ndb_rng_uniform(ndb_rng *rng) { return (double)(ndb_rng_next(rng) >> 11) * 0x1.0p-53; }

/* unit complex power */
cplx ndb_rng_gauss(ndb_rng *rng) {
  double u1 = ((double)(ndb_rng_next(rng) >> 11) + 1.0) * 0x1.0p-53;
  double u2 = ndb_rng_uniform(rng);
  double radius = sqrt(-log(u1));
  return radius * cos(2.0 * PI * u2) + I * radius * sin(2.0 * PI * u2);
}

cplx ndb_rng_qam16(ndb_rng *rng) {
  static const double level[4] = {-3.0, -1.0, 1.0, 3.0};
  uint64_t bits = ndb_rng_next(rng) >> 60;
  double scale = 1.0 / sqrt(10.0);
  return scale * (level[bits & 3] + I * level[(bits >> 2) & 3]);
}

/* Special functions */
double ndb_sincn(double x) {
  double arg = PI * x;
  if (fabs(arg) < 1e-8) return 1.0 - arg * arg / 6.0;
  return sin(arg) / arg;
}

double ndb_bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  double half_sq = 0.25 * x * x;
  for (int k = 1; k < 200; k++) {
    term *= half_sq / ((double)k * (double)k);
    sum += term;
    if (term < 1e-17 * sum) break;
  }
  return sum;
}

static double kaiser(double x, double beta) {
  if (fabs(x) >= 1.0) return 0.0;
  return ndb_bessel_i0(beta * sqrt(1.0 - x * x)) / ndb_bessel_i0(beta);
}

/* root-raised-cosine pulse, t in symbols */
double ndb_rrc(double t, double alpha) {
  if (fabs(t) < 1e-9) return 1.0 - alpha + 4.0 * alpha / PI;
  double edge = 1.0 / (4.0 * alpha);
  if (fabs(fabs(t) - edge) < 1e-9) {
    return alpha / sqrt(2.0) *
           ((1.0 + 2.0 / PI) * sin(PI / (4.0 * alpha)) + (1.0 - 2.0 / PI) * cos(PI / (4.0 * alpha)));
  }
  double num = sin(PI * t * (1.0 - alpha)) + 4.0 * alpha * t * cos(PI * t * (1.0 + alpha));
  double den = PI * t * (1.0 - 16.0 * alpha * alpha * t * t);
  return num / den;
}

/*
 * Raised-cosine autocorrelation, x in symbols. The rolloff factor is
 * rewritten as (pi/2) sincn((1 - y)/2) / (1 + y) with y = |2 alpha x|, which
 * has no removable singularity at y = 1.
 */
double ndb_raised_cosine(double x, double alpha) {
  double y = fabs(2.0 * alpha * x);
  return ndb_sincn(x) * 0.5 * PI * ndb_sincn(0.5 * (1.0 - y)) / (1.0 + y);
}

/* Scene state */
typedef struct {
  int kind;
  double angle_deg;
  double power;
  double symbol_rate_hz;
  double rolloff;
  double symbols_per_sample;
  double *pulse;
  ndb_rng rng;
  cplx symbol[SYMBOL_RING];
  long long next_symbol;
  long long next_sample;
  cplx baseband[FD_TAPS];
  double fd[NDB_MAX_ELEM][FD_TAPS];
  cplx carrier[NDB_MAX_ELEM];
  double delay_s[NDB_MAX_ELEM];
} source_t;

struct ndb_scene {
  int num_elem;
  uint64_t seed;
  int num_sources;
  source_t source[NDB_MAX_SOURCES];
  double noise_power;
  double backoff_db;
  cplx lane_gain[NDB_MAX_ELEM];
  int lane_taps[NDB_MAX_ELEM];
  cplx lane_fir[NDB_MAX_ELEM][NDB_LANE_TAPS];
  cplx lane_history[NDB_MAX_ELEM][NDB_LANE_TAPS];
  ndb_rng noise_rng;
  long long sample;
  cplx history[NDB_TAPS][NDB_MAX_ELEM];
  int history_int[NDB_TAPS][NDB_MAX_ELEM][2];
};

static double element_delay_s(int elem, double angle_deg) {
  /* half-wavelength spacing at the carrier */
  return (double)elem * sin(angle_deg * PI / 180.0) / (2.0 * NDB_CARRIER_HZ);
}

static long long mod_index(long long k, long long size) {
  long long r = k % size;
  return r < 0 ? r + size : r;
}

static cplx source_baseband(source_t *src, long long m) {
  double t = (double)m * src->symbols_per_sample;
  long long first = (long long)ceil(t - PULSE_SPAN);
  long long last = (long long)floor(t + PULSE_SPAN);

  while (src->next_symbol <= last) {
    cplx a = src->kind == NDB_SOURCE_QAM16 ? ndb_rng_qam16(&src->rng) : ndb_rng_gauss(&src->rng);
    src->symbol[mod_index(src->next_symbol, SYMBOL_RING)] = a;
    src->next_symbol++;
  }

  cplx acc = 0.0;
  for (long long k = first; k <= last; k++) {
    double pos = (t - (double)k + PULSE_SPAN) * PULSE_STEPS;
    long long idx = (long long)floor(pos);
    if (idx < 0 || idx >= PULSE_POINTS - 1) continue;
    double frac = pos - (double)idx;
    double p = src->pulse[idx] + frac * (src->pulse[idx + 1] - src->pulse[idx]);
    acc += p * src->symbol[mod_index(k, SYMBOL_RING)];
  }
  return acc;
}

static void source_restart(source_t *src, uint64_t seed, int index) {
  ndb_rng_seed(&src->rng, seed, (uint64_t)index + 1);
  double t0 = -(double)FD_CENTER * src->symbols_per_sample;
  src->next_symbol = (long long)floor(t0 - PULSE_SPAN) - 1;
  for (long long m = -FD_CENTER; m < FD_CENTER; m++) {
    src->baseband[mod_index(m, FD_TAPS)] = source_baseband(src, m);
  }
  src->next_sample = FD_CENTER;
}

void ndb_scene_reset(ndb_scene *scene) {
  for (int s = 0; s < scene->num_sources; s++) source_restart(&scene->source[s], scene->seed, s);
  ndb_rng_seed(&scene->noise_rng, scene->seed, 0);
  memset(scene->lane_history, 0, sizeof scene->lane_history);
  memset(scene->history, 0, sizeof scene->history);
  memset(scene->history_int, 0, sizeof scene->history_int);
  scene->sample = 0;
}

ndb_scene *ndb_scene_new(int num_elem, long long seed) {
  if (num_elem < 1 || num_elem > NDB_MAX_ELEM) return NULL;
  ndb_scene *scene = calloc(1, sizeof *scene);
  if (!scene) return NULL;
  scene->num_elem = num_elem;
  scene->seed = (uint64_t)seed;
  scene->noise_power = pow(10.0, -2.0);
  scene->backoff_db = 12.0;
  for (int e = 0; e < NDB_MAX_ELEM; e++) {
    scene->lane_gain[e] = 1.0;
    scene->lane_taps[e] = 1;
    scene->lane_fir[e][0] = 1.0;
  }
  ndb_scene_reset(scene);
  return scene;
}

void ndb_scene_free(ndb_scene *scene) {
  if (!scene) return;
  for (int s = 0; s < scene->num_sources; s++) free(scene->source[s].pulse);
  free(scene);
}

int ndb_scene_num_elem(const ndb_scene *scene) { return scene->num_elem; }

int ndb_scene_num_sources(const ndb_scene *scene) { return scene->num_sources; }

int ndb_scene_add_source(ndb_scene *scene, int kind, double angle_deg, double power_db,
                         double symbol_rate_hz, double rolloff) {
  if (scene->num_sources >= NDB_MAX_SOURCES) return -1;
  if (kind != NDB_SOURCE_QAM16 && kind != NDB_SOURCE_NOISE) return -1;
  if (!(rolloff > 0.0 && rolloff <= 1.0)) return -1;
  /* the occupied band must fit inside the sample rate */
  if (!(symbol_rate_hz > 0.0 && symbol_rate_hz * (1.0 + rolloff) < NDB_SAMPLE_RATE_HZ)) return -1;
  if (fabs(angle_deg) > 90.0) return -1;

  source_t *src = &scene->source[scene->num_sources];
  memset(src, 0, sizeof *src);
  src->kind = kind;
  src->angle_deg = angle_deg;
  src->power = pow(10.0, power_db / 10.0);
  src->symbol_rate_hz = symbol_rate_hz;
  src->rolloff = rolloff;
  src->symbols_per_sample = symbol_rate_hz / NDB_SAMPLE_RATE_HZ;
  src->pulse = malloc(sizeof(double) * PULSE_POINTS);
  if (!src->pulse) return -1;

  /* pulse table, unit energy per symbol */
  double energy = 0.0;
  for (int i = 0; i < PULSE_POINTS; i++) {
    double t = (double)i / PULSE_STEPS - PULSE_SPAN;
    src->pulse[i] = ndb_rrc(t, rolloff) * kaiser(t / PULSE_SPAN, PULSE_BETA);
    energy += src->pulse[i] * src->pulse[i];
  }
  double norm = 1.0 / sqrt(energy / PULSE_STEPS);
  for (int i = 0; i < PULSE_POINTS; i++) src->pulse[i] *= norm;

  /* per-element delay filters and carrier phase */
  for (int e = 0; e < scene->num_elem; e++) {
    double delay = element_delay_s(e, angle_deg);
    double frac = delay * NDB_SAMPLE_RATE_HZ;
    double sum = 0.0;
    src->delay_s[e] = delay;
    src->carrier[e] = cexp(-I * 2.0 * PI * NDB_CARRIER_HZ * delay);
    for (int k = 0; k < FD_TAPS; k++) {
      double x = (double)k - FD_CENTER - frac;
      src->fd[e][k] = ndb_sincn(x) * kaiser(x / (FD_CENTER + 1.0), FD_BETA);
      sum += src->fd[e][k];
    }
    for (int k = 0; k < FD_TAPS; k++) src->fd[e][k] /= sum;
  }

  scene->num_sources++;
  source_restart(src, scene->seed, scene->num_sources - 1);
  return scene->num_sources - 1;
}

int ndb_scene_set_snr(ndb_scene *scene, double snr_db) {
  scene->noise_power = pow(10.0, -snr_db / 10.0);
  return 0;
}

int ndb_scene_set_backoff(ndb_scene *scene, double backoff_db) {
  if (!(backoff_db >= 0.0)) return -1;
  scene->backoff_db = backoff_db;
  return 0;
}

int ndb_scene_set_lane(ndb_scene *scene, int elem, double gain_db, double phase_deg, int taps,
                       const double *fir_re, const double *fir_im) {
  if (elem < 0 || elem >= scene->num_elem || taps < 1 || taps > NDB_LANE_TAPS) return -1;
  scene->lane_gain[elem] = pow(10.0, gain_db / 20.0) * cexp(I * phase_deg * PI / 180.0);
  scene->lane_taps[elem] = taps;
  for (int m = 0; m < NDB_LANE_TAPS; m++) {
    scene->lane_fir[elem][m] = m < taps ? fir_re[m] + I * (fir_im ? fir_im[m] : 0.0) : 0.0;
  }
  return 0;
}

/* integer LSBs per unit of signal amplitude */
double ndb_scene_scale(const ndb_scene *scene) {
  double total = scene->noise_power;
  for (int s = 0; s < scene->num_sources; s++) total += scene->source[s].power;
  return NDB_RAW_FULL_SCALE * pow(10.0, -scene->backoff_db / 20.0) / sqrt(0.5 * total);
}

static int quantize12(double value, int *clipped) {
  double r = floor(value + 0.5);
  if (r > 2047.0) {
    (*clipped)++;
    return 2047;
  }
  if (r < -2048.0) {
    (*clipped)++;
    return -2048;
  }
  return (int)r;
}

int ndb_scene_next(ndb_scene *scene, double *re, double *im, int *i12, int *q12) {
  int clipped = 0;
  long long n = scene->sample;
  double scale = ndb_scene_scale(scene);
  double noise_amp = sqrt(scene->noise_power);

  for (int s = 0; s < scene->num_sources; s++) {
    source_t *src = &scene->source[s];
    src->baseband[mod_index(src->next_sample, FD_TAPS)] = source_baseband(src, src->next_sample);
    src->next_sample++;
  }

  for (int t = NDB_TAPS - 1; t > 0; t--) {
    memcpy(scene->history[t], scene->history[t - 1], sizeof scene->history[0]);
    memcpy(scene->history_int[t], scene->history_int[t - 1], sizeof scene->history_int[0]);
  }

  for (int e = 0; e < scene->num_elem; e++) {
    cplx clean = 0.0;
    for (int s = 0; s < scene->num_sources; s++) {
      source_t *src = &scene->source[s];
      cplx acc = 0.0;
      for (int k = 0; k < FD_TAPS; k++) {
        acc += src->fd[e][k] * src->baseband[mod_index(n + FD_CENTER - k, FD_TAPS)];
      }
      clean += sqrt(src->power) * src->carrier[e] * acc;
    }

    /* lane impairment, then receiver noise */
    for (int m = NDB_LANE_TAPS - 1; m > 0; m--) {
      scene->lane_history[e][m] = scene->lane_history[e][m - 1];
    }
    scene->lane_history[e][0] = clean;
    cplx lane = 0.0;
    for (int m = 0; m < scene->lane_taps[e]; m++) {
      lane += scene->lane_fir[e][m] * scene->lane_history[e][m];
    }
    cplx x = scene->lane_gain[e] * lane + noise_amp * ndb_rng_gauss(&scene->noise_rng);

    int xi = quantize12(scale * creal(x), &clipped);
    int xq = quantize12(scale * cimag(x), &clipped);
    scene->history[0][e] = x;
    scene->history_int[0][e][0] = xi;
    scene->history_int[0][e][1] = xq;
    if (re) re[e] = creal(x);
    if (im) im[e] = cimag(x);
    if (i12) i12[e] = xi;
    if (q12) q12[e] = xq;
  }

  scene->sample++;
  return clipped;
}

void ndb_scene_snapshot(const ndb_scene *scene, double *re, double *im, int *i12, int *q12) {
  for (int e = 0; e < scene->num_elem; e++) {
    for (int t = 0; t < NDB_TAPS; t++) {
      int k = NDB_TAPS * e + t;
      if (re) re[k] = creal(scene->history[t][e]);
      if (im) im[k] = cimag(scene->history[t][e]);
      if (i12) i12[k] = scene->history_int[t][e][0];
      if (q12) q12[k] = scene->history_int[t][e][1];
    }
  }
}

/* Covariance */
int ndb_scene_covariance(const ndb_scene *scene, unsigned source_mask, int with_noise,
                         double *r_re, double *r_im) {
  int ne = scene->num_elem;
  int dim = NDB_TAPS * ne;
  double sample_s = 1.0 / NDB_SAMPLE_RATE_HZ;
  memset(r_re, 0, sizeof(double) * (size_t)(dim * dim));
  memset(r_im, 0, sizeof(double) * (size_t)(dim * dim));

  for (int s = 0; s < scene->num_sources; s++) {
    if (!(source_mask & (1u << s))) continue;
    const source_t *src = &scene->source[s];
    for (int e = 0; e < ne; e++) {
      for (int f = 0; f < ne; f++) {
        cplx phase = src->carrier[e] * conj(src->carrier[f]) * scene->lane_gain[e] *
                     conj(scene->lane_gain[f]);
        for (int t = 0; t < NDB_TAPS; t++) {
          for (int u = 0; u < NDB_TAPS; u++) {
            cplx acc = 0.0;
            for (int m = 0; m < scene->lane_taps[e]; m++) {
              for (int p = 0; p < scene->lane_taps[f]; p++) {
                double lag = src->delay_s[e] - src->delay_s[f] + (double)(t - u + m - p) * sample_s;
                acc += scene->lane_fir[e][m] * conj(scene->lane_fir[f][p]) *
                       ndb_raised_cosine(src->symbol_rate_hz * lag, src->rolloff);
              }
            }
            acc *= src->power * phase;
            int row = NDB_TAPS * e + t;
            int col = NDB_TAPS * f + u;
            r_re[row * dim + col] += creal(acc);
            r_im[row * dim + col] += cimag(acc);
          }
        }
      }
    }
  }

  if (with_noise) {
    for (int k = 0; k < dim; k++) r_re[k * dim + k] += scene->noise_power;
  }
  return dim;
}

int ndb_scene_sample_covariance(ndb_scene *scene, int num_snapshots, int interval, double *r_re,
                                double *r_im) {
  int dim = NDB_TAPS * scene->num_elem;
  double x_re[NDB_MAX_DIM];
  double x_im[NDB_MAX_DIM];
  if (num_snapshots < 1 || interval < 1) return -1;
  memset(r_re, 0, sizeof(double) * (size_t)(dim * dim));
  memset(r_im, 0, sizeof(double) * (size_t)(dim * dim));

  /* fill the tap history first */
  while (scene->sample < NDB_TAPS - 1) ndb_scene_next(scene, NULL, NULL, NULL, NULL);

  for (int i = 0; i < num_snapshots; i++) {
    for (int k = 0; k < interval; k++) ndb_scene_next(scene, NULL, NULL, NULL, NULL);
    ndb_scene_snapshot(scene, x_re, x_im, NULL, NULL);
    for (int a = 0; a < dim; a++) {
      for (int b = 0; b < dim; b++) {
        r_re[a * dim + b] += x_re[a] * x_re[b] + x_im[a] * x_im[b];
        r_im[a * dim + b] += x_im[a] * x_re[b] - x_re[a] * x_im[b];
      }
    }
  }
  for (int k = 0; k < dim * dim; k++) {
    r_re[k] /= num_snapshots;
    r_im[k] /= num_snapshots;
  }
  return dim;
}

/* Steering */
static cplx steering_entry(int elem, int tap, double angle_deg, double freq_hz) {
  double delay = element_delay_s(elem, angle_deg);
  double phase = -2.0 * PI * ((NDB_CARRIER_HZ + freq_hz) * delay + freq_hz * tap / NDB_SAMPLE_RATE_HZ);
  return cexp(I * phase);
}

int ndb_steering(int num_elem, double angle_deg, double freq_hz, double *re, double *im) {
  if (num_elem < 1 || num_elem > NDB_MAX_ELEM) return -1;
  for (int e = 0; e < num_elem; e++) {
    for (int t = 0; t < NDB_TAPS; t++) {
      cplx v = steering_entry(e, t, angle_deg, freq_hz);
      re[NDB_TAPS * e + t] = creal(v);
      im[NDB_TAPS * e + t] = cimag(v);
    }
  }
  return NDB_TAPS * num_elem;
}

/* d/d(angle) per radian */
int ndb_steering_derivative(int num_elem, double angle_deg, double freq_hz, double *re,
                            double *im) {
  if (num_elem < 1 || num_elem > NDB_MAX_ELEM) return -1;
  double theta = angle_deg * PI / 180.0;
  for (int e = 0; e < num_elem; e++) {
    cplx slope = -I * PI * (double)e * cos(theta) * (1.0 + freq_hz / NDB_CARRIER_HZ);
    for (int t = 0; t < NDB_TAPS; t++) {
      cplx v = slope * steering_entry(e, t, angle_deg, freq_hz);
      re[NDB_TAPS * e + t] = creal(v);
      im[NDB_TAPS * e + t] = cimag(v);
    }
  }
  return NDB_TAPS * num_elem;
}

int ndb_constraints(int num_elem, double look_deg, int num, const int *kinds,
                    const double *freqs_hz, double *c_re, double *c_im, double *f_re,
                    double *f_im) {
  int dim = NDB_TAPS * num_elem;
  if (num < 1 || num > NDB_MAX_CONSTRAINTS || num_elem < 1 || num_elem > NDB_MAX_ELEM) return -1;
  for (int m = 0; m < num; m++) {
    double *col_re = c_re + m * dim;
    double *col_im = c_im + m * dim;
    if (kinds[m] == NDB_CONSTRAINT_LOOK) {
      ndb_steering(num_elem, look_deg, freqs_hz[m], col_re, col_im);
      f_re[m] = 1.0;
    } else if (kinds[m] == NDB_CONSTRAINT_DERIVATIVE) {
      ndb_steering_derivative(num_elem, look_deg, freqs_hz[m], col_re, col_im);
      f_re[m] = 0.0;
    } else {
      return -1;
    }
    f_im[m] = 0.0;
  }
  return num;
}

/* Dense complex linear algebra */
typedef cplx matrix_t[NDB_MAX_DIM][NDB_MAX_DIM];

static void load_matrix(int dim, const double *re, const double *im, matrix_t a) {
  for (int i = 0; i < dim; i++) {
    for (int j = 0; j < dim; j++) a[i][j] = re[i * dim + j] + I * im[i * dim + j];
  }
}

/* lower Cholesky factor in place, a = L L^H */
static int cholesky(int n, matrix_t a) {
  for (int j = 0; j < n; j++) {
    double diag = creal(a[j][j]);
    for (int k = 0; k < j; k++) diag -= creal(a[j][k] * conj(a[j][k]));
    if (!(diag > 0.0)) return -1;
    double root = sqrt(diag);
    a[j][j] = root;
    for (int i = j + 1; i < n; i++) {
      cplx acc = a[i][j];
      for (int k = 0; k < j; k++) acc -= a[i][k] * conj(a[j][k]);
      a[i][j] = acc / root;
    }
    for (int i = 0; i < j; i++) a[i][j] = 0.0;
  }
  return 0;
}

static void forward_solve(int n, matrix_t l, cplx *x) {
  for (int i = 0; i < n; i++) {
    cplx acc = x[i];
    for (int k = 0; k < i; k++) acc -= l[i][k] * x[k];
    x[i] = acc / l[i][i];
  }
}

/* solves L^H x = b */
static void backward_solve(int n, matrix_t l, cplx *x) {
  for (int i = n - 1; i >= 0; i--) {
    cplx acc = x[i];
    for (int k = i + 1; k < n; k++) acc -= conj(l[k][i]) * x[k];
    x[i] = acc / l[i][i];
  }
}

static void cholesky_solve(int n, matrix_t l, cplx *x) {
  forward_solve(n, l, x);
  backward_solve(n, l, x);
}

/*
 * Householder QR of the dim x num constraint matrix. Column m of the
 * reflector table holds v_m, and Q = H_0 H_1 ... H_(num-1).
 */
typedef struct {
  int dim;
  int num;
  cplx v[NDB_MAX_CONSTRAINTS][NDB_MAX_DIM];
  double vnorm2[NDB_MAX_CONSTRAINTS];
  cplx r[NDB_MAX_CONSTRAINTS][NDB_MAX_CONSTRAINTS];
} qr_t;

static int qr_factor(int dim, int num, const double *c_re, const double *c_im, qr_t *qr) {
  cplx a[NDB_MAX_CONSTRAINTS][NDB_MAX_DIM];
  double largest = 0.0;
  if (num < 1 || num > NDB_MAX_CONSTRAINTS || num >= dim || dim > NDB_MAX_DIM) return -1;
  qr->dim = dim;
  qr->num = num;
  for (int m = 0; m < num; m++) {
    double norm2 = 0.0;
    for (int k = 0; k < dim; k++) {
      a[m][k] = c_re[m * dim + k] + I * c_im[m * dim + k];
      norm2 += creal(a[m][k] * conj(a[m][k]));
    }
    if (sqrt(norm2) > largest) largest = sqrt(norm2);
  }

  for (int m = 0; m < num; m++) {
    double norm2 = 0.0;
    for (int k = m; k < dim; k++) norm2 += creal(a[m][k] * conj(a[m][k]));
    double norm = sqrt(norm2);
    /* dependent constraint columns */
    if (!(norm > 1e-10 * largest)) return -1;
    double mag = cabs(a[m][m]);
    cplx sign = mag > 0.0 ? a[m][m] / mag : 1.0;
    cplx alpha = -sign * norm;

    for (int k = 0; k < dim; k++) qr->v[m][k] = k < m ? 0.0 : a[m][k];
    qr->v[m][m] -= alpha;
    double vn2 = 0.0;
    for (int k = m; k < dim; k++) vn2 += creal(qr->v[m][k] * conj(qr->v[m][k]));
    qr->vnorm2[m] = vn2;

    for (int j = m; j < num; j++) {
      cplx dot = 0.0;
      for (int k = m; k < dim; k++) dot += conj(qr->v[m][k]) * a[j][k];
      cplx factor = 2.0 * dot / vn2;
      for (int k = m; k < dim; k++) a[j][k] -= factor * qr->v[m][k];
    }
  }

  for (int i = 0; i < num; i++) {
    for (int j = 0; j < num; j++) qr->r[i][j] = j >= i ? a[j][i] : 0.0;
  }
  return 0;
}

/* x <- Q x */
static void qr_apply_q(const qr_t *qr, cplx *x) {
  for (int m = qr->num - 1; m >= 0; m--) {
    cplx dot = 0.0;
    for (int k = m; k < qr->dim; k++) dot += conj(qr->v[m][k]) * x[k];
    cplx factor = 2.0 * dot / qr->vnorm2[m];
    for (int k = m; k < qr->dim; k++) x[k] -= factor * qr->v[m][k];
  }
}

int ndb_quiescent(int dim, int num, const double *c_re, const double *c_im, const double *f_re,
                  const double *f_im, double *wd_re, double *wd_im) {
  qr_t qr;
  cplx y[NDB_MAX_DIM];
  if (qr_factor(dim, num, c_re, c_im, &qr)) return -1;

  /* C (C^H C)^-1 f = Q1 R1^-H f */
  for (int i = 0; i < dim; i++) y[i] = 0.0;
  for (int i = 0; i < num; i++) {
    cplx acc = f_re[i] + I * f_im[i];
    for (int k = 0; k < i; k++) acc -= conj(qr.r[k][i]) * y[k];
    y[i] = acc / conj(qr.r[i][i]);
  }
  qr_apply_q(&qr, y);
  for (int i = 0; i < dim; i++) {
    wd_re[i] = creal(y[i]);
    wd_im[i] = cimag(y[i]);
  }
  return 0;
}

int ndb_blocking(int dim, int num, const double *c_re, const double *c_im, double *b_re,
                 double *b_im) {
  qr_t qr;
  cplx col[NDB_MAX_DIM];
  if (qr_factor(dim, num, c_re, c_im, &qr)) return -1;
  for (int l = 0; l < dim - num; l++) {
    for (int k = 0; k < dim; k++) col[k] = k == num + l ? 1.0 : 0.0;
    qr_apply_q(&qr, col);
    for (int k = 0; k < dim; k++) {
      b_re[l * dim + k] = creal(col[k]);
      b_im[l * dim + k] = cimag(col[k]);
    }
  }
  return dim - num;
}

int ndb_lcmv(int dim, const double *r_re, const double *r_im, int num, const double *c_re,
             const double *c_im, const double *f_re, const double *f_im, double *w_re,
             double *w_im) {
  matrix_t *l = malloc(sizeof *l);
  matrix_t *g = malloc(sizeof *g);
  matrix_t *y = malloc(sizeof *y);
  cplx z[NDB_MAX_CONSTRAINTS];
  int status = -1;
  if (!l || !g || !y) goto done;
  if (dim < 2 || dim > NDB_MAX_DIM || num < 1 || num > NDB_MAX_CONSTRAINTS || num >= dim) goto done;

  load_matrix(dim, r_re, r_im, *l);
  if (cholesky(dim, *l)) goto done;

  /* Y = R^-1 C, one row of y per constraint */
  for (int m = 0; m < num; m++) {
    for (int k = 0; k < dim; k++) (*y)[m][k] = c_re[m * dim + k] + I * c_im[m * dim + k];
    cholesky_solve(dim, *l, (*y)[m]);
  }

  /* (C^H Y) z = f */
  for (int i = 0; i < num; i++) {
    for (int j = 0; j < num; j++) {
      cplx acc = 0.0;
      for (int k = 0; k < dim; k++) acc += (c_re[i * dim + k] - I * c_im[i * dim + k]) * (*y)[j][k];
      (*g)[i][j] = acc;
    }
    z[i] = f_re[i] + I * f_im[i];
  }
  if (cholesky(num, *g)) goto done;
  cholesky_solve(num, *g, z);

  for (int k = 0; k < dim; k++) {
    cplx acc = 0.0;
    for (int m = 0; m < num; m++) acc += (*y)[m][k] * z[m];
    w_re[k] = creal(acc);
    w_im[k] = cimag(acc);
  }
  status = 0;
done:
  free(l);
  free(g);
  free(y);
  return status;
}

int ndb_gsc(int dim, const double *r_re, const double *r_im, int num, const double *wd_re,
            const double *wd_im, const double *b_re, const double *b_im, double *wa_re,
            double *wa_im, double *w_re, double *w_im) {
  int aux = dim - num;
  matrix_t *r = malloc(sizeof *r);
  matrix_t *rb = malloc(sizeof *rb);
  matrix_t *a = malloc(sizeof *a);
  cplx wa[NDB_MAX_DIM];
  int status = -1;
  if (!r || !rb || !a) goto done;
  if (dim < 2 || dim > NDB_MAX_DIM || num < 1 || num >= dim) goto done;

  load_matrix(dim, r_re, r_im, *r);

  /* column l of R B */
  for (int l = 0; l < aux; l++) {
    for (int i = 0; i < dim; i++) {
      cplx acc = 0.0;
      for (int k = 0; k < dim; k++) acc += (*r)[i][k] * (b_re[l * dim + k] + I * b_im[l * dim + k]);
      (*rb)[l][i] = acc;
    }
  }

  /* B^H R B wa = (R B)^H wd */
  for (int i = 0; i < aux; i++) {
    for (int j = 0; j < aux; j++) {
      cplx acc = 0.0;
      for (int k = 0; k < dim; k++) acc += (b_re[i * dim + k] - I * b_im[i * dim + k]) * (*rb)[j][k];
      (*a)[i][j] = acc;
    }
    cplx acc = 0.0;
    for (int k = 0; k < dim; k++) acc += conj((*rb)[i][k]) * (wd_re[k] + I * wd_im[k]);
    wa[i] = acc;
  }
  if (cholesky(aux, *a)) goto done;
  cholesky_solve(aux, *a, wa);

  for (int k = 0; k < dim; k++) {
    cplx acc = wd_re[k] + I * wd_im[k];
    for (int l = 0; l < aux; l++) acc -= (b_re[l * dim + k] + I * b_im[l * dim + k]) * wa[l];
    w_re[k] = creal(acc);
    w_im[k] = cimag(acc);
  }
  for (int l = 0; l < aux; l++) {
    wa_re[l] = creal(wa[l]);
    wa_im[l] = cimag(wa[l]);
  }
  status = 0;
done:
  free(r);
  free(rb);
  free(a);
  return status;
}

/* Figures of merit */
static double quadratic_form(int dim, const double *r_re, const double *r_im, const double *w_re,
                             const double *w_im) {
  double acc = 0.0;
  for (int i = 0; i < dim; i++) {
    cplx row = 0.0;
    for (int k = 0; k < dim; k++) {
      row += (r_re[i * dim + k] + I * r_im[i * dim + k]) * (w_re[k] + I * w_im[k]);
    }
    acc += creal((w_re[i] - I * w_im[i]) * row);
  }
  return acc;
}

double ndb_sinr(int dim, const double *rs_re, const double *rs_im, const double *rin_re,
                const double *rin_im, const double *w_re, const double *w_im) {
  double noise = quadratic_form(dim, rin_re, rin_im, w_re, w_im);
  if (!(noise > 0.0)) return -1.0;
  return quadratic_form(dim, rs_re, rs_im, w_re, w_im) / noise;
}

/* largest eigenvalue of a Hermitian matrix by cyclic Jacobi rotations */
static double jacobi_largest(int n, matrix_t a) {
  for (int sweep = 0; sweep < 100; sweep++) {
    double off = 0.0;
    double total = 0.0;
    for (int i = 0; i < n; i++) {
      for (int j = 0; j < n; j++) {
        double mag2 = creal(a[i][j] * conj(a[i][j]));
        total += mag2;
        if (i != j) off += mag2;
      }
    }
    if (off <= 1e-30 * total) break;

    for (int p = 0; p < n - 1; p++) {
      for (int q = p + 1; q < n; q++) {
        double mag = cabs(a[p][q]);
        if (mag == 0.0) continue;

        /* phase that makes a[p][q] real, then a real rotation */
        cplx phase = a[p][q] / mag;
        for (int k = 0; k < n; k++) {
          a[k][q] *= conj(phase);
          a[q][k] *= phase;
        }
        double tau = (creal(a[q][q]) - creal(a[p][p])) / (2.0 * mag);
        double t = (tau >= 0.0 ? 1.0 : -1.0) / (fabs(tau) + sqrt(1.0 + tau * tau));
        double c = 1.0 / sqrt(1.0 + t * t);
        double s = t * c;
        for (int k = 0; k < n; k++) {
          cplx kp = a[k][p];
          cplx kq = a[k][q];
          a[k][p] = c * kp - s * kq;
          a[k][q] = s * kp + c * kq;
        }
        for (int k = 0; k < n; k++) {
          cplx pk = a[p][k];
          cplx qk = a[q][k];
          a[p][k] = c * pk - s * qk;
          a[q][k] = s * pk + c * qk;
        }
        a[p][q] = 0.0;
        a[q][p] = 0.0;
      }
    }
  }
  double largest = creal(a[0][0]);
  for (int i = 1; i < n; i++) {
    if (creal(a[i][i]) > largest) largest = creal(a[i][i]);
  }
  return largest;
}

double ndb_sinr_bound(int dim, const double *rs_re, const double *rs_im, const double *rin_re,
                      const double *rin_im) {
  matrix_t *l = malloc(sizeof *l);
  matrix_t *x = malloc(sizeof *x);
  matrix_t *a = malloc(sizeof *a);
  cplx col[NDB_MAX_DIM];
  double bound = -1.0;
  if (!l || !x || !a || dim < 1 || dim > NDB_MAX_DIM) goto done;

  load_matrix(dim, rin_re, rin_im, *l);
  if (cholesky(dim, *l)) goto done;

  /* X = L^-1 Rs, then A = (L^-1 X^H)^H = L^-1 Rs L^-H */
  for (int j = 0; j < dim; j++) {
    for (int i = 0; i < dim; i++) col[i] = rs_re[i * dim + j] + I * rs_im[i * dim + j];
    forward_solve(dim, *l, col);
    for (int i = 0; i < dim; i++) (*x)[i][j] = col[i];
  }
  for (int j = 0; j < dim; j++) {
    for (int i = 0; i < dim; i++) col[i] = conj((*x)[j][i]);
    forward_solve(dim, *l, col);
    for (int i = 0; i < dim; i++) (*a)[j][i] = conj(col[i]);
  }
  bound = jacobi_largest(dim, *a);
done:
  free(l);
  free(x);
  free(a);
  return bound;
}

/* tr(R^-1 Rhat) / dim, near one when Rhat is an estimate of R */
double ndb_covariance_ratio(int dim, const double *r_re, const double *r_im, const double *rhat_re,
                            const double *rhat_im) {
  matrix_t *l = malloc(sizeof *l);
  cplx col[NDB_MAX_DIM];
  double trace = 0.0;
  int status = -1;
  if (!l || dim < 1 || dim > NDB_MAX_DIM) goto done;
  load_matrix(dim, r_re, r_im, *l);
  if (cholesky(dim, *l)) goto done;
  for (int j = 0; j < dim; j++) {
    for (int i = 0; i < dim; i++) col[i] = rhat_re[i * dim + j] + I * rhat_im[i * dim + j];
    cholesky_solve(dim, *l, col);
    trace += creal(col[j]);
  }
  status = 0;
done:
  free(l);
  return status ? -1.0 : trace / dim;
}

static cplx response(int num_elem, const cplx *lane, const double *w_re, const double *w_im,
                     double angle_deg, double freq_hz) {
  cplx acc = 0.0;
  for (int e = 0; e < num_elem; e++) {
    for (int t = 0; t < NDB_TAPS; t++) {
      int k = NDB_TAPS * e + t;
      cplx v = steering_entry(e, t, angle_deg, freq_hz);
      if (lane) v *= lane[e];
      acc += (w_re[k] - I * w_im[k]) * v;
    }
  }
  return acc;
}

void ndb_response(int num_elem, const double *w_re, const double *w_im, double angle_deg,
                  double freq_hz, double *out_re, double *out_im) {
  cplx r = response(num_elem, NULL, w_re, w_im, angle_deg, freq_hz);
  *out_re = creal(r);
  *out_im = cimag(r);
}

void ndb_scene_response(const ndb_scene *scene, const double *w_re, const double *w_im,
                        double angle_deg, double freq_hz, double *out_re, double *out_im) {
  cplx lane[NDB_MAX_ELEM];
  for (int e = 0; e < scene->num_elem; e++) {
    cplx fir = 0.0;
    for (int m = 0; m < scene->lane_taps[e]; m++) {
      fir += scene->lane_fir[e][m] * cexp(-I * 2.0 * PI * freq_hz * m / NDB_SAMPLE_RATE_HZ);
    }
    lane[e] = scene->lane_gain[e] * fir;
  }
  cplx r = response(scene->num_elem, lane, w_re, w_im, angle_deg, freq_hz);
  *out_re = creal(r);
  *out_im = cimag(r);
}

/* worst level over the band relative to the look direction at the same frequency */
double ndb_null_depth(int num_elem, const double *w_re, const double *w_im, double look_deg,
                      double null_deg, int num_freq, double half_band_hz, double *level_db) {
  double worst = -INFINITY;
  for (int i = 0; i < num_freq; i++) {
    double freq = num_freq > 1 ? -half_band_hz + 2.0 * half_band_hz * i / (num_freq - 1) : 0.0;
    double main = cabs(response(num_elem, NULL, w_re, w_im, look_deg, freq));
    double null = cabs(response(num_elem, NULL, w_re, w_im, null_deg, freq));
    double level = 20.0 * log10(null / main);
    if (level_db) level_db[i] = level;
    if (level > worst) worst = level;
  }
  return worst;
}
