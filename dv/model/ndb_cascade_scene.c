/* Narmada-DBF reference model, double-precision scene and optimum of a cascaded array */
#include "ndb_cascade_scene.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_scene.h"

#define PI 3.14159265358979323846
#define CARRIER_HZ 28.0e9
#define SAMPLE_RATE_HZ 737.28e6
#define CHIP_ELEM NDB_CASCADE_CHIP_ELEM
#define TAPS NDB_CASCADE_TAPS
#define MAX_CHIPS 4
#define FULL_SCALE 2047
#define CAL_GAIN 8

/* Pulse: root-raised cosine with a Kaiser window over ±SPAN symbols, tabulated */
#define SPAN 24
#define STEPS 512
#define POINTS (2 * SPAN * STEPS + 1)
#define WINDOW_BETA 6.0
#define SYMBOLS (2 * SPAN + 8)
#define POWER_ITERATIONS 20000

typedef double complex cplx;

typedef struct {
  int kind;
  double angle_deg;
  double power;
  double symbol_rate_hz;
  double rolloff;
  double *pulse;
} source_t;

struct ndb_cascade_scene {
  int chips;
  int elems;
  int dim;
  int num_sources;
  source_t source[NDB_CASCADE_SCENE_SOURCES];
  double noise_power;
  double backoff_db;
  ndb_rng rng;
  long clipped;
};

static double element_delay(int elem, double angle_deg) {
  return (double)elem * sin(angle_deg * PI / 180.0) / (2.0 * CARRIER_HZ);
}

/* Scene */
ndb_cascade_scene *ndb_cascade_scene_new(int chips, uint64_t seed) {
  if (chips < 1 || chips > MAX_CHIPS) return NULL;
  ndb_cascade_scene *scene = calloc(1, sizeof *scene);
  if (!scene) return NULL;
  scene->chips = chips;
  scene->elems = chips * CHIP_ELEM;
  scene->dim = TAPS * scene->elems;
  scene->noise_power = 0.01;
  scene->backoff_db = 12.0;
  ndb_rng_seed(&scene->rng, seed, 0);
  return scene;
}

void ndb_cascade_scene_free(ndb_cascade_scene *scene) {
  if (!scene) return;
  for (int s = 0; s < scene->num_sources; s++) free(scene->source[s].pulse);
  free(scene);
}

int ndb_cascade_scene_add_source(ndb_cascade_scene *scene, int kind, double angle_deg,
                                 double power_db, double symbol_rate_hz, double rolloff) {
  if (scene->num_sources == NDB_CASCADE_SCENE_SOURCES) return -1;
  source_t *src = &scene->source[scene->num_sources];
  src->pulse = malloc(sizeof(double) * POINTS);
  if (!src->pulse) return -1;
  src->kind = kind;
  src->angle_deg = angle_deg;
  src->power = pow(10.0, power_db / 10.0);
  src->symbol_rate_hz = symbol_rate_hz;
  src->rolloff = rolloff;

  /* unit energy per symbol, so the source has unit power */
  double energy = 0.0;
  for (int i = 0; i < POINTS; i++) {
    double t = (double)(i - SPAN * STEPS) / STEPS;
    double window = ndb_bessel_i0(WINDOW_BETA * sqrt(fmax(0.0, 1.0 - pow(t / SPAN, 2)))) /
                    ndb_bessel_i0(WINDOW_BETA);
    src->pulse[i] = ndb_rrc(t, rolloff) * window;
    energy += src->pulse[i] * src->pulse[i] / STEPS;
  }
  for (int i = 0; i < POINTS; i++) src->pulse[i] /= sqrt(energy);
  return scene->num_sources++;
}

void ndb_cascade_scene_set_snr(ndb_cascade_scene *scene, double snr_db) {
  scene->noise_power = pow(10.0, -snr_db / 10.0);
}

void ndb_cascade_scene_set_backoff(ndb_cascade_scene *scene, double backoff_db) {
  scene->backoff_db = backoff_db;
}

int ndb_cascade_scene_dim(const ndb_cascade_scene *scene) { return scene->dim; }

long ndb_cascade_scene_clipped(const ndb_cascade_scene *scene) { return scene->clipped; }

static double pulse_at(const source_t *src, double t) {
  double pos = (t + SPAN) * STEPS;
  if (pos < 0.0 || pos >= (double)(POINTS - 1)) return 0.0;
  int i = (int)pos;
  double frac = pos - i;
  return src->pulse[i] + frac * (src->pulse[i + 1] - src->pulse[i]);
}

static int quantize(ndb_cascade_scene *scene, double value) {
  double r = floor(value + 0.5);
  if (r > FULL_SCALE) {
    r = FULL_SCALE;
    scene->clipped++;
  }
  if (r < -FULL_SCALE - 1) {
    r = -FULL_SCALE - 1;
    scene->clipped++;
  }
  return CAL_GAIN * (int)r;
}

/*
 * Snapshots lie far apart against the pulse, so every snapshot draws fresh
 * symbols and a fresh symbol timing. Each entry is the band-limited waveform
 * sampled at its own exact delay.
 */
void ndb_cascade_scene_snapshot(ndb_cascade_scene *scene, int32_t x_re[][64], int32_t x_im[][64]) {
  static cplx x[NDB_CASCADE_MAX_DIM];
  double total = scene->noise_power;
  for (int s = 0; s < scene->num_sources; s++) total += scene->source[s].power;
  double scale = FULL_SCALE * pow(10.0, -scene->backoff_db / 20.0) / sqrt(0.5 * total);

  ndb_rng *rng = &scene->rng;
  for (int k = 0; k < scene->dim; k++) x[k] = sqrt(scene->noise_power) * ndb_rng_gauss(rng);

  for (int s = 0; s < scene->num_sources; s++) {
    const source_t *src = &scene->source[s];
    cplx symbol[SYMBOLS];
    int first = -SPAN - 6;
    for (int i = 0; i < SYMBOLS; i++) {
      symbol[i] = src->kind == NDB_CASCADE_QAM16 ? ndb_rng_qam16(rng) : ndb_rng_gauss(rng);
    }
    double timing = ndb_rng_uniform(rng);
    double amplitude = sqrt(src->power);
    double per_sample = src->symbol_rate_hz / SAMPLE_RATE_HZ;
    for (int e = 0; e < scene->elems; e++) {
      double delay = element_delay(e, src->angle_deg);
      cplx carrier = cexp(-2.0 * PI * I * CARRIER_HZ * delay);
      for (int t = 0; t < TAPS; t++) {
        double at = timing - (t + delay * SAMPLE_RATE_HZ) * per_sample;
        int low = (int)ceil(at - SPAN);
        int high = (int)floor(at + SPAN);
        cplx acc = 0.0;
        for (int m = low; m <= high; m++) {
          int i = m - first;
          if (i < 0 || i >= SYMBOLS) continue;
          acc += pulse_at(src, at - m) * symbol[i];
        }
        x[TAPS * e + t] += amplitude * carrier * acc;
      }
    }
  }

  for (int c = 0; c < scene->chips; c++) {
    for (int k = 0; k < 64; k++) {
      x_re[c][k] = quantize(scene, scale * creal(x[64 * c + k]));
      x_im[c][k] = quantize(scene, scale * cimag(x[64 * c + k]));
    }
  }
}

void ndb_cascade_scene_covariance(const ndb_cascade_scene *scene, unsigned sources, int with_noise,
                                  cplx *r) {
  int dim = scene->dim;
  memset(r, 0, sizeof(cplx) * (size_t)dim * (size_t)dim);
  for (int s = 0; s < scene->num_sources; s++) {
    if (!((sources >> s) & 1u)) continue;
    const source_t *src = &scene->source[s];
    for (int e = 0; e < scene->elems; e++) {
      double de = element_delay(e, src->angle_deg);
      for (int g = 0; g < scene->elems; g++) {
        double dg = element_delay(g, src->angle_deg);
        cplx phase = cexp(-2.0 * PI * I * CARRIER_HZ * (de - dg));
        for (int t = 0; t < TAPS; t++) {
          for (int u = 0; u < TAPS; u++) {
            double lag = de - dg + (double)(t - u) / SAMPLE_RATE_HZ;
            double value = src->power * ndb_raised_cosine(src->symbol_rate_hz * lag, src->rolloff);
            r[(TAPS * e + t) * dim + TAPS * g + u] += value * phase;
          }
        }
      }
    }
  }
  if (with_noise) {
    for (int k = 0; k < dim; k++) r[k * dim + k] += scene->noise_power;
  }
}

/* Constraints */
void ndb_cascade_constraints(int elems, double look_deg, int num, const int *derivative,
                             const double *freqs_hz, cplx *c, cplx *f) {
  int dim = TAPS * elems;
  double theta = look_deg * PI / 180.0;
  for (int m = 0; m < num; m++) {
    cplx *column = c + (size_t)m * dim;
    ndb_cascade_steering(elems, look_deg, freqs_hz[m], column);
    f[m] = derivative[m] ? 0.0 : 1.0;
    if (!derivative[m]) continue;
    for (int e = 0; e < elems; e++) {
      cplx slope = -I * PI * (double)e * cos(theta) * (1.0 + freqs_hz[m] / CARRIER_HZ);
      for (int t = 0; t < TAPS; t++) column[TAPS * e + t] *= slope;
    }
  }
}

/* Dense Hermitian solves */
static int cholesky(int n, cplx *a) {
  for (int j = 0; j < n; j++) {
    double diag = creal(a[j * n + j]);
    for (int k = 0; k < j; k++) diag -= creal(a[j * n + k] * conj(a[j * n + k]));
    if (!(diag > 0.0)) return -1;
    double root = sqrt(diag);
    a[j * n + j] = root;
    for (int i = j + 1; i < n; i++) {
      cplx acc = a[i * n + j];
      for (int k = 0; k < j; k++) acc -= a[i * n + k] * conj(a[j * n + k]);
      a[i * n + j] = acc / root;
    }
  }
  return 0;
}

static void forward_solve(int n, const cplx *l, cplx *x) {
  for (int i = 0; i < n; i++) {
    cplx acc = x[i];
    for (int k = 0; k < i; k++) acc -= l[i * n + k] * x[k];
    x[i] = acc / l[i * n + i];
  }
}

static void backward_solve(int n, const cplx *l, cplx *x) {
  for (int i = n - 1; i >= 0; i--) {
    cplx acc = x[i];
    for (int k = i + 1; k < n; k++) acc -= conj(l[k * n + i]) * x[k];
    x[i] = acc / l[i * n + i];
  }
}

static void cholesky_solve(int n, const cplx *l, cplx *x) {
  forward_solve(n, l, x);
  backward_solve(n, l, x);
}

/* min-norm solution of C^H w = f, w = C (C^H C)^-1 f */
static int quiescent(int dim, int num, const cplx *c, const cplx *f, cplx *wd) {
  cplx gram[NDB_CASCADE_SCENE_CONSTRAINTS * NDB_CASCADE_SCENE_CONSTRAINTS];
  cplx z[NDB_CASCADE_SCENE_CONSTRAINTS];
  for (int i = 0; i < num; i++) {
    for (int j = 0; j < num; j++) {
      cplx acc = 0.0;
      for (int k = 0; k < dim; k++) acc += conj(c[i * dim + k]) * c[j * dim + k];
      gram[i * num + j] = acc;
    }
    z[i] = f[i];
  }
  if (cholesky(num, gram)) return -1;
  cholesky_solve(num, gram, z);
  for (int k = 0; k < dim; k++) {
    cplx acc = 0.0;
    for (int m = 0; m < num; m++) acc += c[m * dim + k] * z[m];
    wd[k] = acc;
  }
  return 0;
}

int ndb_cascade_block_gsc_basis(int chips, int num, const cplx *c, const cplx *f, cplx *wd,
                                cplx *b) {
  int dim = 64 * chips;
  int aux = 64 - num;
  static double c_re[NDB_CASCADE_SCENE_CONSTRAINTS * 64], c_im[NDB_CASCADE_SCENE_CONSTRAINTS * 64];
  static double b_re[64 * 64], b_im[64 * 64];
  if (num < 1 || num > NDB_CASCADE_SCENE_CONSTRAINTS) return -1;
  if (quiescent(dim, num, c, f, wd)) return -1;
  for (int chip = 0; chip < chips; chip++) {
    for (int m = 0; m < num; m++) {
      for (int k = 0; k < 64; k++) {
        c_re[m * 64 + k] = creal(c[m * dim + 64 * chip + k]);
        c_im[m * 64 + k] = cimag(c[m * dim + 64 * chip + k]);
      }
    }
    if (ndb_blocking(64, num, c_re, c_im, b_re, b_im) != aux) return -1;
    for (int i = 0; i < 64 * aux; i++) b[64 * aux * chip + i] = b_re[i] + I * b_im[i];
  }
  return aux;
}

/* Optimum weights */
int ndb_cascade_lcmv(int dim, const cplx *r, int num, const cplx *c, const cplx *f, cplx *w) {
  cplx *l = malloc(sizeof(cplx) * (size_t)dim * (size_t)dim);
  cplx *y = malloc(sizeof(cplx) * (size_t)dim * (size_t)num);
  cplx gram[NDB_CASCADE_SCENE_CONSTRAINTS * NDB_CASCADE_SCENE_CONSTRAINTS];
  cplx z[NDB_CASCADE_SCENE_CONSTRAINTS];
  int status = -1;
  if (!l || !y || num < 1 || num > NDB_CASCADE_SCENE_CONSTRAINTS) goto done;
  memcpy(l, r, sizeof(cplx) * (size_t)dim * (size_t)dim);
  if (cholesky(dim, l)) goto done;

  /* Y = R^-1 C, then (C^H Y) z = f */
  for (int m = 0; m < num; m++) {
    memcpy(y + (size_t)m * dim, c + (size_t)m * dim, sizeof(cplx) * (size_t)dim);
    cholesky_solve(dim, l, y + (size_t)m * dim);
  }
  for (int i = 0; i < num; i++) {
    for (int j = 0; j < num; j++) {
      cplx acc = 0.0;
      for (int k = 0; k < dim; k++) acc += conj(c[i * dim + k]) * y[j * dim + k];
      gram[i * num + j] = acc;
    }
    z[i] = f[i];
  }
  if (cholesky(num, gram)) goto done;
  cholesky_solve(num, gram, z);
  for (int k = 0; k < dim; k++) {
    cplx acc = 0.0;
    for (int m = 0; m < num; m++) acc += y[m * dim + k] * z[m];
    w[k] = acc;
  }
  status = 0;
done:
  free(l);
  free(y);
  return status;
}

/* wa = (B^H R B)^-1 B^H R wd over the block-diagonal B, w = wd - B wa */
int ndb_cascade_block_gsc(int chips, int aux, const cplx *r, const cplx *wd, const cplx *b,
                          cplx *w) {
  int dim = 64 * chips;
  int cols = aux * chips;
  cplx *rb = malloc(sizeof(cplx) * (size_t)dim * (size_t)cols);
  cplx *a = malloc(sizeof(cplx) * (size_t)cols * (size_t)cols);
  cplx *wa = malloc(sizeof(cplx) * (size_t)cols);
  int status = -1;
  if (!rb || !a || !wa) goto done;

  for (int col = 0; col < cols; col++) {
    int chip = col / aux;
    const cplx *column = b + (size_t)64 * col;
    for (int i = 0; i < dim; i++) {
      cplx acc = 0.0;
      for (int k = 0; k < 64; k++) acc += r[i * dim + 64 * chip + k] * column[k];
      rb[(size_t)col * dim + i] = acc;
    }
  }
  for (int i = 0; i < cols; i++) {
    int chip = i / aux;
    const cplx *column = b + (size_t)64 * i;
    for (int j = 0; j < cols; j++) {
      cplx acc = 0.0;
      for (int k = 0; k < 64; k++) acc += conj(column[k]) * rb[(size_t)j * dim + 64 * chip + k];
      a[i * cols + j] = acc;
    }
    cplx acc = 0.0;
    for (int k = 0; k < dim; k++) acc += conj(rb[(size_t)i * dim + k]) * wd[k];
    wa[i] = acc;
  }
  if (cholesky(cols, a)) goto done;
  cholesky_solve(cols, a, wa);

  for (int k = 0; k < dim; k++) w[k] = wd[k];
  for (int col = 0; col < cols; col++) {
    int chip = col / aux;
    for (int k = 0; k < 64; k++) w[64 * chip + k] -= b[(size_t)64 * col + k] * wa[col];
  }
  status = 0;
done:
  free(rb);
  free(a);
  free(wa);
  return status;
}

/* Figures of merit */
static double quadratic_form(int dim, const cplx *r, const cplx *w) {
  double acc = 0.0;
  for (int i = 0; i < dim; i++) {
    cplx row = 0.0;
    for (int k = 0; k < dim; k++) row += r[i * dim + k] * w[k];
    acc += creal(conj(w[i]) * row);
  }
  return acc;
}

double ndb_cascade_sinr(int dim, const cplx *rs, const cplx *rin, const cplx *w) {
  double noise = quadratic_form(dim, rin, w);
  if (!(noise > 0.0)) return -1.0;
  return quadratic_form(dim, rs, w) / noise;
}

/*
 * Largest eigenvalue of Rin^-1 Rs by power iteration on the whitened
 * L^-1 Rs L^-H. Returns -1 when it does not settle.
 */
double ndb_cascade_sinr_bound(int dim, const cplx *rs, const cplx *rin) {
  cplx *l = malloc(sizeof(cplx) * (size_t)dim * (size_t)dim);
  cplx *v = malloc(sizeof(cplx) * (size_t)dim);
  cplx *next = malloc(sizeof(cplx) * (size_t)dim);
  double bound = -1.0;
  double last = 0.0;
  int steady = 0;
  if (!l || !v || !next) goto done;
  memcpy(l, rin, sizeof(cplx) * (size_t)dim * (size_t)dim);
  if (cholesky(dim, l)) goto done;
  for (int k = 0; k < dim; k++) v[k] = 1.0 / sqrt((double)dim);

  for (int iteration = 0; iteration < POWER_ITERATIONS; iteration++) {
    /* next = L^-1 Rs L^-H v */
    memcpy(next, v, sizeof(cplx) * (size_t)dim);
    backward_solve(dim, l, next);
    for (int i = 0; i < dim; i++) {
      cplx acc = 0.0;
      for (int k = 0; k < dim; k++) acc += rs[i * dim + k] * next[k];
      v[i] = acc;
    }
    forward_solve(dim, l, v);

    double norm = 0.0;
    for (int k = 0; k < dim; k++) norm += creal(v[k] * conj(v[k]));
    norm = sqrt(norm);
    if (!(norm > 0.0)) goto done;
    for (int k = 0; k < dim; k++) v[k] /= norm;
    steady = fabs(norm - last) <= 1e-14 * norm ? steady + 1 : 0;
    last = norm;
    if (steady == 8) {
      bound = norm;
      break;
    }
  }
done:
  free(l);
  free(v);
  free(next);
  return bound;
}
