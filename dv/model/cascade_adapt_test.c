/* Distributed adaptation checks of the cascade model */
#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_cascade_adapt.h"
#include "ndb_cascade_scene.h"
#include "ndb_engine_model.h"

#define BEAMS 4
#define ENTRIES 64
#define ALL_CHIPS 0xFu
#define GUARD_OFF 0xFFFFFFFFu
#define GUARD_LATER 20000

typedef double complex cplx;

static uint64_t rng_state = 0x9E3779B97F4A7C15ull;
static int failures;

static uint64_t next_random(void) {
  uint64_t x = rng_state += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static int uniform(int low, int high) {
  return low + (int)(next_random() % (uint64_t)(high - low + 1));
}

static int32_t draw_bits(int bits) {
  return (int32_t)(next_random() >> (64 - bits)) - (1 << (bits - 1));
}

static void fail(const char *test, const char *what, long long a, long long b) {
  if (failures < 40) fprintf(stderr, "cascade_adapt_test: %s: %s: %lld against %lld\n", test, what, a, b);
  failures++;
}

static void check(const char *test, const char *what, long long got, long long want) {
  if (got != want) fail(test, what, got, want);
}

/* Random stimulus */
static void random_word(int32_t *re, int32_t *im) {
  int bits = uniform(1, 16);
  for (int k = 0; k < ENTRIES; k++) {
    re[k] = draw_bits(bits);
    im[k] = draw_bits(bits);
  }
}

static void random_snapshot(int32_t *re, int32_t *im) {
  int bits = uniform(1, 16);
  for (int k = 0; k < ENTRIES; k++) {
    re[k] = draw_bits(bits);
    im[k] = draw_bits(bits);
  }
}

static void random_cfg(ndb_engine_cfg *cfg, uint32_t guard) {
  memset(cfg, 0, sizeof *cfg);
  cfg->num_aux = uniform(1, 63);
  cfg->commit_period = uniform(0, 4);
  cfg->auto_swap = 1;
  cfg->acq_mu = uniform(0, 9);
  cfg->acq_leak = uniform(0, 2) ? uniform(1, 12) : 0;
  cfg->trk_mu = uniform(0, 12);
  cfg->trk_leak = uniform(0, 1) ? uniform(1, 14) : 0;
  cfg->smooth = uniform(0, 6);
  cfg->acq_len = uniform(0, 40);
  cfg->delta = uniform(0, 3) ? (1u << 20) + (uint32_t)(next_random() >> 40) : (uint32_t)uniform(0, 1 << 21);
  cfg->guard = guard;
}

static uint64_t norm_of(const int32_t *re, const int32_t *im, int count) {
  uint64_t sum = 0;
  for (int l = 0; l < count; l++) {
    sum += (uint64_t)((int64_t)re[l] * re[l]) + (uint64_t)((int64_t)im[l] * im[l]);
  }
  return sum;
}

/* Records of a chain against those of a standalone engine */
static int same_pass(const ndb_engine_pass *a, const ndb_engine_pass *b) {
  return a->d_re == b->d_re && a->d_im == b->d_im && a->e_re == b->e_re && a->e_im == b->e_im &&
         a->q == b->q && a->p == b->p && a->denom == b->denom && a->nz == b->nz &&
         a->mant == b->mant && a->recip == b->recip && a->g_re == b->g_re &&
         a->g_im == b->g_im && a->mu == b->mu && a->leak == b->leak && a->shift == b->shift;
}

static int compare_records(const char *test, ndb_engine_model *alone, ndb_cascade_adapt *chain,
                           const uint64_t *start_norm, long *compared) {
  ndb_engine_record want;
  ndb_engine_record got;
  int before = failures;
  while (ndb_engine_model_pop(alone, &want)) {
    if (want.kind == NDB_ENGINE_TRAJ) continue;
    if (!ndb_cascade_adapt_pop(chain, 0, &got)) {
      fail(test, "record missing from the chain, kind", want.kind, -1);
      continue;
    }
    (*compared)++;
    check(test, "record kind", got.kind, want.kind);
    check(test, "record beam", got.beam, want.beam);
    check(test, "passes", got.passes, want.passes);
    check(test, "tripped", got.tripped, want.tripped);
    check(test, "guard commit", got.guard, want.guard);
    if (want.kind == NDB_ENGINE_COMMIT) {
      check(test, "commit swaps", got.swap, 1);
      for (int k = 0; k < ENTRIES; k++) {
        check(test, "commit w re", got.w_re[k], want.w_re[k]);
        check(test, "commit w im", got.w_im[k], want.w_im[k]);
      }
      continue;
    }
    for (int l = 0; l < want.num_aux; l++) {
      check(test, "wa re", got.wa_re[l], want.wa_re[l]);
      check(test, "wa im", got.wa_im[l], want.wa_im[l]);
    }
    if (!same_pass(&got.pass, &want.pass)) fail(test, "pass values of beam", want.beam, -1);
    check(test, "guard operand is the starting norm", (long long)got.pass.norm,
          (long long)start_norm[want.beam]);
  }
  while (ndb_cascade_adapt_pop(chain, 0, &got)) fail(test, "record the engine did not make", got.kind, -1);
  return failures == before;
}

static void compare_status(const char *test, ndb_engine_model *alone, ndb_cascade_adapt *chain) {
  for (int b = 0; b < BEAMS; b++) {
    ndb_engine_status want;
    ndb_cascade_status got;
    ndb_engine_model_status(alone, b, &want);
    ndb_cascade_adapt_status(chain, 0, b, &got);
    check(test, "frozen", got.frozen, want.frozen);
    check(test, "page", got.page, want.page);
    check(test, "tripped", got.tripped, want.tripped);
    check(test, "countdown", got.countdown, want.countdown);
    check(test, "p", (long long)got.p, (long long)want.p);
    check(test, "reload", got.reload, want.reload);
    check(test, "updates since clear", got.applied, want.since_clear);
    check(test, "updates", got.updates, want.updates);
    check(test, "commits", got.commits, want.commits);
  }
}

/*
 * One chip in the last role against the standalone engine on the same
 * snapshots, events and drops, with the guard off.
 */
static int test_standalone(char *detail, size_t size) {
  const char *name = "standalone_equivalence";
  ndb_engine_model *alone = ndb_engine_model_new(16, BEAMS);
  ndb_cascade_adapt *chain = ndb_cascade_adapt_new(1, BEAMS);
  int32_t re[ENTRIES], im[ENTRIES];
  const int32_t *x_re[1] = {re};
  const int32_t *x_im[1] = {im};
  uint64_t start_norm[BEAMS];
  int aux[BEAMS] = {63, 63, 63, 63};
  long compared = 0, drops = 0, frozen_voids = 0, saturated = 0, leaking = 0, commits = 0;
  uint64_t index = 1000;
  int before = failures;

  /*
   * On page 1, wd is 8192 times the first column of B, whose entries are
   * tiny, so wa_1 saturates there. Taken to page 0 without clear-wa, it then
   * saturates e on a snapshot that matches page 0's first column of beam 0.
   */
  int32_t aligned_re[ENTRIES], aligned_im[ENTRIES];
  for (int b = 0; b < BEAMS; b++) {
    for (int page = 0; page < 2; page++) {
      int32_t column_re[ENTRIES], column_im[ENTRIES];
      for (int word = 63; word >= 0; word--) {
        random_word(re, im);
        for (int k = 0; k < ENTRIES; k++) {
          if (page == 1 && word > 0) {
            re[k] = draw_bits(word == 1 ? 2 : 1);
            im[k] = draw_bits(word == 1 ? 2 : 1);
          }
          if (page == 1 && word == 0) {
            re[k] = 8192 * column_re[k];
            im[k] = 8192 * column_im[k];
          }
          if (page == 0 && word == 1) {
            re[k] = draw_bits(16);
            im[k] = draw_bits(16);
          }
        }
        if (word == 1) {
          memcpy(column_re, re, sizeof column_re);
          memcpy(column_im, im, sizeof column_im);
          if (b == 0 && page == 0) {
            memcpy(aligned_re, re, sizeof aligned_re);
            memcpy(aligned_im, im, sizeof aligned_im);
          }
        }
        ndb_engine_model_write_page(alone, b, page, word, re, im, 0u);
        ndb_cascade_adapt_write_page(chain, 0, b, page, word, re, im);
      }
    }
  }

  for (int phase = 0; phase < 18; phase++) {
    /* the last two phases train on page 1 and then go to page 0 at full scale */
    int saturating = phase >= 16;
    for (int b = 0; b < BEAMS; b++) {
      ndb_engine_cfg cfg;
      random_cfg(&cfg, GUARD_OFF);
      if (saturating) {
        cfg.acq_mu = cfg.trk_mu = 0;
        cfg.acq_leak = cfg.trk_leak = 0;
      }
      aux[b] = cfg.num_aux;
      ndb_engine_model_set_cfg(alone, b, &cfg);
      ndb_cascade_adapt_set_cfg(chain, 0, b, &cfg);
      int clear = uniform(0, 1), page = uniform(0, 1);
      if (saturating) clear = page = 1;
      ndb_engine_model_event(alone, b, NDB_RUN_THAW, clear, page);
      ndb_cascade_adapt_event(chain, 1u, b, NDB_RUN_THAW, clear, page);
    }
    for (int n = 0; n < 80; n++) {
      if (saturating && n == 20) {
        for (int b = 0; b < BEAMS; b++) {
          ndb_engine_model_event(alone, b, NDB_RUN_KEEP, 0, 0);
          ndb_cascade_adapt_event(chain, 1u, b, NDB_RUN_KEEP, 0, 0);
        }
      } else if (!saturating && uniform(0, 7) == 0) {
        int b = uniform(0, BEAMS - 1), run = uniform(0, 2), clear = uniform(0, 3) == 0;
        int page = uniform(0, 1);
        ndb_engine_model_event(alone, b, run, clear, page);
        ndb_cascade_adapt_event(chain, 1u, b, run, clear, page);
      }
      random_snapshot(re, im);
      if (saturating) {
        for (int k = 0; k < ENTRIES; k++) {
          re[k] = n == 20 ? aligned_re[k] : draw_bits(16);
          im[k] = n == 20 ? aligned_im[k] : draw_bits(16);
        }
      }
      ndb_cascade_faults faults;
      memset(&faults, 0, sizeof faults);
      faults.dropped = !saturating && uniform(0, 11) == 0;

      for (int b = 0; b < BEAMS; b++) {
        int32_t wa_re[NDB_ENGINE_MAX_AUX], wa_im[NDB_ENGINE_MAX_AUX];
        ndb_engine_model_wa(alone, b, wa_re, wa_im);
        start_norm[b] = norm_of(wa_re, wa_im, aux[b]);
      }
      if (!faults.dropped) ndb_engine_model_snapshot(alone, re, im);
      ndb_cascade_adapt_snapshot(chain, index, x_re, x_im, &faults);
      index += 512;
      drops += faults.dropped;

      for (int b = 0; b < BEAMS; b++) {
        ndb_cascade_trace trace;
        ndb_cascade_adapt_trace(chain, b, &trace);
        if (trace.own[0].frozen) frozen_voids++;
        if (trace.update.is_void) continue;
        int32_t e = trace.decision.e_re;
        if (e == 8388607 || e == -8388608) saturated++;
        if (trace.update.leak) leaking++;
        commits += trace.update.commit;
        if (trace.update.trip) fail(name, "trip with the guard off, beam", b, -1);
      }
      compare_records(name, alone, chain, start_norm, &compared);
      compare_status(name, alone, chain);
      if (failures - before > 20) break;
    }
  }

  snprintf(detail, size,
           "%ld records bit-exact, %ld commits, %ld dropped snapshots, %ld frozen voids, %ld "
           "updates with e saturated, %ld with leakage",
           compared, commits, drops, frozen_voids, saturated, leaking);
  if (compared < 5000) fail(name, "records compared", compared, 5000);
  if (commits < 200) fail(name, "commits", commits, 200);
  if (!drops || !frozen_voids || !saturated || !leaking) fail(name, "a case was not reached", 0, 1);
  ndb_engine_model_free(alone);
  ndb_cascade_adapt_free(chain);
  return failures == before;
}

/*
 * The guard of a cascade role tests the norm the pass started with, so one
 * chip trips one update after a standalone engine, on the norm the engine
 * tested.
 */
static int test_guard_later(char *detail, size_t size) {
  const char *name = "guard_one_update_later";
  ndb_engine_model *tripping = ndb_engine_model_new(16, 1);
  ndb_engine_model *free_running = ndb_engine_model_new(16, 1);
  ndb_cascade_adapt *chain = ndb_cascade_adapt_new(1, 1);
  int32_t re[ENTRIES], im[ENTRIES], page_re[ENTRIES], page_im[ENTRIES];
  const int32_t *x_re[1] = {re};
  const int32_t *x_im[1] = {im};
  ndb_engine_cfg cfg;
  int before = failures;
  int trip_pass = -1;
  uint64_t trip_norm = 0;

  memset(&cfg, 0, sizeof cfg);
  cfg.num_aux = 56;
  cfg.acq_mu = 0;
  cfg.trk_mu = 0;
  cfg.smooth = 4;
  cfg.acq_len = 1000;
  cfg.delta = 1u << 20;
  cfg.guard = GUARD_LATER;
  for (int word = 0; word < 64; word++) {
    for (int k = 0; k < ENTRIES; k++) {
      re[k] = draw_bits(15);
      im[k] = draw_bits(15);
    }
    if (word == 0) {
      memcpy(page_re, re, sizeof page_re);
      memcpy(page_im, im, sizeof page_im);
    }
    ndb_engine_model_write_page(tripping, 0, 0, word, re, im, 0u);
    ndb_engine_model_write_page(free_running, 0, 0, word, re, im, 0u);
    ndb_cascade_adapt_write_page(chain, 0, 0, 0, word, re, im);
  }
  ndb_engine_model_set_cfg(tripping, 0, &cfg);
  ndb_cascade_adapt_set_cfg(chain, 0, 0, &cfg);
  cfg.guard = GUARD_OFF;
  ndb_engine_model_set_cfg(free_running, 0, &cfg);
  ndb_engine_model_event(tripping, 0, NDB_RUN_THAW, 1, 0);
  ndb_engine_model_event(free_running, 0, NDB_RUN_THAW, 1, 0);
  ndb_cascade_adapt_event(chain, 1u, 0, NDB_RUN_THAW, 1, 0);

  for (int n = 0; n < 400 && trip_pass < 0; n++) {
    for (int k = 0; k < ENTRIES; k++) {
      re[k] = draw_bits(14);
      im[k] = draw_bits(14);
    }
    int32_t wa_re[NDB_ENGINE_MAX_AUX], wa_im[NDB_ENGINE_MAX_AUX];
    uint64_t start_norm[1];
    ndb_engine_model_wa(free_running, 0, wa_re, wa_im);
    start_norm[0] = norm_of(wa_re, wa_im, cfg.num_aux);
    ndb_engine_model_snapshot(tripping, re, im);
    ndb_engine_model_snapshot(free_running, re, im);
    ndb_cascade_adapt_snapshot(chain, 4096u * (uint64_t)n, x_re, x_im, NULL);

    ndb_engine_record record;
    while (ndb_engine_model_pop(tripping, &record)) {
      if (record.kind == NDB_ENGINE_UPDATE && record.tripped) {
        trip_pass = n;
        trip_norm = record.pass.norm;
      }
    }
    ndb_cascade_trace trace;
    ndb_cascade_adapt_trace(chain, 0, &trace);
    if (trace.update.trip) fail(name, "chain tripped on snapshot", n, -1);
    long dummy = 0;
    compare_records(name, free_running, chain, start_norm, &dummy);
  }
  if (trip_pass < 0) {
    fail(name, "standalone engine never tripped", 0, 1);
    snprintf(detail, size, "no trip");
    return 0;
  }

  /* the next snapshot trips the chain on the norm the engine tested */
  for (int k = 0; k < ENTRIES; k++) {
    re[k] = draw_bits(14);
    im[k] = draw_bits(14);
  }
  ndb_cascade_adapt_snapshot(chain, 4096u * (uint64_t)(trip_pass + 1), x_re, x_im, NULL);
  ndb_cascade_trace trace;
  ndb_cascade_adapt_trace(chain, 0, &trace);
  check(name, "trip one update later", trace.update.trip, 1);
  check(name, "guard trip is no fault", trace.update.fault, 0);
  check(name, "summed norm tested", (long long)trace.merged[0].norm, (long long)trip_norm);
  check(name, "guard operand over the limit", (long long)(trip_norm >> 24) > GUARD_LATER, 1);

  ndb_engine_record record;
  int updates = 0, guard_commits = 0;
  while (ndb_cascade_adapt_pop(chain, 0, &record)) {
    if (record.kind == NDB_ENGINE_UPDATE) {
      updates++;
      check(name, "tripping update flagged", record.tripped, 1);
      check(name, "tripping update wa", (long long)norm_of(record.wa_re, record.wa_im, 56), 0);
    } else {
      guard_commits += record.guard;
      check(name, "guard commit swaps", record.swap, 1);
      for (int k = 0; k < ENTRIES; k++) {
        check(name, "guard commit w = wd re", record.w_re[k], page_re[k]);
        check(name, "guard commit w = wd im", record.w_im[k], page_im[k]);
      }
    }
  }
  check(name, "one update on the trip", updates, 1);
  check(name, "one guard commit", guard_commits, 1);
  ndb_cascade_status status;
  ndb_cascade_adapt_status(chain, 0, 0, &status);
  check(name, "frozen after the trip", status.frozen, 1);
  check(name, "tripped after the trip", status.tripped, 1);

  snprintf(detail, size, "engine tripped on update %d with norm %llu (limit %d x 2^24), one chip "
           "on update %d with the same norm", trip_pass + 1, (unsigned long long)trip_norm,
           GUARD_LATER, trip_pass + 2);
  ndb_engine_model_free(tripping);
  ndb_engine_model_free(free_running);
  ndb_cascade_adapt_free(chain);
  return failures == before;
}

/* Pages of random words, the same kind on every chip */
static void random_pages(ndb_cascade_adapt *model, int chips, int beams,
                         int32_t wd[][BEAMS][2][ENTRIES]) {
  int32_t re[ENTRIES], im[ENTRIES];
  for (int c = 0; c < chips; c++) {
    for (int b = 0; b < beams; b++) {
      for (int word = 0; word < 64; word++) {
        for (int k = 0; k < ENTRIES; k++) {
          re[k] = draw_bits(15);
          im[k] = draw_bits(15);
        }
        if (word == 0 && wd) {
          memcpy(wd[c][b][0], re, sizeof re);
          memcpy(wd[c][b][1], im, sizeof im);
        }
        ndb_cascade_adapt_write_page(model, c, b, 0, word, re, im);
      }
    }
  }
}

static void set_all_cfg(ndb_cascade_adapt *model, int chips, int beams, const ndb_engine_cfg *cfg) {
  for (int c = 0; c < chips; c++)
    for (int b = 0; b < beams; b++) ndb_cascade_adapt_set_cfg(model, c, b, cfg);
}

static void working_cfg(ndb_engine_cfg *cfg) {
  memset(cfg, 0, sizeof *cfg);
  cfg->num_aux = 56;
  cfg->commit_period = 3;
  cfg->auto_swap = 1;
  cfg->acq_mu = 3;
  cfg->acq_leak = 6;
  cfg->trk_mu = 7;
  cfg->smooth = 4;
  cfg->acq_len = 16;
  cfg->delta = 1u << 20;
  cfg->guard = 1u << 20;
}

/* Snapshots of random chips, 13 bits */
typedef struct {
  int32_t re[NDB_CASCADE_ADAPT_MAX_CHIPS][ENTRIES];
  int32_t im[NDB_CASCADE_ADAPT_MAX_CHIPS][ENTRIES];
  const int32_t *re_ptr[NDB_CASCADE_ADAPT_MAX_CHIPS];
  const int32_t *im_ptr[NDB_CASCADE_ADAPT_MAX_CHIPS];
} snap_t;

static void random_array_snapshot(snap_t *snap, int chips) {
  for (int c = 0; c < chips; c++) {
    for (int k = 0; k < ENTRIES; k++) {
      snap->re[c][k] = draw_bits(13);
      snap->im[c][k] = draw_bits(13);
    }
    snap->re_ptr[c] = snap->re[c];
    snap->im_ptr[c] = snap->im[c];
  }
}

/* Guard on the summed norm: each chip alone is under the limit, the sum is over it */
static int guard_sum_case(const char *name, double share, int expect_trip, uint64_t *sum_out) {
  const int chips = 2;
  const uint32_t limit = 1000;
  static int32_t wd[NDB_CASCADE_ADAPT_MAX_CHIPS][BEAMS][2][ENTRIES];
  ndb_cascade_adapt *model = ndb_cascade_adapt_new(chips, 1);
  ndb_engine_cfg cfg;
  snap_t snap;
  int32_t wa_re[NDB_ENGINE_MAX_AUX], wa_im[NDB_ENGINE_MAX_AUX];
  uint64_t norm[2], sum = 0;
  int tripped = 0;

  working_cfg(&cfg);
  cfg.guard = limit;
  set_all_cfg(model, chips, 1, &cfg);
  random_pages(model, chips, 1, wd);
  ndb_cascade_adapt_event(model, ALL_CHIPS, 0, NDB_RUN_THAW, 1, 0);

  /* equal entries, so that each norm is share x (limit + 1) x 2^24 */
  double entry = sqrt(share * (limit + 1) * 16777216.0 / (2.0 * cfg.num_aux));
  for (int c = 0; c < chips; c++) {
    for (int l = 0; l < NDB_ENGINE_MAX_AUX; l++) {
      wa_re[l] = l < cfg.num_aux ? (int32_t)entry : 0;
      wa_im[l] = l < cfg.num_aux ? -(int32_t)entry : 0;
    }
    ndb_cascade_adapt_load_wa(model, c, 0, wa_re, wa_im);
    norm[c] = norm_of(wa_re, wa_im, cfg.num_aux);
    sum += norm[c];
    if ((norm[c] >> 24) > limit) fail(name, "one chip alone over the limit", (long long)norm[c], -1);
  }
  if (((sum >> 24) > limit) != expect_trip) fail(name, "summed norm on the wrong side", (long long)sum, limit);

  random_array_snapshot(&snap, chips);
  ndb_cascade_adapt_snapshot(model, 77777, snap.re_ptr, snap.im_ptr, NULL);
  ndb_cascade_trace trace;
  ndb_cascade_adapt_trace(model, 0, &trace);
  check(name, "merged norm", (long long)trace.merged[1].norm, (long long)sum);
  check(name, "first chip's norm", (long long)trace.own[0].norm, (long long)norm[0]);
  check(name, "trip", trace.update.trip, expect_trip);
  tripped = trace.update.trip;

  for (int c = 0; c < chips; c++) {
    ndb_cascade_status status;
    ndb_engine_record record;
    int guard_commits = 0;
    ndb_cascade_adapt_status(model, c, 0, &status);
    ndb_cascade_adapt_wa(model, c, 0, wa_re, wa_im);
    check(name, "frozen", status.frozen, expect_trip);
    check(name, "tripped", status.tripped, expect_trip);
    if (expect_trip) check(name, "wa cleared", (long long)norm_of(wa_re, wa_im, 63), 0);
    if (!expect_trip) check(name, "wa moved", norm_of(wa_re, wa_im, 63) != norm[c], 1);
    while (ndb_cascade_adapt_pop(model, c, &record)) {
      if (record.kind != NDB_ENGINE_COMMIT) continue;
      if (!record.guard) continue;
      guard_commits++;
      for (int k = 0; k < ENTRIES; k++) {
        check(name, "guard commit w = wd_c re", record.w_re[k], wd[c][0][0][k]);
        check(name, "guard commit w = wd_c im", record.w_im[k], wd[c][0][1][k]);
      }
    }
    check(name, "guard commits", guard_commits, expect_trip);
  }
  *sum_out = sum;
  ndb_cascade_adapt_free(model);
  return tripped;
}

static int test_guard_sum(char *detail, size_t size) {
  const char *name = "guard_summed_norm";
  int before = failures;
  uint64_t over = 0, under = 0;
  guard_sum_case(name, 0.6, 1, &over);
  guard_sum_case(name, 0.45, 0, &under);
  snprintf(detail, size,
           "two chips at 0.6 of the limit each trip every chip (sum %llu x 2^-24 = %llu > 1000), "
           "at 0.45 each they do not (%llu)",
           (unsigned long long)over, (unsigned long long)(over >> 24),
           (unsigned long long)(under >> 24));
  return failures == before;
}

/* Everything a void must leave alone, for one beam on every chip */
typedef struct {
  int32_t wa_re[NDB_CASCADE_ADAPT_MAX_CHIPS][NDB_ENGINE_MAX_AUX];
  int32_t wa_im[NDB_CASCADE_ADAPT_MAX_CHIPS][NDB_ENGINE_MAX_AUX];
  ndb_cascade_status status[NDB_CASCADE_ADAPT_MAX_CHIPS];
} beam_snapshot_t;

static void take_beam(ndb_cascade_adapt *model, int chips, int b, beam_snapshot_t *out) {
  memset(out, 0, sizeof *out);
  for (int c = 0; c < chips; c++) {
    ndb_cascade_adapt_wa(model, c, b, out->wa_re[c], out->wa_im[c]);
    ndb_cascade_adapt_status(model, c, b, &out->status[c]);
    out->status[c].voids = 0;
    out->status[c].late = 0;
  }
}

static int same_beam(const beam_snapshot_t *a, const beam_snapshot_t *b) {
  return memcmp(a, b, sizeof *a) == 0;
}

static int total_trips(ndb_cascade_adapt *model, int chips) {
  int trips = 0;
  for (int c = 0; c < chips; c++) {
    for (int b = 0; b < BEAMS; b++) {
      ndb_cascade_status status;
      ndb_cascade_adapt_status(model, c, b, &status);
      trips += (int)status.trips;
    }
  }
  return trips;
}

static uint32_t updates_of(ndb_cascade_adapt *model, int chip, int beam) {
  ndb_cascade_status status;
  ndb_cascade_adapt_status(model, chip, beam, &status);
  return status.updates;
}

static void drain(ndb_cascade_adapt *model, int chips) {
  ndb_engine_record record;
  for (int c = 0; c < chips; c++)
    while (ndb_cascade_adapt_pop(model, c, &record)) {
    }
}

/* Voids change no chip: a common drop, a merge time-out and a frozen beam */
static int test_voids(char *detail, size_t size) {
  const char *name = "void_updates";
  const int chips = 4;
  ndb_cascade_adapt *model = ndb_cascade_adapt_new(chips, BEAMS);
  ndb_cascade_adapt *twin = ndb_cascade_adapt_new(chips, BEAMS);
  ndb_engine_cfg cfg;
  snap_t snap;
  beam_snapshot_t before_beam, after_beam, twin_beam;
  int before = failures;
  uint64_t index = 5000;

  working_cfg(&cfg);
  set_all_cfg(model, chips, BEAMS, &cfg);
  set_all_cfg(twin, chips, BEAMS, &cfg);
  uint64_t saved = rng_state;
  random_pages(model, chips, BEAMS, NULL);
  rng_state = saved;
  random_pages(twin, chips, BEAMS, NULL);
  for (int c = 1; c < chips; c++) {
    ndb_cascade_adapt_set_offset(model, c, (uint64_t)(1000 * c + 6));
    ndb_cascade_adapt_set_offset(twin, c, (uint64_t)(1000 * c + 6));
  }
  for (int b = 0; b < BEAMS; b++) {
    ndb_cascade_adapt_event(model, ALL_CHIPS, b, NDB_RUN_THAW, 1, 0);
    ndb_cascade_adapt_event(twin, ALL_CHIPS, b, NDB_RUN_THAW, 1, 0);
  }
  for (int n = 0; n < 40; n++) {
    random_array_snapshot(&snap, chips);
    ndb_cascade_adapt_snapshot(model, index, snap.re_ptr, snap.im_ptr, NULL);
    ndb_cascade_adapt_snapshot(twin, index, snap.re_ptr, snap.im_ptr, NULL);
    index += 512;
  }

  /* a snapshot dropped on every chip is as if it never came */
  ndb_cascade_faults faults;
  memset(&faults, 0, sizeof faults);
  faults.dropped = ALL_CHIPS;
  random_array_snapshot(&snap, chips);
  ndb_cascade_adapt_snapshot(model, index, snap.re_ptr, snap.im_ptr, &faults);
  index += 512;
  for (int b = 0; b < BEAMS; b++) {
    ndb_cascade_trace trace;
    ndb_cascade_adapt_trace(model, b, &trace);
    check(name, "common drop gives a void update", trace.update.is_void, 1);
    check(name, "common drop is no trip", trace.update.trip, 0);
  }
  for (int n = 0; n < 20; n++) {
    random_array_snapshot(&snap, chips);
    ndb_cascade_adapt_snapshot(model, index, snap.re_ptr, snap.im_ptr, NULL);
    ndb_cascade_adapt_snapshot(twin, index, snap.re_ptr, snap.im_ptr, NULL);
    index += 512;
  }
  for (int b = 0; b < BEAMS; b++) {
    take_beam(model, chips, b, &after_beam);
    take_beam(twin, chips, b, &twin_beam);
    if (!same_beam(&after_beam, &twin_beam)) fail(name, "common drop changed beam", b, -1);
  }

  /* a merge time-out on the third chip voids beam 1 alone */
  memset(&faults, 0, sizeof faults);
  faults.timeout[1] = 1u << 2;
  take_beam(model, chips, 1, &before_beam);
  random_array_snapshot(&snap, chips);
  ndb_cascade_adapt_snapshot(model, index, snap.re_ptr, snap.im_ptr, &faults);
  index += 512;
  take_beam(model, chips, 1, &after_beam);
  if (!same_beam(&before_beam, &after_beam)) fail(name, "time-out changed beam", 1, -1);
  ndb_cascade_trace trace;
  ndb_cascade_adapt_trace(model, 1, &trace);
  check(name, "time-out void", trace.update.is_void, 1);
  check(name, "time-out marked on the third chip", trace.merged[2].timeout, 1);
  check(name, "time-out marked on the last chip", trace.merged[3].timeout, 1);
  check(name, "time-out is no fault", trace.merged[3].fault, 0);
  ndb_cascade_adapt_trace(model, 0, &trace);
  check(name, "other beams update", trace.update.is_void, 0);

  /* a beam frozen on every chip sends voids and keeps its state */
  ndb_cascade_adapt_event(model, ALL_CHIPS, 3, NDB_RUN_FREEZE, 0, 0);
  drain(model, chips);
  take_beam(model, chips, 3, &before_beam);
  int frozen_voids = 0;
  for (int n = 0; n < 6; n++) {
    random_array_snapshot(&snap, chips);
    ndb_cascade_adapt_snapshot(model, index, snap.re_ptr, snap.im_ptr, NULL);
    index += 512;
    ndb_cascade_adapt_trace(model, 3, &trace);
    frozen_voids += trace.update.is_void && trace.merged[3].frozen;
  }
  take_beam(model, chips, 3, &after_beam);
  if (!same_beam(&before_beam, &after_beam)) fail(name, "frozen beam changed", 3, -1);
  check(name, "frozen beam voids", frozen_voids, 6);
  for (int c = 0; c < chips; c++) {
    ndb_engine_record record;
    while (ndb_cascade_adapt_pop(model, c, &record)) {
      if (record.beam == 3) fail(name, "record of the frozen beam on chip", c, -1);
    }
  }

  /* a thaw resumes without a disagreement */
  ndb_cascade_adapt_event(model, ALL_CHIPS, 3, NDB_RUN_THAW, 0, 0);
  for (int n = 0; n < 30; n++) {
    random_array_snapshot(&snap, chips);
    ndb_cascade_adapt_snapshot(model, index, snap.re_ptr, snap.im_ptr, NULL);
    index += 512;
  }
  check(name, "trips", total_trips(model, chips), 0);
  for (int b = 0; b < BEAMS; b++) {
    ndb_cascade_status first, last;
    ndb_cascade_adapt_status(model, 0, b, &first);
    ndb_cascade_adapt_status(model, chips - 1, b, &last);
    check(name, "applied counts agree", first.applied, last.applied);
  }

  snprintf(detail, size,
           "four chips: a common drop left every chip as its twin that never saw it, a time-out "
           "on the third chip and six frozen snapshots changed nothing, no trips");
  ndb_cascade_adapt_free(model);
  ndb_cascade_adapt_free(twin);
  return failures == before;
}

/*
 * After a trip every chip of the beams in a mask is cleared and frozen, and
 * holds wd_c unless the beam was frozen there before (chips in frozen_chips),
 * whose shadow the trip leaves to firmware.
 */
static void check_tripped(const char *name, ndb_cascade_adapt *model, int chips, unsigned beams,
                          int32_t wd[][BEAMS][2][ENTRIES], unsigned frozen_chips) {
  for (int c = 0; c < chips; c++) {
    int guard_commits[BEAMS] = {0};
    ndb_engine_record record;
    while (ndb_cascade_adapt_pop(model, c, &record)) {
      int b = record.beam;
      if (!((beams >> b) & 1u) || record.kind != NDB_ENGINE_COMMIT || !record.guard) continue;
      guard_commits[b]++;
      check(name, "guard commit swaps", record.swap, 1);
      for (int k = 0; k < ENTRIES; k++) {
        check(name, "guard commit w = wd_c re", record.w_re[k], wd[c][b][0][k]);
        check(name, "guard commit w = wd_c im", record.w_im[k], wd[c][b][1][k]);
      }
    }
    for (int b = 0; b < BEAMS; b++) {
      if (!((beams >> b) & 1u)) continue;
      ndb_cascade_status status;
      int32_t wa_re[NDB_ENGINE_MAX_AUX], wa_im[NDB_ENGINE_MAX_AUX];
      ndb_cascade_adapt_status(model, c, b, &status);
      ndb_cascade_adapt_wa(model, c, b, wa_re, wa_im);
      check(name, "tripped", status.tripped, 1);
      check(name, "frozen", status.frozen, 1);
      check(name, "applied count cleared", status.applied, 0);
      check(name, "wa cleared", (long long)norm_of(wa_re, wa_im, 63), 0);
      check(name, "guard commits of the chip", guard_commits[b], ((frozen_chips >> c) & 1u) ? 0 : 1);
    }
  }
}

static int run_snapshot(ndb_cascade_adapt *model, int chips, uint64_t *index,
                        const ndb_cascade_faults *faults, int beam) {
  snap_t snap;
  ndb_cascade_trace trace;
  random_array_snapshot(&snap, chips);
  ndb_cascade_adapt_snapshot(model, *index, snap.re_ptr, snap.im_ptr, faults);
  *index += 512;
  ndb_cascade_adapt_trace(model, beam, &trace);
  return trace.update.trip && trace.update.fault;
}

/* Disagreements trip the beam on every chip with a cascade fault */
static int test_disagreement(char *detail, size_t size) {
  const char *name = "disagreement_trip";
  const int chips = 3;
  static int32_t wd[NDB_CASCADE_ADAPT_MAX_CHIPS][BEAMS][2][ENTRIES];
  ndb_cascade_adapt *model = ndb_cascade_adapt_new(chips, BEAMS);
  ndb_engine_cfg cfg;
  ndb_cascade_faults faults;
  ndb_cascade_trace trace;
  int before = failures;
  uint64_t index = 1u << 27;
  int fault_trips = 0;

  working_cfg(&cfg);
  set_all_cfg(model, chips, BEAMS, &cfg);
  random_pages(model, chips, BEAMS, wd);
  ndb_cascade_adapt_set_offset(model, 1, 0x0FFFFFF0u);
  ndb_cascade_adapt_set_offset(model, 2, 12345);
  for (int b = 0; b < BEAMS; b++) ndb_cascade_adapt_event(model, ALL_CHIPS, b, NDB_RUN_THAW, 1, 0);
  for (int n = 0; n < 20; n++) fault_trips += run_snapshot(model, chips, &index, NULL, 0);
  check(name, "no fault before the first injection", fault_trips, 0);
  drain(model, chips);

  /*
   * the middle chip drops a snapshot the others take. A trip counts an
   * update only on the chips whose held pass it discards.
   */
  uint32_t updates[NDB_CASCADE_ADAPT_MAX_CHIPS][BEAMS];
  for (int c = 0; c < chips; c++)
    for (int b = 0; b < BEAMS; b++) updates[c][b] = updates_of(model, c, b);
  memset(&faults, 0, sizeof faults);
  faults.dropped = 1u << 1;
  run_snapshot(model, chips, &index, &faults, 0);
  for (int b = 0; b < BEAMS; b++) {
    ndb_cascade_adapt_trace(model, b, &trace);
    check(name, "drop on one chip trips", trace.update.trip && trace.update.fault, 1);
    fault_trips += trace.update.fault;
    for (int c = 0; c < chips; c++) {
      check(name, c == 1 ? "no update counted without a held pass" : "one update for the held pass",
            (long long)(updates_of(model, c, b) - updates[c][b]), c == 1 ? 0 : 1);
    }
  }
  check_tripped(name, model, chips, 0xFu, wd, 0);
  for (int b = 0; b < BEAMS; b++) ndb_cascade_adapt_event(model, ALL_CHIPS, b, NDB_RUN_THAW, 0, 0);
  for (int n = 0; n < 10; n++) check(name, "after the thaw", run_snapshot(model, chips, &index, NULL, 0), 0);
  drain(model, chips);

  /* an update record late on the first chip trips the beam at its next record */
  memset(&faults, 0, sizeof faults);
  faults.late[2] = 1u;
  check(name, "late record's own update", run_snapshot(model, chips, &index, &faults, 2), 0);
  ndb_cascade_status first, last;
  ndb_cascade_adapt_status(model, 0, 2, &first);
  ndb_cascade_adapt_status(model, chips - 1, 2, &last);
  check(name, "late chip one update behind", first.applied + 1, last.applied);
  check(name, "late record counted", first.late, 1);
  drain(model, chips);
  check(name, "count disagreement trips", run_snapshot(model, chips, &index, NULL, 2), 1);
  ndb_cascade_adapt_trace(model, 2, &trace);
  fault_trips += trace.update.fault;
  check_tripped(name, model, chips, 1u << 2, wd, 0);
  ndb_cascade_adapt_trace(model, 0, &trace);
  check(name, "other beams keep running", trace.update.trip, 0);
  ndb_cascade_adapt_event(model, ALL_CHIPS, 2, NDB_RUN_THAW, 0, 0);
  drain(model, chips);

  /* a freeze on the last chip alone, whose trip there counts no update */
  ndb_cascade_adapt_event(model, 1u << 2, 1, NDB_RUN_FREEZE, 0, 0);
  uint32_t frozen_updates = updates_of(model, 2, 1);
  check(name, "frozen disagreement trips", run_snapshot(model, chips, &index, NULL, 1), 1);
  check(name, "no update counted on the frozen chip", (long long)(updates_of(model, 2, 1) - frozen_updates), 0);
  fault_trips++;
  check_tripped(name, model, chips, 1u << 1, wd, 1u << 2);
  ndb_cascade_adapt_event(model, ALL_CHIPS, 1, NDB_RUN_THAW, 0, 0);
  drain(model, chips);

  /* a wrong snapshot index from the first chip, found by the middle chip */
  memset(&faults, 0, sizeof faults);
  faults.index_error[0] = 1u;
  check(name, "snapshot disagreement trips", run_snapshot(model, chips, &index, &faults, 0), 1);
  fault_trips++;
  ndb_cascade_adapt_trace(model, 0, &trace);
  check(name, "middle chip marks the fault", trace.merged[1].fault, 1);
  check(name, "last chip sees it", trace.merged[2].fault, 1);
  check_tripped(name, model, chips, 1u, wd, 0);
  ndb_cascade_adapt_event(model, ALL_CHIPS, 0, NDB_RUN_THAW, 0, 0);

  /* and all beams run again with equal counts */
  for (int n = 0; n < 20; n++) check(name, "after the last thaw", run_snapshot(model, chips, &index, NULL, n % 4), 0);
  for (int b = 0; b < BEAMS; b++) {
    ndb_cascade_adapt_status(model, 0, b, &first);
    ndb_cascade_adapt_status(model, chips - 1, b, &last);
    check(name, "counts agree again", first.applied, last.applied);
    if (last.applied == 0) fail(name, "beam did not run again", b, -1);
  }
  ndb_cascade_adapt_status(model, chips - 1, 0, &last);
  check(name, "cascade faults of beam 0 on the last chip", last.faults, 2);

  snprintf(detail, size,
           "three chips: a drop on the middle chip, a late record on the first, a freeze on "
           "the last and a wrong snapshot index each tripped their beams on every chip (%d "
           "fault trips), and a common thaw ran again",
           fault_trips);
  ndb_cascade_adapt_free(model);
  return failures == before;
}

/*
 * Four chips' merged e, q and norm against the whole array's error and
 * power formed here in double precision from the pages, snapshot and wa.
 */
static int test_sums(char *detail, size_t size) {
  const char *name = "merged_sums";
  const int chips = 4;
  static int32_t page_re[NDB_CASCADE_ADAPT_MAX_CHIPS][64][ENTRIES];
  static int32_t page_im[NDB_CASCADE_ADAPT_MAX_CHIPS][64][ENTRIES];
  ndb_cascade_adapt *model = ndb_cascade_adapt_new(chips, 1);
  ndb_engine_cfg cfg;
  snap_t snap;
  int before = failures;
  double worst = 0.0;
  long compared = 0;

  working_cfg(&cfg);
  cfg.guard = GUARD_OFF;
  set_all_cfg(model, chips, 1, &cfg);
  for (int c = 0; c < chips; c++) {
    for (int word = 0; word < 64; word++) {
      for (int k = 0; k < ENTRIES; k++) {
        page_re[c][word][k] = draw_bits(15);
        page_im[c][word][k] = draw_bits(15);
      }
      ndb_cascade_adapt_write_page(model, c, 0, 0, word, page_re[c][word], page_im[c][word]);
    }
  }
  ndb_cascade_adapt_event(model, ALL_CHIPS, 0, NDB_RUN_THAW, 1, 0);

  for (int n = 0; n < 200; n++) {
    double e_re = 0.0, e_im = 0.0;
    uint64_t q = 0, norm = 0;
    random_array_snapshot(&snap, chips);
    for (int c = 0; c < chips; c++) {
      int32_t wa_re[NDB_ENGINE_MAX_AUX], wa_im[NDB_ENGINE_MAX_AUX];
      if (n % 50 == 0) {
        for (int l = 0; l < NDB_ENGINE_MAX_AUX; l++) {
          wa_re[l] = draw_bits(20);
          wa_im[l] = draw_bits(20);
        }
        ndb_cascade_adapt_load_wa(model, c, 0, wa_re, wa_im);
      }
      ndb_cascade_adapt_wa(model, c, 0, wa_re, wa_im);
      for (int word = 0; word <= cfg.num_aux; word++) {
        double re = 0.0, im = 0.0;
        for (int k = 0; k < ENTRIES; k++) {
          re += (double)page_re[c][word][k] * snap.re[c][k] + (double)page_im[c][word][k] * snap.im[c][k];
          im += (double)page_re[c][word][k] * snap.im[c][k] - (double)page_im[c][word][k] * snap.re[c][k];
        }
        re = floor(re / 32768.0 + 0.5);
        im = floor(im / 32768.0 + 0.5);
        if (word == 0) {
          e_re += re;
          e_im += im;
          continue;
        }
        int l = word - 1;
        q += (uint64_t)(re * re + im * im);
        e_re -= (wa_re[l] * re + wa_im[l] * im) / 1048576.0;
        e_im -= (wa_re[l] * im - wa_im[l] * re) / 1048576.0;
      }
      norm += norm_of(wa_re, wa_im, cfg.num_aux);
    }
    ndb_cascade_adapt_snapshot(model, 1000u + 512u * (uint64_t)n, snap.re_ptr, snap.im_ptr, NULL);
    ndb_cascade_trace trace;
    ndb_cascade_adapt_trace(model, 0, &trace);
    if (fabs(e_re) > 8000000.0 || fabs(e_im) > 8000000.0) continue;
    double error = fmax(fabs(trace.decision.e_re - e_re), fabs(trace.decision.e_im - e_im));
    if (error > worst) worst = error;
    if (error > 0.5 * chips) fail(name, "e off the double-precision sum, snapshot", n, (long long)error);
    check(name, "q", (long long)trace.decision.q, (long long)q);
    check(name, "norm", (long long)trace.decision.norm, (long long)norm);
    compared++;
  }
  snprintf(detail, size, "%ld snapshots on four chips, e within %.2f LSB of the double-precision "
           "sum (at most one half per chip), q and the norm exact", compared, worst);
  if (compared < 150) fail(name, "snapshots compared", compared, 150);
  ndb_cascade_adapt_free(model);
  return failures == before;
}

/* Record payloads and the merge arithmetic, with the specification's example */
static int test_records(char *detail, size_t size) {
  const char *name = "record_words";
  int before = failures;
  for (int i = 0; i < 20000; i++) {
    ndb_contribution a, b;
    memset(&a, 0, sizeof a);
    a.beam = uniform(0, 3);
    a.is_void = uniform(0, 1);
    a.frozen = uniform(0, 1);
    a.timeout = uniform(0, 1);
    a.fault = uniform(0, 1);
    a.applied = (uint32_t)uniform(0, 255);
    a.snapshot = (uint32_t)(next_random() >> 36);
    a.e_re = draw_bits(28);
    a.e_im = draw_bits(28);
    a.q = next_random() >> 8;
    a.norm = next_random() >> 8;
    uint32_t words[NDB_CASCADE_CONTRIBUTION_WORDS];
    ndb_cascade_pack_contribution(&a, words);
    ndb_cascade_unpack_contribution(words, &b);
    if (memcmp(&a, &b, sizeof a)) fail(name, "contribution round trip", i, -1);
    check(name, "contribution START", words[0] >> 28, 1);
    for (int w = 1; w < NDB_CASCADE_CONTRIBUTION_WORDS; w++) check(name, "word top bits", words[w] >> 28, 0);

    ndb_update u, v;
    uint32_t apply = (uint32_t)(next_random() >> 36), back;
    memset(&u, 0, sizeof u);
    u.beam = uniform(0, 3);
    u.is_void = uniform(0, 1);
    u.trip = uniform(0, 1);
    u.commit = uniform(0, 1);
    u.leak = uniform(0, 31);
    u.shift = uniform(0, 63);
    u.snapshot = (uint32_t)(next_random() >> 36);
    u.g_re = draw_bits(24);
    u.g_im = draw_bits(24);
    uint32_t update_words[NDB_CASCADE_UPDATE_WORDS];
    ndb_cascade_pack_update(&u, apply, update_words);
    ndb_cascade_unpack_update(update_words, &v, &back);
    if (memcmp(&u, &v, sizeof u) || back != apply) fail(name, "update round trip", i, -1);

    /* merge against sums written out here */
    ndb_contribution up = a, own = a, merged;
    up.is_void = own.is_void = up.timeout = own.timeout = up.fault = own.fault = 0;
    up.frozen = own.frozen = 0;
    up.e_re = draw_bits(28);
    own.e_re = draw_bits(28);
    up.q = next_random() >> 11;
    own.q = next_random() >> 11;
    up.snapshot = (own.snapshot + 300u) & 0x0FFFFFFFu;
    ndb_cascade_merge(&up, &own, 300u, &merged);
    long long sum = (long long)up.e_re + own.e_re;
    long long want = sum > 134217727 ? 134217727 : sum < -134217728 ? -134217728 : sum;
    check(name, "merged E saturates at 28 bits", merged.e_re, want);
    check(name, "merged Q exact", (long long)merged.q, (long long)(up.q + own.q));
    check(name, "merge of agreeing records", merged.fault || merged.is_void, 0);
  }

  /* the example of the specification */
  ndb_contribution chip[4], merged[4];
  const int32_t e_re[4] = {100000000, 100000000, -130000000, 0};
  memset(chip, 0, sizeof chip);
  for (int c = 0; c < 4; c++) chip[c].e_re = e_re[c];
  merged[0] = chip[0];
  for (int c = 1; c < 4; c++) ndb_cascade_merge(&merged[c - 1], &chip[c], 0, &merged[c]);
  check(name, "example, second chip", merged[1].e_re, 134217727);
  check(name, "example, third chip", merged[2].e_re, 4217727);
  check(name, "example, last chip", merged[3].e_re, 4217727);

  /* the two-chip example of the specification, through the standalone tail */
  ndb_contribution first, own, sum;
  memset(&first, 0, sizeof first);
  first.applied = own.applied = 17;
  first.e_re = 1200;
  first.e_im = -340;
  first.q = 5000000000ull;
  first.norm = 30000000000ull;
  own = first;
  own.e_re = -800;
  own.e_im = 90;
  own.q = 4000000000ull;
  own.norm = 20000000000ull;
  ndb_cascade_merge(&first, &own, 0, &sum);
  ndb_engine_cfg cfg;
  ndb_engine_pass pass;
  uint64_t p = 0;
  int reload = 1;
  working_cfg(&cfg);
  cfg.acq_len = 128;
  memset(&pass, 0, sizeof pass);
  ndb_engine_tail(&cfg, 17, &p, &reload, sum.e_re, sum.e_im, sum.q, &pass);
  check(name, "example e re", sum.e_re, 400);
  check(name, "example e im", sum.e_im, -250);
  check(name, "example norm", (long long)(sum.norm >> 24), 2980);
  check(name, "example D", (long long)pass.denom, 9001048576ll);
  check(name, "example n_z", pass.nz, 30);
  check(name, "example M", pass.mant, 8790086);
  check(name, "example R", pass.recip, 16010934);
  check(name, "example g re", pass.g_re, 382);
  check(name, "example g im", pass.g_im, 239);
  check(name, "example h", pass.shift, 16);
  check(name, "example leak", pass.leak, 6);

  snprintf(detail, size, "20,000 random records packed and unpacked, merges against sums "
           "computed here, and the two examples of the specification");
  return failures == before;
}

/* Use case 1 over the whole array */
#define LOOKS 4
static const double look_freqs_hz[LOOKS] = {-225.0e6, -75.0e6, 75.0e6, 225.0e6};
static const double user_deg = 12.0;
static const double interferer_deg[2] = {-27.0, 25.0};

typedef struct {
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
  int32_t page_re[NDB_CASCADE_ADAPT_MAX_CHIPS][64][ENTRIES];
  int32_t page_im[NDB_CASCADE_ADAPT_MAX_CHIPS][64][ENTRIES];
} array_case;

static double db(double value) { return 10.0 * log10(value); }

static void array_free(array_case *a) {
  ndb_cascade_scene_free(a->scene);
  free(a->rs);
  free(a->rin);
  free(a->r);
  free(a->c);
  free(a->b);
}

static int array_setup(array_case *a, int chips, uint64_t seed) {
  int derivative[NDB_CASCADE_SCENE_CONSTRAINTS];
  double freqs[NDB_CASCADE_SCENE_CONSTRAINTS];
  memset(a, 0, sizeof *a);
  a->chips = chips;
  a->dim = 64 * chips;
  size_t square = (size_t)a->dim * (size_t)a->dim;
  a->scene = ndb_cascade_scene_new(chips, seed);
  a->rs = malloc(sizeof(cplx) * square);
  a->rin = malloc(sizeof(cplx) * square);
  a->r = malloc(sizeof(cplx) * square);
  a->c = malloc(sizeof(cplx) * (size_t)a->dim * NDB_CASCADE_SCENE_CONSTRAINTS);
  a->b = malloc(sizeof(cplx) * 64 * 64 * (size_t)chips);
  if (!a->scene || !a->rs || !a->rin || !a->r || !a->c || !a->b) return -1;

  ndb_cascade_scene_add_source(a->scene, NDB_CASCADE_QAM16, user_deg, 0.0, 600.0e6, 0.1);
  for (int i = 0; i < 2; i++) {
    ndb_cascade_scene_add_source(a->scene, NDB_CASCADE_NOISE, interferer_deg[i], 10.0, 600.0e6, 0.1);
  }
  ndb_cascade_scene_set_snr(a->scene, 10.0);
  ndb_cascade_scene_set_backoff(a->scene, 12.0);
  ndb_cascade_scene_covariance(a->scene, 1u, 0, a->rs);
  ndb_cascade_scene_covariance(a->scene, 6u, 1, a->rin);
  for (size_t i = 0; i < square; i++) a->r[i] = a->rs[i] + a->rin[i];

  /* look and derivative constraints over the whole array */
  for (int m = 0; m < NDB_CASCADE_SCENE_CONSTRAINTS; m++) {
    derivative[m] = m >= LOOKS;
    freqs[m] = look_freqs_hz[m % LOOKS];
  }
  ndb_cascade_constraints(16 * chips, user_deg, NDB_CASCADE_SCENE_CONSTRAINTS, derivative, freqs,
                          a->c, a->f);
  a->aux = ndb_cascade_block_gsc_basis(chips, NDB_CASCADE_SCENE_CONSTRAINTS, a->c, a->f, a->wd, a->b);
  if (a->aux != 64 - NDB_CASCADE_SCENE_CONSTRAINTS) return -2;
  if (ndb_cascade_lcmv(a->dim, a->r, NDB_CASCADE_SCENE_CONSTRAINTS, a->c, a->f, a->w_opt)) return -3;
  if (ndb_cascade_block_gsc(chips, a->aux, a->r, a->wd, a->b, a->w_block)) return -4;
  a->optimum_db = db(ndb_cascade_sinr(a->dim, a->rs, a->rin, a->w_opt));
  a->block_db = db(ndb_cascade_sinr(a->dim, a->rs, a->rin, a->w_block));
  double bound = ndb_cascade_sinr_bound(a->dim, a->rs, a->rin);
  if (!(bound > 0.0)) return -5;
  a->bound_db = db(bound);

  /* pages: wd at half scale and B at 0.9 of full scale, one gain each over the array */
  double wd_peak = 0.0, b_peak = 0.0;
  for (int k = 0; k < a->dim; k++) wd_peak = fmax(wd_peak, fmax(fabs(creal(a->wd[k])), fabs(cimag(a->wd[k]))));
  for (int i = 0; i < 64 * a->aux * chips; i++) {
    b_peak = fmax(b_peak, fmax(fabs(creal(a->b[i])), fabs(cimag(a->b[i]))));
  }
  double wd_gain = 0.5 * 32768.0 / wd_peak;
  double b_gain = 0.9 * 32768.0 / b_peak;
  for (int chip = 0; chip < chips; chip++) {
    for (int k = 0; k < ENTRIES; k++) {
      a->page_re[chip][0][k] = (int32_t)floor(wd_gain * creal(a->wd[64 * chip + k]) + 0.5);
      a->page_im[chip][0][k] = (int32_t)floor(wd_gain * cimag(a->wd[64 * chip + k]) + 0.5);
      for (int l = 0; l < a->aux; l++) {
        cplx v = a->b[(size_t)64 * (a->aux * chip + l) + k];
        a->page_re[chip][l + 1][k] = (int32_t)floor(b_gain * creal(v) + 0.5);
        a->page_im[chip][l + 1][k] = (int32_t)floor(b_gain * cimag(v) + 0.5);
      }
    }
  }
  return 0;
}

/* SINR of the joint beam of the chips' committed weights */
static double joint_sinr_db(const array_case *a, int32_t w_re[][ENTRIES], int32_t w_im[][ENTRIES]) {
  static cplx w[NDB_CASCADE_MAX_DIM];
  for (int chip = 0; chip < a->chips; chip++)
    for (int k = 0; k < ENTRIES; k++) w[64 * chip + k] = w_re[chip][k] + I * w_im[chip][k];
  double sinr = ndb_cascade_sinr(a->dim, a->rs, a->rin, w);
  return sinr > 0.0 ? db(sinr) : -999.0;
}

#define MAX_UPDATES 4096
#define HOLD_UPDATES 1024
#define START_SPREAD (1 << 18)

/*
 * Every beam looks at the user from its own random start (each wa component
 * uniform in ±0.25). A beam counts as converged from the first commit after
 * which every later commit of the run is within 3 dB of the optimum.
 */
static int test_converge(const char *name, int chips, char *detail, size_t size) {
  static array_case a;
  static int32_t w_re[BEAMS][NDB_CASCADE_ADAPT_MAX_CHIPS][ENTRIES];
  static int32_t w_im[BEAMS][NDB_CASCADE_ADAPT_MAX_CHIPS][ENTRIES];
  int32_t x_re[NDB_CASCADE_ADAPT_MAX_CHIPS][64], x_im[NDB_CASCADE_ADAPT_MAX_CHIPS][64];
  const int32_t *re_ptr[NDB_CASCADE_ADAPT_MAX_CHIPS], *im_ptr[NDB_CASCADE_ADAPT_MAX_CHIPS];
  int reach[BEAMS], last_update[BEAMS];
  double last_sinr[BEAMS], first_sinr[BEAMS];
  int before = failures;
  int updates = 0;

  int status = array_setup(&a, chips, 11u + (uint64_t)chips);
  if (status) {
    fail(name, "scenario set-up", status, 0);
    snprintf(detail, size, "scenario set-up failed");
    array_free(&a);
    return 0;
  }

  /* the stricter of the whole-array LCMV and the block-diagonal GSC optimum */
  double target_db = fmax(a.optimum_db, a.block_db);
  ndb_cascade_adapt *model = ndb_cascade_adapt_new(chips, BEAMS);
  ndb_engine_cfg cfg;
  working_cfg(&cfg);
  cfg.commit_period = 7;
  cfg.acq_len = 128;
  set_all_cfg(model, chips, BEAMS, &cfg);
  for (int chip = 0; chip < chips; chip++) {
    for (int b = 0; b < BEAMS; b++)
      for (int word = 0; word <= a.aux; word++)
        ndb_cascade_adapt_write_page(model, chip, b, 0, word, a.page_re[chip][word], a.page_im[chip][word]);
    re_ptr[chip] = x_re[chip];
    im_ptr[chip] = x_im[chip];
  }
  for (int b = 0; b < BEAMS; b++) {
    ndb_cascade_adapt_event(model, ALL_CHIPS, b, NDB_RUN_THAW, 1, 0);
    for (int chip = 0; chip < chips; chip++) {
      int32_t start_re[NDB_ENGINE_MAX_AUX] = {0}, start_im[NDB_ENGINE_MAX_AUX] = {0};
      for (int l = 0; l < a.aux; l++) {
        start_re[l] = uniform(-START_SPREAD, START_SPREAD);
        start_im[l] = uniform(-START_SPREAD, START_SPREAD);
      }
      ndb_cascade_adapt_load_wa(model, chip, b, start_re, start_im);
    }
    reach[b] = -1;
    last_update[b] = -1;
    first_sinr[b] = last_sinr[b] = -999.0;
  }

  int done = 0;
  for (int n = 0; n < MAX_UPDATES && !done; n++) {
    ndb_cascade_scene_snapshot(a.scene, x_re, x_im);
    ndb_cascade_adapt_snapshot(model, 1000u + 512u * (uint64_t)n, re_ptr, im_ptr, NULL);
    updates = n + 1;
    for (int chip = 0; chip < chips; chip++) {
      ndb_engine_record record;
      while (ndb_cascade_adapt_pop(model, chip, &record)) {
        if (record.kind != NDB_ENGINE_COMMIT) continue;
        if (record.guard) fail(name, "guard commit on beam", record.beam, -1);
        memcpy(w_re[record.beam][chip], record.w_re, sizeof record.w_re);
        memcpy(w_im[record.beam][chip], record.w_im, sizeof record.w_im);
      }
    }

    done = 1;
    for (int b = 0; b < BEAMS; b++) {
      ndb_cascade_trace trace;
      ndb_cascade_adapt_trace(model, b, &trace);
      if (trace.update.trip) fail(name, "trip on beam", b, n);
      if (trace.update.commit) {
        double sinr = joint_sinr_db(&a, w_re[b], w_im[b]);
        if (n == 0) first_sinr[b] = sinr;
        last_sinr[b] = sinr;
        last_update[b] = n;
        if (sinr >= target_db - 3.0) {
          if (reach[b] < 0) reach[b] = n;
        } else {
          reach[b] = -1;
        }
      }
      if (reach[b] < 0 || last_update[b] - reach[b] < HOLD_UPDATES) done = 0;
    }
  }

  int pos = snprintf(detail, size,
                     "target %.2f dB (whole-array LCMV %.2f dB, block-diagonal GSC %.2f dB, "
                     "bound %.2f dB), %d updates, %ld clipped samples",
                     target_db, a.optimum_db, a.block_db, a.bound_db, updates,
                     ndb_cascade_scene_clipped(a.scene));
  for (int b = 0; b < BEAMS; b++) {
    if (pos < (int)size) {
      pos += snprintf(detail + pos, size - (size_t)pos,
                      "; beam %d from %.2f dB, within 3 dB from update %d, last %.2f dB", b,
                      first_sinr[b], reach[b], last_sinr[b]);
    }
    if (reach[b] < 0 || reach[b] > MAX_UPDATES) fail(name, "not within 3 dB, beam", b, reach[b]);
  }
  ndb_cascade_adapt_free(model);
  array_free(&a);
  return failures == before;
}

/* Text dump of the whole-array optimum for the SciPy cross-check */
static void print_matrix(const char *name, int rows, int cols, const cplx *m, int column_major) {
  printf("matrix %s %d %d\n", name, rows, cols);
  for (int i = 0; i < rows; i++) {
    for (int j = 0; j < cols; j++) {
      cplx v = column_major ? m[(size_t)j * rows + i] : m[(size_t)i * cols + j];
      printf("%s%.17g %.17g", j ? " " : "", creal(v), cimag(v));
    }
    printf("\n");
  }
}

static int dump_optimum(int chips) {
  static array_case a;
  if (chips < 1 || chips > NDB_CASCADE_ADAPT_MAX_CHIPS || array_setup(&a, chips, 11u + (uint64_t)chips)) {
    fprintf(stderr, "cascade_adapt_test: scenario set-up failed\n");
    array_free(&a);
    return 1;
  }
  printf("elements %d\n", 16 * chips);
  printf("chips %d\n", chips);
  printf("snr_db %.17g\n", 10.0);
  printf("look_deg %.17g\n", user_deg);
  printf("source 0 qam16 %.17g %.17g %.17g %.17g\n", user_deg, 0.0, 600.0e6, 0.1);
  for (int i = 0; i < 2; i++) {
    printf("source %d noise %.17g %.17g %.17g %.17g\n", i + 1, interferer_deg[i], 10.0, 600.0e6, 0.1);
  }
  for (int m = 0; m < NDB_CASCADE_SCENE_CONSTRAINTS; m++) {
    printf("constraint %s %.17g\n", m < LOOKS ? "look" : "derivative", look_freqs_hz[m % LOOKS]);
  }
  printf("sinr_db %.17g\n", a.optimum_db);
  printf("sinr_block_db %.17g\n", a.block_db);
  printf("sinr_bound_db %.17g\n", a.bound_db);
  print_matrix("Rs", a.dim, a.dim, a.rs, 0);
  print_matrix("Rin", a.dim, a.dim, a.rin, 0);
  print_matrix("C", a.dim, NDB_CASCADE_SCENE_CONSTRAINTS, a.c, 1);
  print_matrix("wd", a.dim, 1, a.wd, 0);
  print_matrix("w", a.dim, 1, a.w_opt, 0);
  print_matrix("w_block", a.dim, 1, a.w_block, 0);
  print_matrix("B", 64, a.aux * chips, a.b, 1);
  array_free(&a);
  return 0;
}

typedef int (*test_fn)(char *detail, size_t size);

static int converge_two(char *detail, size_t size) {
  return test_converge("uc1_converge_2_chips", 2, detail, size);
}

static int converge_four(char *detail, size_t size) {
  return test_converge("uc1_converge_4_chips", 4, detail, size);
}

/* Two more draws of the random starts on four chips, seeded as the first draw plus 2 and 3 */
static int converge_four_more(char *detail, size_t size) {
  int ok = 1;
  size_t used = 0;
  for (int draw = 2; draw <= 3; draw++) {
    rng_state = 0x9E3779B97F4A7C15ull * 8u + (uint64_t)draw;
    used += (size_t)snprintf(detail + used, size - used, "%sdraw %d: ", draw > 2 ? " | " : "", draw);
    if (used >= size) break;
    ok &= test_converge("uc1_converge_4_chips_more_starts", 4, detail + used, size - used);
    used += strlen(detail + used);
  }
  return ok;
}

/* Known issues: a test name, then its reason, one a line */
static int known_issue(const char *path, const char *test, char *reason, size_t size) {
  char line[1024];
  FILE *file = fopen(path, "r");
  if (!file) {
    fprintf(stderr, "cascade_adapt_test: cannot read %s\n", path);
    exit(2);
  }
  int found = 0;
  while (!found && fgets(line, sizeof line, file)) {
    size_t length = strlen(test);
    if (line[0] == '#' || strncmp(line, test, length) || (line[length] != ' ' && line[length] != '\t'))
      continue;
    snprintf(reason, size, "%s", line + length + 1);
    reason[strcspn(reason, "\n")] = 0;
    found = 1;
  }
  fclose(file);
  return found;
}

int main(int argc, char **argv) {
  static const struct {
    const char *name;
    test_fn run;
  } tests[] = {
      {"standalone_equivalence", test_standalone},
      {"guard_one_update_later", test_guard_later},
      {"guard_summed_norm", test_guard_sum},
      {"void_updates", test_voids},
      {"disagreement_trip", test_disagreement},
      {"record_words", test_records},
      {"uc1_converge_2_chips", converge_two},
      {"uc1_converge_4_chips", converge_four},
      {"uc1_converge_4_chips_more_starts", converge_four_more},
      {"merged_sums", test_sums},
  };
  int count = (int)(sizeof tests / sizeof tests[0]);
  int passed = 0, failed = 0, known = 0;
  const char *known_path = NULL;
  const char *only = NULL;
  char detail[2048], reason[1024];

  if (argc == 3 && !strcmp(argv[1], "optimum")) return dump_optimum(atoi(argv[2]));
  for (int i = 1; i < argc; i++) {
    if (!strcmp(argv[i], "--known") && i + 1 < argc) {
      known_path = argv[++i];
    } else if (!only) {
      only = argv[i];
    } else {
      only = "";
    }
  }
  if (only) {
    int found = 0;
    for (int t = 0; t < count; t++) found |= !strcmp(only, tests[t].name);
    if (!found) {
      fprintf(stderr, "usage: cascade_adapt_test [--known FILE] [TEST] | optimum CHIPS\n");
      return 2;
    }
  }

  for (int t = 0; t < count; t++) {
    if (only && strcmp(only, tests[t].name)) continue;

    /* every test draws from its own seed, whatever runs before it */
    rng_state = 0x9E3779B97F4A7C15ull * (uint64_t)(t + 1);
    int before = failures;
    detail[0] = 0;
    int ok = tests[t].run(detail, sizeof detail) && failures == before;
    int listed = known_path && known_issue(known_path, tests[t].name, reason, sizeof reason);
    if (ok) {
      passed++;
      printf("PASS %s: %s%s\n", tests[t].name, detail, listed ? " (listed as a known issue)" : "");
    } else if (listed) {
      known++;
      printf("FAIL %s (known issue: %s): %s\n", tests[t].name, reason, detail);
    } else {
      failed++;
      printf("FAIL %s: %s\n", tests[t].name, detail);
    }
    fflush(stdout);
  }
  printf("cascade_adapt_test: %d passed, %d failed (%d of them known issues)\n", passed,
         failed + known, known);
  return failed ? 1 : 0;
}
