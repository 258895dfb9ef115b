/* Engine testbench DPI-C: the engine model and the adaptation scenarios */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_cascade_adapt.h"
#include "ndb_engine_model.h"
#include "ndb_scene.h"

#define PI 3.14159265358979323846
#define DIM_MAX 64
#define AUX_MAX 63
#define BEAMS 4
#define FD_TAPS 47
#define FD_CENTER 23
#define FD_BETA 7.0
#define BASE_RING 128
#define CAL_GAIN 8
#define WA_ONE 1048576.0
#define Q15 32768.0

/*
 * Engine model, and the cascade model's chain when a test asks for it. The
 * engine under test is chip 0 of the chain. The other chips have empty pages,
 * so their passes add nothing, and they take every event that chip 0 takes.
 */
static ndb_engine_model *model;
static ndb_cascade_adapt *chain;
static int chain_chips;
static int chain_snapshots;
static unsigned chain_disagree;
static ndb_engine_record last_record;

void ndb_em_chain_snapshot(const int *re, const int *im, int dropped, int late_beams, int index);

void ndb_em_chain(int chips) {
  ndb_cascade_adapt_free(chain);
  chain = chips > 0 ? ndb_cascade_adapt_new(chips, BEAMS) : NULL;
  chain_chips = chain ? chips : 0;
  chain_snapshots = 0;
}

int ndb_em_init(int num_elem, int num_beam) {
  ndb_engine_model_free(model);
  model = ndb_engine_model_new(num_elem, num_beam);
  return model ? 0 : -1;
}

void ndb_em_reset(void) {
  ndb_engine_model_reset(model);
  if (chain) ndb_cascade_adapt_reset(chain);
  chain_snapshots = 0;
  chain_disagree = 0;
}

void ndb_em_soft_reset(void) { ndb_engine_model_soft_reset(model); }

void ndb_em_soft_reset_abort(int aborted) {
  ndb_engine_model_soft_reset_abort(model, (unsigned)aborted);
}

void ndb_em_set_cfg(int beam, int num_aux, int commit_period, int auto_swap, int acq_mu,
                    int acq_leak, int trk_mu, int trk_leak, int smooth, int acq_len, int delta,
                    int guard) {
  ndb_engine_cfg cfg;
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
  ndb_engine_model_set_cfg(model, beam, &cfg);
  for (int c = 0; c < chain_chips; c++) ndb_cascade_adapt_set_cfg(chain, c, beam, &cfg);
}

void ndb_em_set_traj_per_update(int per_update) {
  ndb_engine_model_set_traj_per_update(model, per_update);
}

int ndb_em_page_blocked(int beam, int page, int pending_pages) {
  return ndb_engine_model_page_blocked(model, beam, page, (unsigned)pending_pages);
}

int ndb_em_event_pending(int beam, int page, int oldest_open) {
  return ndb_engine_model_event_pending(model, beam, page, (uint64_t)oldest_open);
}

int ndb_em_write_page(int beam, int page, int word, const int *re, const int *im,
                      int pending_pages) {
  int result =
      ndb_engine_model_write_page(model, beam, page, word, re, im, (unsigned)pending_pages);
  if (chain && result == 0) ndb_cascade_adapt_write_page(chain, 0, beam, page, word, re, im);
  return result;
}

void ndb_em_event(int beam, int run, int clear_wa, int page) {
  ndb_engine_model_event(model, beam, run, clear_wa, page);
  if (chain) ndb_cascade_adapt_event(chain, (1u << chain_chips) - 1u, beam, run, clear_wa, page);
}

/* An event on some chips of the chain only, and on no other model */
void ndb_em_chain_event(int chips, int beam, int run, int clear_wa, int page) {
  if (chain) ndb_cascade_adapt_event(chain, (unsigned)chips, beam, run, clear_wa, page);
}

void ndb_em_snapshot(const int *re, const int *im) {
  if (chain) {
    ndb_em_chain_snapshot(re, im, 0, 0, chain_snapshots * 2);
    return;
  }
  ndb_engine_model_snapshot(model, re, im);
}

/*
 * Faults of the cascade loopback: a snapshot dropped by the former, and
 * update records taken late or lost, which the chain model sees as late
 */
#define LOOP_KEYS 4096
#define LOOP_KEY_SHIFT 9
static int loop_fault[LOOP_KEYS][BEAMS];

static int loop_key(int snap) { return (int)(((uint32_t)snap >> LOOP_KEY_SHIFT) % LOOP_KEYS); }

void ndb_em_loop_fault_set(int snap, int beam, int kind) {
  loop_fault[loop_key(snap)][beam & (BEAMS - 1)] = kind;
}

int ndb_em_loop_fault(int snap, int beam) {
  int *slot = &loop_fault[loop_key(snap)][beam & (BEAMS - 1)];
  int kind = *slot;
  *slot = 0;
  return kind;
}

/* A TRIP update record taken between snapshots, on the chips of a mask */
void ndb_em_chain_trip(int chips, int beam) {
  if (chain) ndb_cascade_adapt_trip(chain, (unsigned)chips, beam);
}

/*
 * On the next snapshot the last chip's own records of the beams in a mask
 * carry another snapshot index, so its merge makes them trip requests and
 * every chip takes a TRIP for a pass it holds. Chains of two or more only.
 */
void ndb_em_chain_disagree(int beams) { chain_disagree = (unsigned)beams; }

/* A snapshot of chip 0 at its index, the faults on chip 0 only */
void ndb_em_chain_snapshot(const int *re, const int *im, int dropped, int late_beams, int index) {
  static const int32_t zero[DIM_MAX];
  ndb_cascade_faults faults;
  const int32_t *x_re[NDB_CASCADE_ADAPT_MAX_CHIPS];
  const int32_t *x_im[NDB_CASCADE_ADAPT_MAX_CHIPS];
  if (!chain) return;
  for (int c = 0; c < chain_chips; c++) {
    x_re[c] = c == 0 ? re : zero;
    x_im[c] = c == 0 ? im : zero;
  }
  memset(&faults, 0, sizeof faults);
  faults.dropped = dropped ? 1u : 0u;
  for (int b = 0; b < BEAMS; b++) faults.late[b] = ((unsigned)late_beams >> b) & 1u;
  if (chain_chips > 1) {
    for (int b = 0; b < BEAMS; b++) {
      faults.index_error[b] = ((chain_disagree >> b) & 1u) << (chain_chips - 1);
    }
  }
  chain_disagree = 0;
  ndb_cascade_adapt_snapshot(chain, (uint64_t)(uint32_t)index, x_re, x_im, &faults);
  chain_snapshots++;
}

/* Chip 0's contribution record of the last snapshot, and the update record */
void ndb_em_chain_own(int beam, int *fields) {
  ndb_cascade_trace trace;
  const ndb_contribution *own = &trace.own[0];
  ndb_cascade_adapt_trace(chain, beam, &trace);
  fields[0] = own->beam;
  fields[1] = own->is_void;
  fields[2] = own->frozen;
  fields[3] = own->timeout;
  fields[4] = own->fault;
  fields[5] = (int)(own->applied & 0xFFu);
  fields[6] = (int)own->snapshot;
  fields[7] = own->e_re;
  fields[8] = own->e_im;
  fields[9] = (int)(own->q & 0x0FFFFFFFu);
  fields[10] = (int)(own->q >> 28);
  fields[11] = (int)(own->norm & 0x0FFFFFFFu);
  fields[12] = (int)(own->norm >> 28);
}

void ndb_em_chain_update(int beam, int *fields) {
  ndb_cascade_trace trace;
  const ndb_update *update = &trace.update;
  ndb_cascade_adapt_trace(chain, beam, &trace);
  fields[0] = update->beam;
  fields[1] = update->is_void;
  fields[2] = update->trip;
  fields[3] = update->commit;
  fields[4] = update->leak;
  fields[5] = update->shift;
  fields[6] = (int)update->snapshot;
  fields[7] = update->g_re;
  fields[8] = update->g_im;
}

void ndb_em_chain_stale_trip(int beam) {
  if (chain) ndb_cascade_adapt_stale_trip(chain, beam);
}

int ndb_em_chain_held(int beam) {
  ndb_cascade_trace trace;
  if (!chain) return 0;
  ndb_cascade_adapt_trace(chain, beam, &trace);
  return !trace.own[0].is_void;
}

int ndb_em_snapshots(void) {
  return chain ? chain_snapshots : (int)ndb_engine_model_snapshots(model);
}

/* Pass values of recent records, for mismatch reports */
#define PASS_RING 65536
static ndb_engine_pass pass_ring[PASS_RING];

int ndb_em_pop(int *kind, int *beam, int *tripped, int *guard, int *swap, int *num_aux,
               int *snapshot, int *passes, int *wa_re, int *wa_im, int *w_re, int *w_im,
               int *id) {
  if (chain ? !ndb_cascade_adapt_pop(chain, 0, &last_record)
            : !ndb_engine_model_pop(model, &last_record)) {
    return 0;
  }
  *snapshot = (int)last_record.snapshot;
  *passes = (int)last_record.passes;
  *kind = last_record.kind;
  *beam = last_record.beam;
  *tripped = last_record.tripped;
  *guard = last_record.guard;
  *swap = last_record.swap;
  *num_aux = last_record.num_aux;
  for (int l = 0; l < AUX_MAX; l++) {
    wa_re[l] = last_record.wa_re[l];
    wa_im[l] = last_record.wa_im[l];
  }
  for (int k = 0; k < DIM_MAX; k++) {
    w_re[k] = last_record.w_re[k];
    w_im[k] = last_record.w_im[k];
  }
  *id = (int)(last_record.sequence % PASS_RING);
  pass_ring[*id] = last_record.pass;
  return 1;
}

void ndb_em_print_pass(int id) {
  const ndb_engine_pass *pass = &pass_ring[id % PASS_RING];
  printf("  model pass: d=(%d,%d) e=(%d,%d) q=%llu p=%llu D=%llu nz=%d M=%u R=%lld g=(%d,%d) "
         "k=%d leak=%d h=%d N=%llu\n",
         pass->d_re, pass->d_im, pass->e_re, pass->e_im, (unsigned long long)pass->q,
         (unsigned long long)pass->p, (unsigned long long)pass->denom, pass->nz, pass->mant,
         (long long)pass->recip, pass->g_re, pass->g_im, pass->mu, pass->leak, pass->shift,
         (unsigned long long)pass->norm);
}

void ndb_em_status(int beam, int *frozen, int *page, int *tripped, int *acquiring, int *updates,
                   int *commits, int *trips) {
  ndb_engine_status status;
  if (chain) {
    ndb_cascade_status chain_status;
    ndb_cascade_adapt_status(chain, 0, beam, &chain_status);
    *frozen = chain_status.frozen;
    *page = chain_status.page;
    *tripped = chain_status.tripped;
    *acquiring = chain_status.acquiring;
    *updates = (int)chain_status.updates;
    *commits = (int)chain_status.commits;
    *trips = (int)chain_status.trips;
    return;
  }
  ndb_engine_model_status(model, beam, &status);
  *frozen = status.frozen;
  *page = status.page;
  *tripped = status.tripped;
  *acquiring = status.acquiring;
  *updates = (int)status.updates;
  *commits = (int)status.commits;
  *trips = (int)status.trips;
}

void ndb_em_wa(int beam, int *re, int *im) {
  if (chain) {
    ndb_cascade_adapt_wa(chain, 0, beam, re, im);
    return;
  }
  ndb_engine_model_wa(model, beam, re, im);
}

int ndb_em_selfcheck(void) { return ndb_engine_model_selfcheck(1); }

/* Random numbers for the scenarios */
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
  for (int i = 0; i < 4; i++) {
    uint64_t z = (seed += 0x9e3779b97f4a7c15ULL);
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    rng_state[i] = z ^ (z >> 31);
  }
}

static double rng_uniform(void) { return (double)(rng_next() >> 11) * 0x1.0p-53; }

static double rng_gauss(void) {
  double u1 = ((double)(rng_next() >> 11) + 1.0) * 0x1.0p-53;
  return sqrt(-2.0 * log(u1)) * cos(2.0 * PI * rng_uniform());
}

/* Plane-wave helpers, written here again for the moving source */
static double sinc_pi(double x) {
  double arg = PI * x;
  if (fabs(arg) < 1e-8) return 1.0 - arg * arg / 6.0;
  return sin(arg) / arg;
}

static double bessel_i0(double x) {
  double sum = 1.0;
  double term = 1.0;
  for (int k = 1; k < 200; k++) {
    term *= 0.25 * x * x / ((double)k * (double)k);
    sum += term;
    if (term < 1e-17 * sum) break;
  }
  return sum;
}

static double raised_cosine(double x, double rolloff) {
  double y = fabs(2.0 * rolloff * x);
  return sinc_pi(x) * 0.5 * PI * sinc_pi(0.5 * (1.0 - y)) / (1.0 + y);
}

static double element_delay(int elem, double angle_deg) {
  return (double)elem * sin(angle_deg * PI / 180.0) / (2.0 * NDB_CARRIER_HZ);
}

/* Scenario state */
enum { SCENARIO_NONE = 0, SCENARIO_UC1 = 1, SCENARIO_SWEEP = 2, SCENARIO_GUARD = 3 };

typedef struct {
  int kind;
  int num_elem;
  int dim;
  int num_cons;
  int aux;
  int step;
  double backoff_db;
  double scale;
  ndb_scene *scene;
  ndb_scene *extra;
  int extra_on;
  int clipped;
  long long count;
  int first_snapshot;

  /* per beam page, double and quantized */
  double look_deg[BEAMS];
  double wd_re[BEAMS][DIM_MAX], wd_im[BEAMS][DIM_MAX];
  double b_re[BEAMS][DIM_MAX * AUX_MAX], b_im[BEAMS][DIM_MAX * AUX_MAX];
  int page_re[BEAMS][DIM_MAX][DIM_MAX], page_im[BEAMS][DIM_MAX][DIM_MAX];
  int teach_re[BEAMS][DIM_MAX], teach_im[BEAMS][DIM_MAX];
  double start_re[BEAMS][AUX_MAX], start_im[BEAMS][AUX_MAX];

  /* exact covariances of the static part */
  double rs_re[BEAMS][DIM_MAX * DIM_MAX], rs_im[BEAMS][DIM_MAX * DIM_MAX];
  double rin_re[BEAMS][DIM_MAX * DIM_MAX], rin_im[BEAMS][DIM_MAX * DIM_MAX];
  double optimum[BEAMS];
  double max_sinr[BEAMS];
  double bound[BEAMS];

  /* moving interferer */
  int moving;
  double move_start_deg;
  double move_rate;
  double move_power;
  double move_rolloff;
  double move_symbol_rate;
  ndb_scene *base;
  double base_re[BASE_RING], base_im[BASE_RING];
  long long base_next;
  int optimum_snapshot;
  double optimum_now;
} scenario_t;

static scenario_t sc;

static void scenario_free(void) {
  ndb_scene_free(sc.scene);
  ndb_scene_free(sc.extra);
  ndb_scene_free(sc.base);
  memset(&sc, 0, sizeof sc);
}

static double db(double value) { return 10.0 * log10(value); }

/*
 * Look and derivative constraints at four frequencies across the band, so
 * the user is protected over its whole spectrum and the optimum does not
 * cancel it.
 */
static const double look_freq_hz[4] = {-225.0e6, -75.0e6, 75.0e6, 225.0e6};

/* wd and B for a look direction, quantized into a page */
static int build_page(int b, double look_deg) {
  int dim = sc.dim;
  int kinds[8];
  double freqs[8];
  double c_re[8 * DIM_MAX], c_im[8 * DIM_MAX], f_re[8], f_im[8];
  for (int m = 0; m < sc.num_cons; m++) {
    kinds[m] = m < 4 ? NDB_CONSTRAINT_LOOK : NDB_CONSTRAINT_DERIVATIVE;
    freqs[m] = look_freq_hz[m % 4];
  }
  sc.look_deg[b] = look_deg;
  if (ndb_constraints(sc.num_elem, look_deg, sc.num_cons, kinds, freqs, c_re, c_im, f_re, f_im) <
      0)
    return -1;
  if (ndb_quiescent(dim, sc.num_cons, c_re, c_im, f_re, f_im, sc.wd_re[b], sc.wd_im[b]) < 0)
    return -1;
  if (ndb_blocking(dim, sc.num_cons, c_re, c_im, sc.b_re[b], sc.b_im[b]) != sc.aux) return -1;

  double wd_peak = 0.0;
  double b_peak = 0.0;
  for (int k = 0; k < dim; k++) {
    wd_peak = fmax(wd_peak, fmax(fabs(sc.wd_re[b][k]), fabs(sc.wd_im[b][k])));
  }
  for (int i = 0; i < dim * sc.aux; i++) {
    b_peak = fmax(b_peak, fmax(fabs(sc.b_re[b][i]), fabs(sc.b_im[b][i])));
  }

  /* wd peaks at half scale, B at 0.9 of full scale */
  double wd_gain = 0.5 * Q15 / wd_peak;
  double b_gain = 0.9 * Q15 / b_peak;
  memset(sc.page_re[b], 0, sizeof sc.page_re[b]);
  memset(sc.page_im[b], 0, sizeof sc.page_im[b]);
  for (int k = 0; k < dim; k++) {
    sc.page_re[b][0][k] = (int)floor(wd_gain * sc.wd_re[b][k] + 0.5);
    sc.page_im[b][0][k] = (int)floor(wd_gain * sc.wd_im[b][k] + 0.5);
    for (int l = 0; l < sc.aux; l++) {
      sc.page_re[b][l + 1][k] = (int)floor(b_gain * sc.b_re[b][l * dim + k] + 0.5);
      sc.page_im[b][l + 1][k] = (int)floor(b_gain * sc.b_im[b][l * dim + k] + 0.5);
    }
  }
  return 0;
}

/*
 * The start page keeps B and has B·wa_t as its word 0. On white noise the
 * error is then zero at wa = wa_t, so the engine settles there without
 * misadjustment.
 */
static int build_start_page(int b, double spread) {
  int dim = sc.dim;
  for (int l = 0; l < sc.aux; l++) {
    sc.start_re[b][l] = spread * (2.0 * rng_uniform() - 1.0);
    sc.start_im[b][l] = spread * (2.0 * rng_uniform() - 1.0);
  }
  for (int k = 0; k < dim; k++) {
    double acc_re = 0.0;
    double acc_im = 0.0;
    for (int l = 0; l < sc.aux; l++) {
      double c_re = sc.page_re[b][l + 1][k];
      double c_im = sc.page_im[b][l + 1][k];
      acc_re += c_re * sc.start_re[b][l] - c_im * sc.start_im[b][l];
      acc_im += c_re * sc.start_im[b][l] + c_im * sc.start_re[b][l];
    }
    double r = floor(acc_re + 0.5);
    double i = floor(acc_im + 0.5);
    if (fabs(r) > 32767.0 || fabs(i) > 32767.0) return -1;
    sc.teach_re[b][k] = (int)r;
    sc.teach_im[b][k] = (int)i;
  }
  return 0;
}

/* SINR of double-precision wd - B wa for a covariance pair */
static double optimum_sinr(int b, const double *r_re, const double *r_im, const double *rs_re,
                           const double *rs_im, const double *rin_re, const double *rin_im) {
  static double wa_re[DIM_MAX], wa_im[DIM_MAX], w_re[DIM_MAX], w_im[DIM_MAX];
  if (ndb_gsc(sc.dim, r_re, r_im, sc.num_cons, sc.wd_re[b], sc.wd_im[b], sc.b_re[b], sc.b_im[b],
              wa_re, wa_im, w_re, w_im) < 0)
    return -1.0;
  return ndb_sinr(sc.dim, rs_re, rs_im, rin_re, rin_im, w_re, w_im);
}

static void static_optimum(int b) {
  static double r_re[DIM_MAX * DIM_MAX], r_im[DIM_MAX * DIM_MAX];
  for (int i = 0; i < sc.dim * sc.dim; i++) {
    r_re[i] = sc.rs_re[b][i] + sc.rin_re[b][i];
    r_im[i] = sc.rs_im[b][i] + sc.rin_im[b][i];
  }
  sc.optimum[b] =
      optimum_sinr(b, r_re, r_im, sc.rs_re[b], sc.rs_im[b], sc.rin_re[b], sc.rin_im[b]);
  sc.bound[b] = ndb_sinr_bound(sc.dim, sc.rs_re[b], sc.rs_im[b], sc.rin_re[b], sc.rin_im[b]);
  sc.max_sinr[b] = optimum_sinr(b, sc.rin_re[b], sc.rin_im[b], sc.rs_re[b], sc.rs_im[b],
                                sc.rin_re[b], sc.rin_im[b]);
}

static int common_setup(int kind, int num_elem, int seed) {
  scenario_free();
  rng_seed((uint64_t)seed * 7919u + 17u);
  sc.kind = kind;
  sc.num_elem = num_elem;
  sc.dim = 4 * num_elem;
  sc.num_cons = 8;
  sc.aux = sc.dim - sc.num_cons;
  sc.step = 8;
  sc.backoff_db = 12.0;
  sc.optimum_snapshot = -1;
  sc.scene = ndb_scene_new(num_elem, seed);
  return sc.scene ? 0 : -1;
}

/*
 * Use case 1: 16-QAM users at 0 dB, two noise-like interferers 10 dB above
 * them and white noise. With one user every beam looks at it. With four
 * users beam b looks at user b and the other users are interference to it.
 */
static const double uc1_single_deg = 12.0;
static const double uc1_user_deg[BEAMS] = {-40.0, -14.0, 12.0, 38.0};
static const double uc1_interferer_deg[2] = {-27.0, 25.0};

int ndb_sc_uc1_setup(int num_elem, int seed, int users, double snr_db, double interferer_db,
                     double start_spread) {
  if (users != 1 && users != BEAMS) return -1;
  if (common_setup(SCENARIO_UC1, num_elem, seed)) return -1;
  for (int u = 0; u < users; u++) {
    double angle = users == 1 ? uc1_single_deg : uc1_user_deg[u];
    if (ndb_scene_add_source(sc.scene, NDB_SOURCE_QAM16, angle, 0.0, NDB_DEFAULT_SYMBOL_RATE_HZ,
                             NDB_DEFAULT_ROLLOFF) < 0)
      return -1;
  }
  for (int i = 0; i < 2; i++) {
    if (ndb_scene_add_source(sc.scene, NDB_SOURCE_NOISE, uc1_interferer_deg[i], interferer_db,
                             NDB_DEFAULT_SYMBOL_RATE_HZ, NDB_DEFAULT_ROLLOFF) < 0)
      return -1;
  }
  ndb_scene_set_snr(sc.scene, snr_db);
  ndb_scene_set_backoff(sc.scene, sc.backoff_db);
  sc.scale = ndb_scene_scale(sc.scene);

  unsigned all = (1u << ndb_scene_num_sources(sc.scene)) - 1u;
  for (int b = 0; b < BEAMS; b++) {
    int user = users == 1 ? 0 : b;
    if (build_page(b, users == 1 ? uc1_single_deg : uc1_user_deg[b])) return -2;
    if (build_start_page(b, start_spread)) return -3;
    ndb_scene_covariance(sc.scene, 1u << user, 0, sc.rs_re[b], sc.rs_im[b]);
    ndb_scene_covariance(sc.scene, all & ~(1u << user), 1, sc.rin_re[b], sc.rin_im[b]);
    static_optimum(b);
  }
  return 0;
}

/* Divergence guard: a user at 0 deg and an interferer that appears later */
int ndb_sc_guard_setup(int num_elem, int seed, double snr_db, double interferer_db,
                       double interferer_deg) {
  if (common_setup(SCENARIO_GUARD, num_elem, seed)) return -1;
  sc.extra = ndb_scene_new(num_elem, seed + 1000);
  if (!sc.extra) return -1;
  if (ndb_scene_add_source(sc.scene, NDB_SOURCE_QAM16, 0.0, 0.0, NDB_DEFAULT_SYMBOL_RATE_HZ,
                           NDB_DEFAULT_ROLLOFF) < 0)
    return -1;
  if (ndb_scene_add_source(sc.extra, NDB_SOURCE_NOISE, interferer_deg, interferer_db,
                           NDB_DEFAULT_SYMBOL_RATE_HZ, NDB_DEFAULT_ROLLOFF) < 0)
    return -1;
  ndb_scene_set_snr(sc.scene, snr_db);
  ndb_scene_set_snr(sc.extra, 300.0);

  /* one scale for both, so the samples before the step keep their level */
  double total = 1.0 + pow(10.0, -snr_db / 10.0) + pow(10.0, interferer_db / 10.0);
  sc.scale = NDB_RAW_FULL_SCALE * pow(10.0, -sc.backoff_db / 20.0) / sqrt(0.5 * total);
  for (int b = 0; b < BEAMS; b++) {
    if (build_page(b, 0.0)) return -2;
    ndb_scene_covariance(sc.scene, 1u, 0, sc.rs_re[b], sc.rs_im[b]);
    ndb_scene_covariance(sc.scene, 0u, 1, sc.rin_re[b], sc.rin_im[b]);
    static_optimum(b);
  }
  return 0;
}

void ndb_sc_guard_interferer(int on) { sc.extra_on = on; }

/*
 * Sweep: a user at 0 deg, a static interferer and a moving one, both 10 dB
 * above the user. The moving source is the waveform of a broadside source,
 * delayed per element here with the same windowed-sinc filter as the scene.
 */
int ndb_sc_sweep_setup(int num_elem, int seed, double snr_db, double interferer_db,
                       double static_deg, double move_start_deg, double move_rate) {
  if (common_setup(SCENARIO_SWEEP, num_elem, seed)) return -1;
  sc.base = ndb_scene_new(num_elem, seed + 2000);
  if (!sc.base) return -1;
  if (ndb_scene_add_source(sc.scene, NDB_SOURCE_QAM16, 0.0, 0.0, NDB_DEFAULT_SYMBOL_RATE_HZ,
                           NDB_DEFAULT_ROLLOFF) < 0)
    return -1;
  if (ndb_scene_add_source(sc.scene, NDB_SOURCE_NOISE, static_deg, interferer_db,
                           NDB_DEFAULT_SYMBOL_RATE_HZ, NDB_DEFAULT_ROLLOFF) < 0)
    return -1;
  if (ndb_scene_add_source(sc.base, NDB_SOURCE_NOISE, 0.0, interferer_db,
                           NDB_DEFAULT_SYMBOL_RATE_HZ, NDB_DEFAULT_ROLLOFF) < 0)
    return -1;
  ndb_scene_set_snr(sc.scene, snr_db);
  ndb_scene_set_snr(sc.base, 300.0);
  sc.moving = 1;
  sc.move_start_deg = move_start_deg;
  sc.move_rate = move_rate;
  sc.move_power = pow(10.0, interferer_db / 10.0);
  sc.move_rolloff = NDB_DEFAULT_ROLLOFF;
  sc.move_symbol_rate = NDB_DEFAULT_SYMBOL_RATE_HZ;
  sc.base_next = 0;

  double total = 1.0 + 2.0 * sc.move_power + pow(10.0, -snr_db / 10.0);
  sc.scale = NDB_RAW_FULL_SCALE * pow(10.0, -sc.backoff_db / 20.0) / sqrt(0.5 * total);
  for (int b = 0; b < BEAMS; b++) {
    if (build_page(b, 0.0)) return -2;
    ndb_scene_covariance(sc.scene, 1u, 0, sc.rs_re[b], sc.rs_im[b]);
    ndb_scene_covariance(sc.scene, 2u, 1, sc.rin_re[b], sc.rin_im[b]);
  }
  return 0;
}

/* Exact covariance of the moving source at an angle */
static void moving_covariance(double angle_deg, double *r_re, double *r_im) {
  int dim = sc.dim;
  double sample_s = 1.0 / NDB_SAMPLE_RATE_HZ;
  for (int e = 0; e < sc.num_elem; e++) {
    for (int f = 0; f < sc.num_elem; f++) {
      double de = element_delay(e, angle_deg);
      double df = element_delay(f, angle_deg);
      double phase = -2.0 * PI * NDB_CARRIER_HZ * (de - df);
      for (int t = 0; t < 4; t++) {
        for (int u = 0; u < 4; u++) {
          double lag = de - df + (double)(t - u) * sample_s;
          double value = sc.move_power * raised_cosine(sc.move_symbol_rate * lag, sc.move_rolloff);
          int index = (4 * e + t) * dim + 4 * f + u;
          r_re[index] += value * cos(phase);
          r_im[index] += value * sin(phase);
        }
      }
    }
  }
}

/*
 * Checks the covariance written here against the scene's own for a static
 * source at the same angle. Returns the largest relative difference.
 */
double ndb_sc_sweep_crosscheck(double angle_deg) {
  static double a_re[DIM_MAX * DIM_MAX], a_im[DIM_MAX * DIM_MAX];
  static double b_re[DIM_MAX * DIM_MAX], b_im[DIM_MAX * DIM_MAX];
  ndb_scene *probe = ndb_scene_new(sc.num_elem, 1);
  if (!probe) return 1.0;
  ndb_scene_add_source(probe, NDB_SOURCE_NOISE, angle_deg, db(sc.move_power), sc.move_symbol_rate,
                       sc.move_rolloff);
  ndb_scene_covariance(probe, 1u, 0, a_re, a_im);
  ndb_scene_free(probe);
  memset(b_re, 0, sizeof b_re);
  memset(b_im, 0, sizeof b_im);
  moving_covariance(angle_deg, b_re, b_im);
  double worst = 0.0;
  for (int i = 0; i < sc.dim * sc.dim; i++) {
    double diff = hypot(a_re[i] - b_re[i], a_im[i] - b_im[i]) / sc.move_power;
    if (diff > worst) worst = diff;
  }
  return worst;
}

static double moving_angle(int snapshot) {
  return sc.move_start_deg + sc.move_rate * (double)(snapshot - sc.first_snapshot);
}

static void base_advance(long long upto) {
  double re[NDB_MAX_ELEM], im[NDB_MAX_ELEM];
  while (sc.base_next <= upto) {
    ndb_scene_next(sc.base, re, im, NULL, NULL);
    sc.base_re[sc.base_next % BASE_RING] = re[0];
    sc.base_im[sc.base_next % BASE_RING] = im[0];
    sc.base_next++;
  }
}

/* Moving source at sample n - t of every element */
static void moving_snapshot(long long n, double angle_deg, double *x_re, double *x_im) {
  base_advance(n + FD_CENTER);
  for (int e = 0; e < sc.num_elem; e++) {
    double delay = element_delay(e, angle_deg);
    double frac = delay * NDB_SAMPLE_RATE_HZ;
    double taps[FD_TAPS];
    double sum = 0.0;
    for (int k = 0; k < FD_TAPS; k++) {
      double x = (double)k - FD_CENTER - frac;
      double window = fabs(x / (FD_CENTER + 1.0)) >= 1.0
                          ? 0.0
                          : bessel_i0(FD_BETA * sqrt(1.0 - pow(x / (FD_CENTER + 1.0), 2))) /
                                bessel_i0(FD_BETA);
      taps[k] = sinc_pi(x) * window;
      sum += taps[k];
    }
    double c_re = cos(-2.0 * PI * NDB_CARRIER_HZ * delay);
    double c_im = sin(-2.0 * PI * NDB_CARRIER_HZ * delay);
    for (int t = 0; t < 4; t++) {
      double acc_re = 0.0;
      double acc_im = 0.0;
      for (int k = 0; k < FD_TAPS; k++) {
        long long m = n - t + FD_CENTER - k;
        acc_re += taps[k] / sum * sc.base_re[m % BASE_RING];
        acc_im += taps[k] / sum * sc.base_im[m % BASE_RING];
      }
      x_re[4 * e + t] = acc_re * c_re - acc_im * c_im;
      x_im[4 * e + t] = acc_re * c_im + acc_im * c_re;
    }
  }
}

static int quantize_cal(double value) {
  double r = floor(sc.scale * value + 0.5);
  if (r > 2047.0) {
    r = 2047.0;
    sc.clipped++;
  }
  if (r < -2048.0) {
    r = -2048.0;
    sc.clipped++;
  }
  return CAL_GAIN * (int)r;
}

/*
 * Next scenario snapshot in the calibrated format (unity equalizer, so
 * z = 8x of the 12-bit samples).
 */
void ndb_sc_snapshot(int *x_re, int *x_im) {
  double re[DIM_MAX], im[DIM_MAX], extra_re[DIM_MAX], extra_im[DIM_MAX];
  int i12[DIM_MAX], q12[DIM_MAX];
  int index = ndb_em_snapshots();
  if (sc.count == 0) sc.first_snapshot = index;
  for (int s = 0; s < sc.step; s++) {
    ndb_scene_next(sc.scene, NULL, NULL, NULL, NULL);
    if (sc.extra) ndb_scene_next(sc.extra, NULL, NULL, NULL, NULL);
  }
  long long n = sc.count * sc.step + sc.step - 1;
  sc.count++;

  if (sc.kind == SCENARIO_UC1) {
    ndb_scene_snapshot(sc.scene, NULL, NULL, i12, q12);
    for (int k = 0; k < sc.dim; k++) {
      x_re[k] = CAL_GAIN * i12[k];
      x_im[k] = CAL_GAIN * q12[k];
    }
    return;
  }

  ndb_scene_snapshot(sc.scene, re, im, NULL, NULL);
  memset(extra_re, 0, sizeof extra_re);
  memset(extra_im, 0, sizeof extra_im);
  if (sc.kind == SCENARIO_GUARD && sc.extra_on) {
    ndb_scene_snapshot(sc.extra, extra_re, extra_im, NULL, NULL);
  }
  if (sc.kind == SCENARIO_SWEEP) {
    moving_snapshot(n, moving_angle(index), extra_re, extra_im);
  }
  for (int k = 0; k < sc.dim; k++) {
    x_re[k] = quantize_cal(re[k] + extra_re[k]);
    x_im[k] = quantize_cal(im[k] + extra_im[k]);
  }
}

/* White noise snapshot, used to settle the random start */
void ndb_sc_noise_snapshot(int *x_re, int *x_im, double sigma) {
  for (int k = 0; k < sc.dim; k++) {
    double r = floor(sigma * rng_gauss() + 0.5);
    double i = floor(sigma * rng_gauss() + 0.5);
    x_re[k] = (int)fmax(-32768.0, fmin(32767.0, r));
    x_im[k] = (int)fmax(-32768.0, fmin(32767.0, i));
  }
}

int ndb_sc_aux(void) { return sc.aux; }

int ndb_sc_clipped(void) { return sc.clipped; }

void ndb_sc_page_word(int beam, int word, int *re, int *im) {
  for (int k = 0; k < sc.dim; k++) {
    re[k] = sc.page_re[beam][word][k];
    im[k] = sc.page_im[beam][word][k];
  }
}

void ndb_sc_start_word(int beam, int *re, int *im) {
  for (int k = 0; k < sc.dim; k++) {
    re[k] = sc.teach_re[beam][k];
    im[k] = sc.teach_im[beam][k];
  }
}

/* rms of the target start wa and of the distance of wa from it, in wa units */
void ndb_sc_start_error(int beam, const int *wa_re, const int *wa_im, double *target_rms,
                        double *error_rms) {
  double target = 0.0;
  double error = 0.0;
  for (int l = 0; l < sc.aux; l++) {
    double dr = wa_re[l] / WA_ONE - sc.start_re[beam][l];
    double di = wa_im[l] / WA_ONE - sc.start_im[beam][l];
    target += sc.start_re[beam][l] * sc.start_re[beam][l] + sc.start_im[beam][l] * sc.start_im[beam][l];
    error += dr * dr + di * di;
  }
  *target_rms = sqrt(target / (2.0 * sc.aux));
  *error_rms = sqrt(error / (2.0 * sc.aux));
}

/* Covariances at a snapshot: static ones, plus the moving source there */
static void covariance_at(int b, int snapshot, double *rin_re, double *rin_im) {
  memcpy(rin_re, sc.rin_re[b], sizeof(double) * (size_t)(sc.dim * sc.dim));
  memcpy(rin_im, sc.rin_im[b], sizeof(double) * (size_t)(sc.dim * sc.dim));
  if (sc.kind == SCENARIO_SWEEP) moving_covariance(moving_angle(snapshot), rin_re, rin_im);
  if (sc.kind == SCENARIO_GUARD && sc.extra_on) {
    static double x_re[DIM_MAX * DIM_MAX], x_im[DIM_MAX * DIM_MAX];
    ndb_scene_covariance(sc.extra, 1u, 0, x_re, x_im);
    for (int i = 0; i < sc.dim * sc.dim; i++) {
      rin_re[i] += x_re[i];
      rin_im[i] += x_im[i];
    }
  }
}

/* SINR in dB of committed weights, from the exact source covariances */
double ndb_sc_sinr_db(int beam, const int *w_re, const int *w_im, int snapshot) {
  static double rin_re[DIM_MAX * DIM_MAX], rin_im[DIM_MAX * DIM_MAX];
  double wr[DIM_MAX], wi[DIM_MAX];
  for (int k = 0; k < sc.dim; k++) {
    wr[k] = w_re[k];
    wi[k] = w_im[k];
  }
  covariance_at(beam, snapshot, rin_re, rin_im);
  double sinr = ndb_sinr(sc.dim, sc.rs_re[beam], sc.rs_im[beam], rin_re, rin_im, wr, wi);
  return sinr > 0.0 ? db(sinr) : -999.0;
}

/* Optimum SINR in dB of the beam's constraint set, from the exact covariance */
double ndb_sc_optimum_db(int beam, int snapshot) {
  if (sc.kind == SCENARIO_UC1) return db(sc.optimum[beam]);
  static double rin_re[DIM_MAX * DIM_MAX], rin_im[DIM_MAX * DIM_MAX];
  static double r_re[DIM_MAX * DIM_MAX], r_im[DIM_MAX * DIM_MAX];
  if (sc.kind == SCENARIO_SWEEP && snapshot == sc.optimum_snapshot) return sc.optimum_now;
  covariance_at(beam, snapshot, rin_re, rin_im);
  for (int i = 0; i < sc.dim * sc.dim; i++) {
    r_re[i] = sc.rs_re[beam][i] + rin_re[i];
    r_im[i] = sc.rs_im[beam][i] + rin_im[i];
  }
  double value = db(optimum_sinr(beam, r_re, r_im, sc.rs_re[beam], sc.rs_im[beam], rin_re, rin_im));
  if (sc.kind == SCENARIO_SWEEP) {
    sc.optimum_snapshot = snapshot;
    sc.optimum_now = value;
  }
  return value;
}

double ndb_sc_bound_db(int beam) { return db(sc.bound[beam]); }

/* Constrained optimum on the interference and noise alone */
double ndb_sc_max_sinr_db(int beam) { return db(sc.max_sinr[beam]); }

