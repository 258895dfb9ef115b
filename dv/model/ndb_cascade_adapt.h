/* Narmada-DBF reference model, distributed adaptation of a cascade (bit-exact fixed point) */
#ifndef NDB_CASCADE_ADAPT_H
#define NDB_CASCADE_ADAPT_H

#include <stdint.h>

#include "ndb_engine_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define NDB_CASCADE_ADAPT_MAX_CHIPS 4
#define NDB_CASCADE_ERROR_BITS 28
#define NDB_CASCADE_INDEX_BITS 28
#define NDB_CASCADE_CONTRIBUTION_WORDS 8
#define NDB_CASCADE_UPDATE_WORDS 5

/*
 * Contribution record of one chip, or the merged record that a chip sends
 * on. snapshot holds the low 28 bits of the snapshot index in the sending
 * chip's own index. fault marks a disagreement found at an earlier merge.
 */
typedef struct {
  int beam;
  int is_void;
  int frozen;
  int timeout;
  int fault;
  uint32_t applied;
  uint32_t snapshot;
  int32_t e_re, e_im;
  uint64_t q;
  uint64_t norm;
} ndb_contribution;

/*
 * Update record. fault says that a trip came from a disagreement (the last
 * chip's cascade-fault interrupt) and is not carried in the record words.
 */
typedef struct {
  int beam;
  int is_void;
  int trip;
  int commit;
  int fault;
  int leak;
  int shift;
  uint32_t snapshot;
  int32_t g_re, g_im;
} ndb_update;

/*
 * Faults a test injects into one snapshot, as chip masks. An absent chip is
 * in reset or has not rejoined: it takes no part, the merge after it times
 * out, and the chips before it get no update record.
 */
typedef struct {
  unsigned dropped;
  unsigned absent;
  unsigned timeout[NDB_ENGINE_MAX_BEAMS];
  unsigned late[NDB_ENGINE_MAX_BEAMS];
  unsigned index_error[NDB_ENGINE_MAX_BEAMS];
} ndb_cascade_faults;

/* What one snapshot did to one beam: chip c's own record, what it sent on, the update */
typedef struct {
  ndb_contribution own[NDB_CASCADE_ADAPT_MAX_CHIPS];
  ndb_contribution merged[NDB_CASCADE_ADAPT_MAX_CHIPS];
  ndb_update update;
  ndb_engine_pass decision;
  int applied[NDB_CASCADE_ADAPT_MAX_CHIPS];
} ndb_cascade_trace;

typedef struct {
  int frozen;
  int page;
  int tripped;
  uint32_t applied;
  uint32_t updates;
  uint32_t commits;
  uint32_t trips;
  uint32_t voids;
  uint32_t late;
  uint32_t faults;
  int marked;
  int acquiring;
  int countdown;
  uint64_t p;
  int reload;
} ndb_cascade_status;

typedef struct ndb_cascade_adapt ndb_cascade_adapt;

/* Life cycle and set-up, chip 0 is the first chip and chips - 1 the last */
ndb_cascade_adapt *ndb_cascade_adapt_new(int chips, int num_beam);
void ndb_cascade_adapt_free(ndb_cascade_adapt *model);
void ndb_cascade_adapt_reset(ndb_cascade_adapt *model);
void ndb_cascade_adapt_set_cfg(ndb_cascade_adapt *model, int chip, int beam,
                               const ndb_engine_cfg *cfg);
void ndb_cascade_adapt_set_offset(ndb_cascade_adapt *model, int chip, uint64_t offset);
int ndb_cascade_adapt_write_page(ndb_cascade_adapt *model, int chip, int beam, int page, int word,
                                 const int32_t *re, const int32_t *im);

/* Engine control on the chips of a mask, and a test's starting wa */
void ndb_cascade_adapt_event(ndb_cascade_adapt *model, unsigned chips, int beam, int run,
                             int clear_wa, int page);
/* rst_n (hard) or soft reset of one chip between snapshots, see Reset of one chip */
void ndb_cascade_adapt_chip_reset(ndb_cascade_adapt *model, int chip, int hard);
/* A TRIP update record taken between snapshots, with the key of no held pass */
void ndb_cascade_adapt_trip(ndb_cascade_adapt *model, unsigned chips, int beam);
void ndb_cascade_adapt_load_wa(ndb_cascade_adapt *model, int chip, int beam, const int32_t *re,
                               const int32_t *im);

/*
 * One snapshot of the array. index is the first chip's sample index of it,
 * x_re[c] and x_im[c] chip c's 64 entries, faults may be NULL.
 */
void ndb_cascade_adapt_snapshot(ndb_cascade_adapt *model, uint64_t index,
                                const int32_t *const *x_re, const int32_t *const *x_im,
                                const ndb_cascade_faults *faults);

/* A stale trip request popped alone by a merge between snapshots, applied on every chip */
void ndb_cascade_adapt_stale_trip(ndb_cascade_adapt *model, int beam);

/* Results */
int ndb_cascade_adapt_pop(ndb_cascade_adapt *model, int chip, ndb_engine_record *record);
void ndb_cascade_adapt_trace(const ndb_cascade_adapt *model, int beam, ndb_cascade_trace *trace);
void ndb_cascade_adapt_status(const ndb_cascade_adapt *model, int chip, int beam,
                              ndb_cascade_status *status);
void ndb_cascade_adapt_wa(const ndb_cascade_adapt *model, int chip, int beam, int32_t *re,
                          int32_t *im);

/* Record arithmetic */
void ndb_cascade_merge(const ndb_contribution *upstream, const ndb_contribution *own,
                       uint32_t hop_offset, ndb_contribution *merged);
void ndb_cascade_timeout(const ndb_contribution *alone, ndb_contribution *merged);

/* Record payloads: bits [27:0] and START in bit 28, SEQ left to the link */
void ndb_cascade_pack_contribution(const ndb_contribution *record, uint32_t *words);
void ndb_cascade_unpack_contribution(const uint32_t *words, ndb_contribution *record);
void ndb_cascade_pack_update(const ndb_update *record, uint32_t apply, uint32_t *words);
void ndb_cascade_unpack_update(const uint32_t *words, ndb_update *record, uint32_t *apply);

#ifdef __cplusplus
}
#endif

#endif
