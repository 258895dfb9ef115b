/* Record path testbench DPI-C: record words and merge arithmetic of the cascade model */
#include <stdint.h>
#include <string.h>

#include "ndb_cascade_adapt.h"

static void to_record(const int *words, ndb_contribution *record) {
  uint32_t raw[NDB_CASCADE_CONTRIBUTION_WORDS];
  for (int i = 0; i < NDB_CASCADE_CONTRIBUTION_WORDS; i++) raw[i] = (uint32_t)words[i];
  ndb_cascade_unpack_contribution(raw, record);
}

static void to_words(const ndb_contribution *record, int *words) {
  uint32_t raw[NDB_CASCADE_CONTRIBUTION_WORDS];
  ndb_cascade_pack_contribution(record, raw);
  for (int i = 0; i < NDB_CASCADE_CONTRIBUTION_WORDS; i++) words[i] = (int)raw[i];
}

void ndb_rt_pack_contribution(int beam, int is_void, int frozen, int timeout, int fault,
                              int applied, int snapshot, int e_re, int e_im, int64_t q,
                              int64_t norm, int *words) {
  ndb_contribution record;
  memset(&record, 0, sizeof record);
  record.beam = beam;
  record.is_void = is_void;
  record.frozen = frozen;
  record.timeout = timeout;
  record.fault = fault;
  record.applied = (uint32_t)applied;
  record.snapshot = (uint32_t)snapshot;
  record.e_re = e_re;
  record.e_im = e_im;
  record.q = (uint64_t)q;
  record.norm = (uint64_t)norm;
  to_words(&record, words);
}

void ndb_rt_unpack_contribution(const int *words, int *beam, int *is_void, int *frozen,
                                int *timeout, int *fault, int *applied, int *snapshot, int *e_re,
                                int *e_im, int64_t *q, int64_t *norm) {
  ndb_contribution record;
  to_record(words, &record);
  *beam = record.beam;
  *is_void = record.is_void;
  *frozen = record.frozen;
  *timeout = record.timeout;
  *fault = record.fault;
  *applied = (int)record.applied;
  *snapshot = (int)record.snapshot;
  *e_re = record.e_re;
  *e_im = record.e_im;
  *q = (int64_t)record.q;
  *norm = (int64_t)record.norm;
}

void ndb_rt_merge(const int *upstream, const int *own, int hop_offset, int *merged) {
  ndb_contribution up, mine, out;
  to_record(upstream, &up);
  to_record(own, &mine);
  ndb_cascade_merge(&up, &mine, (uint32_t)hop_offset, &out);
  to_words(&out, merged);
}

void ndb_rt_timeout(const int *alone, int *merged) {
  ndb_contribution record, out;
  to_record(alone, &record);
  ndb_cascade_timeout(&record, &out);
  to_words(&out, merged);
}

void ndb_rt_pack_update(int beam, int is_void, int trip, int commit, int leak, int shift,
                        int snapshot, int g_re, int g_im, int apply, int *words) {
  ndb_update record;
  uint32_t raw[NDB_CASCADE_UPDATE_WORDS];
  memset(&record, 0, sizeof record);
  record.beam = beam;
  record.is_void = is_void;
  record.trip = trip;
  record.commit = commit;
  record.leak = leak;
  record.shift = shift;
  record.snapshot = (uint32_t)snapshot;
  record.g_re = g_re;
  record.g_im = g_im;
  ndb_cascade_pack_update(&record, (uint32_t)apply, raw);
  for (int i = 0; i < NDB_CASCADE_UPDATE_WORDS; i++) words[i] = (int)raw[i];
}

void ndb_rt_unpack_update(const int *words, int *beam, int *is_void, int *trip, int *commit,
                          int *leak, int *shift, int *snapshot, int *g_re, int *g_im, int *apply) {
  ndb_update record;
  uint32_t raw[NDB_CASCADE_UPDATE_WORDS], low;
  for (int i = 0; i < NDB_CASCADE_UPDATE_WORDS; i++) raw[i] = (uint32_t)words[i];
  ndb_cascade_unpack_update(raw, &record, &low);
  *beam = record.beam;
  *is_void = record.is_void;
  *trip = record.trip;
  *commit = record.commit;
  *leak = record.leak;
  *shift = record.shift;
  *snapshot = (int)record.snapshot;
  *g_re = record.g_re;
  *g_im = record.g_im;
  *apply = (int)low;
}
