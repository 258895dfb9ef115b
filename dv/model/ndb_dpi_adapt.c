/* Narmada-DBF DPI-C glue for the top-level adaptation tests */
#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_dpi.h"
#include "ndb_engine_model.h"
#include "ndb_model.h"
#include "ndb_scene.h"

#define DIM_MAX 64
#define AUX_MAX 63
#define BEAMS 4
#define SLOTS 8
#define CONS_MAX 8
#define Z_RING 8
#define MAX_EVENTS 64
#define MAX_CHANGES 16
#define MAX_SWAPS 128
#define MAX_TRIALS 512
#define MAX_AHEAD 256
#define ERROR_RING 64
#define WA_ONE 1048576.0
#define Q15 32768.0
#define OP_BANK_SWAP 1u

/* Samples from a snapshot's index to the swap of its commit, at most */
#define LIVE_LIMIT 2048
#define SWAP_RING 16

typedef struct {
  uint64_t sequence;
  int64_t snap;
  int64_t live;
  int swap;
  int guard;
  int aux;
  int32_t w_re[DIM_MAX];
  int32_t w_im[DIM_MAX];
  int32_t wa_re[AUX_MAX];
  int32_t wa_im[AUX_MAX];
} commit_t;

typedef struct {
  int64_t index;
  uint32_t op;
} engine_event_t;

typedef struct {
  int64_t from;
  int enable;
  int64_t next;
  int interval;
  int margin;
} snap_change_t;

typedef struct {
  int64_t index;
  int beam;
} sched_swap_t;

typedef struct {
  int beam;
  int64_t swap;
  int64_t snap;
  int choice;
  int old_misses;
  int new_misses;
} trial_t;

typedef struct {
  int valid;
  int masked;
  int num_cons;
  int aux;
  double look_deg;
  double c_re[CONS_MAX * DIM_MAX], c_im[CONS_MAX * DIM_MAX];
  double f_re[CONS_MAX], f_im[CONS_MAX];
  double wd_re[DIM_MAX], wd_im[DIM_MAX];
  double b_re[AUX_MAX * DIM_MAX], b_im[AUX_MAX * DIM_MAX];
  double gain_wd;
  double gain_b;
  int16_t re[DIM_MAX][DIM_MAX];
  int16_t im[DIM_MAX][DIM_MAX];
} page_slot_t;

typedef struct {
  int valid;
  uint64_t data;
  int tuser;
} seen_t;

/* Engine model and the snapshot former in front of it */
static ndb_engine_model *engine;
static int num_elem = 16;
static int num_beam = 4;
static int dim = 64;
static int auto_swap[BEAMS];

static struct {
  int enable;
  int64_t next;
  int interval;
} former;
static snap_change_t changes[MAX_CHANGES];
static int num_changes;
static engine_event_t events[MAX_EVENTS];
static int num_events;
static int64_t snapshots;
static int64_t snap_drops;
static int64_t last_snap = -1;

/* Snapshots held back until the test knows which ones the block took */
typedef struct {
  int64_t n;
  int used;
  int32_t x_re[DIM_MAX];
  int32_t x_im[DIM_MAX];
} held_t;
static int hold;
static int gaps_allowed;
static held_t *held;
static int num_held;
static int held_cap;

/* Calibrated samples of the last beats, by sample index */
static ndb_cint z_ring[Z_RING][NDB_MODEL_MAX_ELEM];
static int64_t z_index[Z_RING];
static int64_t last_beat = -1;

/* Every commit per beam, and the first one not yet in the model's banks */
static commit_t *history[BEAMS];
static int history_len[BEAMS];
static int history_cap[BEAMS];
static int pending_head[BEAMS];
static int live_delay[BEAMS];
static int live_min[BEAMS];
static int live_max[BEAMS];
static int auto_swaps;

/* AD_SWAP_INDEX of each beam, every value it took, oldest first */
static int64_t swap_ring[BEAMS][SWAP_RING];
static int swap_head[BEAMS];
static int swap_count[BEAMS];
static int64_t swap_last[BEAMS];

/* Scheduled swaps whose outcome depends on a commit write nearby */
static sched_swap_t swaps[MAX_SWAPS];
static int num_swaps;
static trial_t trials[MAX_TRIALS];
static int num_trials;
static const int ahead_beats = 160;
static seen_t seen[MAX_AHEAD + 1][BEAMS];

/* Scene on the lanes and the pages built for it */
static ndb_scene *scene;
static int scene_user = -1;
static int cov_ready;
static double rs_re[DIM_MAX * DIM_MAX], rs_im[DIM_MAX * DIM_MAX];
static double rin_re[DIM_MAX * DIM_MAX], rin_im[DIM_MAX * DIM_MAX];
static page_slot_t slots[SLOTS];
static double check_re[DIM_MAX], check_im[DIM_MAX];

/* Errors for the testbench log */
static char errors[ERROR_RING][256];
static int error_head;
static int error_tail;
static char error_out[256];

static void report(const char *format, ...) {
  va_list args;
  if (error_tail - error_head >= ERROR_RING) return;
  va_start(args, format);
  vsnprintf(errors[error_tail % ERROR_RING], sizeof errors[0], format, args);
  va_end(args);
  error_tail++;
}

const char *ndb_adapt_error(void) {
  if (error_head == error_tail) return "";
  snprintf(error_out, sizeof error_out, "%s", errors[error_head % ERROR_RING]);
  error_head++;
  return error_out;
}

static int pack_word(int re, int im) {
  return (int)((uint32_t)(re & 0xFFFF) | ((uint32_t)(im & 0xFFFF) << 16));
}

static int word_re(int word) { return (int16_t)(word & 0xFFFF); }

static int word_im(int word) { return (int16_t)((uint32_t)word >> 16); }

/* Life cycle */

static void clear_history(void) {
  for (int b = 0; b < BEAMS; b++) {
    history_len[b] = 0;
    pending_head[b] = 0;
    live_delay[b] = -1;
    live_min[b] = -1;
    live_max[b] = -1;
    swap_head[b] = 0;
    swap_count[b] = 0;
    swap_last[b] = -1;
  }
}

int ndb_adapt_init(int elems, int beams) {
  ndb_engine_model_free(engine);
  engine = ndb_engine_model_new(elems, beams);
  if (!engine) return -1;
  num_elem = elems;
  num_beam = beams;
  dim = 4 * elems;
  memset(auto_swap, 0, sizeof auto_swap);
  memset(&former, 0, sizeof former);
  former.interval = 256;
  num_changes = 0;
  num_events = 0;
  snapshots = 0;
  snap_drops = 0;
  last_snap = -1;
  hold = 0;
  gaps_allowed = 0;
  num_held = 0;
  for (int i = 0; i < Z_RING; i++) z_index[i] = -1;
  last_beat = -1;
  clear_history();
  auto_swaps = 0;
  num_swaps = 0;
  num_trials = 0;
  error_head = error_tail = 0;
  memset(slots, 0, sizeof slots);
  return 0;
}

void ndb_adapt_cfg(int beam, int num_aux, int commit_period, int swap, int acq_mu, int acq_leak,
                   int trk_mu, int trk_leak, int smooth, int acq_len, int delta, int guard) {
  ndb_engine_cfg cfg;
  if (beam < 0 || beam >= num_beam) return;
  cfg.num_aux = num_aux;
  cfg.commit_period = commit_period;
  cfg.auto_swap = swap;
  cfg.acq_mu = acq_mu;
  cfg.acq_leak = acq_leak;
  cfg.trk_mu = trk_mu;
  cfg.trk_leak = trk_leak;
  cfg.smooth = smooth;
  cfg.acq_len = acq_len;
  cfg.delta = (uint32_t)delta;
  cfg.guard = (uint32_t)guard;
  ndb_engine_model_set_cfg(engine, beam, &cfg);
  auto_swap[beam] = swap;
}

/* Scene */

int ndb_adapt_scene(int seed, double snr_db, double backoff_db) {
  ndb_scene_free(scene);
  scene = ndb_scene_new(num_elem, seed);
  if (!scene) return -1;
  ndb_scene_set_snr(scene, snr_db);
  ndb_scene_set_backoff(scene, backoff_db);
  scene_user = -1;
  cov_ready = 0;
  return 0;
}

int ndb_adapt_source(int noise, double angle_deg, double power_db, int user) {
  if (!scene) return -1;
  int index = ndb_scene_add_source(scene, noise ? NDB_SOURCE_NOISE : NDB_SOURCE_QAM16, angle_deg,
                                   power_db, NDB_DEFAULT_SYMBOL_RATE_HZ, NDB_DEFAULT_ROLLOFF);
  if (index >= 0 && user) scene_user = index;
  cov_ready = 0;
  return index;
}

/* The scene runs on from where it stopped, so calls should be back to back */
int ndb_adapt_drive(int64_t u0, int64_t u1) {
  if (!scene || u1 <= u0) return -1;
  int64_t words = u1 - u0;
  int16_t *samples = (int16_t *)calloc((size_t)(num_elem * words * 4), sizeof(int16_t));
  if (!samples) return -1;
  int clipped = 0;
  int i12[NDB_MODEL_MAX_ELEM];
  int q12[NDB_MODEL_MAX_ELEM];
  for (int64_t n = 0; n < 2 * words; n++) {
    clipped += ndb_scene_next(scene, NULL, NULL, i12, q12);
    for (int e = 0; e < num_elem; e++) {
      int16_t *s = samples + ((size_t)e * (size_t)words * 4 + (size_t)n * 2);
      s[0] = (int16_t)i12[e];
      s[1] = (int16_t)q12[e];
    }
  }
  if (ndb_dpi_stim_samples(u0, u1, samples) != 0) {
    free(samples);
    return -1;
  }
  return clipped;
}

static int covariances(void) {
  if (cov_ready) return 0;
  if (!scene || scene_user < 0) return -1;
  unsigned all = (1u << ndb_scene_num_sources(scene)) - 1u;
  ndb_scene_covariance(scene, 1u << scene_user, 0, rs_re, rs_im);
  ndb_scene_covariance(scene, all & ~(1u << scene_user), 1, rin_re, rin_im);
  cov_ready = 1;
  return 0;
}

/* Pages */

static void constraint_freqs(int count, double *freqs) {
  static const double four[4] = {-225.0e6, -75.0e6, 75.0e6, 225.0e6};
  static const double three[3] = {-200.0e6, 0.0, 200.0e6};
  static const double two[2] = {-150.0e6, 150.0e6};
  for (int i = 0; i < count; i++) {
    freqs[i] = count == 4 ? four[i] : count == 3 ? three[i] : count == 2 ? two[i] : 0.0;
  }
}

/*
 * Look and derivative constraints for a look direction on the unmasked
 * elements. wd and B come from the reduced array and are zero on the masked
 * elements. wd is scaled to half of full scale and B to 0.9 of it, then
 * rounded. Columns past the real ones up to num_aux stay zero. Returns the
 * number of real columns.
 */
int ndb_adapt_page(int slot, double look_deg, int num_look, int num_deriv, int masked,
                   int num_aux) {
  if (slot < 0 || slot >= SLOTS) return -1;
  page_slot_t *p = &slots[slot];
  int num = num_look + num_deriv;
  if (num < 1 || num > CONS_MAX || num_look > 4 || num_deriv > 4) return -1;
  int kinds[CONS_MAX];
  double freqs[CONS_MAX];
  double look_f[4], deriv_f[4];
  constraint_freqs(num_look, look_f);
  constraint_freqs(num_deriv, deriv_f);
  for (int m = 0; m < num; m++) {
    kinds[m] = m < num_look ? NDB_CONSTRAINT_LOOK : NDB_CONSTRAINT_DERIVATIVE;
    freqs[m] = m < num_look ? look_f[m] : deriv_f[m - num_look];
  }
  memset(p, 0, sizeof *p);
  if (ndb_constraints(num_elem, look_deg, num, kinds, freqs, p->c_re, p->c_im, p->f_re, p->f_im) !=
      num)
    return -1;

  /* reduced array */
  int live[DIM_MAX];
  int dim_r = 0;
  for (int k = 0; k < dim; k++) {
    if (!((masked >> (k / 4)) & 1)) live[dim_r++] = k;
  }
  int aux = dim_r - num;
  if (aux < 1 || aux > num_aux || num_aux > AUX_MAX) return -1;
  static double cr_re[CONS_MAX * DIM_MAX], cr_im[CONS_MAX * DIM_MAX];
  static double br_re[AUX_MAX * DIM_MAX], br_im[AUX_MAX * DIM_MAX];
  double wr_re[DIM_MAX], wr_im[DIM_MAX];
  for (int m = 0; m < num; m++) {
    for (int i = 0; i < dim_r; i++) {
      cr_re[m * dim_r + i] = p->c_re[m * dim + live[i]];
      cr_im[m * dim_r + i] = p->c_im[m * dim + live[i]];
    }
  }
  if (ndb_quiescent(dim_r, num, cr_re, cr_im, p->f_re, p->f_im, wr_re, wr_im)) return -1;
  if (ndb_blocking(dim_r, num, cr_re, cr_im, br_re, br_im) != aux) return -1;
  for (int i = 0; i < dim_r; i++) {
    p->wd_re[live[i]] = wr_re[i];
    p->wd_im[live[i]] = wr_im[i];
    for (int l = 0; l < aux; l++) {
      p->b_re[l * dim + live[i]] = br_re[l * dim_r + i];
      p->b_im[l * dim + live[i]] = br_im[l * dim_r + i];
    }
  }

  double wd_peak = 0.0;
  double b_peak = 0.0;
  for (int k = 0; k < dim; k++) wd_peak = fmax(wd_peak, fmax(fabs(p->wd_re[k]), fabs(p->wd_im[k])));
  for (int i = 0; i < aux * dim; i++) b_peak = fmax(b_peak, fmax(fabs(p->b_re[i]), fabs(p->b_im[i])));
  p->gain_wd = 0.5 * Q15 / wd_peak;
  p->gain_b = 0.9 * Q15 / b_peak;
  for (int k = 0; k < dim; k++) {
    p->re[0][k] = (int16_t)floor(p->gain_wd * p->wd_re[k] + 0.5);
    p->im[0][k] = (int16_t)floor(p->gain_wd * p->wd_im[k] + 0.5);
    for (int l = 0; l < aux; l++) {
      p->re[l + 1][k] = (int16_t)floor(p->gain_b * p->b_re[l * dim + k] + 0.5);
      p->im[l + 1][k] = (int16_t)floor(p->gain_b * p->b_im[l * dim + k] + 0.5);
    }
  }
  p->valid = 1;
  p->masked = masked;
  p->num_cons = num;
  p->aux = aux;
  p->look_deg = look_deg;
  return aux;
}

int ndb_adapt_page_word(int slot, int word, int k) {
  if (slot < 0 || slot >= SLOTS || word < 0 || word >= DIM_MAX || k < 0 || k >= DIM_MAX) return 0;
  return pack_word(slots[slot].re[word][k], slots[slot].im[word][k]);
}

/* Mirrors a PAGE_CMD write of a slot word that the block accepted */
int ndb_adapt_model_word(int beam, int page, int slot, int word) {
  int32_t re[DIM_MAX];
  int32_t im[DIM_MAX];
  if (slot < 0 || slot >= SLOTS) return -1;
  for (int k = 0; k < DIM_MAX; k++) {
    re[k] = slots[slot].re[word][k];
    im[k] = slots[slot].im[word][k];
  }
  return ndb_engine_model_write_page(engine, beam, page, word, re, im, 0u);
}

/* Mirrors a PAGE_CMD write of arbitrary staging words */
static int32_t staged_re[DIM_MAX];
static int32_t staged_im[DIM_MAX];

void ndb_adapt_stage(int k, int word) {
  if (k < 0 || k >= DIM_MAX) return;
  staged_re[k] = word_re(word);
  staged_im[k] = word_im(word);
}

int ndb_adapt_model_staged(int beam, int page, int word) {
  return ndb_engine_model_write_page(engine, beam, page, word, staged_re, staged_im, 0u);
}

int ndb_adapt_model_page_word(int beam, int page, int word, int k) {
  int32_t re[DIM_MAX];
  int32_t im[DIM_MAX];
  if (k < 0 || k >= dim) return 0;
  ndb_engine_model_read_page(engine, beam, page, word, re, im);
  return pack_word(re[k], im[k]);
}

/* Snapshot former and engine events */

void ndb_adapt_snap(int64_t from, int enable, int64_t next, int interval, int margin) {
  if (num_changes >= MAX_CHANGES) {
    report("adapt model: too many snapshot settings queued");
    return;
  }
  snap_change_t *c = &changes[num_changes++];
  c->from = from;
  c->enable = enable;
  c->next = next;
  c->interval = interval;
  c->margin = margin;
}

void ndb_adapt_event(int64_t index, int op) {
  if (num_events >= MAX_EVENTS) {
    report("adapt model: too many engine events queued");
    return;
  }
  int pos = num_events;
  while (pos > 0 && events[pos - 1].index > index) {
    events[pos] = events[pos - 1];
    pos--;
  }
  events[pos].index = index;
  events[pos].op = (uint32_t)op;
  num_events++;
}

void ndb_adapt_sched_swap(int64_t index, int beam) {
  if (num_swaps >= MAX_SWAPS) {
    report("adapt model: too many scheduled swaps");
    return;
  }
  int pos = num_swaps;
  while (pos > 0 && swaps[pos - 1].index > index) {
    swaps[pos] = swaps[pos - 1];
    pos--;
  }
  swaps[pos].index = index;
  swaps[pos].beam = beam;
  num_swaps++;
}

/* Commits */

static commit_t *push_commit(int beam) {
  if (history_len[beam] == history_cap[beam]) {
    int cap = history_cap[beam] ? 2 * history_cap[beam] : 256;
    commit_t *grown = (commit_t *)realloc(history[beam], (size_t)cap * sizeof(commit_t));
    if (!grown) {
      fprintf(stderr, "ndb_dpi_adapt: out of memory\n");
      exit(2);
    }
    history[beam] = grown;
    history_cap[beam] = cap;
  }
  commit_t *c = &history[beam][history_len[beam]++];
  memset(c, 0, sizeof *c);
  return c;
}

static void write_shadow(ndb_model *m, int beam, const commit_t *c) {
  for (int k = 0; k < dim; k++) ndb_model_write_weight(m, beam, k, c->w_re[k], c->w_im[k]);
}

static int pending(int beam) { return history_len[beam] - pending_head[beam]; }

static commit_t *pending_at(int beam, int i) { return &history[beam][pending_head[beam] + i]; }

static void bank_swap(ndb_model *m, int64_t index, int beam) {
  if (ndb_model_event(m, (uint64_t)index, OP_BANK_SWAP | (1u << (16 + beam))) != 0)
    report("adapt model: bank swap of beam %d at %lld refused by the model", beam,
           (long long)index);
}

/* Commits the block wrote before a freeze it has applied, into the model's shadow */
void ndb_adapt_flush(int beam) {
  ndb_model *m = ndb_dpi_model();
  while (pending(beam) > 0) {
    commit_t *c = pending_at(beam, 0);
    if (c->swap)
      report("beam %d: commit from the snapshot at %lld never went live", beam, (long long)c->snap);
    write_shadow(m, beam, c);
    pending_head[beam]++;
  }
}

static void run_snapshot(int64_t n, int32_t *x_re, int32_t *x_im) {
  int32_t wa_re[BEAMS][AUX_MAX];
  int32_t wa_im[BEAMS][AUX_MAX];
  for (int b = 0; b < num_beam; b++) {
    int32_t re[AUX_MAX + 1];
    int32_t im[AUX_MAX + 1];
    ndb_engine_model_wa(engine, b, re, im);
    memcpy(wa_re[b], re, sizeof wa_re[b]);
    memcpy(wa_im[b], im, sizeof wa_im[b]);
  }
  ndb_engine_model_snapshot(engine, x_re, x_im);
  snapshots++;

  ndb_engine_record record;
  while (ndb_engine_model_pop(engine, &record)) {
    if (record.kind == NDB_ENGINE_TRAJ)
      ndb_cal_traj_note(record.beam, record.passes, n, record.w_re, record.w_im);
    if (record.kind != NDB_ENGINE_COMMIT) continue;
    int b = record.beam;
    commit_t *c = push_commit(b);
    c->sequence = record.sequence;
    c->snap = n;
    c->live = -1;
    c->swap = record.swap;
    c->guard = record.guard;
    c->aux = record.num_aux;
    memcpy(c->w_re, record.w_re, sizeof c->w_re);
    memcpy(c->w_im, record.w_im, sizeof c->w_im);
    if (!record.guard) {
      memcpy(c->wa_re, wa_re[b], sizeof c->wa_re);
      memcpy(c->wa_im, wa_im[b], sizeof c->wa_im);
    }
  }
}

static void keep_snapshot(int64_t n, const int32_t *x_re, const int32_t *x_im) {
  if (num_held == held_cap) {
    int cap = held_cap ? 2 * held_cap : 256;
    held_t *grown = (held_t *)realloc(held, (size_t)cap * sizeof(held_t));
    if (!grown) {
      fprintf(stderr, "ndb_dpi_adapt: out of memory\n");
      exit(2);
    }
    held = grown;
    held_cap = cap;
  }
  held_t *h = &held[num_held++];
  h->n = n;
  h->used = 0;
  memcpy(h->x_re, x_re, sizeof h->x_re);
  memcpy(h->x_im, x_im, sizeof h->x_im);
}

static void take_snapshot(int64_t n) {
  int32_t x_re[DIM_MAX] = {0};
  int32_t x_im[DIM_MAX] = {0};
  for (int t = 0; t < 4; t++) {
    int slot = (int)((n - t) & (Z_RING - 1));
    if (z_index[slot] != n - t) {
      snap_drops++;
      report("adapt model: snapshot at %lld has no complete history", (long long)n);
      return;
    }
    for (int e = 0; e < num_elem; e++) {
      x_re[4 * e + t] = z_ring[slot][e].re;
      x_im[4 * e + t] = z_ring[slot][e].im;
    }
  }
  last_snap = n;
  if (hold) keep_snapshot(n, x_re, x_im);
  else run_snapshot(n, x_re, x_im);
}

/*
 * Which snapshots the block drops for want of a free buffer depends on the
 * engine's timing, which the specification does not fix. While held, the
 * snapshots are only kept. The test then marks those the block took, as its
 * trajectory records show, and the replay runs the engine on exactly those
 * and counts the others as drops.
 */
void ndb_adapt_hold(int on) { hold = on; }

int ndb_adapt_held(void) { return num_held; }

int64_t ndb_adapt_held_index(int i) { return i >= 0 && i < num_held ? held[i].n : -1; }

int ndb_adapt_use(int64_t index) {
  for (int i = 0; i < num_held; i++) {
    if (held[i].n == index) {
      held[i].used = 1;
      return 0;
    }
  }
  return -1;
}

int ndb_adapt_replay(void) {
  int run = 0;
  for (int i = 0; i < num_held; i++) {
    if (held[i].used) {
      run_snapshot(held[i].n, held[i].x_re, held[i].x_im);
      run++;
    } else {
      snap_drops++;
    }
  }
  num_held = 0;
  return run;
}

/* Snapshot indices on invalid beats are dropped by rule, so counted without an error */
void ndb_adapt_allow_gaps(int on) { gaps_allowed = on; }

static void apply_change(const snap_change_t *c, int64_t n) {
  if (c->margin > 0 && former.enable && llabs(former.next - c->from) < c->margin)
    report("adapt model: snapshot setting at %lld lands %lld samples from the snapshot at %lld",
           (long long)c->from, (long long)llabs(former.next - c->from), (long long)former.next);
  if (c->margin > 0 && last_snap >= 0 && c->from - last_snap < c->margin)
    report("adapt model: snapshot setting at %lld lands %lld samples after the snapshot at %lld",
           (long long)c->from, (long long)(c->from - last_snap), (long long)last_snap);
  former.enable = c->enable;
  if (c->next >= 0) former.next = c->next;
  if (c->interval > 0) former.interval = c->interval < 8 ? 8 : c->interval;
  if (former.enable && former.next < n)
    report("adapt model: next snapshot %lld already passed at %lld", (long long)former.next,
           (long long)n);
}

static void process_sample(int64_t n) {
  while (num_changes > 0 && changes[0].from <= n) {
    apply_change(&changes[0], n);
    memmove(changes, changes + 1, sizeof(snap_change_t) * (size_t)(num_changes - 1));
    num_changes--;
  }
  while (num_events > 0 && events[0].index <= n) {
    uint32_t op = events[0].op;
    if (num_held > 0)
      report("adapt model: engine event at %lld while snapshots are held", (long long)events[0].index);
    ndb_engine_model_event(engine, (int)((op >> 4) & 3u), (int)((op >> 8) & 3u),
                           (int)((op >> 7) & 1u), (int)((op >> 6) & 1u));
    memmove(events, events + 1, sizeof(engine_event_t) * (size_t)(num_events - 1));
    num_events--;
  }
  if (!former.enable) return;
  while (former.next < n) {
    snap_drops++;
    if (!gaps_allowed)
      report("adapt model: snapshot index %lld was never on a valid beat", (long long)former.next);
    former.next += 2 * former.interval;
  }
  if (former.next == n) {
    take_snapshot(n);
    former.next += 2 * former.interval;
  }
}

/* Scoreboard hooks */

int ndb_adapt_lookahead(int64_t index) {
  for (int i = 0; i < num_swaps; i++) {
    if (swaps[i].index == index || swaps[i].index == index + 1) return ahead_beats;
  }
  return 0;
}

void ndb_adapt_observe(int ahead, int beam, int valid, int64_t data, int tuser) {
  if (ahead < 0 || ahead > MAX_AHEAD || beam < 0 || beam >= BEAMS) return;
  seen[ahead][beam].valid = valid;
  seen[ahead][beam].data = (uint64_t)data;
  seen[ahead][beam].tuser = tuser & 0xFF;
}

/* Beats of the lookahead on which a candidate differs from the port on the beam */
static int try_candidate(ndb_model *base, int beam, int64_t swap, const commit_t *commit,
                         int64_t index, int64_t u) {
  ndb_model *m = ndb_model_clone(base);
  int misses = 0;
  if (!m) {
    report("adapt model: out of memory");
    return 1;
  }
  if (commit) write_shadow(m, beam, commit);
  bank_swap(m, swap, beam);
  for (int j = 0; j < ahead_beats; j++) {
    ndb_beat_in in;
    ndb_beat_out out;
    ndb_dpi_beat_in(u + j, &in);
    ndb_model_beat(m, (uint64_t)(index + 2 * j), 1, &in, &out);
    if (!seen[j][beam].valid) {
      report("beam %d: no beat on the port %d beats after the swap at %lld", beam, j,
             (long long)swap);
      misses++;
      break;
    }
    if (ndb_model_pack_beam(&out, beam) != seen[j][beam].data || out.tuser[beam] != seen[j][beam].tuser)
      misses++;
  }
  ndb_model_free(m);
  return misses;
}

/*
 * A scheduled swap near a commit write copies either the shadow before the
 * write or after it. Both are run ahead against the port, exactly one must
 * match every sample, and the main model takes that one.
 */
static void resolve_swap(ndb_model *m, const sched_swap_t *sw, int64_t index, int64_t u) {
  int b = sw->beam;
  trial_t *trial = num_trials < MAX_TRIALS ? &trials[num_trials++] : NULL;
  if (trial) {
    memset(trial, 0, sizeof *trial);
    trial->beam = b;
    trial->swap = sw->index;
    trial->snap = -1;
    trial->choice = 4;
  }
  while (pending(b) > 1) {
    write_shadow(m, b, pending_at(b, 0));
    pending_head[b]++;
  }
  if (pending(b) == 1 && sw->index - pending_at(b, 0)->snap > LIVE_LIMIT) {
    write_shadow(m, b, pending_at(b, 0));
    pending_head[b]++;
  }
  if (pending(b) == 0) {
    bank_swap(m, sw->index, b);
    return;
  }

  commit_t *last = pending_at(b, 0);
  int old_misses = try_candidate(m, b, sw->index, NULL, index, u);
  int new_misses = try_candidate(m, b, sw->index, last, index, u);
  int choice;
  if (old_misses == 0 && new_misses > 0) choice = 0;
  else if (new_misses == 0 && old_misses > 0) choice = 1;
  else if (old_misses == 0) choice = 2;
  else choice = 3;
  if (trial) {
    trial->snap = last->snap;
    trial->choice = choice;
    trial->old_misses = old_misses;
    trial->new_misses = new_misses;
  }
  if (choice == 0 || choice == 3) {
    bank_swap(m, sw->index, b);
    write_shadow(m, b, last);
  } else {
    write_shadow(m, b, last);
    bank_swap(m, sw->index, b);
    last->live = sw->index;
  }
  pending_head[b]++;
}

void ndb_adapt_swap_index(int beam, int64_t index) {
  if (beam < 0 || beam >= BEAMS) return;
  if (swap_count[beam] == SWAP_RING) {
    report("beam %d: more than %d swaps waiting for the model", beam, SWAP_RING);
    return;
  }
  swap_ring[beam][(swap_head[beam] + swap_count[beam]) % SWAP_RING] = index;
  swap_count[beam]++;
}

int64_t ndb_adapt_last_swap(int beam) { return beam >= 0 && beam < BEAMS ? swap_last[beam] : -1; }

/*
 * An engine commit that swaps itself goes live at the index AD_SWAP_INDEX
 * takes. The commits written before it went to the shadow in order.
 */
static void engine_swap(ndb_model *m, int b, int64_t index) {
  int first = -1;
  for (int i = 0; i < pending(b); i++) {
    if (pending_at(b, i)->swap) {
      first = i;
      break;
    }
  }
  if (first < 0) {
    report("beam %d: AD_SWAP_INDEX moved to %lld with no swapping commit made", b,
           (long long)index);
    return;
  }
  for (int i = 0; i < first; i++) {
    write_shadow(m, b, pending_at(b, 0));
    pending_head[b]++;
  }
  commit_t *c = pending_at(b, 0);
  if (index <= c->snap || index - c->snap > LIVE_LIMIT)
    report("beam %d: commit from the snapshot at %lld went live at %lld, outside the bound of %d "
           "samples", b, (long long)c->snap, (long long)index, LIVE_LIMIT);
  write_shadow(m, b, c);
  bank_swap(m, index, b);
  live_delay[b] = (int)(index - c->snap);
  c->live = index;
  swap_last[b] = index;
  if (live_min[b] < 0 || live_delay[b] < live_min[b]) live_min[b] = live_delay[b];
  if (live_delay[b] > live_max[b]) live_max[b] = live_delay[b];
  auto_swaps++;
  pending_head[b]++;
}

void ndb_adapt_before(int64_t index, int64_t u) {
  ndb_model *m = ndb_dpi_model();
  for (int b = 0; b < num_beam; b++) {
    while (swap_count[b] > 0) {
      int64_t at = swap_ring[b][swap_head[b]];
      if (at > index) break;
      /* a swap between two alignments goes live on the first beat of the next */
      if (at < index && at > last_beat && (last_beat < 0 || index != last_beat + 2))
        engine_swap(m, b, at);
      else if (at < index)
        report("beam %d: AD_SWAP_INDEX %lld is not the index of a beat", b, (long long)at);
      else
        engine_swap(m, b, index);
      swap_head[b] = (swap_head[b] + 1) % SWAP_RING;
      swap_count[b]--;
    }
    while (pending(b) > 0 && pending_at(b, 0)->swap && index - pending_at(b, 0)->snap > LIVE_LIMIT) {
      report("beam %d: commit from the snapshot at %lld never went live", b,
             (long long)pending_at(b, 0)->snap);
      write_shadow(m, b, pending_at(b, 0));
      pending_head[b]++;
    }
  }

  for (int i = 0; i < num_swaps;) {
    if (swaps[i].index == index || swaps[i].index == index + 1) {
      sched_swap_t sw = swaps[i];
      memmove(swaps + i, swaps + i + 1, sizeof(sched_swap_t) * (size_t)(num_swaps - i - 1));
      num_swaps--;
      resolve_swap(m, &sw, index, u);
    } else if (swaps[i].index < index) {
      report("adapt model: scheduled swap at %lld was passed", (long long)swaps[i].index);
      memmove(swaps + i, swaps + i + 1, sizeof(sched_swap_t) * (size_t)(num_swaps - i - 1));
      num_swaps--;
    } else {
      i++;
    }
  }
}

void ndb_adapt_after(int64_t index) {
  ndb_model *m = ndb_dpi_model();
  if (last_beat >= 0 && index != last_beat + 2) {
    for (int i = 0; i < Z_RING; i++) z_index[i] = -1;
  }
  for (int s = 0; s < 2; s++) {
    int64_t n = index + s;
    int slot = (int)(n & (Z_RING - 1));
    for (int e = 0; e < num_elem; e++) z_ring[slot][e] = ndb_model_z(m, e, 1 - s);
    z_index[slot] = n;
  }
  process_sample(index);
  process_sample(index + 1);
  last_beat = index;
}

/*
 * Soft reset: the engine model drops the last pass of every beam in the
 * aborted mask. The guard commit of a dropped trip is never written, so it
 * leaves the list of commits waiting to go live.
 */
void ndb_adapt_soft_reset(int aborted) {
  for (int b = 0; b < num_beam; b++) {
    if (!((aborted >> b) & 1)) continue;
    ndb_engine_status status;
    ndb_engine_model_status(engine, b, &status);
    if (status.tripped && pending(b) > 0 && history[b][history_len[b] - 1].guard)
      history_len[b]--;
  }
  ndb_engine_model_soft_reset_abort(engine, (unsigned)aborted);
}

/* Results */

void ndb_adapt_status(int beam, int *frozen, int *page, int *tripped, int *acquiring,
                      int *updates, int *commits, int *trips) {
  ndb_engine_status status;
  ndb_engine_model_status(engine, beam, &status);
  *frozen = status.frozen;
  *page = status.page;
  *tripped = status.tripped;
  *acquiring = status.acquiring;
  *updates = (int)status.updates;
  *commits = (int)status.commits;
  *trips = (int)status.trips;
}

int ndb_adapt_commits(int beam) { return beam >= 0 && beam < BEAMS ? history_len[beam] : 0; }

int ndb_adapt_pending(int beam) { return beam >= 0 && beam < BEAMS ? pending(beam) : 0; }

static const commit_t *commit_of(int beam, int n) {
  if (beam < 0 || beam >= BEAMS || history_len[beam] == 0) return NULL;
  if (n < 0) n = history_len[beam] - 1;
  if (n >= history_len[beam]) return NULL;
  return &history[beam][n];
}

int ndb_adapt_commit_word(int beam, int n, int k) {
  const commit_t *c = commit_of(beam, n);
  if (!c || k < 0 || k >= DIM_MAX) return 0;
  return pack_word(c->w_re[k], c->w_im[k]);
}

int64_t ndb_adapt_commit_snap(int beam, int n) {
  const commit_t *c = commit_of(beam, n);
  return c ? c->snap : -1;
}

/* Index of the first beat with the commit in the active bank, -1 if unknown */
int64_t ndb_adapt_commit_live(int beam, int n) {
  const commit_t *c = commit_of(beam, n);
  return c ? c->live : -1;
}

int ndb_adapt_live_delay(int beam) { return beam >= 0 && beam < BEAMS ? live_delay[beam] : -1; }

void ndb_adapt_live_range(int beam, int *shortest, int *longest) {
  *shortest = beam >= 0 && beam < BEAMS ? live_min[beam] : -1;
  *longest = beam >= 0 && beam < BEAMS ? live_max[beam] : -1;
}

int ndb_adapt_auto_swaps(void) { return auto_swaps; }

int64_t ndb_adapt_snapshots(void) { return snapshots; }

int64_t ndb_adapt_snap_drops(void) { return snap_drops; }

int ndb_adapt_trials(void) { return num_trials; }

void ndb_adapt_trial(int i, int *beam, int64_t *swap, int64_t *snap, int *choice, int *old_misses,
                     int *new_misses) {
  const trial_t *t = &trials[i < 0 ? 0 : i >= num_trials ? num_trials - 1 : i];
  *beam = t->beam;
  *swap = t->swap;
  *snap = t->snap;
  *choice = t->choice;
  *old_misses = t->old_misses;
  *new_misses = t->new_misses;
}

/* Weights under check, as read from the block */
void ndb_adapt_check_word(int k, int word) {
  if (k < 0 || k >= DIM_MAX) return;
  check_re[k] = word_re(word);
  check_im[k] = word_im(word);
}

void ndb_adapt_check_commit(int beam, int n) {
  const commit_t *c = commit_of(beam, n);
  for (int k = 0; k < DIM_MAX; k++) {
    check_re[k] = c ? c->w_re[k] : 0.0;
    check_im[k] = c ? c->w_im[k] : 0.0;
  }
}

/*
 * Constraint response of the weights under check against the distortionless
 * bound of the specification, with the wa of the beam's commit n. Returns the
 * worst ratio of deviation to bound. worst_db is the worst deviation of a
 * look constraint relative to its response, bound_db the largest bound on
 * the same scale, saturated whether a weight sat at full scale.
 */
double ndb_adapt_constraint_check(int slot, int beam, int n, double *worst_db, double *bound_db,
                                  int *saturated) {
  const commit_t *c = commit_of(beam, n);
  const page_slot_t *p = &slots[slot < 0 || slot >= SLOTS ? 0 : slot];
  *worst_db = -400.0;
  *bound_db = -400.0;
  *saturated = 0;
  if (!p->valid || !c) {
    report("adapt model: constraint check without a page or a commit");
    return 1e9;
  }
  double wa_sum = 0.0;
  for (int l = 0; l < c->aux; l++) wa_sum += hypot((double)c->wa_re[l], (double)c->wa_im[l]);
  wa_sum /= WA_ONE;
  for (int k = 0; k < dim; k++) {
    if (check_re[k] == 32767.0 || check_re[k] == -32768.0 || check_im[k] == 32767.0 ||
        check_im[k] == -32768.0)
      *saturated = 1;
  }

  double worst = 0.0;
  for (int m = 0; m < p->num_cons; m++) {
    const double *cr = p->c_re + m * dim;
    const double *ci = p->c_im + m * dim;
    double resp_re = 0.0;
    double resp_im = 0.0;
    double norm1 = 0.0;
    for (int k = 0; k < dim; k++) {
      resp_re += cr[k] * check_re[k] + ci[k] * check_im[k];
      resp_im += cr[k] * check_im[k] - ci[k] * check_re[k];
      norm1 += hypot(cr[k], ci[k]);
    }
    double dev = hypot(resp_re - p->gain_wd * p->f_re[m], resp_im - p->gain_wd * p->f_im[m]);
    double bound = 0.5 * sqrt(2.0) * norm1 * (2.0 + wa_sum);
    if (dev / bound > worst) worst = dev / bound;
    if (hypot(p->f_re[m], p->f_im[m]) > 0.0) {
      double scale = p->gain_wd * hypot(p->f_re[m], p->f_im[m]);
      double level = 20.0 * log10(fmax(dev, 1e-30) / scale);
      double limit = 20.0 * log10(bound / scale);
      if (level > *worst_db) *worst_db = level;
      if (limit > *bound_db) *bound_db = limit;
    }
  }
  return worst;
}

/* SINR of the weights under check, and the optimum of the slot's constraints */
double ndb_adapt_sinr_db(void) {
  if (covariances()) {
    report("adapt model: no scene with a user for the SINR");
    return -999.0;
  }
  double sinr = ndb_sinr(dim, rs_re, rs_im, rin_re, rin_im, check_re, check_im);
  return sinr > 0.0 ? 10.0 * log10(sinr) : -999.0;
}

/* total selects the full covariance (what NLMS converges to), else interference and noise */
double ndb_adapt_optimum_db(int slot, int total) {
  static double r_re[DIM_MAX * DIM_MAX], r_im[DIM_MAX * DIM_MAX];
  static double wa_re[DIM_MAX], wa_im[DIM_MAX], w_re[DIM_MAX], w_im[DIM_MAX];
  const page_slot_t *p = &slots[slot < 0 || slot >= SLOTS ? 0 : slot];
  if (covariances() || !p->valid || p->masked) {
    report("adapt model: no optimum for slot %d", slot);
    return 999.0;
  }
  for (int i = 0; i < dim * dim; i++) {
    r_re[i] = rin_re[i] + (total ? rs_re[i] : 0.0);
    r_im[i] = rin_im[i] + (total ? rs_im[i] : 0.0);
  }
  if (ndb_gsc(dim, r_re, r_im, p->num_cons, p->wd_re, p->wd_im, p->b_re, p->b_im, wa_re, wa_im,
              w_re, w_im))
    return 999.0;
  return 10.0 * log10(ndb_sinr(dim, rs_re, rs_im, rin_re, rin_im, w_re, w_im));
}

void ndb_adapt_traj_per_update(int per_update) {
  ndb_engine_model_set_traj_per_update(engine, per_update);
}
