/* Narmada-DBF DPI-C glue of the multi-chip testbench: chip models, chain, stimulus */
#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_cascade_model.h"
#include "ndb_cascade_optimum.h"
#include "ndb_model.h"

#define PI 3.14159265358979323846
#define CARRIER_HZ 28.0e9
#define SAMPLE_RATE_HZ 737.28e6
#define RING 8192

typedef struct {
  int64_t u;
  int valid;
  int marker;
  ndb_beat_out beat;
} slot_t;

static int num_chips;
static int num_elem;
static int num_beam;
static uint64_t stim_seed;
static int stim_amplitude = 2047;
static ndb_model *chip_model[NDB_CASCADE_MAX_CHIPS];
static slot_t ring[NDB_CASCADE_MAX_CHIPS][RING];
static ndb_beat_out expected;
static char error_text[256];

/* tones on every element of the array, each from its stream position u0 on */
#define MAX_TONES 64

typedef struct {
  int64_t u0;
  double angle;
  double freq;
  double amplitude;
} tone_t;

static tone_t tones[MAX_TONES];
static int num_tones;
static double measure_freq;
static int64_t measure_u0;

/* optimum weights of the whole array */
static int optimum_words[NDB_CASCADE_MAX_DIM];

/* tone measurement at the output */
static double complex measured[NDB_MODEL_MAX_BEAM];
static long measured_count[NDB_MODEL_MAX_BEAM];

static uint64_t mix(uint64_t x) {
  x += 0x9E3779B97F4A7C15ull;
  x = (x ^ (x >> 30)) * 0xBF58476D1CE4E5B9ull;
  x = (x ^ (x >> 27)) * 0x94D049BB133111EBull;
  return x ^ (x >> 31);
}

static void set_error(const char *text) {
  if (!error_text[0]) snprintf(error_text, sizeof error_text, "%s", text);
}

void ndb_cas_init(int chips, int elems, int beams, int seed) {
  num_chips = chips;
  num_elem = elems;
  num_beam = beams;
  stim_seed = mix((uint64_t)(uint32_t)seed);
  stim_amplitude = 2047;
  num_tones = 0;
  error_text[0] = '\0';
  for (int c = 0; c < NDB_CASCADE_MAX_CHIPS; c++) {
    ndb_model_free(chip_model[c]);
    chip_model[c] = c < chips ? ndb_model_new(elems, beams) : NULL;
    for (int i = 0; i < RING; i++) ring[c][i].u = -1;
  }
  if (chips < 1 || chips > NDB_CASCADE_MAX_CHIPS || !chip_model[0]) {
    fprintf(stderr, "ndb_cas_init: bad sizes %d %d %d\n", chips, elems, beams);
    exit(2);
  }
}

void ndb_cas_amplitude(int amplitude) { stim_amplitude = amplitude; }

void ndb_cas_tone(long long u0, double angle_deg, double freq_hz, double amplitude) {
  if (num_tones == MAX_TONES || (num_tones && tones[num_tones - 1].u0 >= u0)) {
    set_error("tone segments must start in order, at most 64");
    return;
  }
  tones[num_tones].u0 = u0;
  tones[num_tones].angle = angle_deg;
  tones[num_tones].freq = freq_hz;
  tones[num_tones].amplitude = amplitude;
  num_tones++;
}

static int clamp12(double value) {
  double r = floor(value + 0.5);
  return r > 2047.0 ? 2047 : r < -2048.0 ? -2048 : (int)r;
}

static ndb_cint stim_sample(int chip, int lane, int64_t u, int s) {
  ndb_cint x;
  const tone_t *tone = NULL;
  for (int i = 0; i < num_tones && tones[i].u0 <= u; i++) tone = &tones[i];
  if (tone && tone->amplitude > 0.0) {
    int elem = chip * num_elem + lane;
    double delay = elem * sin(tone->angle * PI / 180.0) / (2.0 * CARRIER_HZ);
    double n = (double)(2 * (u - tone->u0) + s);
    double phase = 2.0 * PI * tone->freq * n / SAMPLE_RATE_HZ -
                   2.0 * PI * (CARRIER_HZ + tone->freq) * delay;
    x.re = clamp12(tone->amplitude * cos(phase));
    x.im = clamp12(tone->amplitude * sin(phase));
    return x;
  }
  uint64_t h = mix(stim_seed ^ mix(((uint64_t)chip << 56) ^ ((uint64_t)lane << 48) ^ (uint64_t)u));
  int span = 2 * stim_amplitude + 1;
  x.re = (int)((h >> (s ? 32 : 0) & 0xFFFFu) % (uint64_t)span) - stim_amplitude;
  x.im = (int)((h >> (s ? 48 : 16) & 0xFFFFu) % (uint64_t)span) - stim_amplitude;
  return x;
}

long long ndb_cas_stim_word(int chip, int lane, long long u) {
  ndb_cint s0 = stim_sample(chip, lane, u, 0);
  ndb_cint s1 = stim_sample(chip, lane, u, 1);
  return (long long)ndb_model_pack_lane(s0, s1);
}

void ndb_cas_write_weight(int chip, int beam, int k, int word) {
  ndb_model_write_weight(chip_model[chip], beam, k, (int16_t)(word & 0xFFFF),
                         (int16_t)((uint32_t)word >> 16));
}

void ndb_cas_set_shift(int chip, int beam, int shift) {
  ndb_model_set_shift(chip_model[chip], beam, shift);
}

ndb_model *ndb_cas_chip_model(int chip) { return chip_model[chip]; }

int ndb_cas_event(int chip, long long index, int op) {
  return ndb_model_event(chip_model[chip], (uint64_t)index, (uint32_t)op);
}

void ndb_cas_soft_reset(int chip, long long start_index) {
  ndb_model_soft_reset(chip_model[chip], (uint64_t)start_index);
  ndb_model_clear_pipeline(chip_model[chip]);
}

/* rst_n of one chip: its model returns to the state after reset, and the
   beats it formed before stay for the chips after it */
void ndb_cas_reset_chip(int chip) { ndb_model_reset(chip_model[chip]); }

/* Chip's valid beat at stream position u with its own index */
void ndb_cas_feed(int chip, long long u, long long index, int marker) {
  ndb_beat_in in;
  slot_t *slot = &ring[chip][u % RING];
  memset(&in, 0, sizeof in);
  for (int e = 0; e < num_elem; e++) {
    in.x[e][0] = stim_sample(chip, e, u, 0);
    in.x[e][1] = stim_sample(chip, e, u, 1);
  }
  slot->u = u;
  slot->marker = marker;
  slot->valid = ndb_model_beat(chip_model[chip], (uint64_t)index, 1, &in, &slot->beat);
  if (ndb_model_error(chip_model[chip])[0]) set_error(ndb_model_error(chip_model[chip]));
}

int ndb_cas_has(int chip, long long u) {
  const slot_t *slot = &ring[chip][u % RING];
  return slot->u == u && slot->valid;
}

/*
 * Beam output of chip at stream position u when the chain up to it delivers
 * (complete) or when its own upstream beat is missing. Returns 0 when a beat
 * that the chain needs was never fed.
 */
int ndb_cas_expect(int chip, long long u, int complete) {
  ndb_link_beat link;
  ndb_link_beat next;
  memset(&link, 0, sizeof link);
  int first = complete ? 0 : chip;
  for (int c = first; c <= chip; c++) {
    if (!ndb_cas_has(c, u)) return 0;
    int role = num_chips == 1 ? NDB_CASCADE_STANDALONE
               : c == 0       ? NDB_CASCADE_FIRST
               : c == num_chips - 1 ? NDB_CASCADE_LAST
                                    : NDB_CASCADE_MIDDLE;
    const slot_t *slot = &ring[c][u % RING];
    ndb_cascade_stage(role, num_beam, &slot->beat, slot->marker, c > first ? &link : NULL, &next,
                      &expected, NULL);
    link = next;
  }
  return 1;
}

long long ndb_cas_expect_data(int beam) { return (long long)ndb_model_pack_beam(&expected, beam); }

int ndb_cas_expect_user(int beam) { return expected.tuser[beam]; }

/* Link sample of the chain into chip at u, for checks of what a link carries */
int ndb_cas_link_word(int chip, long long u, int beam, int sample, int part) {
  const slot_t *slot = &ring[chip][u % RING];
  ndb_cint v = slot->beat.link[beam][sample];
  return part ? v.im : v.re;
}

/* Quantized LCMV weights of the whole array, word k of the array */
void ndb_cas_optimum(int elems) {
  double complex w[NDB_CASCADE_MAX_DIM];
  int dim = NDB_CASCADE_TAPS * elems;
  double largest = 0.0;
  ndb_cascade_optimum(elems, w);
  for (int k = 0; k < dim; k++) largest = fmax(largest, fmax(fabs(creal(w[k])), fabs(cimag(w[k]))));
  for (int k = 0; k < dim; k++) {
    int re = (int)floor(creal(w[k]) * 32767.0 / largest + 0.5);
    int im = (int)floor(cimag(w[k]) * 32767.0 / largest + 0.5);
    optimum_words[k] = (int)((uint32_t)(re & 0xFFFF) | ((uint32_t)(im & 0xFFFF) << 16));
  }
}

int ndb_cas_optimum_word(int k) { return optimum_words[k]; }

/* Correlation of beam samples with a tone of freq_hz */
void ndb_cas_measure_clear(long long u0, double freq_hz) {
  measure_u0 = u0;
  measure_freq = freq_hz;
  for (int b = 0; b < NDB_MODEL_MAX_BEAM; b++) {
    measured[b] = 0.0;
    measured_count[b] = 0;
  }
}

void ndb_cas_measure(int beam, long long u, long long data) {
  for (int s = 0; s < 2; s++) {
    int16_t re = (int16_t)((uint64_t)data >> (32 * s));
    int16_t im = (int16_t)((uint64_t)data >> (32 * s + 16));
    double n = (double)(2 * (u - measure_u0) + s);
    double phase = 2.0 * PI * measure_freq * n / SAMPLE_RATE_HZ;
    measured[beam] += ((double)re + I * (double)im) * cexp(-I * phase);
    measured_count[beam]++;
  }
}

double ndb_cas_measured(int beam) {
  return measured_count[beam] ? cabs(measured[beam]) / (double)measured_count[beam] : 0.0;
}

const char *ndb_cas_error(void) { return error_text; }
