/* Narmada-DBF reference model, adaptation engine (bit-exact fixed point) */
#include "ndb_engine_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define AUX_BITS 24
#define AUX_SHIFT 15
#define WA_BITS 24
#define WA_FRAC 20
#define WEIGHT_BITS 16
#define POWER_BITS 57
#define SINCE_CLEAR_MAX 0xFFFFFFFFu

typedef struct {
  ndb_engine_cfg cfg;
  int frozen;
  int page;
  int tripped;
  int countdown;
  uint32_t since_clear;
  uint64_t p;
  int reload;
  int32_t wa_re[NDB_ENGINE_MAX_AUX];
  int32_t wa_im[NDB_ENGINE_MAX_AUX];
  uint32_t updates;
  uint32_t commits;
  uint32_t trips;
  uint32_t passes;
  int last_update;
  int last_tripped;
} beam_state;

struct ndb_engine_model {
  int num_elem;
  int num_beam;
  int entries;
  beam_state beam[NDB_ENGINE_MAX_BEAMS];
  int16_t page_re[NDB_ENGINE_MAX_BEAMS][NDB_ENGINE_PAGES][NDB_ENGINE_PAGE_WORDS]
                 [NDB_ENGINE_MAX_ENTRIES];
  int16_t page_im[NDB_ENGINE_MAX_BEAMS][NDB_ENGINE_PAGES][NDB_ENGINE_PAGE_WORDS]
                 [NDB_ENGINE_MAX_ENTRIES];
  ndb_engine_queue queue;
  uint64_t snapshots;
  int traj_per_update;
  /* per beam and page, the snapshots taken before the latest event selecting it */
  int event_given[NDB_ENGINE_MAX_BEAMS][NDB_ENGINE_PAGES];
  uint64_t event_after[NDB_ENGINE_MAX_BEAMS][NDB_ENGINE_PAGES];
};

/* Arithmetic pieces */
int64_t ndb_engine_rnd(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

int64_t ndb_engine_sat(int64_t value, int bits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -((int64_t)1 << (bits - 1));
  if (value > high) return high;
  if (value < low) return low;
  return value;
}

int64_t ndb_engine_recip(uint32_t mant) {
  typedef __int128 wide;
  int seed_index = (int)((mant >> 17) & 63u);
  wide r = ((wide)1 << 47) / ((wide)(129 + 2 * seed_index) << 16);
  for (int step = 0; step < 2; step++) {
    wide error = ((wide)1 << 48) - (wide)mant * r;
    r = (r * error) >> 47; /* arithmetic shift, so floor */
  }
  return (int64_t)r;
}

static int leading_zeros64(uint64_t value) {
  if (value == 0) return 64;
  return __builtin_clzll(value);
}

static int aux_count(const ndb_engine_model *model, const beam_state *beam) {
  int count = beam->cfg.num_aux;
  if (count > model->entries - 1) count = model->entries - 1;
  if (count < 1) count = 1;
  return count;
}

/* Record queue */
ndb_engine_record *ndb_engine_queue_push(ndb_engine_queue *queue, uint64_t snapshot) {
  if (queue->tail == queue->size) {
    if (queue->head > 0) {
      size_t used = queue->tail - queue->head;
      memmove(queue->items, queue->items + queue->head, used * sizeof *queue->items);
      queue->head = 0;
      queue->tail = used;
    }
    if (queue->tail == queue->size) {
      size_t size = queue->size ? 2 * queue->size : 64;
      ndb_engine_record *grown = realloc(queue->items, size * sizeof *grown);
      if (!grown) {
        fprintf(stderr, "ndb_engine_queue: out of memory\n");
        abort();
      }
      queue->items = grown;
      queue->size = size;
    }
  }
  ndb_engine_record *record = &queue->items[queue->tail++];
  memset(record, 0, sizeof *record);
  record->sequence = queue->sequence++;
  record->snapshot = snapshot;
  return record;
}

int ndb_engine_queue_pop(ndb_engine_queue *queue, ndb_engine_record *record) {
  if (queue->head == queue->tail) return 0;
  *record = queue->items[queue->head++];
  if (queue->head == queue->tail) queue->head = queue->tail = 0;
  return 1;
}

int ndb_engine_queue_pending(const ndb_engine_queue *queue) {
  return (int)(queue->tail - queue->head);
}

/* empty, keeping the sequence count */
void ndb_engine_queue_clear(ndb_engine_queue *queue) { queue->head = queue->tail = 0; }

void ndb_engine_queue_free(ndb_engine_queue *queue) {
  free(queue->items);
  queue->items = NULL;
  queue->head = queue->tail = queue->size = 0;
}

static ndb_engine_record *push_record(ndb_engine_model *model) {
  return ndb_engine_queue_push(&model->queue, model->snapshots);
}

int ndb_engine_model_pop(ndb_engine_model *model, ndb_engine_record *record) {
  return ndb_engine_queue_pop(&model->queue, record);
}

int ndb_engine_model_pending(const ndb_engine_model *model) {
  return ndb_engine_queue_pending(&model->queue);
}

uint64_t ndb_engine_model_snapshots(const ndb_engine_model *model) { return model->snapshots; }

/* Life cycle */
static void clear_wa(beam_state *beam) {
  memset(beam->wa_re, 0, sizeof beam->wa_re);
  memset(beam->wa_im, 0, sizeof beam->wa_im);
  beam->countdown = 0;
  beam->since_clear = 0;
}

/* register reset values */
void ndb_engine_cfg_reset(ndb_engine_cfg *cfg) {
  *cfg = (ndb_engine_cfg){0};
  cfg->num_aux = 63;
  cfg->acq_mu = 3;
  cfg->acq_leak = 6;
  cfg->trk_mu = 7;
  cfg->smooth = 4;
  cfg->acq_len = 128;
  cfg->delta = 0x100000u;
  cfg->guard = 0x100000u;
}

ndb_engine_model *ndb_engine_model_new(int num_elem, int num_beam) {
  if (num_elem < 1 || num_elem * 4 > NDB_ENGINE_MAX_ENTRIES) return NULL;
  if (num_beam < 1 || num_beam > NDB_ENGINE_MAX_BEAMS) return NULL;
  ndb_engine_model *model = calloc(1, sizeof *model);
  if (!model) return NULL;
  model->num_elem = num_elem;
  model->num_beam = num_beam;
  model->entries = 4 * num_elem;
  for (int b = 0; b < num_beam; b++) ndb_engine_cfg_reset(&model->beam[b].cfg);
  ndb_engine_model_reset(model);
  return model;
}

void ndb_engine_model_free(ndb_engine_model *model) {
  if (!model) return;
  ndb_engine_queue_free(&model->queue);
  free(model);
}

void ndb_engine_model_reset(ndb_engine_model *model) {
  for (int b = 0; b < model->num_beam; b++) {
    beam_state *beam = &model->beam[b];
    clear_wa(beam);
    beam->frozen = 1;
    beam->page = 0;
    beam->tripped = 0;
    beam->p = 0;
    beam->reload = 1;
    beam->updates = 0;
    beam->commits = 0;
    beam->trips = 0;
    beam->passes = 0;
    beam->last_update = 0;
    beam->last_tripped = 0;
  }
  memset(model->event_given, 0, sizeof model->event_given);
  ndb_engine_queue_clear(&model->queue);
}

void ndb_engine_model_soft_reset(ndb_engine_model *model) {
  ndb_engine_model_soft_reset_abort(model, 0u);
}

/*
 * A soft reset aborts every pass whose update the engine has not yet
 * reported. Such a pass neither updates nor trips, but a commit it already
 * wrote stands. A trip reported before the soft reset completes.
 */
void ndb_engine_model_soft_reset_abort(ndb_engine_model *model, unsigned aborted) {
  for (int b = 0; b < model->num_beam; b++) {
    beam_state *beam = &model->beam[b];
    if (((aborted >> b) & 1u) && beam->last_update) {
      beam->updates--;
      if (beam->last_tripped) {
        beam->frozen = 0;
        beam->tripped = 0;
        beam->trips--;
        beam->commits--;
      }
    }
    beam->last_update = 0;
    beam->last_tripped = 0;
    clear_wa(beam);
    beam->p = 0;
    beam->reload = 1;
  }
  memset(model->event_given, 0, sizeof model->event_given);
}

/* Configuration and pages */
void ndb_engine_model_set_cfg(ndb_engine_model *model, int beam, const ndb_engine_cfg *cfg) {
  if (beam < 0 || beam >= model->num_beam) return;
  model->beam[beam].cfg = *cfg;
}

void ndb_engine_model_set_traj_per_update(ndb_engine_model *model, int per_update) {
  model->traj_per_update = per_update ? 1 : 0;
}

int ndb_engine_model_page_blocked(const ndb_engine_model *model, int beam, int page,
                                  unsigned pending_pages) {
  const beam_state *state = &model->beam[beam];
  if (!state->frozen && state->page == page) return 1;
  if ((pending_pages >> (2 * beam + page)) & 1u) return 1;
  return 0;
}

/*
 * The engine applies an event only once the work of every earlier snapshot is
 * done, and the event is pending until then whether or not it is merged with
 * another. With no record of a snapshot before oldest_open still to come from
 * the engine, an event given after more snapshots than that is surely pending.
 */
int ndb_engine_model_event_pending(const ndb_engine_model *model, int beam, int page,
                                   uint64_t oldest_open) {
  if (beam < 0 || beam >= model->num_beam || page < 0 || page > 1) return 0;
  return model->event_given[beam][page] && model->event_after[beam][page] > oldest_open;
}

int ndb_engine_model_write_page(ndb_engine_model *model, int beam, int page, int word,
                                const int32_t *re, const int32_t *im, unsigned pending_pages) {
  if (beam < 0 || beam >= model->num_beam || page < 0 || page > 1 || word < 0 || word > 63)
    return -1;
  if (ndb_engine_model_page_blocked(model, beam, page, pending_pages)) return 1;
  for (int k = 0; k < model->entries; k++) {
    model->page_re[beam][page][word][k] = (int16_t)re[k];
    model->page_im[beam][page][word][k] = (int16_t)im[k];
  }
  return 0;
}

void ndb_engine_model_read_page(const ndb_engine_model *model, int beam, int page, int word,
                                int32_t *re, int32_t *im) {
  for (int k = 0; k < model->entries; k++) {
    re[k] = model->page_re[beam][page][word][k];
    im[k] = model->page_im[beam][page][word][k];
  }
}

/* Engine control */
void ndb_engine_model_event(ndb_engine_model *model, int beam, int run, int clear, int page) {
  if (beam < 0 || beam >= model->num_beam) return;
  beam_state *state = &model->beam[beam];
  model->event_given[beam][page & 1] = 1;
  model->event_after[beam][page & 1] = model->snapshots;
  state->page = page & 1;
  if (clear) {
    clear_wa(state);
    state->reload = 1;
  }
  if (run == NDB_RUN_FREEZE) state->frozen = 1;
  if (run == NDB_RUN_THAW) {
    state->frozen = 0;
    state->tripped = 0;
    state->reload = 1;
  }
}

/* w = wd - B wa with the given wa */
void ndb_engine_weights(const int16_t (*page_re)[NDB_ENGINE_MAX_ENTRIES],
                        const int16_t (*page_im)[NDB_ENGINE_MAX_ENTRIES], int entries, int aux,
                        const int32_t *wa_re, const int32_t *wa_im, int32_t *w_re, int32_t *w_im) {
  for (int k = 0; k < entries; k++) {
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    for (int l = 1; l <= aux; l++) {
      int64_t c_re = page_re[l][k];
      int64_t c_im = page_im[l][k];
      acc_re += c_re * wa_re[l - 1] - c_im * wa_im[l - 1];
      acc_im += c_re * wa_im[l - 1] + c_im * wa_re[l - 1];
    }
    int64_t wd_re = page_re[0][k];
    int64_t wd_im = page_im[0][k];
    w_re[k] = (int32_t)ndb_engine_sat(wd_re - ndb_engine_rnd(acc_re, WA_FRAC), WEIGHT_BITS);
    w_im[k] = (int32_t)ndb_engine_sat(wd_im - ndb_engine_rnd(acc_im, WA_FRAC), WEIGHT_BITS);
  }
}

static void form_commit(const ndb_engine_model *model, int b, const int32_t *wa_re,
                        const int32_t *wa_im, ndb_engine_record *record) {
  const beam_state *state = &model->beam[b];
  int aux = aux_count(model, state);
  ndb_engine_weights(model->page_re[b][state->page], model->page_im[b][state->page],
                     model->entries, aux, wa_re, wa_im, record->w_re, record->w_im);
  record->kind = NDB_ENGINE_COMMIT;
  record->beam = b;
  record->num_aux = aux;
}

static void push_traj(ndb_engine_model *model, int b, const ndb_engine_record *weights) {
  ndb_engine_record *traj = push_record(model);
  memcpy(traj->w_re, weights->w_re, sizeof traj->w_re);
  memcpy(traj->w_im, weights->w_im, sizeof traj->w_im);
  traj->kind = NDB_ENGINE_TRAJ;
  traj->beam = b;
  traj->num_aux = weights->num_aux;
  traj->passes = model->beam[b].passes;
}

/* conj(c)·x over the snapshot, rounded and saturated to 24 bits */
void ndb_engine_project(const int16_t *c_re, const int16_t *c_im, int entries,
                        const int32_t *x_re, const int32_t *x_im, int32_t *out_re,
                        int32_t *out_im) {
  int64_t acc_re = 0;
  int64_t acc_im = 0;
  for (int k = 0; k < entries; k++) {
    acc_re += (int64_t)c_re[k] * x_re[k] + (int64_t)c_im[k] * x_im[k];
    acc_im += (int64_t)c_re[k] * x_im[k] - (int64_t)c_im[k] * x_re[k];
  }
  *out_re = (int32_t)ndb_engine_sat(ndb_engine_rnd(acc_re, AUX_SHIFT), AUX_BITS);
  *out_im = (int32_t)ndb_engine_sat(ndb_engine_rnd(acc_im, AUX_SHIFT), AUX_BITS);
}

/* e = sat(d - rnd(sum conj(wa)·u, 20)) at the given width */
void ndb_engine_error(int32_t d_re, int32_t d_im, const int32_t *wa_re, const int32_t *wa_im,
                      const int32_t *u_re, const int32_t *u_im, int aux, int bits,
                      int32_t *e_re, int32_t *e_im) {
  int64_t acc_re = 0;
  int64_t acc_im = 0;
  for (int l = 0; l < aux; l++) {
    acc_re += (int64_t)wa_re[l] * u_re[l] + (int64_t)wa_im[l] * u_im[l];
    acc_im += (int64_t)wa_re[l] * u_im[l] - (int64_t)wa_im[l] * u_re[l];
  }
  *e_re = (int32_t)ndb_engine_sat(d_re - ndb_engine_rnd(acc_re, WA_FRAC), bits);
  *e_im = (int32_t)ndb_engine_sat(d_im - ndb_engine_rnd(acc_im, WA_FRAC), bits);
}

/* sum of |v|² over count entries, for q and the weight norm */
uint64_t ndb_engine_power(const int32_t *re, const int32_t *im, int count) {
  uint64_t sum = 0;
  for (int l = 0; l < count; l++) {
    sum += (uint64_t)((int64_t)re[l] * re[l]) + (uint64_t)((int64_t)im[l] * im[l]);
  }
  return sum;
}

/*
 * Smoothed power, reciprocal, gain and step setting from e and q. p and its
 * reload mark are updated in place. since_clear counts the updates since wa
 * was cleared and picks the acquisition or tracking setting.
 */
void ndb_engine_tail(const ndb_engine_cfg *cfg, uint32_t since_clear, uint64_t *p, int *reload,
                     int32_t e_re, int32_t e_im, uint64_t q, ndb_engine_pass *pass) {
  pass->e_re = e_re;
  pass->e_im = e_im;

  /* smoothed power */
  if (*reload) {
    *p = q;
    *reload = 0;
  } else {
    int64_t step = ((int64_t)q - (int64_t)*p) >> cfg->smooth;
    *p = (uint64_t)((int64_t)*p + step);
  }
  pass->q = q;
  pass->p = *p;

  /* normalized reciprocal */
  uint64_t denom = *p + (uint64_t)cfg->delta;
  if (denom == 0) denom = 1;
  int nz = leading_zeros64(denom);
  uint32_t mant = (uint32_t)((denom << nz) >> 40);
  int64_t recip = ndb_engine_recip(mant);
  pass->denom = denom;
  pass->nz = nz;
  pass->mant = mant;
  pass->recip = recip;

  /* gain g = conj(e)·R */
  pass->g_re = (int32_t)ndb_engine_sat(ndb_engine_rnd((int64_t)e_re * recip, 24), AUX_BITS);
  pass->g_im = (int32_t)ndb_engine_sat(ndb_engine_rnd(-(int64_t)e_im * recip, 24), AUX_BITS);

  /* step setting */
  int acquiring = since_clear < (uint32_t)cfg->acq_len;
  int mu = acquiring ? cfg->acq_mu : cfg->trk_mu;
  int leak = acquiring ? cfg->acq_leak : cfg->trk_leak;
  int shift = 43 + mu - nz;
  if (shift < 0) shift = 0;
  pass->mu = mu;
  pass->leak = leak;
  pass->shift = shift;
}

/* wa <- sat24(wa - rnd(wa, leak) + rnd(u·g, shift)), returns the new norm */
uint64_t ndb_engine_step(const int32_t *wa_re, const int32_t *wa_im, const int32_t *u_re,
                         const int32_t *u_im, int aux, int32_t g_re, int32_t g_im, int shift,
                         int leak, int32_t *new_re, int32_t *new_im) {
  for (int l = 0; l < aux; l++) {
    int64_t ug_re = (int64_t)u_re[l] * g_re - (int64_t)u_im[l] * g_im;
    int64_t ug_im = (int64_t)u_re[l] * g_im + (int64_t)u_im[l] * g_re;
    int64_t next_re = wa_re[l] + ndb_engine_rnd(ug_re, shift);
    int64_t next_im = wa_im[l] + ndb_engine_rnd(ug_im, shift);
    if (leak > 0) {
      next_re -= ndb_engine_rnd(wa_re[l], leak);
      next_im -= ndb_engine_rnd(wa_im[l], leak);
    }
    new_re[l] = (int32_t)ndb_engine_sat(next_re, WA_BITS);
    new_im[l] = (int32_t)ndb_engine_sat(next_im, WA_BITS);
  }
  return ndb_engine_power(new_re, new_im, aux);
}

int ndb_engine_guard_trips(uint64_t norm, uint32_t guard) { return (norm >> 24) > (uint64_t)guard; }

/* Commit countdown: 1 when the pass commits, and the countdown steps on */
int ndb_engine_commit_due(int *countdown, int commit_period) {
  if (*countdown == 0) {
    *countdown = commit_period;
    return 1;
  }
  (*countdown)--;
  return 0;
}

static void run_pass(ndb_engine_model *model, int b, const int32_t *x_re, const int32_t *x_im) {
  beam_state *state = &model->beam[b];
  const ndb_engine_cfg *cfg = &state->cfg;
  int aux = aux_count(model, state);
  const int16_t(*page_re)[NDB_ENGINE_MAX_ENTRIES] = model->page_re[b][state->page];
  const int16_t(*page_im)[NDB_ENGINE_MAX_ENTRIES] = model->page_im[b][state->page];
  int32_t u_re[NDB_ENGINE_MAX_AUX];
  int32_t u_im[NDB_ENGINE_MAX_AUX];
  ndb_engine_pass pass;
  memset(&pass, 0, sizeof pass);

  state->passes++;

  /* commit with the wa the pass started with */
  if (ndb_engine_commit_due(&state->countdown, cfg->commit_period)) {
    ndb_engine_record *commit = push_record(model);
    form_commit(model, b, state->wa_re, state->wa_im, commit);
    commit->swap = cfg->auto_swap ? 1 : 0;
    commit->passes = state->passes;
    state->commits++;
    push_traj(model, b, commit);
  } else if (model->traj_per_update) {
    ndb_engine_record start;
    form_commit(model, b, state->wa_re, state->wa_im, &start);
    push_traj(model, b, &start);
  }

  /* d and u */
  ndb_engine_project(page_re[0], page_im[0], model->entries, x_re, x_im, &pass.d_re, &pass.d_im);
  for (int l = 1; l <= aux; l++) {
    ndb_engine_project(page_re[l], page_im[l], model->entries, x_re, x_im, &u_re[l - 1],
                       &u_im[l - 1]);
  }

  /* error, power, gain and step */
  int32_t e_re;
  int32_t e_im;
  ndb_engine_error(pass.d_re, pass.d_im, state->wa_re, state->wa_im, u_re, u_im, aux, AUX_BITS,
                   &e_re, &e_im);
  uint64_t q = ndb_engine_power(u_re, u_im, aux);
  ndb_engine_tail(cfg, state->since_clear, &state->p, &state->reload, e_re, e_im, q, &pass);

  /* weight update and norm */
  int32_t new_re[NDB_ENGINE_MAX_AUX];
  int32_t new_im[NDB_ENGINE_MAX_AUX];
  uint64_t norm = ndb_engine_step(state->wa_re, state->wa_im, u_re, u_im, aux, pass.g_re,
                                  pass.g_im, pass.shift, pass.leak, new_re, new_im);
  pass.norm = norm;

  ndb_engine_record *update = push_record(model);
  update->kind = NDB_ENGINE_UPDATE;
  update->beam = b;
  update->num_aux = aux;
  update->passes = state->passes;
  update->pass = pass;

  if (ndb_engine_guard_trips(norm, cfg->guard)) {
    /* trip: discard, clear, commit wd and swap it live, then freeze */
    clear_wa(state);
    update->tripped = 1;
    state->updates++;
    ndb_engine_record *commit = push_record(model);
    form_commit(model, b, state->wa_re, state->wa_im, commit);
    commit->guard = 1;
    commit->swap = 1;
    commit->passes = state->passes;
    /* The guard commit does not reload the countdown. clear_wa has zeroed it,
       so the first pass after the thaw commits. */
    state->commits++;
    if (!model->traj_per_update) push_traj(model, b, commit);
    state->frozen = 1;
    state->tripped = 1;
    state->trips++;
    state->last_update = 1;
    state->last_tripped = 1;
    return;
  }

  memcpy(state->wa_re, new_re, sizeof(int32_t) * (size_t)aux);
  memcpy(state->wa_im, new_im, sizeof(int32_t) * (size_t)aux);
  memcpy(update->wa_re, new_re, sizeof(int32_t) * (size_t)aux);
  memcpy(update->wa_im, new_im, sizeof(int32_t) * (size_t)aux);
  if (state->since_clear != SINCE_CLEAR_MAX) state->since_clear++;
  state->updates++;
  state->last_update = 1;
  state->last_tripped = 0;
}

void ndb_engine_model_snapshot(ndb_engine_model *model, const int32_t *x_re, const int32_t *x_im) {
  for (int b = 0; b < model->num_beam; b++) {
    if (!model->beam[b].frozen) run_pass(model, b, x_re, x_im);
  }
  model->snapshots++;
}

/* Status */
void ndb_engine_model_status(const ndb_engine_model *model, int beam, ndb_engine_status *status) {
  const beam_state *state = &model->beam[beam];
  status->frozen = state->frozen;
  status->page = state->page;
  status->tripped = state->tripped;
  status->acquiring = state->since_clear < (uint32_t)state->cfg.acq_len;
  status->countdown = state->countdown;
  status->since_clear = state->since_clear;
  status->p = state->p;
  status->reload = state->reload;
  status->updates = state->updates;
  status->commits = state->commits;
  status->trips = state->trips;
}

void ndb_engine_model_wa(const ndb_engine_model *model, int beam, int32_t *re, int32_t *im) {
  memcpy(re, model->beam[beam].wa_re, sizeof model->beam[beam].wa_re);
  memcpy(im, model->beam[beam].wa_im, sizeof model->beam[beam].wa_im);
}

/* Self-check against double precision */
static uint64_t check_state = 0x2545F4914F6CDD1DULL;

static uint32_t check_random(void) {
  check_state ^= check_state << 13;
  check_state ^= check_state >> 7;
  check_state ^= check_state << 17;
  return (uint32_t)(check_state >> 32);
}

static int32_t check_value(int bits) {
  return (int32_t)(check_random() >> (32 - bits)) - (1 << (bits - 1));
}

static int check_recip(int verbose) {
  int failures = 0;
  double worst = 0.0;
  for (uint32_t mant = 1u << 23; mant < (1u << 24); mant += 97) {
    double exact = ldexp(1.0, 47) / (double)mant;
    double error = fabs((double)ndb_engine_recip(mant) - exact);
    if (error > worst) worst = error;
    if (error > 2.0) failures++;
  }
  if (verbose) printf("selfcheck: reciprocal worst error %.3f LSB\n", worst);
  return failures ? 1 : 0;
}

/*
 * Runs random passes with no saturation and compares d, u, e, the wa step
 * and the commit with the same formulas in double precision.
 */
static int check_passes(int verbose) {
  int failures = 0;
  double worst_step = 0.0;
  double worst_commit = 0.0;
  ndb_engine_model *model = ndb_engine_model_new(16, 1);
  ndb_engine_cfg cfg = {0};
  int32_t re[64];
  int32_t im[64];

  for (int trial = 0; trial < 200; trial++) {
    cfg.num_aux = 1 + (int)(check_random() % 63);
    cfg.commit_period = 0;
    cfg.acq_mu = (int)(check_random() % 10);
    cfg.acq_leak = (int)(check_random() % 3) == 0 ? 0 : 4 + (int)(check_random() % 10);
    cfg.trk_mu = cfg.acq_mu;
    cfg.trk_leak = cfg.acq_leak;
    cfg.smooth = (int)(check_random() % 6);
    cfg.acq_len = 1000;
    cfg.delta = (1u << 20) + (check_random() >> 4);
    cfg.guard = 0xFFFFFFFFu;
    ndb_engine_model_reset(model);
    ndb_engine_model_set_cfg(model, 0, &cfg);
    for (int w = 0; w <= cfg.num_aux; w++) {
      for (int k = 0; k < 64; k++) {
        re[k] = check_value(14);
        im[k] = check_value(14);
      }
      ndb_engine_model_write_page(model, 0, 0, w, re, im, 0u);
    }
    ndb_engine_model_event(model, 0, NDB_RUN_THAW, 1, 0);

    for (int pass = 0; pass < 6; pass++) {
      int32_t x_re[64];
      int32_t x_im[64];
      for (int k = 0; k < 64; k++) {
        x_re[k] = check_value(13);
        x_im[k] = check_value(13);
      }
      int32_t wa_re[63];
      int32_t wa_im[63];
      ndb_engine_status before;
      ndb_engine_model_wa(model, 0, wa_re, wa_im);
      ndb_engine_model_status(model, 0, &before);
      ndb_engine_model_snapshot(model, x_re, x_im);

      ndb_engine_record commit;
      ndb_engine_record update;
      ndb_engine_record record;
      int found = 0;
      memset(&commit, 0, sizeof commit);
      memset(&update, 0, sizeof update);
      while (ndb_engine_model_pop(model, &record)) {
        if (record.kind == NDB_ENGINE_COMMIT) {
          commit = record;
          found |= 1;
        }
        if (record.kind == NDB_ENGINE_UPDATE) {
          update = record;
          found |= 2;
        }
      }
      if (found != 3) {
        failures++;
        continue;
      }

      /* double-precision pass */
      int32_t cr[64], ci[64];
      double u_re[63], u_im[63];
      double d_re = 0, d_im = 0, y_re = 0, y_im = 0, q = 0;
      ndb_engine_model_read_page(model, 0, 0, 0, cr, ci);
      for (int k = 0; k < 64; k++) {
        d_re += (double)cr[k] * x_re[k] + (double)ci[k] * x_im[k];
        d_im += (double)cr[k] * x_im[k] - (double)ci[k] * x_re[k];
      }
      d_re /= 32768.0;
      d_im /= 32768.0;
      for (int l = 0; l < cfg.num_aux; l++) {
        double a = 0, b = 0;
        ndb_engine_model_read_page(model, 0, 0, l + 1, cr, ci);
        for (int k = 0; k < 64; k++) {
          a += (double)cr[k] * x_re[k] + (double)ci[k] * x_im[k];
          b += (double)cr[k] * x_im[k] - (double)ci[k] * x_re[k];
        }
        u_re[l] = floor(a / 32768.0 + 0.5);
        u_im[l] = floor(b / 32768.0 + 0.5);
        q += u_re[l] * u_re[l] + u_im[l] * u_im[l];
        y_re += (wa_re[l] * u_re[l] + wa_im[l] * u_im[l]) / 1048576.0;
        y_im += (wa_re[l] * u_im[l] - wa_im[l] * u_re[l]) / 1048576.0;
      }
      double e_re = floor(d_re + 0.5) - y_re;
      double e_im = floor(d_im + 0.5) - y_im;
      if (fabs(e_re - update.pass.e_re) > 1.0 || fabs(e_im - update.pass.e_im) > 1.0) failures++;

      double p = before.reload ? q : (double)update.pass.p;
      double scale = ldexp(1.0, WA_FRAC - update.pass.mu) / (p + (double)cfg.delta);
      double leak = update.pass.leak ? ldexp(1.0, -update.pass.leak) : 0.0;
      for (int l = 0; l < cfg.num_aux; l++) {
        /* u·conj(e) */
        double step_re = scale * (u_re[l] * update.pass.e_re + u_im[l] * update.pass.e_im);
        double step_im = scale * (u_im[l] * update.pass.e_re - u_re[l] * update.pass.e_im);
        double expect_re = wa_re[l] * (1.0 - leak) + step_re;
        double expect_im = wa_im[l] * (1.0 - leak) + step_im;
        double gain_error = (fabs(u_re[l]) + fabs(u_im[l])) * ldexp(1.0, -update.pass.shift);
        double tolerance = 1.5 + gain_error + 1e-6 * (fabs(step_re) + fabs(step_im));
        double error = fmax(fabs(expect_re - update.wa_re[l]), fabs(expect_im - update.wa_im[l]));
        if (error > worst_step) worst_step = error;
        if (error > tolerance) failures++;
      }

      /* commit from the starting wa */
      for (int k = 0; k < 64; k++) {
        double acc_re = 0, acc_im = 0;
        for (int l = 0; l < cfg.num_aux; l++) {
          ndb_engine_model_read_page(model, 0, 0, l + 1, cr, ci);
          acc_re += ((double)cr[k] * wa_re[l] - (double)ci[k] * wa_im[l]) / 1048576.0;
          acc_im += ((double)cr[k] * wa_im[l] + (double)ci[k] * wa_re[l]) / 1048576.0;
        }
        ndb_engine_model_read_page(model, 0, 0, 0, cr, ci);
        double w_re = cr[k] - acc_re;
        double w_im = ci[k] - acc_im;
        if (fabs(w_re) > 32000.0 || fabs(w_im) > 32000.0) continue;
        double error = fmax(fabs(w_re - commit.w_re[k]), fabs(w_im - commit.w_im[k]));
        if (error > worst_commit) worst_commit = error;
        if (error > 1.0) failures++;
      }
    }
  }
  ndb_engine_model_free(model);
  if (verbose) {
    printf("selfcheck: worst wa step error %.3f LSB, worst commit error %.3f LSB\n", worst_step,
           worst_commit);
  }
  return failures;
}

int ndb_engine_model_selfcheck(int verbose) {
  int failures = check_recip(verbose) + check_passes(verbose);
  if (verbose) printf("selfcheck: %d failures\n", failures);
  return failures;
}
