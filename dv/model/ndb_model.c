/* Narmada-DBF reference model, bit-exact full-rate path */
#include "ndb_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define RAW_MIN (-2048)
#define RAW_MAX 2047
#define OUT_MIN (-32768)
#define OUT_MAX 32767
#define LINK_MIN (-(1 << 23))
#define LINK_MAX ((1 << 23) - 1)
#define LINK_GUARD 4
#define EQ_HISTORY NDB_MODEL_EQ_TAPS
#define ST_HISTORY NDB_MODEL_ST_TAPS

/* Invalid beats needed to flush both delay lines */
#define FLUSH_BEATS 8

typedef struct {
  uint64_t index;
  uint32_t op;
  ndb_cint weights[NDB_MODEL_MAX_BEAM][NDB_MODEL_WEIGHTS];
  ndb_cint coefs[NDB_MODEL_MAX_ELEM][NDB_MODEL_EQ_TAPS];
} event_t;

typedef struct {
  int full;
  ndb_beat_out beat;
  uint64_t drops;
  uint64_t delivered;
} holding_t;

struct ndb_model {
  int num_elem;
  int num_beam;

  /* configuration */
  int shift[NDB_MODEL_MAX_BEAM];
  uint32_t elem_mask;
  uint32_t lanes;

  /* banks */
  ndb_cint w_shadow[NDB_MODEL_MAX_BEAM][NDB_MODEL_WEIGHTS];
  ndb_cint w_active[NDB_MODEL_MAX_BEAM][NDB_MODEL_WEIGHTS];
  ndb_cint c_shadow[NDB_MODEL_MAX_ELEM][NDB_MODEL_EQ_TAPS];
  ndb_cint c_active[NDB_MODEL_MAX_ELEM][NDB_MODEL_EQ_TAPS];
  int new_bank[NDB_MODEL_MAX_BEAM];

  /* delay lines, entry 0 is the newest sample */
  ndb_cint x_line[NDB_MODEL_MAX_ELEM][EQ_HISTORY];
  ndb_cint z_line[NDB_MODEL_MAX_ELEM][ST_HISTORY];

  /* timed events in index order */
  event_t *events;
  int num_events;
  int started;
  uint64_t next_index;

  /* beam outputs */
  holding_t hold[NDB_MODEL_MAX_BEAM];

  /* counts */
  uint64_t ovr_cnt[NDB_MODEL_MAX_ELEM];
  uint32_t lane_ovr;
  uint64_t beam_sat_cnt[NDB_MODEL_MAX_BEAM];
  uint64_t eq_sat_cnt;
  uint64_t event_cnt;
  uint64_t beats;

  char error[256];
};

static void set_error(ndb_model *m, const char *text, uint64_t value) {
  if (m->error[0]) return;
  snprintf(m->error, sizeof m->error, "%s (%llu)", text, (unsigned long long)value);
}

/* rnd(v, s): round half up, arithmetic shift */
static int64_t round_shift(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

static int32_t saturate(int64_t value, int64_t low, int64_t high, int *hit) {
  if (value > high) {
    *hit = 1;
    return (int32_t)high;
  }
  if (value < low) {
    *hit = 1;
    return (int32_t)low;
  }
  return (int32_t)value;
}

/* Link sample sat24(floor(Y / 2^(s - 4))), a left shift for s below 4 */
static int32_t link_sample(int64_t value, int shift) {
  int hit = 0;
  int64_t scaled = shift >= LINK_GUARD ? value >> (shift - LINK_GUARD)
                                        : value * ((int64_t)1 << (LINK_GUARD - shift));
  return saturate(scaled, LINK_MIN, LINK_MAX, &hit);
}

static int is_full_scale(int32_t value) { return value == RAW_MIN || value == RAW_MAX; }

static int32_t sign_extend(uint64_t value, int width) {
  uint64_t sign = (uint64_t)1 << (width - 1);
  value &= (sign << 1) - 1;
  return (int32_t)((int64_t)(value ^ sign) - (int64_t)sign);
}

ndb_model *ndb_model_new(int num_elem, int num_beam) {
  if (num_elem < 1 || num_elem > NDB_MODEL_MAX_ELEM) return NULL;
  if (num_beam < 1 || num_beam > NDB_MODEL_MAX_BEAM) return NULL;
  ndb_model *m = (ndb_model *)calloc(1, sizeof *m);
  if (!m) return NULL;
  m->events = (event_t *)calloc(NDB_MODEL_MAX_EVENTS, sizeof(event_t));
  if (!m->events) {
    free(m);
    return NULL;
  }
  m->num_elem = num_elem;
  m->num_beam = num_beam;
  ndb_model_reset(m);
  return m;
}

void ndb_model_free(ndb_model *m) {
  if (!m) return;
  free(m->events);
  free(m);
}

void ndb_model_clear_pipeline(ndb_model *m) {
  memset(m->x_line, 0, sizeof m->x_line);
  memset(m->z_line, 0, sizeof m->z_line);
}

void ndb_model_clear_counts(ndb_model *m) {
  memset(m->ovr_cnt, 0, sizeof m->ovr_cnt);
  memset(m->beam_sat_cnt, 0, sizeof m->beam_sat_cnt);
  m->lane_ovr = 0;
  m->eq_sat_cnt = 0;
  m->event_cnt = 0;
  m->beats = 0;
  for (int b = 0; b < NDB_MODEL_MAX_BEAM; b++) {
    m->hold[b].drops = 0;
    m->hold[b].delivered = 0;
  }
}

void ndb_model_reset(ndb_model *m) {
  for (int b = 0; b < NDB_MODEL_MAX_BEAM; b++) m->shift[b] = NDB_MODEL_SHIFT_DEFAULT;
  m->elem_mask = 0;
  m->lanes = (1u << m->num_elem) - 1u;
  memset(m->w_shadow, 0, sizeof m->w_shadow);
  memset(m->w_active, 0, sizeof m->w_active);
  memset(m->c_shadow, 0, sizeof m->c_shadow);
  memset(m->c_active, 0, sizeof m->c_active);
  for (int e = 0; e < NDB_MODEL_MAX_ELEM; e++) {
    m->c_shadow[e][0].re = NDB_MODEL_EQ_UNITY;
    m->c_active[e][0].re = NDB_MODEL_EQ_UNITY;
  }
  memset(m->new_bank, 0, sizeof m->new_bank);
  ndb_model_clear_pipeline(m);
  m->num_events = 0;
  m->started = 0;
  m->next_index = 0;
  memset(m->hold, 0, sizeof m->hold);
  ndb_model_clear_counts(m);
  m->error[0] = '\0';
}

void ndb_model_set_shift(ndb_model *m, int beam, int shift) {
  if (beam >= 0 && beam < NDB_MODEL_MAX_BEAM) m->shift[beam] = shift & 0x1F;
}

void ndb_model_set_elem_mask(ndb_model *m, uint32_t mask) { m->elem_mask = mask & 0xFFFFu; }

uint32_t ndb_model_elem_mask(const ndb_model *m) { return m->elem_mask; }

void ndb_model_set_lanes(ndb_model *m, uint32_t lanes) {
  m->lanes = lanes & ((1u << m->num_elem) - 1u);
}

void ndb_model_write_weight(ndb_model *m, int beam, int k, int re, int im) {
  if (beam < 0 || beam >= NDB_MODEL_MAX_BEAM || k < 0 || k >= NDB_MODEL_WEIGHTS) return;
  m->w_shadow[beam][k].re = (int16_t)re;
  m->w_shadow[beam][k].im = (int16_t)im;
}

void ndb_model_write_coef(ndb_model *m, int elem, int tap, int re, int im) {
  if (elem < 0 || elem >= NDB_MODEL_MAX_ELEM || tap < 0 || tap >= NDB_MODEL_EQ_TAPS) return;
  m->c_shadow[elem][tap].re = (int16_t)re;
  m->c_shadow[elem][tap].im = (int16_t)im;
}

ndb_cint ndb_model_weight(const ndb_model *m, int beam, int k, int active) {
  ndb_cint zero = {0, 0};
  if (beam < 0 || beam >= NDB_MODEL_MAX_BEAM || k < 0 || k >= NDB_MODEL_WEIGHTS) return zero;
  return active ? m->w_active[beam][k] : m->w_shadow[beam][k];
}

ndb_cint ndb_model_coef(const ndb_model *m, int elem, int tap, int active) {
  ndb_cint zero = {0, 0};
  if (elem < 0 || elem >= NDB_MODEL_MAX_ELEM || tap < 0 || tap >= NDB_MODEL_EQ_TAPS) return zero;
  return active ? m->c_active[elem][tap] : m->c_shadow[elem][tap];
}

static uint32_t swap_beams(const ndb_model *m, uint32_t op) {
  return (op >> 16) & 0xFu & ((1u << m->num_beam) - 1u);
}

int ndb_model_event(ndb_model *m, uint64_t index, uint32_t op) {
  uint32_t opcode = op & 0xFu;
  if (opcode < NDB_MODEL_OP_BANK_SWAP || opcode > NDB_MODEL_OP_CAPTURE_START) return -1;
  if (opcode == NDB_MODEL_OP_BANK_SWAP && swap_beams(m, op) == 0) return -1;
  if (opcode == NDB_MODEL_OP_ENGINE_CTL && ((op >> 8) & 3u) == 3u) return -1;
  if (m->started && index < m->next_index) {
    set_error(m, "event registered after its index was processed", index);
    return -1;
  }
  if (m->num_events >= NDB_MODEL_MAX_EVENTS) {
    set_error(m, "event list full", index);
    return -1;
  }

  /* keep index order, equal indices in arrival order */
  int pos = m->num_events;
  while (pos > 0 && m->events[pos - 1].index > index) {
    m->events[pos] = m->events[pos - 1];
    pos--;
  }
  event_t *ev = &m->events[pos];
  ev->index = index;
  ev->op = op;
  memcpy(ev->weights, m->w_shadow, sizeof ev->weights);
  memcpy(ev->coefs, m->c_shadow, sizeof ev->coefs);
  m->num_events++;
  return 0;
}

static void fire(ndb_model *m, const event_t *ev) {
  switch (ev->op & 0xFu) {
    case NDB_MODEL_OP_BANK_SWAP: {
      uint32_t beams = swap_beams(m, ev->op);
      for (int b = 0; b < m->num_beam; b++) {
        if (!(beams & (1u << b))) continue;
        memcpy(m->w_active[b], ev->weights[b], sizeof m->w_active[b]);
        m->new_bank[b] = 1;
        m->event_cnt++;
      }
      break;
    }
    case NDB_MODEL_OP_EQ_SWAP:
      memcpy(m->c_active, ev->coefs, sizeof m->c_active);
      m->event_cnt++;
      break;
    case NDB_MODEL_OP_MASK_SET:
      m->elem_mask = (ev->op >> 16) & 0xFFFFu;
      m->event_cnt++;
      break;
    default:
      /* engine control and capture start have no effect on this path */
      m->event_cnt++;
      break;
  }
}

static void fire_due(ndb_model *m, uint64_t sample) {
  int done = 0;
  while (done < m->num_events && m->events[done].index <= sample) {
    fire(m, &m->events[done]);
    done++;
  }
  if (done) {
    memmove(m->events, m->events + done, sizeof(event_t) * (size_t)(m->num_events - done));
    m->num_events -= done;
  }
}

/*
 * Clock in which an event acts, counted from the clock in which its tagged
 * sample is at the ingest output. The engine applies engine control later,
 * and capture start acts at the selected source, so neither is placed here.
 */
static int act_clock(uint32_t opcode) {
  switch (opcode) {
    case NDB_MODEL_OP_MASK_SET:
      return -1;
    case NDB_MODEL_OP_EQ_SWAP:
      return 1;
    case NDB_MODEL_OP_BANK_SWAP:
      return NDB_MODEL_EQ_LATENCY;
    default:
      return 0;
  }
}

static int targets(const ndb_model *m, uint32_t op) {
  if ((op & 0xFu) != NDB_MODEL_OP_BANK_SWAP) return 1;
  int count = 0;
  for (uint32_t beams = swap_beams(m, op); beams; beams &= beams - 1u) count++;
  return count;
}

void ndb_model_soft_reset(ndb_model *m, uint64_t start_index) {
  uint64_t start_clock = start_index >> 1;
  for (int i = 0; i < m->num_events; i++) {
    const event_t *ev = &m->events[i];
    uint32_t opcode = ev->op & 0xFu;
    int64_t clock = (int64_t)(ev->index >> 1);
    int placed = opcode == NDB_MODEL_OP_BANK_SWAP || opcode == NDB_MODEL_OP_EQ_SWAP ||
                 opcode == NDB_MODEL_OP_MASK_SET;
    if (placed && clock + act_clock(opcode) < (int64_t)start_clock) {
      fire(m, ev);
    } else if (clock <= (int64_t)start_clock) {
      /* fired at the ingest, then cancelled */
      m->event_cnt += (uint64_t)targets(m, ev->op);
    }
  }
  m->num_events = 0;
}

/* One sample through ingest masking, equalizer and combiner */
static void step_sample(ndb_model *m, uint64_t sample, int valid, const ndb_beat_in *in, int s,
                        ndb_beat_out *out, int *eq_saturated) {
  int overrange = 0;

  fire_due(m, sample);

  for (int e = 0; e < m->num_elem; e++) {
    ndb_cint x = {0, 0};
    int live = valid && (m->lanes >> e & 1u) && !(m->elem_mask >> e & 1u);
    if (live) {
      x = in->x[e][s];
      if (is_full_scale(x.re) || is_full_scale(x.im)) {
        overrange = 1;
        m->ovr_cnt[e]++;
        m->lane_ovr |= 1u << e;
      }
    }
    memmove(&m->x_line[e][1], &m->x_line[e][0], sizeof(ndb_cint) * (EQ_HISTORY - 1));
    m->x_line[e][0] = x;

    /* equalizer */
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    for (int t = 0; t < NDB_MODEL_EQ_TAPS; t++) {
      ndb_cint c = m->c_active[e][t];
      ndb_cint v = m->x_line[e][t];
      acc_re += (int64_t)c.re * v.re - (int64_t)c.im * v.im;
      acc_im += (int64_t)c.re * v.im + (int64_t)c.im * v.re;
    }
    int hit = 0;
    ndb_cint z;
    z.re = saturate(round_shift(acc_re, NDB_MODEL_EQ_SHIFT), OUT_MIN, OUT_MAX, &hit);
    z.im = saturate(round_shift(acc_im, NDB_MODEL_EQ_SHIFT), OUT_MIN, OUT_MAX, &hit);
    if (hit && valid) *eq_saturated = 1;
    memmove(&m->z_line[e][1], &m->z_line[e][0], sizeof(ndb_cint) * (ST_HISTORY - 1));
    m->z_line[e][0] = z;
  }

  if (!valid) return;

  /* combiner */
  for (int b = 0; b < m->num_beam; b++) {
    int64_t acc_re = 0;
    int64_t acc_im = 0;
    for (int e = 0; e < m->num_elem; e++) {
      for (int t = 0; t < NDB_MODEL_ST_TAPS; t++) {
        ndb_cint w = m->w_active[b][NDB_MODEL_ST_TAPS * e + t];
        ndb_cint z = m->z_line[e][t];
        acc_re += (int64_t)w.re * z.re + (int64_t)w.im * z.im;
        acc_im += (int64_t)w.re * z.im - (int64_t)w.im * z.re;
      }
    }
    int hit = 0;
    out->link[b][s].re = link_sample(acc_re, m->shift[b]);
    out->link[b][s].im = link_sample(acc_im, m->shift[b]);
    out->y[b][s].re = saturate(round_shift(acc_re, m->shift[b]), OUT_MIN, OUT_MAX, &hit);
    out->y[b][s].im = saturate(round_shift(acc_im, m->shift[b]), OUT_MIN, OUT_MAX, &hit);
    if (hit) {
      out->tuser[b] |= (uint8_t)(1u << (NDB_MODEL_TUSER_SAT + s));
      m->beam_sat_cnt[b]++;
    }
    if (m->new_bank[b]) {
      out->tuser[b] |= (uint8_t)(1u << (NDB_MODEL_TUSER_NEW_BANK + s));
      m->new_bank[b] = 0;
    }
    if (overrange) out->tuser[b] |= (uint8_t)(1u << (NDB_MODEL_TUSER_OVERRANGE + s));
  }
}

static void step_beat(ndb_model *m, uint64_t index, int valid, const ndb_beat_in *in,
                      ndb_beat_out *out) {
  int eq_saturated = 0;
  for (int s = 0; s < 2; s++) step_sample(m, index + (uint64_t)s, valid, in, s, out, &eq_saturated);
  if (valid) {
    m->beats++;
    if (eq_saturated) m->eq_sat_cnt++;
  }
  m->next_index = index + 2;
  m->started = 1;
}

int ndb_model_beat(ndb_model *m, uint64_t index, int valid, const ndb_beat_in *in,
                   ndb_beat_out *out) {
  ndb_beat_out scratch;
  ndb_beat_in zero;
  memset(&zero, 0, sizeof zero);
  if (!out) out = &scratch;
  memset(out, 0, sizeof *out);
  out->index = index;

  if (index & 1u) {
    set_error(m, "beat index must be even", index);
    return 0;
  }
  if (m->started && index < m->next_index) {
    set_error(m, "beat index went back", index);
    return 0;
  }

  /* a jump is a run of invalid beats, and past FLUSH_BEATS they change nothing */
  if (m->started && index > m->next_index) {
    uint64_t gap = (index - m->next_index) / 2;
    uint64_t first = gap > FLUSH_BEATS ? index - 2 * FLUSH_BEATS : m->next_index;
    for (uint64_t n = first; n < index; n += 2) {
      ndb_beat_out unused;
      memset(&unused, 0, sizeof unused);
      step_beat(m, n, 0, &zero, &unused);
    }
  }

  step_beat(m, index, valid, valid && in ? in : &zero, out);
  return valid;
}

int ndb_model_out_step(ndb_model *m, int beam, const ndb_beat_out *offer, int tready) {
  if (beam < 0 || beam >= NDB_MODEL_MAX_BEAM) return 0;
  holding_t *h = &m->hold[beam];
  int accepted = h->full && tready;
  if (accepted) h->delivered++;
  if (offer) {
    if (!h->full || accepted) {
      h->beat = *offer;
      h->full = 1;
    } else {
      h->drops++;
    }
  } else if (accepted) {
    h->full = 0;
  }
  return h->full;
}

int ndb_model_out_full(const ndb_model *m, int beam) {
  if (beam < 0 || beam >= NDB_MODEL_MAX_BEAM) return 0;
  return m->hold[beam].full;
}

const ndb_beat_out *ndb_model_out_beat(const ndb_model *m, int beam) {
  if (beam < 0 || beam >= NDB_MODEL_MAX_BEAM) return NULL;
  return &m->hold[beam].beat;
}

uint64_t ndb_model_count(const ndb_model *m, int which, int n) {
  switch (which) {
    case NDB_MODEL_CNT_OVR:
      return n >= 0 && n < NDB_MODEL_MAX_ELEM ? m->ovr_cnt[n] : 0;
    case NDB_MODEL_CNT_BEAM_SAT:
      return n >= 0 && n < NDB_MODEL_MAX_BEAM ? m->beam_sat_cnt[n] : 0;
    case NDB_MODEL_CNT_EQ_SAT:
      return m->eq_sat_cnt;
    case NDB_MODEL_CNT_EVENT:
      return m->event_cnt;
    case NDB_MODEL_CNT_DROP:
      return n >= 0 && n < NDB_MODEL_MAX_BEAM ? m->hold[n].drops : 0;
    case NDB_MODEL_CNT_DELIVERED:
      return n >= 0 && n < NDB_MODEL_MAX_BEAM ? m->hold[n].delivered : 0;
    case NDB_MODEL_CNT_BEATS:
      return m->beats;
    default:
      return 0;
  }
}

uint32_t ndb_model_lane_ovr(const ndb_model *m) { return m->lane_ovr; }

ndb_cint ndb_model_z(const ndb_model *m, int elem, int t) {
  ndb_cint zero = {0, 0};
  if (elem < 0 || elem >= NDB_MODEL_MAX_ELEM || t < 0 || t >= ST_HISTORY) return zero;
  return m->z_line[elem][t];
}

ndb_model *ndb_model_clone(const ndb_model *m) {
  ndb_model *copy = (ndb_model *)malloc(sizeof *copy);
  if (!copy) return NULL;
  *copy = *m;
  copy->events = (event_t *)malloc(NDB_MODEL_MAX_EVENTS * sizeof(event_t));
  if (!copy->events) {
    free(copy);
    return NULL;
  }
  memcpy(copy->events, m->events, (size_t)m->num_events * sizeof(event_t));
  return copy;
}

void ndb_model_unpack_lane(uint64_t word, ndb_cint *sample0, ndb_cint *sample1) {
  sample0->re = sign_extend(word, 12);
  sample0->im = sign_extend(word >> 12, 12);
  sample1->re = sign_extend(word >> 24, 12);
  sample1->im = sign_extend(word >> 36, 12);
}

uint64_t ndb_model_pack_lane(ndb_cint sample0, ndb_cint sample1) {
  return ((uint64_t)(sample0.re & 0xFFF)) | ((uint64_t)(sample0.im & 0xFFF) << 12) |
         ((uint64_t)(sample1.re & 0xFFF) << 24) | ((uint64_t)(sample1.im & 0xFFF) << 36);
}

uint64_t ndb_model_pack_beam(const ndb_beat_out *out, int beam) {
  const ndb_cint *y = out->y[beam];
  return ((uint64_t)(uint16_t)y[0].re) | ((uint64_t)(uint16_t)y[0].im << 16) |
         ((uint64_t)(uint16_t)y[1].re << 32) | ((uint64_t)(uint16_t)y[1].im << 48);
}

const char *ndb_model_error(const ndb_model *m) { return m->error; }
