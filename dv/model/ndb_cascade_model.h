/* Narmada-DBF reference model, cascade of chips on the partial-sum links */
#ifndef NDB_CASCADE_MODEL_H
#define NDB_CASCADE_MODEL_H

#include <stdint.h>

#include "ndb_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NDB_CASCADE_MAX_CHIPS 4
#define NDB_CASCADE_LINK_BITS 24
#define NDB_CASCADE_GUARD_BITS 4

enum {
  NDB_CASCADE_STANDALONE = 0,
  NDB_CASCADE_FIRST = 1,
  NDB_CASCADE_MIDDLE = 2,
  NDB_CASCADE_LAST = 3
};

/* One beat on a partial-sum link */
typedef struct {
  int valid;
  int marker;
  uint64_t index;
  ndb_cint sample[NDB_MODEL_MAX_BEAM][2];
} ndb_link_beat;

/* Per-beam counts of one chip's cascade stage */
typedef struct {
  uint64_t saturated[NDB_MODEL_MAX_BEAM];
  uint64_t incomplete[NDB_MODEL_MAX_BEAM];
} ndb_cascade_counts;

/* L = sat24(floor(Y / 2^(s - 4))) */
int32_t ndb_cascade_link_sample(int64_t sum, int shift);

/* y = sat16(floor((total + 8) / 16)), total the exact sum of link samples */
int32_t ndb_cascade_final(int64_t total, int *saturated);

/*
 * One chip's stage for one valid local beat of its own model. up is the
 * upstream beat of the same instant, or NULL when it is missing; it is
 * ignored by a standalone or first chip. down gets what the chip sends on
 * cas_out (valid low when it sends nothing), and out its beam output beat
 * with the saturation and incomplete bits of the cascade. counts may be NULL.
 */
void ndb_cascade_stage(int role, int num_beam, const ndb_beat_out *own, int marker,
                       const ndb_link_beat *up, ndb_link_beat *down, ndb_beat_out *out,
                       ndb_cascade_counts *counts);

/*
 * A chain of count chips (1 is standalone) for one instant. own[c] is chip
 * c's beat. hop_ok[c] for c from 1 says whether the beat that chip c - 1
 * sends reaches chip c on time; NULL means every hop delivers. out gets the
 * last chip's beam output beat.
 */
void ndb_cascade_chain(int count, int num_beam, const ndb_beat_out *own, const int *hop_ok,
                       ndb_beat_out *out, ndb_cascade_counts *counts);

#ifdef __cplusplus
}
#endif

#endif
