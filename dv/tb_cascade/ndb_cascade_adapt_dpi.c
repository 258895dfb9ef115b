/* Narmada-DBF DPI-C glue of the multi-chip adaptation tests */
#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_cascade_adapt.h"
#include "ndb_engine_model.h"
#include "ndb_model.h"

#define PI 3.14159265358979323846
#define CHIPS NDB_CASCADE_ADAPT_MAX_CHIPS
#define BEAMS NDB_ENGINE_MAX_BEAMS
#define ENTRIES 64
#define MAX_EVENTS 2048
#define MAX_RANGES 512
#define OP_BANK_SWAP 1u
#define ERROR_RING 64
#define UNITY_GAIN 8

/* from ndb_cascade_dpi.c */
long long ndb_cas_stim_word(int chip, int lane, long long u);
ndb_model *ndb_cas_chip_model(int chip);

typedef struct {
  int64_t snap;
  int guard;
  int32_t w_re[ENTRIES];
  int32_t w_im[ENTRIES];
} commit_t;

typedef struct {
  commit_t *items;
  int head;
  int tail;
  int cap;
} fifo_t;

typedef struct {
  int64_t index;
  unsigned chips;
  int beam;
  int run;
  int clear;
  int page;
} event_t;

typedef struct {
  int64_t from;
  int64_t to;
} range_t;

typedef struct {
  int64_t snap;
  int64_t instant;
} live_t;

static ndb_cascade_adapt *model;
static int num_chips;
static int num_elem;
static int num_beam;

/*
 * Chip c's index of instant n (twice the stream position, plus the sample)
 * is base[c] + n. Everything a test plans is given in instants, so that a
 * chip whose index restarts after rst_n changes only its base.
 */
static int64_t base[CHIPS];
static int64_t offset[CHIPS];

/* pages: word 0 is wd, words 1 to aux the blocking columns of the chip */
static int page_aux;
static int16_t page_re[CHIPS][ENTRIES][ENTRIES];
static int16_t page_im[CHIPS][ENTRIES][ENTRIES];

/* snapshot schedule in instants */
static int64_t snap_first = -1;
static int64_t snap_step;
static int64_t snap_stop = INT64_MAX;
static int64_t snap_next;
static int64_t snapshots;

static event_t events[MAX_EVENTS];
static int num_events;
static int next_event;
static range_t voids[MAX_RANGES];
static int num_voids;
static range_t trips[MAX_RANGES];
static int trip_chip[MAX_RANGES];
static int num_trips;
static int64_t late_at[MAX_RANGES];
static unsigned late_chips[MAX_RANGES];
static int num_lates;
static int64_t void_count;
static int64_t trip_snaps;

/*
 * Commits of the model not yet live, and the instant each went live on. The
 * commits of one update carry the instant of its snapshot on every chip, and
 * chips are compared by that key. Counting would go wrong after a trip,
 * because a chip whose beam was already frozen writes no guard commit.
 */
static fifo_t fifo[CHIPS][BEAMS];
static int64_t live_count[CHIPS][BEAMS];
static live_t *live_instant[CHIPS][BEAMS];
static int64_t live_cap[CHIPS][BEAMS];
static int64_t last_swap[CHIPS][BEAMS];
static int64_t guard_live[CHIPS][BEAMS];
static int32_t live_w_re[CHIPS][BEAMS][ENTRIES];
static int32_t live_w_im[CHIPS][BEAMS][ENTRIES];
static int64_t longest_lead;
static int64_t shortest_lead;

/* counts of a chip at its last rst_n, which clears its counters */
static uint32_t counted_updates[CHIPS][BEAMS];
static uint32_t counted_commits[CHIPS][BEAMS];
static uint32_t counted_trips[CHIPS][BEAMS];
static int64_t counted_live[CHIPS][BEAMS];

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

const char *ndb_casad_error(void) {
  if (error_head == error_tail) return "";
  snprintf(error_out, sizeof error_out, "%s", errors[error_head % ERROR_RING]);
  error_head++;
  return error_out;
}

static int pack_word(int re, int im) {
  return (int)((uint32_t)(re & 0xFFFF) | ((uint32_t)(im & 0xFFFF) << 16));
}

/* Commit queues */

static void fifo_push(fifo_t *f, const commit_t *c) {
  if (f->tail == f->cap) {
    if (f->head > 0) {
      memmove(f->items, f->items + f->head, sizeof(commit_t) * (size_t)(f->tail - f->head));
      f->tail -= f->head;
      f->head = 0;
    }
    if (f->tail == f->cap) {
      int cap = f->cap ? 2 * f->cap : 64;
      commit_t *grown = (commit_t *)realloc(f->items, sizeof(commit_t) * (size_t)cap);
      if (!grown) {
        fprintf(stderr, "ndb_cascade_adapt_dpi: out of memory\n");
        exit(2);
      }
      f->items = grown;
      f->cap = cap;
    }
  }
  f->items[f->tail++] = *c;
}

static int fifo_size(const fifo_t *f) { return f->tail - f->head; }

/* Keys go up along a chip's list, as commits go live in snapshot order */
static const live_t *find_live(int chip, int beam, int64_t snap) {
  int64_t low = 0, high = live_count[chip][beam];
  const live_t *list = live_instant[chip][beam];
  while (low < high) {
    int64_t mid = low + (high - low) / 2;
    if (list[mid].snap < snap)
      low = mid + 1;
    else
      high = mid;
  }
  if (low < live_count[chip][beam] && list[low].snap == snap) return &list[low];
  return NULL;
}

/* Life cycle */

int ndb_casad_init(int chips, int elems, int beams) {
  ndb_cascade_adapt_free(model);
  model = ndb_cascade_adapt_new(chips, beams);
  if (!model) return -1;
  num_chips = chips;
  num_elem = elems;
  num_beam = beams;
  memset(base, 0, sizeof base);
  memset(offset, 0, sizeof offset);
  memset(page_re, 0, sizeof page_re);
  memset(page_im, 0, sizeof page_im);
  page_aux = 0;
  snap_first = -1;
  snap_stop = INT64_MAX;
  snapshots = 0;
  num_events = next_event = 0;
  num_voids = num_trips = num_lates = 0;
  void_count = trip_snaps = 0;
  longest_lead = -1;
  shortest_lead = -1;
  for (int c = 0; c < CHIPS; c++) {
    for (int b = 0; b < BEAMS; b++) {
      fifo[c][b].head = fifo[c][b].tail = 0;
      live_count[c][b] = 0;
      last_swap[c][b] = -1;
      guard_live[c][b] = 0;
      counted_updates[c][b] = counted_commits[c][b] = counted_trips[c][b] = 0;
      counted_live[c][b] = 0;
    }
  }
  error_head = error_tail = 0;
  return 0;
}

void ndb_casad_cfg(int chip, int beam, int num_aux, int commit_period, int acq_mu, int acq_leak,
                   int trk_mu, int trk_leak, int smooth, int acq_len, int delta, int guard) {
  ndb_engine_cfg cfg;
  if (!model) return;
  cfg.num_aux = num_aux;
  cfg.commit_period = commit_period;
  cfg.auto_swap = 1;
  cfg.acq_mu = acq_mu;
  cfg.acq_leak = acq_leak;
  cfg.trk_mu = trk_mu;
  cfg.trk_leak = trk_leak;
  cfg.smooth = smooth;
  cfg.acq_len = acq_len;
  cfg.delta = (uint32_t)delta;
  cfg.guard = (uint32_t)guard;
  ndb_cascade_adapt_set_cfg(model, chip, beam, &cfg);
}

void ndb_casad_base(int chip, long long index_base) {
  if (chip >= 0 && chip < CHIPS) base[chip] = index_base;
}

void ndb_casad_offset(int chip, long long cas_offset) {
  if (!model || chip < 1 || chip >= CHIPS) return;
  offset[chip] = cas_offset;
  ndb_cascade_adapt_set_offset(model, chip, (uint64_t)cas_offset);
}

static int64_t instant_of(int chip, int64_t index) { return index - base[chip]; }

static int64_t own_of(int chip, int64_t instant) { return base[chip] + instant; }

/*
 * Pages for one look constraint over the whole array. wd is the quiescent
 * c / (c^H c) split by chip, and chip c's blocking columns b_l = c_l e_l -
 * c_(l+1) e_(l+1) span part of the null space of its own rows of c, so the
 * blocking matrix of the array is block-diagonal.
 */
int ndb_casad_page(double look_deg, int num_aux) {
  int dim = 4 * num_elem;
  if (num_aux < 1 || num_aux > dim - 1) return -1;
  double phase_step = PI * sin(look_deg * PI / 180.0);
  for (int c = 0; c < num_chips; c++) {
    double c_re[ENTRIES], c_im[ENTRIES];
    memset(c_re, 0, sizeof c_re);
    memset(c_im, 0, sizeof c_im);
    for (int e = 0; e < num_elem; e++) {
      double phase = -phase_step * (double)(c * num_elem + e);
      for (int t = 0; t < 4; t++) {
        c_re[4 * e + t] = cos(phase);
        c_im[4 * e + t] = sin(phase);
      }
    }
    for (int k = 0; k < ENTRIES; k++) {
      page_re[c][0][k] = (int16_t)floor(0.5 * 32768.0 * c_re[k] + 0.5);
      page_im[c][0][k] = (int16_t)floor(0.5 * 32768.0 * c_im[k] + 0.5);
    }
    for (int l = 0; l < num_aux; l++) {
      double scale = 0.9 * 32767.0;
      for (int k = 0; k < ENTRIES; k++) page_re[c][l + 1][k] = page_im[c][l + 1][k] = 0;
      page_re[c][l + 1][l] = (int16_t)floor(scale * c_re[l] + 0.5);
      page_im[c][l + 1][l] = (int16_t)floor(scale * c_im[l] + 0.5);
      page_re[c][l + 1][l + 1] = (int16_t)floor(-scale * c_re[l + 1] + 0.5);
      page_im[c][l + 1][l + 1] = (int16_t)floor(-scale * c_im[l + 1] + 0.5);
    }
  }
  page_aux = num_aux;
  return num_aux;
}

int ndb_casad_page_word(int chip, int word, int k) {
  if (chip < 0 || chip >= CHIPS || word < 0 || word >= ENTRIES || k < 0 || k >= ENTRIES) return 0;
  return pack_word(page_re[chip][word][k], page_im[chip][word][k]);
}

/* Mirrors a PAGE_CMD write that the chip accepted */
int ndb_casad_model_page(int chip, int beam, int page, int word) {
  int32_t re[ENTRIES], im[ENTRIES];
  if (!model) return -1;
  for (int k = 0; k < ENTRIES; k++) {
    re[k] = page_re[chip][word][k];
    im[k] = page_im[chip][word][k];
  }
  return ndb_cascade_adapt_write_page(model, chip, beam, page, word, re, im);
}

/* Snapshots, events and the faults a test plans */

void ndb_casad_snap(long long first, int interval_clocks) {
  snap_first = first;
  snap_step = 2 * (int64_t)(interval_clocks < 8 ? 8 : interval_clocks);
  snap_next = first;
  snap_stop = INT64_MAX;
}

void ndb_casad_snap_stop(long long first) { snap_stop = first; }

void ndb_casad_event(long long first, int chips, int beam, int run, int clear, int page) {
  if (num_events == MAX_EVENTS) {
    report("adaptation model: too many engine events");
    return;
  }
  if (snap_first >= 0 && first <= snap_next - snap_step && snapshots > 0)
    report("adaptation model: event at instant %lld after the snapshots it precedes were taken", first);
  int pos = num_events;
  while (pos > next_event && events[pos - 1].index > first) {
    events[pos] = events[pos - 1];
    pos--;
  }
  events[pos].index = first;
  events[pos].chips = (unsigned)chips;
  events[pos].beam = beam;
  events[pos].run = run;
  events[pos].clear = clear;
  events[pos].page = page;
  num_events++;
}

/* Snapshots in [from, to) are voids on every chip, as while one chip is in reset */
void ndb_casad_void(long long from, long long to) {
  if (num_voids == MAX_RANGES) {
    report("adaptation model: too many void ranges");
    return;
  }
  voids[num_voids].from = from;
  voids[num_voids].to = to;
  num_voids++;
}

/* Ends the last void range, which a test opens before it knows when the chip rejoins */
void ndb_casad_void_end(long long to) {
  if (num_voids == 0) return;
  if (snap_next > to && voids[num_voids - 1].to > to)
    report("adaptation model: void range ended at instant %lld after snapshots up to %lld were taken", to,
           (long long)snap_next);
  voids[num_voids - 1].to = to;
}

/* The first snapshot in [from, to) trips every adapting beam, on a request of the chip */
void ndb_casad_trip(long long from, long long to, int chip) {
  if (num_trips == MAX_RANGES) {
    report("adaptation model: too many trip ranges");
    return;
  }
  trips[num_trips].from = from;
  trips[num_trips].to = to;
  trip_chip[num_trips] = chip;
  num_trips++;
}

/* The update of the snapshot at an instant misses the chips of a mask, as when one of them is reset */
void ndb_casad_late(long long first, int chips) {
  if (num_lates == MAX_RANGES) {
    report("adaptation model: too many missed updates");
    return;
  }
  if (snap_next > first)
    report("adaptation model: missed update of instant %lld planned after its snapshot", first);
  late_at[num_lates] = first;
  late_chips[num_lates] = (unsigned)chips;
  num_lates++;
}

static int in_void(int64_t index) {
  for (int i = 0; i < num_voids; i++)
    if (index >= voids[i].from && index < voids[i].to) return 1;
  return 0;
}

static int trip_at(int64_t index) {
  for (int i = 0; i < num_trips; i++) {
    if (index >= trips[i].from && index < trips[i].to) {
      trips[i].to = trips[i].from;
      return trip_chip[i];
    }
  }
  return -1;
}

/* Calibrated sample with the reset equalizer, z = 8x */
static void calibrated(int chip, int elem, int64_t index, int32_t *re, int32_t *im) {
  int64_t position = index - base[chip];
  ndb_cint s0, s1;
  ndb_model_unpack_lane((uint64_t)ndb_cas_stim_word(chip, elem, position >> 1), &s0, &s1);
  ndb_cint x = (position & 1) ? s1 : s0;
  *re = UNITY_GAIN * x.re;
  *im = UNITY_GAIN * x.im;
}

static void drain(int64_t first) {
  for (int c = 0; c < num_chips; c++) {
    ndb_engine_record record;
    while (ndb_cascade_adapt_pop(model, c, &record)) {
      if (record.kind != NDB_ENGINE_COMMIT) continue;
      commit_t commit;
      commit.snap = first;
      commit.guard = record.guard;
      memcpy(commit.w_re, record.w_re, sizeof commit.w_re);
      memcpy(commit.w_im, record.w_im, sizeof commit.w_im);
      fifo_push(&fifo[c][record.beam], &commit);
    }
  }
}

static void one_snapshot(int64_t first, unsigned dropped) {
  static int32_t x_re[CHIPS][ENTRIES], x_im[CHIPS][ENTRIES];
  const int32_t *re_ptr[CHIPS], *im_ptr[CHIPS];
  ndb_cascade_faults faults;
  memset(&faults, 0, sizeof faults);
  faults.dropped = dropped;

  while (next_event < num_events && events[next_event].index <= first) {
    event_t *e = &events[next_event++];
    ndb_cascade_adapt_event(model, e->chips, e->beam, e->run, e->clear, e->page);
  }
  if (in_void(first)) {
    void_count++;
    return;
  }

  for (int c = 1; c < num_chips; c++) {
    if (own_of(c - 1, first) - own_of(c, first) != offset[c])
      report("adaptation model: CAS_OFFSET %lld of chip %d, bases %lld and %lld", (long long)offset[c], c,
             (long long)base[c - 1], (long long)base[c]);
  }
  for (int c = 0; c < num_chips; c++) {
    int64_t own = own_of(c, first);
    memset(x_re[c], 0, sizeof x_re[c]);
    memset(x_im[c], 0, sizeof x_im[c]);
    for (int e = 0; e < num_elem; e++)
      for (int t = 0; t < 4; t++) calibrated(c, e, own - t, &x_re[c][4 * e + t], &x_im[c][4 * e + t]);
    re_ptr[c] = x_re[c];
    im_ptr[c] = x_im[c];
  }

  for (int i = 0; i < num_lates; i++)
    if (late_at[i] == first)
      for (int b = 0; b < num_beam; b++) faults.late[b] |= late_chips[i];

  /*
   * The reset chip's marked beams send trip requests without a pass, so the
   * model drops the snapshot there: the merge trips every beam, and only the
   * chips that hold a pass count an update for the trip.
   */
  int requester = trip_at(first);
  if (requester >= 0) {
    trip_snaps++;
    for (int b = 0; b < num_beam; b++) {
      ndb_cascade_status status;
      ndb_cascade_adapt_status(model, requester, b, &status);
      if (!status.frozen) faults.dropped |= 1u << requester;
    }
  }
  ndb_cascade_adapt_snapshot(model, (uint64_t)own_of(0, first), re_ptr, im_ptr, &faults);
  snapshots++;
  drain(first);
}

/* Every snapshot before an instant */
void ndb_casad_run(long long first) {
  if (!model || snap_first < 0) return;
  while (snap_next < first && snap_next < snap_stop) {
    one_snapshot(snap_next, 0);
    snap_next += snap_step;
  }
  while (next_event < num_events && events[next_event].index < first && snap_next >= snap_stop) {
    event_t *e = &events[next_event++];
    ndb_cascade_adapt_event(model, e->chips, e->beam, e->run, e->clear, e->page);
  }
}

/*
 * One snapshot at an instant the test names, outside the schedule of
 * ndb_casad_snap, for a test that learns from the records which snapshots
 * a chip took. A dropped snapshot is dropped on every chip of the model.
 */
void ndb_casad_snapshot(long long first, int dropped) {
  if (!model) return;
  one_snapshot(first, dropped ? (1u << num_chips) - 1u : 0u);
}

/* Word of chip c's own record of a beam at the last snapshot, START in bit 28 */
int ndb_casad_own_word(int chip, int beam, int word) {
  ndb_cascade_trace trace;
  uint32_t words[NDB_CASCADE_CONTRIBUTION_WORDS];
  if (!model || word < 0 || word >= NDB_CASCADE_CONTRIBUTION_WORDS) return 0;
  ndb_cascade_adapt_trace(model, beam, &trace);
  ndb_cascade_pack_contribution(&trace.own[chip], words);
  return (int)words[word];
}

/* Word of the update record of a beam at the last snapshot, with its apply index */
int ndb_casad_update_word(int beam, int apply, int word) {
  ndb_cascade_trace trace;
  uint32_t words[NDB_CASCADE_UPDATE_WORDS];
  if (!model || word < 0 || word >= NDB_CASCADE_UPDATE_WORDS) return 0;
  ndb_cascade_adapt_trace(model, beam, &trace);
  ndb_cascade_pack_update(&trace.update, (uint32_t)apply, words);
  return (int)words[word];
}

/* AD_SWAP_INDEX of a beam took a new value: the next commit of the model goes live there */
void ndb_casad_swap(int chip, int beam, long long index) {
  if (!model) return;
  if (chip < 0 || chip >= num_chips || beam < 0 || beam >= num_beam) return;
  ndb_casad_run(instant_of(chip, index));
  fifo_t *f = &fifo[chip][beam];
  if (fifo_size(f) == 0) {
    report("chip %d beam %d: AD_SWAP_INDEX moved to %lld, the model made no commit for it", chip,
           beam, index);
    return;
  }
  commit_t *commit = &f->items[f->head++];
  if (instant_of(chip, index) <= commit->snap)
    report("chip %d beam %d: commit of the snapshot at instant %lld live at index %lld, before its "
           "snapshot", chip, beam, (long long)commit->snap, index);
  if (!commit->guard) {
    int64_t lead = instant_of(chip, index) - commit->snap;
    if (longest_lead < 0 || lead > longest_lead) longest_lead = lead;
    if (shortest_lead < 0 || lead < shortest_lead) shortest_lead = lead;
  } else {
    guard_live[chip][beam]++;
  }

  ndb_model *m = ndb_cas_chip_model(chip);
  for (int k = 0; k < 4 * num_elem; k++)
    ndb_model_write_weight(m, beam, k, commit->w_re[k], commit->w_im[k]);
  if (ndb_model_event(m, (uint64_t)index, OP_BANK_SWAP | (1u << (16 + beam))) != 0)
    report("chip %d beam %d: swap at %lld refused by the chip model", chip, beam, index);
  memcpy(live_w_re[chip][beam], commit->w_re, sizeof commit->w_re);
  memcpy(live_w_im[chip][beam], commit->w_im, sizeof commit->w_im);

  /* every chip's commit of one update goes live on one instant */
  int64_t n = live_count[chip][beam];
  if (n == live_cap[chip][beam]) {
    int64_t cap = live_cap[chip][beam] ? 2 * live_cap[chip][beam] : 256;
    live_t *grown = (live_t *)realloc(live_instant[chip][beam], sizeof(live_t) * (size_t)cap);
    if (!grown) {
      fprintf(stderr, "ndb_cascade_adapt_dpi: out of memory\n");
      exit(2);
    }
    live_instant[chip][beam] = grown;
    live_cap[chip][beam] = cap;
  }
  live_instant[chip][beam][n].snap = commit->snap;
  live_instant[chip][beam][n].instant = instant_of(chip, index);
  live_count[chip][beam] = n + 1;
  for (int c = 0; c < num_chips; c++) {
    if (c == chip) continue;
    const live_t *other = find_live(c, beam, commit->snap);
    if (other && other->instant != live_instant[chip][beam][n].instant)
      report("beam %d commit of the snapshot at instant %lld: live at instant %lld on chip %d, %lld on chip %d",
             beam, (long long)commit->snap, (long long)other->instant, c,
             (long long)live_instant[chip][beam][n].instant, chip);
  }
  last_swap[chip][beam] = index;
}

/* Results */

int ndb_casad_pending(int chip, int beam) { return fifo_size(&fifo[chip][beam]); }

int ndb_casad_live(int chip, int beam) { return (int)(live_count[chip][beam] - counted_live[chip][beam]); }

int ndb_casad_guard_live(int chip, int beam) { return (int)guard_live[chip][beam]; }

long long ndb_casad_last_swap(int chip, int beam) { return last_swap[chip][beam]; }

int ndb_casad_live_word(int chip, int beam, int k) {
  return pack_word(live_w_re[chip][beam][k], live_w_im[chip][beam][k]);
}

long long ndb_casad_snapshots(void) { return snapshots; }

long long ndb_casad_voids(void) { return void_count; }

long long ndb_casad_trip_snapshots(void) { return trip_snaps; }

long long ndb_casad_lead(int longest) { return longest ? longest_lead : shortest_lead; }

/* AD_STATUS bits, AD_UPDATE_CNT, AD_COMMIT_CNT, AD_TRIP_CNT and the last chip's faults */
void ndb_casad_status(int chip, int beam, int *status, int *updates, int *commits, int *trips,
                     int *faults, int *applied) {
  ndb_cascade_status s;
  ndb_cascade_adapt_status(model, chip, beam, &s);
  *status = (s.frozen ? 1 : 0) | (s.page << 1) | (s.tripped ? 4 : 0) | (s.acquiring ? 8 : 0);
  *updates = (int)(s.updates - counted_updates[chip][beam]);
  *commits = (int)(s.commits - counted_commits[chip][beam]);
  *trips = (int)(s.trips - counted_trips[chip][beam]);
  *faults = (int)s.faults;
  *applied = (int)s.applied;
}

/* rst_n of a chip clears its engine counters, which the model keeps */
void ndb_casad_reset_counts(int chip) {
  for (int b = 0; b < num_beam; b++) {
    ndb_cascade_status s;
    ndb_cascade_adapt_status(model, chip, b, &s);
    counted_updates[chip][b] = s.updates;
    counted_commits[chip][b] = s.commits;
    counted_trips[chip][b] = s.trips;
    counted_live[chip][b] = live_count[chip][b];
    guard_live[chip][b] = 0;
    last_swap[chip][b] = -1;
  }
}
