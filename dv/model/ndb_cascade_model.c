/* Narmada-DBF reference model, cascade of chips on the partial-sum links */
#include "ndb_cascade_model.h"

#include <string.h>

#define LINK_MAX (((int64_t)1 << (NDB_CASCADE_LINK_BITS - 1)) - 1)
#define LINK_MIN (-((int64_t)1 << (NDB_CASCADE_LINK_BITS - 1)))
#define OUT_MAX 32767
#define OUT_MIN (-32768)

static int64_t clamp(int64_t value, int64_t low, int64_t high, int *hit) {
  if (value > high) {
    if (hit) *hit = 1;
    return high;
  }
  if (value < low) {
    if (hit) *hit = 1;
    return low;
  }
  return value;
}

int32_t ndb_cascade_link_sample(int64_t sum, int shift) {
  int64_t scaled = shift >= NDB_CASCADE_GUARD_BITS
                       ? sum >> (shift - NDB_CASCADE_GUARD_BITS)
                       : sum * ((int64_t)1 << (NDB_CASCADE_GUARD_BITS - shift));
  return (int32_t)clamp(scaled, LINK_MIN, LINK_MAX, NULL);
}

int32_t ndb_cascade_final(int64_t total, int *saturated) {
  int64_t half = (int64_t)1 << (NDB_CASCADE_GUARD_BITS - 1);
  return (int32_t)clamp((total + half) >> NDB_CASCADE_GUARD_BITS, OUT_MIN, OUT_MAX, saturated);
}

void ndb_cascade_stage(int role, int num_beam, const ndb_beat_out *own, int marker,
                       const ndb_link_beat *up, ndb_link_beat *down, ndb_beat_out *out,
                       ndb_cascade_counts *counts) {
  int receives = role == NDB_CASCADE_MIDDLE || role == NDB_CASCADE_LAST;
  int complete = !receives || (up && up->valid);
  uint8_t keep = (uint8_t) ~(3u << NDB_MODEL_TUSER_SAT);
  ndb_link_beat sent;

  memset(&sent, 0, sizeof sent);
  *out = *own;
  for (int b = 0; b < num_beam; b++) {
    int hit[2] = {0, 0};
    out->tuser[b] &= keep;
    for (int s = 0; s < 2; s++) {
      ndb_cint l = own->link[b][s];
      ndb_cint u = {0, 0};
      if (receives && complete) u = up->sample[b][s];
      int64_t total_re = (int64_t)l.re + u.re;
      int64_t total_im = (int64_t)l.im + u.im;
      out->y[b][s].re = ndb_cascade_final(total_re, &hit[s]);
      out->y[b][s].im = ndb_cascade_final(total_im, &hit[s]);
      sent.sample[b][s].re = (int32_t)clamp(total_re, LINK_MIN, LINK_MAX, NULL);
      sent.sample[b][s].im = (int32_t)clamp(total_im, LINK_MIN, LINK_MAX, NULL);
      if (hit[s]) out->tuser[b] |= (uint8_t)(1u << (NDB_MODEL_TUSER_SAT + s));
    }
    if (!complete) out->tuser[b] |= (uint8_t)(1u << NDB_MODEL_TUSER_INCOMPLETE);
    if (counts) {
      counts->saturated[b] += (uint64_t)(hit[0] + hit[1]);
      counts->incomplete[b] += (uint64_t)!complete;
    }
  }

  /* a middle chip sends only complete sums */
  sent.valid = role == NDB_CASCADE_FIRST || (role == NDB_CASCADE_MIDDLE && complete);
  sent.marker = sent.valid && marker;
  sent.index = own->index;
  if (!sent.valid) memset(sent.sample, 0, sizeof sent.sample);
  if (down) *down = sent;
}

void ndb_cascade_chain(int count, int num_beam, const ndb_beat_out *own, const int *hop_ok,
                       ndb_beat_out *out, ndb_cascade_counts *counts) {
  ndb_link_beat link;
  ndb_link_beat next;

  memset(&link, 0, sizeof link);
  for (int c = 0; c < count; c++) {
    int role = count == 1         ? NDB_CASCADE_STANDALONE
               : c == 0           ? NDB_CASCADE_FIRST
               : c == count - 1   ? NDB_CASCADE_LAST
                                  : NDB_CASCADE_MIDDLE;
    if (c > 0 && hop_ok && !hop_ok[c]) link.valid = 0;
    ndb_cascade_stage(role, num_beam, &own[c], 0, c > 0 ? &link : NULL, &next, out,
                      c == count - 1 ? counts : NULL);
    link = next;
  }
}
