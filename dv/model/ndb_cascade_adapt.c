/* Narmada-DBF reference model, distributed adaptation of a cascade (bit-exact fixed point) */
#include "ndb_cascade_adapt.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define AUX_BITS 24
#define ENTRIES 64
#define PAYLOAD_MASK 0x0FFFFFFFu
#define START_BIT 0x10000000u
#define INDEX_MASK ((1u << NDB_CASCADE_INDEX_BITS) - 1u)
#define APPLIED_MASK 0xFFu
#define SINCE_CLEAR_MAX 0xFFFFFFFFu

typedef struct {
  ndb_engine_cfg cfg;
  int frozen;
  int page;
  int tripped;
  int32_t wa_re[NDB_ENGINE_MAX_AUX];
  int32_t wa_im[NDB_ENGINE_MAX_AUX];
  uint32_t since_clear;
  uint32_t updates;
  uint32_t commits;
  uint32_t trips;
  uint32_t voids;
  uint32_t late;
  uint32_t passes;
  int marked;

  /* pass held until its update record */
  int held;
  int32_t d_re, d_im;
  int32_t u_re[NDB_ENGINE_MAX_AUX];
  int32_t u_im[NDB_ENGINE_MAX_AUX];
  int32_t w_re[ENTRIES];
  int32_t w_im[ENTRIES];

  /* kept by the last chip alone */
  uint64_t p;
  int reload;
  int countdown;
  uint32_t faults;
} beam_state;

typedef struct {
  beam_state beam[NDB_ENGINE_MAX_BEAMS];
  int16_t page_re[NDB_ENGINE_MAX_BEAMS][NDB_ENGINE_PAGES][NDB_ENGINE_PAGE_WORDS][ENTRIES];
  int16_t page_im[NDB_ENGINE_MAX_BEAMS][NDB_ENGINE_PAGES][NDB_ENGINE_PAGE_WORDS][ENTRIES];
  uint64_t offset;
  ndb_engine_queue queue;
} chip_state;

struct ndb_cascade_adapt {
  int chips;
  int num_beam;
  uint64_t snapshots;
  chip_state chip[NDB_CASCADE_ADAPT_MAX_CHIPS];
  ndb_cascade_trace trace[NDB_ENGINE_MAX_BEAMS];
};

static int aux_count(const beam_state *state) {
  int count = state->cfg.num_aux;
  if (count > ENTRIES - 1) count = ENTRIES - 1;
  if (count < 1) count = 1;
  return count;
}

/* Record queue per chip */
static ndb_engine_record *push_record(ndb_cascade_adapt *model, int c) {
  return ndb_engine_queue_push(&model->chip[c].queue, model->snapshots);
}

int ndb_cascade_adapt_pop(ndb_cascade_adapt *model, int c, ndb_engine_record *record) {
  if (c < 0 || c >= model->chips) return 0;
  return ndb_engine_queue_pop(&model->chip[c].queue, record);
}

/* Life cycle */
static void clear_wa(beam_state *state) {
  memset(state->wa_re, 0, sizeof state->wa_re);
  memset(state->wa_im, 0, sizeof state->wa_im);
  state->countdown = 0;
  state->since_clear = 0;
}

ndb_cascade_adapt *ndb_cascade_adapt_new(int chips, int num_beam) {
  if (chips < 1 || chips > NDB_CASCADE_ADAPT_MAX_CHIPS) return NULL;
  if (num_beam < 1 || num_beam > NDB_ENGINE_MAX_BEAMS) return NULL;
  ndb_cascade_adapt *model = calloc(1, sizeof *model);
  if (!model) return NULL;
  model->chips = chips;
  model->num_beam = num_beam;
  for (int c = 0; c < chips; c++) {
    for (int b = 0; b < num_beam; b++) ndb_engine_cfg_reset(&model->chip[c].beam[b].cfg);
  }
  ndb_cascade_adapt_reset(model);
  return model;
}

void ndb_cascade_adapt_free(ndb_cascade_adapt *model) {
  if (!model) return;
  for (int c = 0; c < model->chips; c++) ndb_engine_queue_free(&model->chip[c].queue);
  free(model);
}

void ndb_cascade_adapt_reset(ndb_cascade_adapt *model) {
  for (int c = 0; c < model->chips; c++) {
    chip_state *chip = &model->chip[c];
    for (int b = 0; b < model->num_beam; b++) {
      beam_state *state = &chip->beam[b];
      ndb_engine_cfg cfg = state->cfg;
      memset(state, 0, sizeof *state);
      state->cfg = cfg;
      state->frozen = 1;
      state->reload = 1;
    }
    ndb_engine_queue_clear(&chip->queue);
  }
  memset(model->trace, 0, sizeof model->trace);
  model->snapshots = 0;
}

void ndb_cascade_adapt_set_cfg(ndb_cascade_adapt *model, int c, int beam,
                               const ndb_engine_cfg *cfg) {
  if (c < 0 || c >= model->chips || beam < 0 || beam >= model->num_beam) return;
  model->chip[c].beam[beam].cfg = *cfg;
}

void ndb_cascade_adapt_set_offset(ndb_cascade_adapt *model, int c, uint64_t offset) {
  if (c < 1 || c >= model->chips) return;
  model->chip[c].offset = offset;
}

int ndb_cascade_adapt_write_page(ndb_cascade_adapt *model, int c, int beam, int page, int word,
                                 const int32_t *re, const int32_t *im) {
  if (c < 0 || c >= model->chips || beam < 0 || beam >= model->num_beam) return -1;
  if (page < 0 || page >= NDB_ENGINE_PAGES || word < 0 || word >= NDB_ENGINE_PAGE_WORDS) return -1;
  const beam_state *state = &model->chip[c].beam[beam];
  if (!state->frozen && state->page == page) return 1;
  for (int k = 0; k < ENTRIES; k++) {
    model->chip[c].page_re[beam][page][word][k] = (int16_t)re[k];
    model->chip[c].page_im[beam][page][word][k] = (int16_t)im[k];
  }
  return 0;
}

/* Engine control, as the standalone engine applies it */
void ndb_cascade_adapt_event(ndb_cascade_adapt *model, unsigned chips, int beam, int run,
                             int clear, int page) {
  if (beam < 0 || beam >= model->num_beam) return;
  for (int c = 0; c < model->chips; c++) {
    if (!((chips >> c) & 1u)) continue;
    beam_state *state = &model->chip[c].beam[beam];
    state->page = page & 1;
    if (clear) {
      clear_wa(state);
      state->reload = 1;
      state->marked = 0;
    }
    if (run == NDB_RUN_FREEZE) state->frozen = 1;
    if (run == NDB_RUN_THAW) {
      state->frozen = 0;
      state->tripped = 0;
      state->reload = 1;
    }
  }
}

/*
 * A reset chip loses its held passes and clears wa and the applied count,
 * and marks every beam so that each of its records becomes a trip request.
 * rst_n also leaves every beam frozen on page 0.
 */
void ndb_cascade_adapt_chip_reset(ndb_cascade_adapt *model, int c, int hard) {
  if (c < 0 || c >= model->chips) return;
  for (int b = 0; b < model->num_beam; b++) {
    beam_state *state = &model->chip[c].beam[b];
    state->held = 0;
    clear_wa(state);
    state->p = 0;
    state->reload = 1;
    state->marked = 1;
    if (hard) {
      state->frozen = 1;
      state->page = 0;
      state->tripped = 0;
    }
  }
}

void ndb_cascade_adapt_load_wa(ndb_cascade_adapt *model, int c, int beam, const int32_t *re,
                               const int32_t *im) {
  if (c < 0 || c >= model->chips || beam < 0 || beam >= model->num_beam) return;
  beam_state *state = &model->chip[c].beam[beam];
  for (int l = 0; l < NDB_ENGINE_MAX_AUX; l++) {
    state->wa_re[l] = (int32_t)ndb_engine_sat(re[l], AUX_BITS);
    state->wa_im[l] = (int32_t)ndb_engine_sat(im[l], AUX_BITS);
  }
}

/* Record arithmetic */
static void empty_sums(ndb_contribution *record) {
  record->e_re = record->e_im = 0;
  record->q = 0;
  record->norm = 0;
}

void ndb_cascade_timeout(const ndb_contribution *alone, ndb_contribution *merged) {
  *merged = *alone;
  merged->is_void = 1;
  merged->timeout = 1;
  merged->fault = alone->fault;
  empty_sums(merged);
}

void ndb_cascade_merge(const ndb_contribution *upstream, const ndb_contribution *own,
                       uint32_t hop_offset, ndb_contribution *merged) {
  uint32_t snapshot = (upstream->snapshot - hop_offset) & INDEX_MASK;
  int either_timeout = upstream->timeout || own->timeout;
  int both_pass = !upstream->is_void && !own->is_void;

  /* A trip request wins, then a time-out void, then any disagreement */
  int disagree = upstream->fault || own->fault || snapshot != own->snapshot ||
                 (!either_timeout && (upstream->frozen != own->frozen ||
                                      upstream->is_void != own->is_void ||
                                      (both_pass && ((upstream->applied ^ own->applied) &
                                                     APPLIED_MASK) != 0)));

  *merged = *own;
  merged->timeout = either_timeout;
  merged->fault = disagree;
  merged->is_void = disagree || upstream->is_void || own->is_void;
  if (merged->is_void) {
    empty_sums(merged);
    return;
  }
  merged->e_re = (int32_t)ndb_engine_sat((int64_t)upstream->e_re + own->e_re,
                                         NDB_CASCADE_ERROR_BITS);
  merged->e_im = (int32_t)ndb_engine_sat((int64_t)upstream->e_im + own->e_im,
                                         NDB_CASCADE_ERROR_BITS);
  merged->q = upstream->q + own->q;
  merged->norm = upstream->norm + own->norm;
}

/* Payload words */
static uint32_t low_bits(uint64_t value) { return (uint32_t)(value & PAYLOAD_MASK); }

static int32_t signed28(uint32_t word) {
  uint32_t value = word & PAYLOAD_MASK;
  return (value & 0x08000000u) ? (int32_t)value - (int32_t)0x10000000 : (int32_t)value;
}

void ndb_cascade_pack_contribution(const ndb_contribution *record, uint32_t *words) {
  words[0] = START_BIT | (uint32_t)(record->beam & 3) | (uint32_t)(record->is_void ? 1u << 2 : 0) |
             (uint32_t)(record->frozen ? 1u << 3 : 0) | (uint32_t)(record->timeout ? 1u << 4 : 0) |
             (uint32_t)(record->fault ? 1u << 5 : 0) | ((record->applied & APPLIED_MASK) << 8);
  words[1] = record->snapshot & INDEX_MASK;
  words[2] = (uint32_t)record->e_re & PAYLOAD_MASK;
  words[3] = (uint32_t)record->e_im & PAYLOAD_MASK;
  words[4] = low_bits(record->q);
  words[5] = low_bits(record->q >> 28);
  words[6] = low_bits(record->norm);
  words[7] = low_bits(record->norm >> 28);
}

void ndb_cascade_unpack_contribution(const uint32_t *words, ndb_contribution *record) {
  memset(record, 0, sizeof *record);
  record->beam = (int)(words[0] & 3u);
  record->is_void = (int)((words[0] >> 2) & 1u);
  record->frozen = (int)((words[0] >> 3) & 1u);
  record->timeout = (int)((words[0] >> 4) & 1u);
  record->fault = (int)((words[0] >> 5) & 1u);
  record->applied = (words[0] >> 8) & APPLIED_MASK;
  record->snapshot = words[1] & INDEX_MASK;
  record->e_re = signed28(words[2]);
  record->e_im = signed28(words[3]);
  record->q = (uint64_t)(words[4] & PAYLOAD_MASK) | ((uint64_t)(words[5] & PAYLOAD_MASK) << 28);
  record->norm = (uint64_t)(words[6] & PAYLOAD_MASK) | ((uint64_t)(words[7] & PAYLOAD_MASK) << 28);
}

void ndb_cascade_pack_update(const ndb_update *record, uint32_t apply, uint32_t *words) {
  words[0] = START_BIT | (uint32_t)(record->beam & 3) | (uint32_t)(record->is_void ? 1u << 2 : 0) |
             (uint32_t)(record->trip ? 1u << 3 : 0) | (uint32_t)(record->commit ? 1u << 4 : 0) |
             ((uint32_t)(record->leak & 31) << 5) | ((uint32_t)(record->shift & 63) << 10);
  words[1] = record->snapshot & INDEX_MASK;
  words[2] = apply & INDEX_MASK;
  words[3] = (uint32_t)record->g_re & PAYLOAD_MASK;
  words[4] = (uint32_t)record->g_im & PAYLOAD_MASK;
}

void ndb_cascade_unpack_update(const uint32_t *words, ndb_update *record, uint32_t *apply) {
  memset(record, 0, sizeof *record);
  record->beam = (int)(words[0] & 3u);
  record->is_void = (int)((words[0] >> 2) & 1u);
  record->trip = (int)((words[0] >> 3) & 1u);
  record->commit = (int)((words[0] >> 4) & 1u);
  record->leak = (int)((words[0] >> 5) & 31u);
  record->shift = (int)((words[0] >> 10) & 63u);
  record->snapshot = words[1] & INDEX_MASK;
  if (apply) *apply = words[2] & INDEX_MASK;
  record->g_re = signed28(words[3]);
  record->g_im = signed28(words[4]);
}

/* One chip's pass: its record, and u and the commit held until the update */
static void contribute(ndb_cascade_adapt *model, int c, int b, uint32_t snapshot, int dropped,
                       const int32_t *x_re, const int32_t *x_im, ndb_contribution *record) {
  chip_state *chip = &model->chip[c];
  beam_state *state = &chip->beam[b];
  int aux = aux_count(state);
  const int16_t(*page_re)[ENTRIES] = chip->page_re[b][state->page];
  const int16_t(*page_im)[ENTRIES] = chip->page_im[b][state->page];

  memset(record, 0, sizeof *record);
  record->beam = b;
  record->snapshot = snapshot & INDEX_MASK;
  state->held = 0;

  /* a marked beam sends a trip request instead of any of its records */
  if (state->marked) {
    record->applied = state->since_clear & APPLIED_MASK;
    record->frozen = state->frozen;
    record->is_void = 1;
    record->fault = 1;
    return;
  }
  if (dropped) {
    /* a dropped record carries no state of the beam */
    record->is_void = 1;
    return;
  }
  record->applied = state->since_clear & APPLIED_MASK;
  record->frozen = state->frozen;
  if (state->frozen) {
    record->is_void = 1;
    return;
  }

  state->passes++;
  ndb_engine_weights(page_re, page_im, ENTRIES, aux, state->wa_re, state->wa_im, state->w_re,
                     state->w_im);
  ndb_engine_project(page_re[0], page_im[0], ENTRIES, x_re, x_im, &state->d_re, &state->d_im);
  for (int l = 1; l <= aux; l++) {
    ndb_engine_project(page_re[l], page_im[l], ENTRIES, x_re, x_im, &state->u_re[l - 1],
                       &state->u_im[l - 1]);
  }
  ndb_engine_error(state->d_re, state->d_im, state->wa_re, state->wa_im, state->u_re, state->u_im,
                   aux, NDB_CASCADE_ERROR_BITS, &record->e_re, &record->e_im);
  record->q = ndb_engine_power(state->u_re, state->u_im, aux);
  record->norm = ndb_engine_power(state->wa_re, state->wa_im, aux);
  state->held = 1;
}

/*
 * The last chip's decision on its merged record. The arithmetic is the
 * standalone tail on the summed error and power. The guard tests the summed
 * norm of the weights the pass started with.
 */
static void decide(ndb_cascade_adapt *model, int b, const ndb_contribution *merged,
                   ndb_update *update, ndb_engine_pass *pass) {
  beam_state *state = &model->chip[model->chips - 1].beam[b];
  const ndb_engine_cfg *cfg = &state->cfg;

  memset(update, 0, sizeof *update);
  memset(pass, 0, sizeof *pass);
  update->beam = b;
  update->snapshot = merged->snapshot;
  if (merged->fault) {
    update->trip = 1;
    update->fault = 1;
    state->faults++;
    return;
  }
  if (merged->is_void) {
    update->is_void = 1;
    return;
  }

  int32_t e_re = (int32_t)ndb_engine_sat(merged->e_re, AUX_BITS);
  int32_t e_im = (int32_t)ndb_engine_sat(merged->e_im, AUX_BITS);
  ndb_engine_tail(cfg, state->since_clear, &state->p, &state->reload, e_re, e_im, merged->q, pass);
  pass->d_re = state->d_re;
  pass->d_im = state->d_im;
  pass->norm = merged->norm;

  if (ndb_engine_guard_trips(merged->norm, cfg->guard)) {
    update->trip = 1;
    return;
  }
  update->commit = ndb_engine_commit_due(&state->countdown, cfg->commit_period);
  update->g_re = pass->g_re;
  update->g_im = pass->g_im;
  update->shift = pass->shift;
  update->leak = pass->leak;
}

/* One chip's write-back at the apply index */
static void apply(ndb_cascade_adapt *model, int c, int b, const ndb_update *update,
                  const ndb_engine_pass *decision) {
  chip_state *chip = &model->chip[c];
  beam_state *state = &chip->beam[b];
  int aux = aux_count(state);
  int held = state->held;
  state->held = 0;

  if (update->is_void) {
    state->voids++;
    return;
  }

  ndb_engine_pass pass = *decision;
  if (c != model->chips - 1) {
    memset(&pass, 0, sizeof pass);
    pass.g_re = update->g_re;
    pass.g_im = update->g_im;
    pass.shift = update->shift;
    pass.leak = update->leak;
  }
  pass.d_re = state->d_re;
  pass.d_im = state->d_im;

  if (update->trip && state->frozen) {
    /* a frozen beam's shadow is firmware's: clear and count the trip, no guard commit */
    clear_wa(state);
    state->trips++;
    state->tripped = 1;
    state->marked = 0;
    return;
  }

  if (update->trip) {
    /*
     * clear, commit wd_c and swap it live, then freeze. The trip counts an
     * update, reported with wa = 0, only for a held pass that it discards.
     */
    if (held) {
      ndb_engine_record *record = push_record(model, c);
      record->kind = NDB_ENGINE_UPDATE;
      record->beam = b;
      record->num_aux = aux;
      record->tripped = 1;
      record->passes = state->passes;
      record->pass = pass;
      state->updates++;
    }
    clear_wa(state);
    ndb_engine_record *commit = push_record(model, c);
    ndb_engine_weights(chip->page_re[b][state->page], chip->page_im[b][state->page], ENTRIES, aux,
                       state->wa_re, state->wa_im, commit->w_re, commit->w_im);
    commit->kind = NDB_ENGINE_COMMIT;
    commit->beam = b;
    commit->num_aux = aux;
    commit->guard = 1;
    commit->swap = 1;
    commit->passes = state->passes;
    state->commits++;
    state->trips++;
    state->frozen = 1;
    state->tripped = 1;
    state->marked = 0;
    return;
  }

  /* a merged record is void whenever one of its chips had no pass */
  if (!held) {
    fprintf(stderr, "ndb_cascade_adapt: update of beam %d on chip %d without a pass\n", b, c);
    abort();
  }

  if (update->commit) {
    ndb_engine_record *commit = push_record(model, c);
    memcpy(commit->w_re, state->w_re, sizeof commit->w_re);
    memcpy(commit->w_im, state->w_im, sizeof commit->w_im);
    commit->kind = NDB_ENGINE_COMMIT;
    commit->beam = b;
    commit->num_aux = aux;
    commit->swap = 1;
    commit->passes = state->passes;
    state->commits++;
  }

  int32_t new_re[NDB_ENGINE_MAX_AUX];
  int32_t new_im[NDB_ENGINE_MAX_AUX];
  ndb_engine_step(state->wa_re, state->wa_im, state->u_re, state->u_im, aux, update->g_re,
                  update->g_im, update->shift, update->leak, new_re, new_im);
  memcpy(state->wa_re, new_re, sizeof(int32_t) * (size_t)aux);
  memcpy(state->wa_im, new_im, sizeof(int32_t) * (size_t)aux);
  if (state->since_clear != SINCE_CLEAR_MAX) state->since_clear++;
  state->updates++;

  ndb_engine_record *record = push_record(model, c);
  record->kind = NDB_ENGINE_UPDATE;
  record->beam = b;
  record->num_aux = aux;
  record->passes = state->passes;
  record->pass = pass;
  memcpy(record->wa_re, new_re, sizeof(int32_t) * (size_t)aux);
  memcpy(record->wa_im, new_im, sizeof(int32_t) * (size_t)aux);
}

/*
 * A stale trip request that a merge pops alone between snapshots. The last
 * chip decides a trip with the cascade fault, and every chip applies it
 * whether or not it holds a pass of the beam.
 */
void ndb_cascade_adapt_stale_trip(ndb_cascade_adapt *model, int beam) {
  ndb_contribution request;
  ndb_update update;
  ndb_engine_pass decision;
  if (beam < 0 || beam >= model->num_beam) return;
  memset(&request, 0, sizeof request);
  request.beam = beam;
  request.is_void = 1;
  request.fault = 1;
  decide(model, beam, &request, &update, &decision);
  for (int c = 0; c < model->chips; c++) apply(model, c, beam, &update, &decision);
}

/*
 * A TRIP update record taken between snapshots on the chips of a mask, as
 * the merge forms it from a stale trip request. No chip holds a pass then,
 * and the last chip decided it on a trip request.
 */
void ndb_cascade_adapt_trip(ndb_cascade_adapt *model, unsigned chips, int beam) {
  ndb_update update;
  ndb_engine_pass none;
  int last = model->chips - 1;
  if (beam < 0 || beam >= model->num_beam) return;
  memset(&update, 0, sizeof update);
  memset(&none, 0, sizeof none);
  update.beam = beam;
  update.trip = 1;
  update.fault = 1;
  if ((chips >> last) & 1u) model->chip[last].beam[beam].faults++;
  for (int c = 0; c < model->chips; c++) {
    if ((chips >> c) & 1u) apply(model, c, beam, &update, &none);
  }
}

/* Snapshot */
void ndb_cascade_adapt_snapshot(ndb_cascade_adapt *model, uint64_t index,
                                const int32_t *const *x_re, const int32_t *const *x_im,
                                const ndb_cascade_faults *faults) {
  static const ndb_cascade_faults none;
  uint64_t own_index[NDB_CASCADE_ADAPT_MAX_CHIPS];
  int last = model->chips - 1;
  if (!faults) faults = &none;

  own_index[0] = index;
  for (int c = 1; c < model->chips; c++) own_index[c] = own_index[c - 1] - model->chip[c].offset;

  for (int b = 0; b < model->num_beam; b++) {
    ndb_cascade_trace *trace = &model->trace[b];
    memset(trace, 0, sizeof *trace);

    /* contributions */
    for (int c = 0; c < model->chips; c++) {
      if ((faults->absent >> c) & 1u) continue;
      uint32_t snapshot = (uint32_t)own_index[c];
      if ((faults->index_error[b] >> c) & 1u) snapshot += 2;
      contribute(model, c, b, snapshot, (int)((faults->dropped >> c) & 1u), x_re[c], x_im[c],
                 &trace->own[c]);
    }

    /* merges down the chain */
    trace->merged[0] = trace->own[0];
    for (int c = 1; c < model->chips; c++) {
      if ((faults->absent >> c) & 1u) continue;
      if (((faults->absent >> (c - 1)) & 1u) || ((faults->timeout[b] >> c) & 1u)) {
        ndb_cascade_timeout(&trace->own[c], &trace->merged[c]);
      } else {
        ndb_cascade_merge(&trace->merged[c - 1], &trace->own[c], (uint32_t)model->chip[c].offset,
                          &trace->merged[c]);
      }
    }

    /*
     * decision, then the write-back on every chip that the update record
     * reaches. A chip cut off by an absent one gives its held pass up.
     */
    if (!((faults->absent >> last) & 1u)) {
      decide(model, b, &trace->merged[last], &trace->update, &trace->decision);
    }
    for (int c = 0; c < model->chips; c++) {
      beam_state *state = &model->chip[c].beam[b];
      if ((faults->absent >> c) & 1u) continue;
      if ((faults->absent >> c) != 0) {
        if (state->held) state->late++;
        state->held = 0;
        continue;
      }
      if ((faults->late[b] >> c) & 1u) {
        state->held = 0;
        state->late++;
        continue;
      }
      apply(model, c, b, &trace->update, &trace->decision);
      trace->applied[c] = 1;
    }
  }
  model->snapshots++;
}

/* Status */
void ndb_cascade_adapt_trace(const ndb_cascade_adapt *model, int beam, ndb_cascade_trace *trace) {
  *trace = model->trace[beam];
}

void ndb_cascade_adapt_status(const ndb_cascade_adapt *model, int c, int beam,
                              ndb_cascade_status *status) {
  const beam_state *state = &model->chip[c].beam[beam];
  memset(status, 0, sizeof *status);
  status->frozen = state->frozen;
  status->page = state->page;
  status->tripped = state->tripped;
  status->applied = state->since_clear;
  status->updates = state->updates;
  status->commits = state->commits;
  status->trips = state->trips;
  status->voids = state->voids;
  status->late = state->late;
  status->faults = state->faults;
  status->marked = state->marked;
  status->acquiring = state->since_clear < (uint32_t)state->cfg.acq_len;
  status->countdown = state->countdown;
  status->p = state->p;
  status->reload = state->reload;
}

void ndb_cascade_adapt_wa(const ndb_cascade_adapt *model, int c, int beam, int32_t *re,
                          int32_t *im) {
  memcpy(re, model->chip[c].beam[beam].wa_re, sizeof model->chip[c].beam[beam].wa_re);
  memcpy(im, model->chip[c].beam[beam].wa_im, sizeof model->chip[c].beam[beam].wa_im);
}
