/* Narmada-DBF reference model, adaptation engine (bit-exact fixed point) */
#ifndef NDB_ENGINE_MODEL_H
#define NDB_ENGINE_MODEL_H

#include <stddef.h>
#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NDB_ENGINE_MAX_ENTRIES 64
#define NDB_ENGINE_MAX_AUX 63
#define NDB_ENGINE_MAX_BEAMS 4
#define NDB_ENGINE_PAGES 2
#define NDB_ENGINE_PAGE_WORDS 64

enum { NDB_RUN_KEEP = 0, NDB_RUN_FREEZE = 1, NDB_RUN_THAW = 2 };
enum { NDB_ENGINE_UPDATE = 0, NDB_ENGINE_COMMIT = 1, NDB_ENGINE_TRAJ = 2 };

/* AD_CFG, AD_STEP, AD_ACQ_LEN, AD_DELTA and AD_GUARD of one beam */
typedef struct {
  int num_aux;
  int commit_period;
  int auto_swap;
  int acq_mu;
  int acq_leak;
  int trk_mu;
  int trk_leak;
  int smooth;
  int acq_len;
  uint32_t delta;
  uint32_t guard;
} ndb_engine_cfg;

/* Intermediate values of one pass, for diagnosis */
typedef struct {
  int32_t d_re, d_im;
  int32_t e_re, e_im;
  uint64_t q;
  uint64_t p;
  uint64_t denom;
  int nz;
  uint32_t mant;
  int64_t recip;
  int32_t g_re, g_im;
  int mu;
  int leak;
  int shift;
  uint64_t norm;
} ndb_engine_pass;

/*
 * One expected output of the engine. An update carries wa after the pass
 * (entries from L on are zero). A commit carries the 64 weights written to
 * the shadow bank. An update with tripped set is the pass that tripped the
 * guard, and its wa is the cleared one. A commit with guard set is the
 * commit-only pass that follows a trip. A trajectory record carries the
 * weights of a commit, or with per-update records the w formed from the wa
 * each pass started with. Snapshot counts the snapshots the model had taken
 * before the one that made the record, and passes counts the beam's passes
 * since reset up to and including that one.
 */
typedef struct {
  int kind;
  int beam;
  int tripped;
  int guard;
  int swap;
  int num_aux;
  uint64_t sequence;
  uint64_t snapshot;
  uint32_t passes;
  int32_t wa_re[NDB_ENGINE_MAX_AUX];
  int32_t wa_im[NDB_ENGINE_MAX_AUX];
  int32_t w_re[NDB_ENGINE_MAX_ENTRIES];
  int32_t w_im[NDB_ENGINE_MAX_ENTRIES];
  ndb_engine_pass pass;
} ndb_engine_record;

/* Queue of expected records, zeroed before first use */
typedef struct {
  ndb_engine_record *items;
  size_t head;
  size_t tail;
  size_t size;
  uint64_t sequence;
} ndb_engine_queue;

ndb_engine_record *ndb_engine_queue_push(ndb_engine_queue *queue, uint64_t snapshot);
int ndb_engine_queue_pop(ndb_engine_queue *queue, ndb_engine_record *record);
int ndb_engine_queue_pending(const ndb_engine_queue *queue);
void ndb_engine_queue_clear(ndb_engine_queue *queue);
void ndb_engine_queue_free(ndb_engine_queue *queue);

typedef struct {
  int frozen;
  int page;
  int tripped;
  int acquiring;
  int countdown;
  uint32_t since_clear;
  uint64_t p;
  int reload;
  uint32_t updates;
  uint32_t commits;
  uint32_t trips;
} ndb_engine_status;

typedef struct ndb_engine_model ndb_engine_model;

/* Life cycle and resets */
ndb_engine_model *ndb_engine_model_new(int num_elem, int num_beam);
void ndb_engine_model_free(ndb_engine_model *model);
void ndb_engine_model_reset(ndb_engine_model *model);
void ndb_engine_model_soft_reset(ndb_engine_model *model);
void ndb_engine_model_soft_reset_abort(ndb_engine_model *model, unsigned aborted);

/* Configuration and pages */
void ndb_engine_cfg_reset(ndb_engine_cfg *cfg);
void ndb_engine_model_set_cfg(ndb_engine_model *model, int beam, const ndb_engine_cfg *cfg);
void ndb_engine_model_set_traj_per_update(ndb_engine_model *model, int per_update);
/* pending_pages holds bit 2 * beam + page for every page a pending event selects */
int ndb_engine_model_page_blocked(const ndb_engine_model *model, int beam, int page,
                                  unsigned pending_pages);
int ndb_engine_model_write_page(ndb_engine_model *model, int beam, int page, int word,
                                const int32_t *re, const int32_t *im, unsigned pending_pages);
/* oldest_open is the snapshot of the oldest record the engine has yet to give */
int ndb_engine_model_event_pending(const ndb_engine_model *model, int beam, int page,
                                   uint64_t oldest_open);
void ndb_engine_model_read_page(const ndb_engine_model *model, int beam, int page, int word,
                                int32_t *re, int32_t *im);

/* Work in sample order */
void ndb_engine_model_event(ndb_engine_model *model, int beam, int run, int clear_wa, int page);
void ndb_engine_model_snapshot(ndb_engine_model *model, const int32_t *x_re, const int32_t *x_im);

/* Results */
int ndb_engine_model_pop(ndb_engine_model *model, ndb_engine_record *record);
int ndb_engine_model_pending(const ndb_engine_model *model);
uint64_t ndb_engine_model_snapshots(const ndb_engine_model *model);
void ndb_engine_model_status(const ndb_engine_model *model, int beam, ndb_engine_status *status);
void ndb_engine_model_wa(const ndb_engine_model *model, int beam, int32_t *re, int32_t *im);

/* Arithmetic pieces */
int64_t ndb_engine_rnd(int64_t value, int shift);
int64_t ndb_engine_sat(int64_t value, int bits);
int64_t ndb_engine_recip(uint32_t mant);

/* Pass steps, shared with the cascade model */
void ndb_engine_project(const int16_t *c_re, const int16_t *c_im, int entries,
                        const int32_t *x_re, const int32_t *x_im, int32_t *out_re,
                        int32_t *out_im);
void ndb_engine_error(int32_t d_re, int32_t d_im, const int32_t *wa_re, const int32_t *wa_im,
                      const int32_t *u_re, const int32_t *u_im, int aux, int bits,
                      int32_t *e_re, int32_t *e_im);
uint64_t ndb_engine_power(const int32_t *re, const int32_t *im, int count);
void ndb_engine_tail(const ndb_engine_cfg *cfg, uint32_t since_clear, uint64_t *p, int *reload,
                     int32_t e_re, int32_t e_im, uint64_t q, ndb_engine_pass *pass);
uint64_t ndb_engine_step(const int32_t *wa_re, const int32_t *wa_im, const int32_t *u_re,
                         const int32_t *u_im, int aux, int32_t g_re, int32_t g_im, int shift,
                         int leak, int32_t *new_re, int32_t *new_im);
int ndb_engine_guard_trips(uint64_t norm, uint32_t guard);
int ndb_engine_commit_due(int *countdown, int commit_period);
void ndb_engine_weights(const int16_t (*page_re)[NDB_ENGINE_MAX_ENTRIES],
                        const int16_t (*page_im)[NDB_ENGINE_MAX_ENTRIES], int entries, int aux,
                        const int32_t *wa_re, const int32_t *wa_im, int32_t *w_re, int32_t *w_im);

/* Checks of the fixed-point path against double precision, returns failures */
int ndb_engine_model_selfcheck(int verbose);

#ifdef __cplusplus
}
#endif

#endif
