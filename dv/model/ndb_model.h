/* Narmada-DBF reference model, bit-exact full-rate path */
#ifndef NDB_MODEL_H
#define NDB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define NDB_MODEL_MAX_ELEM 16
#define NDB_MODEL_MAX_BEAM 4
#define NDB_MODEL_EQ_TAPS 8
#define NDB_MODEL_EQ_SHIFT 11
#define NDB_MODEL_ST_TAPS 4
#define NDB_MODEL_WEIGHTS (NDB_MODEL_MAX_ELEM * NDB_MODEL_ST_TAPS)
#define NDB_MODEL_EQ_UNITY 16384
#define NDB_MODEL_SHIFT_DEFAULT 15
#define NDB_MODEL_MAX_EVENTS 256
#define NDB_MODEL_EQ_LATENCY 6

/* Schedule opcodes */
enum {
  NDB_MODEL_OP_BANK_SWAP = 1,
  NDB_MODEL_OP_EQ_SWAP = 2,
  NDB_MODEL_OP_MASK_SET = 3,
  NDB_MODEL_OP_ENGINE_CTL = 4,
  NDB_MODEL_OP_CAPTURE_START = 5
};

/* tuser bits */
#define NDB_MODEL_TUSER_SAT 0
#define NDB_MODEL_TUSER_NEW_BANK 2
#define NDB_MODEL_TUSER_OVERRANGE 4
#define NDB_MODEL_TUSER_INCOMPLETE 6

/* Counter selectors for ndb_model_count */
enum {
  NDB_MODEL_CNT_OVR = 0,       /* per lane */
  NDB_MODEL_CNT_BEAM_SAT = 1,  /* per beam */
  NDB_MODEL_CNT_EQ_SAT = 2,
  NDB_MODEL_CNT_EVENT = 3,
  NDB_MODEL_CNT_DROP = 4,      /* per beam */
  NDB_MODEL_CNT_DELIVERED = 5, /* per beam */
  NDB_MODEL_CNT_BEATS = 6      /* valid beats through the combiner */
};

typedef struct {
  int32_t re;
  int32_t im;
} ndb_cint;

/* One element-stream beat: element, sample 0 or 1 */
typedef struct {
  ndb_cint x[NDB_MODEL_MAX_ELEM][2];
} ndb_beat_in;

/* One combiner output beat, per beam, with the chip's own link samples */
typedef struct {
  ndb_cint y[NDB_MODEL_MAX_BEAM][2];
  uint8_t tuser[NDB_MODEL_MAX_BEAM];
  uint64_t index;
  int64_t tag;
  ndb_cint link[NDB_MODEL_MAX_BEAM][2];
} ndb_beat_out;

typedef struct ndb_model ndb_model;

ndb_model *ndb_model_new(int num_elem, int num_beam);
void ndb_model_free(ndb_model *m);

/* State after rst_n, and the pipeline clear of a soft reset */
void ndb_model_reset(ndb_model *m);
void ndb_model_clear_pipeline(ndb_model *m);
void ndb_model_clear_counts(ndb_model *m);

/* Configuration */
void ndb_model_set_shift(ndb_model *m, int beam, int shift);
void ndb_model_set_elem_mask(ndb_model *m, uint32_t mask);
uint32_t ndb_model_elem_mask(const ndb_model *m);
void ndb_model_set_lanes(ndb_model *m, uint32_t lanes);

/* Banks: shadow writes, and reads of either bank */
void ndb_model_write_weight(ndb_model *m, int beam, int k, int re, int im);
void ndb_model_write_coef(ndb_model *m, int elem, int tap, int re, int im);
ndb_cint ndb_model_weight(const ndb_model *m, int beam, int k, int active);
ndb_cint ndb_model_coef(const ndb_model *m, int elem, int tap, int active);

/*
 * Timed event in the CMD_OP format at a sample index. A swap copies the
 * shadow as it is when the event is registered, so callers must not write
 * the shadow between registering a swap and the swap's sample.
 * Returns 0, or -1 for an invalid command or an index already processed.
 */
int ndb_model_event(ndb_model *m, uint64_t index, uint32_t op);

/*
 * Soft reset starting in the clock in which start_index is at the ingest
 * output. Events that acted before it take effect, and the others are
 * cancelled. Engine control and capture start are only counted.
 */
void ndb_model_soft_reset(ndb_model *m, uint64_t start_index);

/*
 * Element-stream beat at index (sample 0). Beats come in rising index
 * order, and a jump is filled with invalid beats. An invalid beat gives no
 * output and returns 0.
 */
int ndb_model_beat(ndb_model *m, uint64_t index, int valid, const ndb_beat_in *in,
                   ndb_beat_out *out);

/*
 * Beam output holding register for one clock: offer is the combiner beat
 * of this clock or NULL, tready the sink's ready in this clock. Returns
 * whether the register holds a beat in the next clock.
 */
int ndb_model_out_step(ndb_model *m, int beam, const ndb_beat_out *offer, int tready);
int ndb_model_out_full(const ndb_model *m, int beam);
const ndb_beat_out *ndb_model_out_beat(const ndb_model *m, int beam);

uint64_t ndb_model_count(const ndb_model *m, int which, int n);
uint32_t ndb_model_lane_ovr(const ndb_model *m);

/* Calibrated sample z_e[n - t] of the last sample processed, t = 0 to 3 */
ndb_cint ndb_model_z(const ndb_model *m, int elem, int t);

/* Independent copy with its pending events, to try out an alternative */
ndb_model *ndb_model_clone(const ndb_model *m);

/* Packing in the port formats */
void ndb_model_unpack_lane(uint64_t word, ndb_cint *sample0, ndb_cint *sample1);
uint64_t ndb_model_pack_lane(ndb_cint sample0, ndb_cint sample1);
uint64_t ndb_model_pack_beam(const ndb_beat_out *out, int beam);

/* First error, empty when none */
const char *ndb_model_error(const ndb_model *m);

#ifdef __cplusplus
}
#endif

#endif
