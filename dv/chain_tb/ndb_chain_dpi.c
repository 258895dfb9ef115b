/* Chain testbench: the cascade model, the whole-array scene and its optimum over DPI */
#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_cascade_adapt.h"
#include "ndb_cascade_scene.h"
#include "ndb_engine_model.h"

#define CHIPS NDB_CASCADE_ADAPT_MAX_CHIPS
#define BEAMS NDB_ENGINE_MAX_BEAMS
#define ENTRIES 64
#define AUX_MAX 63
#define LOOKS 4
#define WA_ONE 1048576.0
#define PI 3.14159265358979323846

typedef double complex cplx;

static ndb_cascade_adapt *chain;
static int chain_chips;
static int chain_beams;

/* Model life cycle and set-up */
int ndb_ch_init(int chips, int beams) {
  if (chain) ndb_cascade_adapt_free(chain);
  chain = ndb_cascade_adapt_new(chips, beams);
  chain_chips = chips;
  chain_beams = beams;
  return chain ? 0 : -1;
}

void ndb_ch_set_cfg(int chip, int beam, int num_aux, int commit_period, int auto_swap, int acq_mu,
                    int acq_leak, int trk_mu, int trk_leak, int smooth, int acq_len, int delta,
                    int guard) {
  ndb_engine_cfg cfg = {0};
  cfg.num_aux = num_aux;
  cfg.commit_period = commit_period;
  cfg.auto_swap = auto_swap;
  cfg.acq_mu = acq_mu;
  cfg.acq_leak = acq_leak;
  cfg.trk_mu = trk_mu;
  cfg.trk_leak = trk_leak;
  cfg.smooth = smooth;
  cfg.acq_len = acq_len;
  cfg.delta = (uint32_t)delta;
  cfg.guard = (uint32_t)guard;
  ndb_cascade_adapt_set_cfg(chain, chip, beam, &cfg);
}

void ndb_ch_set_offset(int chip, long long offset) {
  ndb_cascade_adapt_set_offset(chain, chip, (uint64_t)offset);
}

int ndb_ch_write_page(int chip, int beam, int page, int word, const int *re, const int *im) {
  return ndb_cascade_adapt_write_page(chain, chip, beam, page, word, re, im);
}

void ndb_ch_event(int chips, int beam, int run, int clear_wa, int page) {
  ndb_cascade_adapt_event(chain, (unsigned)chips, beam, run, clear_wa, page);
}

void ndb_ch_chip_reset(int chip, int hard) { ndb_cascade_adapt_chip_reset(chain, chip, hard); }

/* One snapshot of the array, x holds chip c's entries at 64c */
void ndb_ch_snapshot(long long index, const int *x_re, const int *x_im, int dropped, int absent,
                     const int *timeout, const int *late) {
  const int32_t *re[CHIPS], *im[CHIPS];
  ndb_cascade_faults faults;
  memset(&faults, 0, sizeof faults);
  faults.dropped = (unsigned)dropped;
  faults.absent = (unsigned)absent;
  for (int b = 0; b < chain_beams; b++) {
    faults.timeout[b] = (unsigned)timeout[b];
    faults.late[b] = (unsigned)late[b];
  }
  for (int c = 0; c < chain_chips; c++) {
    re[c] = x_re + ENTRIES * c;
    im[c] = x_im + ENTRIES * c;
  }
  ndb_cascade_adapt_snapshot(chain, (uint64_t)index, re, im, &faults);
}

int ndb_ch_pop(int chip, int *kind, int *beam, int *tripped, int *guard, int *swap, int *num_aux,
               int *snapshot, int *wa_re, int *wa_im, int *w_re, int *w_im) {
  ndb_engine_record record;
  if (!ndb_cascade_adapt_pop(chain, chip, &record)) return 0;
  *kind = record.kind;
  *beam = record.beam;
  *tripped = record.tripped;
  *guard = record.guard;
  *swap = record.swap;
  *num_aux = record.num_aux;
  *snapshot = (int)record.snapshot;
  for (int l = 0; l < AUX_MAX; l++) {
    wa_re[l] = record.wa_re[l];
    wa_im[l] = record.wa_im[l];
  }
  for (int k = 0; k < ENTRIES; k++) {
    w_re[k] = record.w_re[k];
    w_im[k] = record.w_im[k];
  }
  return 1;
}

void ndb_ch_status(int chip, int beam, int *frozen, int *page, int *tripped, int *applied,
                   int *updates, int *commits, int *trips, int *voids, int *late, int *faults,
                   int *acquiring) {
  ndb_cascade_status status;
  ndb_cascade_adapt_status(chain, chip, beam, &status);
  *frozen = status.frozen;
  *page = status.page;
  *tripped = status.tripped;
  *applied = (int)status.applied;
  *updates = (int)status.updates;
  *commits = (int)status.commits;
  *trips = (int)status.trips;
  *voids = (int)status.voids;
  *late = (int)status.late;
  *faults = (int)status.faults;
  *acquiring = status.acquiring;
}

void ndb_ch_wa(int chip, int beam, int *re, int *im) {
  int32_t wa_re[NDB_ENGINE_MAX_AUX], wa_im[NDB_ENGINE_MAX_AUX];
  ndb_cascade_adapt_wa(chain, chip, beam, wa_re, wa_im);
  for (int l = 0; l < AUX_MAX; l++) {
    re[l] = wa_re[l];
    im[l] = wa_im[l];
  }
}

/* What the last snapshot did to a beam: the update record and chip c's own and sent records */
void ndb_ch_trace(int beam, int chip, int *own, int *sent, int *update) {
  ndb_cascade_trace trace;
  ndb_cascade_adapt_trace(chain, beam, &trace);
  const ndb_contribution *records[2] = {&trace.own[chip], &trace.merged[chip]};
  int *out[2] = {own, sent};
  for (int i = 0; i < 2; i++) {
    out[i][0] = records[i]->is_void;
    out[i][1] = records[i]->frozen;
    out[i][2] = records[i]->timeout;
    out[i][3] = records[i]->fault;
    out[i][4] = (int)records[i]->applied;
  }
  update[0] = trace.update.is_void;
  update[1] = trace.update.trip;
  update[2] = trace.update.commit;
  update[3] = trace.update.fault;
  update[4] = trace.update.leak;
  update[5] = trace.update.shift;
  update[6] = trace.update.g_re;
  update[7] = trace.update.g_im;
}

/* Random numbers of the scene set-up, xoshiro256** */
static uint64_t rng_state[4];

static uint64_t rng_next(void) {
  uint64_t *s = rng_state;
  uint64_t result = ((s[1] * 5) << 7 | (s[1] * 5) >> 57) * 9;
  uint64_t t = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = (s[3] << 45) | (s[3] >> 19);
  return result;
}

static void rng_seed(uint64_t seed) {
  uint64_t z = seed;
  for (int i = 0; i < 4; i++) {
    z += 0x9E3779B97F4A7C15ull;
    uint64_t v = z;
    v = (v ^ (v >> 30)) * 0xBF58476D1CE4E5B9ull;
    v = (v ^ (v >> 27)) * 0x94D049BB133111EBull;
    rng_state[i] = v ^ (v >> 31);
  }
}

static double rng_uniform(void) { return (double)(rng_next() >> 11) * 0x1.0p-53; }

static double rng_gauss(void) {
  double u1 = ((double)(rng_next() >> 11) + 1.0) * 0x1.0p-53;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * rng_uniform());
}

/*
 * Use case 1 over the whole array, set up as in the model's convergence test
 * (dv/model/cascade_adapt_test.c): a 16-QAM user at 12 degrees, two noise
 * interferers 10 dB above it, 10 dB SNR, look and derivative constraints over
 * the whole array and the block-diagonal GSC basis. Every beam has the same
 * page and its own start.
 */
static const double look_freqs_hz[LOOKS] = {-225.0e6, -75.0e6, 75.0e6, 225.0e6};
static const double user_deg = 12.0;
static const double interferer_deg[2] = {-27.0, 25.0};

static struct {
  int chips;
  int dim;
  int aux;
  ndb_cascade_scene *scene;
  cplx *rs, *rin, *r, *c, *b;
  cplx f[NDB_CASCADE_SCENE_CONSTRAINTS];
  cplx wd[NDB_CASCADE_MAX_DIM];
  cplx w_opt[NDB_CASCADE_MAX_DIM];
  cplx w_block[NDB_CASCADE_MAX_DIM];
  double optimum_db, block_db, bound_db;
  int32_t page_re[CHIPS][64][ENTRIES];
  int32_t page_im[CHIPS][64][ENTRIES];
  int32_t start_word_re[CHIPS][BEAMS][ENTRIES];
  int32_t start_word_im[CHIPS][BEAMS][ENTRIES];
  double start_re[CHIPS][BEAMS][AUX_MAX];
  double start_im[CHIPS][BEAMS][AUX_MAX];
} uc;

static double db(double value) { return 10.0 * log10(value); }

static void uc1_free(void) {
  ndb_cascade_scene_free(uc.scene);
  free(uc.rs);
  free(uc.rin);
  free(uc.r);
  free(uc.c);
  free(uc.b);
  memset(&uc, 0, sizeof uc);
}

int ndb_ch_uc1_setup(int chips, int scene_seed, int start_seed, double spread) {
  int derivative[NDB_CASCADE_SCENE_CONSTRAINTS];
  double freqs[NDB_CASCADE_SCENE_CONSTRAINTS];
  uc1_free();
  uc.chips = chips;
  uc.dim = 64 * chips;
  size_t square = (size_t)uc.dim * (size_t)uc.dim;
  uc.scene = ndb_cascade_scene_new(chips, (uint64_t)scene_seed);
  uc.rs = malloc(sizeof(cplx) * square);
  uc.rin = malloc(sizeof(cplx) * square);
  uc.r = malloc(sizeof(cplx) * square);
  uc.c = malloc(sizeof(cplx) * (size_t)uc.dim * NDB_CASCADE_SCENE_CONSTRAINTS);
  uc.b = malloc(sizeof(cplx) * 64 * 64 * (size_t)chips);
  if (!uc.scene || !uc.rs || !uc.rin || !uc.r || !uc.c || !uc.b) return -1;

  ndb_cascade_scene_add_source(uc.scene, NDB_CASCADE_QAM16, user_deg, 0.0, 600.0e6, 0.1);
  for (int i = 0; i < 2; i++) {
    ndb_cascade_scene_add_source(uc.scene, NDB_CASCADE_NOISE, interferer_deg[i], 10.0, 600.0e6,
                                 0.1);
  }
  ndb_cascade_scene_set_snr(uc.scene, 10.0);
  ndb_cascade_scene_set_backoff(uc.scene, 12.0);
  ndb_cascade_scene_covariance(uc.scene, 1u, 0, uc.rs);
  ndb_cascade_scene_covariance(uc.scene, 6u, 1, uc.rin);
  for (size_t i = 0; i < square; i++) uc.r[i] = uc.rs[i] + uc.rin[i];

  for (int m = 0; m < NDB_CASCADE_SCENE_CONSTRAINTS; m++) {
    derivative[m] = m >= LOOKS;
    freqs[m] = look_freqs_hz[m % LOOKS];
  }
  ndb_cascade_constraints(16 * chips, user_deg, NDB_CASCADE_SCENE_CONSTRAINTS, derivative, freqs,
                          uc.c, uc.f);
  uc.aux = ndb_cascade_block_gsc_basis(chips, NDB_CASCADE_SCENE_CONSTRAINTS, uc.c, uc.f, uc.wd,
                                       uc.b);
  if (uc.aux != 64 - NDB_CASCADE_SCENE_CONSTRAINTS) return -2;
  if (ndb_cascade_lcmv(uc.dim, uc.r, NDB_CASCADE_SCENE_CONSTRAINTS, uc.c, uc.f, uc.w_opt)) return -3;
  if (ndb_cascade_block_gsc(chips, uc.aux, uc.r, uc.wd, uc.b, uc.w_block)) return -4;
  uc.optimum_db = db(ndb_cascade_sinr(uc.dim, uc.rs, uc.rin, uc.w_opt));
  uc.block_db = db(ndb_cascade_sinr(uc.dim, uc.rs, uc.rin, uc.w_block));
  double bound = ndb_cascade_sinr_bound(uc.dim, uc.rs, uc.rin);
  if (!(bound > 0.0)) return -5;
  uc.bound_db = db(bound);

  /* wd at half scale and B at 0.9 of full scale, one gain each over the array */
  double wd_peak = 0.0, b_peak = 0.0;
  for (int k = 0; k < uc.dim; k++) {
    wd_peak = fmax(wd_peak, fmax(fabs(creal(uc.wd[k])), fabs(cimag(uc.wd[k]))));
  }
  for (int i = 0; i < 64 * uc.aux * chips; i++) {
    b_peak = fmax(b_peak, fmax(fabs(creal(uc.b[i])), fabs(cimag(uc.b[i]))));
  }
  double wd_gain = 0.5 * 32768.0 / wd_peak;
  double b_gain = 0.9 * 32768.0 / b_peak;
  for (int chip = 0; chip < chips; chip++) {
    for (int k = 0; k < ENTRIES; k++) {
      uc.page_re[chip][0][k] = (int32_t)floor(wd_gain * creal(uc.wd[64 * chip + k]) + 0.5);
      uc.page_im[chip][0][k] = (int32_t)floor(wd_gain * cimag(uc.wd[64 * chip + k]) + 0.5);
      for (int l = 0; l < uc.aux; l++) {
        cplx v = uc.b[(size_t)64 * (uc.aux * chip + l) + k];
        uc.page_re[chip][l + 1][k] = (int32_t)floor(b_gain * creal(v) + 0.5);
        uc.page_im[chip][l + 1][k] = (int32_t)floor(b_gain * cimag(v) + 0.5);
      }
    }
  }

  /*
   * Start pages: the columns of B with B·wa_t as word 0. On white noise the
   * joint error is zero at wa = wa_t on every chip, so the chain settles there.
   */
  rng_seed((uint64_t)start_seed);
  for (int chip = 0; chip < chips; chip++) {
    for (int b = 0; b < BEAMS; b++) {
      for (int l = 0; l < uc.aux; l++) {
        uc.start_re[chip][b][l] = spread * (2.0 * rng_uniform() - 1.0);
        uc.start_im[chip][b][l] = spread * (2.0 * rng_uniform() - 1.0);
      }
      for (int k = 0; k < ENTRIES; k++) {
        double acc_re = 0.0, acc_im = 0.0;
        for (int l = 0; l < uc.aux; l++) {
          double c_re = uc.page_re[chip][l + 1][k];
          double c_im = uc.page_im[chip][l + 1][k];
          acc_re += c_re * uc.start_re[chip][b][l] - c_im * uc.start_im[chip][b][l];
          acc_im += c_re * uc.start_im[chip][b][l] + c_im * uc.start_re[chip][b][l];
        }
        double r = floor(acc_re + 0.5), i = floor(acc_im + 0.5);
        if (fabs(r) > 32767.0 || fabs(i) > 32767.0) return -6;
        uc.start_word_re[chip][b][k] = (int32_t)r;
        uc.start_word_im[chip][b][k] = (int32_t)i;
      }
    }
  }
  return 0;
}

int ndb_ch_uc1_aux(void) { return uc.aux; }
double ndb_ch_uc1_lcmv_db(void) { return uc.optimum_db; }
double ndb_ch_uc1_block_db(void) { return uc.block_db; }
double ndb_ch_uc1_bound_db(void) { return uc.bound_db; }
int ndb_ch_uc1_clipped(void) { return (int)ndb_cascade_scene_clipped(uc.scene); }

void ndb_ch_uc1_page_word(int chip, int word, int *re, int *im) {
  for (int k = 0; k < ENTRIES; k++) {
    re[k] = uc.page_re[chip][word][k];
    im[k] = uc.page_im[chip][word][k];
  }
}

void ndb_ch_uc1_start_word(int chip, int beam, int *re, int *im) {
  for (int k = 0; k < ENTRIES; k++) {
    re[k] = uc.start_word_re[chip][beam][k];
    im[k] = uc.start_word_im[chip][beam][k];
  }
}

/* rms per component of the drawn start and of the distance of wa from it */
void ndb_ch_uc1_start_error(int chip, int beam, const int *wa_re, const int *wa_im,
                            double *target_rms, double *error_rms) {
  double target = 0.0, error = 0.0;
  for (int l = 0; l < uc.aux; l++) {
    double dr = wa_re[l] / WA_ONE - uc.start_re[chip][beam][l];
    double di = wa_im[l] / WA_ONE - uc.start_im[chip][beam][l];
    target += uc.start_re[chip][beam][l] * uc.start_re[chip][beam][l] +
              uc.start_im[chip][beam][l] * uc.start_im[chip][beam][l];
    error += dr * dr + di * di;
  }
  *target_rms = sqrt(target / (2.0 * uc.aux));
  *error_rms = sqrt(error / (2.0 * uc.aux));
}

void ndb_ch_uc1_snapshot(int *x_re, int *x_im) {
  int32_t re[CHIPS][64], im[CHIPS][64];
  ndb_cascade_scene_snapshot(uc.scene, re, im);
  for (int c = 0; c < uc.chips; c++) {
    for (int k = 0; k < ENTRIES; k++) {
      x_re[ENTRIES * c + k] = re[c][k];
      x_im[ENTRIES * c + k] = im[c][k];
    }
  }
}

void ndb_ch_noise_snapshot(int chips, int *x_re, int *x_im, double sigma) {
  for (int k = 0; k < ENTRIES * chips; k++) {
    double r = floor(sigma * rng_gauss() + 0.5);
    double i = floor(sigma * rng_gauss() + 0.5);
    x_re[k] = (int)fmax(-32768.0, fmin(32767.0, r));
    x_im[k] = (int)fmax(-32768.0, fmin(32767.0, i));
  }
}

/* SINR of the joint beam of every chip's weights, w of chip c at 64c */
double ndb_ch_uc1_sinr_db(const int *w_re, const int *w_im) {
  static cplx w[NDB_CASCADE_MAX_DIM];
  for (int k = 0; k < uc.dim; k++) w[k] = w_re[k] + I * w_im[k];
  double sinr = ndb_cascade_sinr(uc.dim, uc.rs, uc.rin, w);
  return sinr > 0.0 ? db(sinr) : -999.0;
}
