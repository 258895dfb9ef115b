/* Cascade model checks: one chip against standalone, chains against the whole array */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_cascade_model.h"
#include "ndb_model.h"

#define BEATS 4000
#define ELEM 16
#define BEAMS 4
#define LINK_LIMIT ((int64_t)1 << 23)

static uint64_t rng_state = 0x243F6A8885A308D3ull;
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

static void fail(const char *what, long long a, long long b) {
  if (failures < 20) fprintf(stderr, "cascade_test: %s: %lld against %lld\n", what, a, b);
  failures++;
}

static int64_t rnd(int64_t value, int shift) {
  return shift ? (value + ((int64_t)1 << (shift - 1))) >> shift : value;
}

static int64_t sat(int64_t value, int bits, int *hit) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  if (value > high || value < -high - 1) {
    if (hit) *hit = 1;
    return value > high ? high : -high - 1;
  }
  return value;
}

static int64_t floor_link(int64_t value, int shift) {
  return shift >= 4 ? value >> (shift - 4) : value * ((int64_t)1 << (4 - shift));
}

/* Chip model with random active weights and shifts */
typedef struct {
  ndb_model *model;
  ndb_cint w[BEAMS][ELEM * 4];
  ndb_cint history[ELEM][4];
} chip_t;

static void chip_setup(chip_t *chip, const int *shift) {
  chip->model = ndb_model_new(ELEM, BEAMS);
  memset(chip->history, 0, sizeof chip->history);
  for (int b = 0; b < BEAMS; b++) {
    ndb_model_set_shift(chip->model, b, shift[b]);
    for (int k = 0; k < ELEM * 4; k++) {
      chip->w[b][k].re = uniform(-32768, 32767);
      chip->w[b][k].im = uniform(-32768, 32767);
      ndb_model_write_weight(chip->model, b, k, chip->w[b][k].re, chip->w[b][k].im);
    }
  }
  ndb_model_event(chip->model, 0, NDB_MODEL_OP_BANK_SWAP | (0xFu << 16));
}

static void random_beat(ndb_beat_in *in, int amplitude) {
  for (int e = 0; e < ELEM; e++) {
    for (int s = 0; s < 2; s++) {
      int full = uniform(0, 99) == 0;
      in->x[e][s].re = full ? (uniform(0, 1) ? 2047 : -2048) : uniform(-amplitude, amplitude);
      in->x[e][s].im = full ? (uniform(0, 1) ? 2047 : -2048) : uniform(-amplitude, amplitude);
    }
  }
}

/* Exact Y of one sample, from the chip's own copy of the calibrated samples (z = 8x) */
static void direct_sum(chip_t *chip, const ndb_beat_in *in, int s, int64_t y[BEAMS][2]) {
  for (int e = 0; e < ELEM; e++) {
    memmove(&chip->history[e][1], &chip->history[e][0], 3 * sizeof(ndb_cint));
    chip->history[e][0].re = 8 * in->x[e][s].re;
    chip->history[e][0].im = 8 * in->x[e][s].im;
  }
  for (int b = 0; b < BEAMS; b++) {
    int64_t re = 0, im = 0;
    for (int e = 0; e < ELEM; e++) {
      for (int t = 0; t < 4; t++) {
        ndb_cint w = chip->w[b][4 * e + t];
        ndb_cint z = chip->history[e][t];
        re += (int64_t)w.re * z.re + (int64_t)w.im * z.im;
        im += (int64_t)w.re * z.im - (int64_t)w.im * z.re;
      }
    }
    y[b][0] = re;
    y[b][1] = im;
  }
}

/* A chain of one equals today's standalone output, tuser and counter included */
static void standalone_check(void) {
  for (int shift = 0; shift < 32; shift++) {
    int shifts[BEAMS] = {shift, shift, shift, shift};
    chip_t chip;
    ndb_cascade_counts counts;
    chip_setup(&chip, shifts);
    memset(&counts, 0, sizeof counts);
    for (int n = 0; n < 400; n++) {
      ndb_beat_in in;
      ndb_beat_out own, chained, first;
      random_beat(&in, n % 2 ? 2047 : uniform(1, 64));
      ndb_model_beat(chip.model, 2 * (uint64_t)n, 1, &in, &own);
      ndb_cascade_chain(1, BEAMS, &own, NULL, &chained, &counts);
      ndb_cascade_stage(NDB_CASCADE_FIRST, BEAMS, &own, 0, NULL, NULL, &first, NULL);
      for (int b = 0; b < BEAMS; b++) {
        if (chained.tuser[b] != own.tuser[b]) fail("standalone tuser", chained.tuser[b], own.tuser[b]);
        if (first.tuser[b] != own.tuser[b]) fail("first chip tuser", first.tuser[b], own.tuser[b]);
        for (int s = 0; s < 2; s++) {
          if (chained.y[b][s].re != own.y[b][s].re || chained.y[b][s].im != own.y[b][s].im)
            fail("standalone sample", chained.y[b][s].re, own.y[b][s].re);
          if (first.y[b][s].re != own.y[b][s].re || first.y[b][s].im != own.y[b][s].im)
            fail("first chip sample", first.y[b][s].re, own.y[b][s].re);
        }
      }
    }
    for (int b = 0; b < BEAMS; b++) {
      uint64_t today = ndb_model_count(chip.model, NDB_MODEL_CNT_BEAM_SAT, b);
      if (counts.saturated[b] != today) fail("standalone saturation count", (long long)counts.saturated[b], (long long)today);
    }
    ndb_model_free(chip.model);
  }
}

/*
 * Chains of 2 and 4 against the whole array computed in one place, on the
 * beats where no link sample or partial sum saturates, and against the
 * exact single rounding of the whole array.
 */
static void chain_check(int count, long long *compared, long long *skipped, long long *off_by_one) {
  chip_t chips[NDB_CASCADE_MAX_CHIPS];
  int shifts[BEAMS];
  for (int b = 0; b < BEAMS; b++) shifts[b] = uniform(10, 22);
  for (int c = 0; c < count; c++) chip_setup(&chips[c], shifts);

  for (int n = 0; n < BEATS; n++) {
    ndb_beat_out own[NDB_CASCADE_MAX_CHIPS], last;
    int64_t y[NDB_CASCADE_MAX_CHIPS][2][BEAMS][2];
    int amplitude = n % 3 ? 2047 : uniform(1, 300);
    for (int c = 0; c < count; c++) {
      ndb_beat_in in;
      random_beat(&in, amplitude);
      ndb_model_beat(chips[c].model, 2 * (uint64_t)n, 1, &in, &own[c]);
      for (int s = 0; s < 2; s++) direct_sum(&chips[c], &in, s, y[c][s]);
    }
    ndb_cascade_chain(count, BEAMS, own, NULL, &last, NULL);

    for (int b = 0; b < BEAMS; b++) {
      for (int s = 0; s < 2; s++) {
        for (int part = 0; part < 2; part++) {
          int64_t links = 0, exact = 0;
          int link_sat = 0;
          for (int c = 0; c < count; c++) {
            int64_t l = floor_link(y[c][s][b][part], shifts[b]);
            sat(l, 24, &link_sat);
            links += l;
            exact += y[c][s][b][part];
            if (c < count - 1) sat(links, 24, &link_sat);
          }
          int32_t chained = part ? last.y[b][s].im : last.y[b][s].re;
          if (link_sat) {
            (*skipped)++;
            continue;
          }
          (*compared)++;
          int64_t direct = sat((links + 8) >> 4, 16, NULL);
          int64_t single = sat(rnd(exact, shifts[b]), 16, NULL);
          if (chained != direct) fail("chain against the whole array", chained, direct);
          if (chained != single) {
            (*off_by_one)++;
            if (llabs(chained - single) > 1) fail("chain against one rounding", chained, single);
          }
        }
      }
    }
  }
  for (int c = 0; c < count; c++) ndb_model_free(chips[c].model);
}

/* A beat missing on any hop leaves the last chip with its own partial and the incomplete bit */
static void incomplete_check(void) {
  int shifts[BEAMS] = {18, 18, 18, 18};
  chip_t chips[4];
  for (int c = 0; c < 4; c++) chip_setup(&chips[c], shifts);
  for (int n = 0; n < 400; n++) {
    ndb_beat_out own[4], last, alone;
    ndb_cascade_counts counts;
    int hop_ok[4] = {1, 1, 1, 1};
    for (int c = 0; c < 4; c++) {
      ndb_beat_in in;
      random_beat(&in, 2047);
      ndb_model_beat(chips[c].model, 2 * (uint64_t)n, 1, &in, &own[c]);
    }
    int broken = uniform(0, 3);
    if (broken) hop_ok[broken] = 0;
    memset(&counts, 0, sizeof counts);
    ndb_cascade_chain(4, BEAMS, own, hop_ok, &last, &counts);
    ndb_cascade_chain(1, BEAMS, &own[3], NULL, &alone, NULL);
    for (int b = 0; b < BEAMS; b++) {
      int flagged = last.tuser[b] >> NDB_MODEL_TUSER_INCOMPLETE & 1;
      if (flagged != (broken != 0)) fail("incomplete bit", flagged, broken != 0);
      if (counts.incomplete[b] != (uint64_t)(broken != 0)) fail("incomplete count", (long long)counts.incomplete[b], broken != 0);
      if (!broken) continue;
      uint8_t expect = (uint8_t)(alone.tuser[b] | 1u << NDB_MODEL_TUSER_INCOMPLETE);
      if (last.tuser[b] != expect) fail("incomplete tuser", last.tuser[b], expect);
      for (int s = 0; s < 2; s++) {
        if (last.y[b][s].re != alone.y[b][s].re || last.y[b][s].im != alone.y[b][s].im)
          fail("incomplete sample", last.y[b][s].re, alone.y[b][s].re);
      }
    }
  }
  for (int c = 0; c < 4; c++) ndb_model_free(chips[c].model);
}

/* Floor to the link, then half up, equals one rounding for every shift */
static void rounding_check(void) {
  for (int shift = 0; shift < 32; shift++) {
    for (int i = 0; i < 20000; i++) {
      int64_t y = (int64_t)(next_random() >> 25) - ((int64_t)1 << 38);
      if (i < 64) y = i - 32;
      int hit_link = 0, hit_single = 0;
      int32_t link = ndb_cascade_link_sample(y, shift);
      int32_t twice = ndb_cascade_final(link, &hit_link);
      int32_t once = (int32_t)sat(rnd(y, shift), 16, &hit_single);
      if (twice != once || hit_link != hit_single) fail("floor then half up", twice, once);
    }
  }

  /* convergent rounding breaks it: shift 5, sum 81 */
  int64_t link = 81 >> 1;
  int64_t convergent = (link >> 4) + ((link & 15) > 8 || ((link & 15) == 8 && (link >> 4 & 1)));
  if (convergent != 2 || rnd(81, 5) != 3) fail("convergent counterexample", convergent, rnd(81, 5));
}

int main(void) {
  long long compared[2] = {0, 0}, skipped[2] = {0, 0}, off[2] = {0, 0};
  rounding_check();
  standalone_check();
  chain_check(2, &compared[0], &skipped[0], &off[0]);
  chain_check(4, &compared[1], &skipped[1], &off[1]);
  incomplete_check();
  for (int i = 0; i < 2; i++) {
    printf("cascade_test: %d chips, %lld samples compared, %lld with a saturated link skipped, "
           "%lld one LSB from a single rounding\n", i ? 4 : 2, compared[i], skipped[i], off[i]);
    if (compared[i] < 10000) fail("too few samples compared", compared[i], 10000);
  }
  if (failures) {
    printf("cascade_test: FAIL, %d mismatches\n", failures);
    return 1;
  }
  printf("cascade_test: PASS\n");
  return 0;
}
