/* Null depth of the whole array of a cascade, through the link format */
#include <complex.h>
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_cascade_optimum.h"

#define PI 3.14159265358979323846
#define CARRIER_HZ 28.0e9
#define SAMPLE_RATE_HZ 737.28e6
#define HALF_BAND_HZ 300.0e6
#define NUM_FREQ 33
#define TAPS 4
#define CHIP_ELEM 16
#define MAX_CHIPS 4
#define MAX_DIM (MAX_CHIPS * CHIP_ELEM * TAPS)
#define TONE_SAMPLES 4096
#define HISTORY (TAPS - 1)
#define WEIGHT_BITS 16
#define BEAM_BITS 16
#define REQUIRED_NULL_DB 50.0

/* Scenario of the single-chip study */
#define USER_DEG NDB_CASCADE_USER_DEG
#define FIRST_DEG NDB_CASCADE_FIRST_DEG
#define SECOND_DEG NDB_CASCADE_SECOND_DEG
#define TONE_BACKOFF_DB 6.0

typedef double complex cplx;

static double band_freq(int i) { return -HALF_BAND_HZ + 2.0 * HALF_BAND_HZ * i / (NUM_FREQ - 1); }

static cplx response(int dim, const cplx *w, const cplx *a) {
  cplx acc = 0.0;
  for (int k = 0; k < dim; k++) acc += conj(w[k]) * a[k];
  return acc;
}

static int64_t round_half_up(double v) { return (int64_t)floor(v + 0.5); }

static int64_t clamp(int64_t v, int bits, long long *hits) {
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  if (v > high || v < -high - 1) {
    if (hits) (*hits)++;
    return v > high ? high : -high - 1;
  }
  return v;
}

/* Link format: W bits, G guard bits, or a single rounding of the whole sum for guard < 0 */
typedef struct {
  int width;
  int guard;
} link_t;

static int64_t link_sample(int64_t y, int shift, int guard) {
  int down = shift - guard;
  return down >= 0 ? y >> down : y * ((int64_t)1 << -down);
}

/* Tone through the cascade of chips, its response at the tone frequency */
static cplx tone(int chips, const int64_t *wq_re, const int64_t *wq_im, int shift, link_t link,
                 double angle, double freq, double amplitude, long long *link_hits,
                 long long *out_hits) {
  int elems = chips * CHIP_ELEM;
  static int64_t x_re[TONE_SAMPLES + HISTORY][MAX_CHIPS * CHIP_ELEM];
  static int64_t x_im[TONE_SAMPLES + HISTORY][MAX_CHIPS * CHIP_ELEM];
  double omega = 2.0 * PI * freq / SAMPLE_RATE_HZ;
  cplx acc = 0.0;

  for (int n = 0; n < TONE_SAMPLES + HISTORY; n++) {
    for (int e = 0; e < elems; e++) {
      double delay = e * sin(angle * PI / 180.0) / (2.0 * CARRIER_HZ);
      double phase = omega * (n - HISTORY) - 2.0 * PI * (CARRIER_HZ + freq) * delay;
      x_re[n][e] = clamp(round_half_up(amplitude * cos(phase)), 12, NULL);
      x_im[n][e] = clamp(round_half_up(amplitude * sin(phase)), 12, NULL);
    }
  }

  for (int n = 0; n < TONE_SAMPLES; n++) {
    int now = n + HISTORY;
    int64_t total_re = 0, total_im = 0, exact_re = 0, exact_im = 0;
    for (int c = 0; c < chips; c++) {
      int64_t y_re = 0, y_im = 0;
      for (int e = c * CHIP_ELEM; e < (c + 1) * CHIP_ELEM; e++) {
        for (int t = 0; t < TAPS; t++) {
          int k = TAPS * e + t;
          int64_t zr = 8 * x_re[now - t][e], zi = 8 * x_im[now - t][e];
          y_re += wq_re[k] * zr + wq_im[k] * zi;
          y_im += wq_re[k] * zi - wq_im[k] * zr;
        }
      }
      exact_re += y_re;
      exact_im += y_im;
      if (link.guard >= 0) {
        total_re += clamp(link_sample(y_re, shift, link.guard), link.width, link_hits);
        total_im += clamp(link_sample(y_im, shift, link.guard), link.width, link_hits);
        if (c > 0 && c < chips - 1) {
          total_re = clamp(total_re, link.width, link_hits);
          total_im = clamp(total_im, link.width, link_hits);
        }
      }
    }
    int64_t out_re, out_im;
    if (link.guard >= 0) {
      int64_t half = link.guard ? (int64_t)1 << (link.guard - 1) : 0;
      out_re = clamp((total_re + half) >> link.guard, BEAM_BITS, out_hits);
      out_im = clamp((total_im + half) >> link.guard, BEAM_BITS, out_hits);
    } else {
      int64_t half = (int64_t)1 << (shift - 1);
      out_re = clamp((exact_re + half) >> shift, BEAM_BITS, out_hits);
      out_im = clamp((exact_im + half) >> shift, BEAM_BITS, out_hits);
    }
    acc += ((double)out_re + I * (double)out_im) * cexp(-I * omega * n);
  }
  return acc / TONE_SAMPLES;
}

typedef struct {
  double null_db[2];
  long long link_hits;
  long long out_hits;
} depth_t;

static depth_t datapath_depth(int chips, const int64_t *wq_re, const int64_t *wq_im, int shift,
                              link_t link, double amplitude) {
  depth_t d = {{INFINITY, INFINITY}, 0, 0};
  double angles[2] = {FIRST_DEG, SECOND_DEG};
  for (int i = 0; i < NUM_FREQ; i++) {
    double f = band_freq(i);
    cplx main = tone(chips, wq_re, wq_im, shift, link, USER_DEG, f, amplitude, &d.link_hits,
                     &d.out_hits);
    for (int j = 0; j < 2; j++) {
      cplx null = tone(chips, wq_re, wq_im, shift, link, angles[j], f, amplitude, &d.link_hits,
                       &d.out_hits);
      d.null_db[j] = fmin(d.null_db[j], -20.0 * log10(cabs(null) / cabs(main)));
    }
  }
  return d;
}

static void weights_depth(int elems, const cplx *w, double *null_db) {
  cplx a[MAX_DIM];
  double angles[2] = {FIRST_DEG, SECOND_DEG};
  int dim = TAPS * elems;
  null_db[0] = null_db[1] = INFINITY;
  for (int i = 0; i < NUM_FREQ; i++) {
    ndb_cascade_steering(elems, USER_DEG, band_freq(i), a);
    double main = cabs(response(dim, w, a));
    for (int j = 0; j < 2; j++) {
      ndb_cascade_steering(elems, angles[j], band_freq(i), a);
      null_db[j] = fmin(null_db[j], -20.0 * log10(cabs(response(dim, w, a)) / main));
    }
  }
}

int main(void) {
  static const int chip_counts[3] = {1, 2, 4};
  static const link_t links[4] = {{24, 4}, {24, 2}, {24, 0}, {0, -1}};
  static const char *link_names[4] = {"W 24, G 4", "W 24, G 2", "W 24, G 0", "one rounding"};
  double amplitude = 2047.0 * pow(10.0, -TONE_BACKOFF_DB / 20.0);
  double worst_design = INFINITY;
  int status = 0;

  printf(".. table:: Cascade null depth (dB below the main lobe, worst over the band)\n\n");
  printf("   ======  ========  =====  ============  ============  ============  ========  ========\n");
  printf("   chips   elements  shift  path          null 1        null 2        link sat  beam sat\n");
  printf("   ======  ========  =====  ============  ============  ============  ========  ========\n");
  for (int i = 0; i < 3; i++) {
    int chips = chip_counts[i];
    int elems = chips * CHIP_ELEM;
    int dim = TAPS * elems;
    cplx w[MAX_DIM], wq[MAX_DIM], a[MAX_DIM];
    int64_t wq_re[MAX_DIM], wq_im[MAX_DIM];
    double largest = 0.0, null_db[2];

    ndb_cascade_optimum(elems, w);
    for (int k = 0; k < dim; k++) largest = fmax(largest, fmax(fabs(creal(w[k])), fabs(cimag(w[k]))));
    double scale = (double)(((int64_t)1 << (WEIGHT_BITS - 1)) - 1) / largest;
    for (int k = 0; k < dim; k++) {
      wq_re[k] = round_half_up(creal(w[k]) * scale);
      wq_im[k] = round_half_up(cimag(w[k]) * scale);
      wq[k] = (double)wq_re[k] + I * (double)wq_im[k];
    }

    /* the smallest shift that keeps the main-lobe tone 6 dB below full scale */
    double peak = 0.0;
    for (int f = 0; f < NUM_FREQ; f++) {
      ndb_cascade_steering(elems, USER_DEG, band_freq(f), a);
      peak = fmax(peak, 8.0 * amplitude * cabs(response(dim, wq, a)));
    }
    int shift = 0;
    while (peak / ldexp(1.0, shift) > 16384.0) shift++;

    weights_depth(elems, w, null_db);
    printf("   %-6d  %-8d  %-5d  %-12s  %12.1f  %12.1f  %8s  %8s\n", chips, elems, shift,
           "double", null_db[0], null_db[1], "", "");
    weights_depth(elems, wq, null_db);
    printf("   %-6s  %-8s  %-5s  %-12s  %12.1f  %12.1f  %8s  %8s\n", "", "", "", "16-bit alone",
           null_db[0], null_db[1], "", "");
    for (int l = 0; l < 4; l++) {
      if (chips == 1 && l > 0 && l < 3) continue;
      depth_t d = datapath_depth(chips, wq_re, wq_im, shift, links[l], amplitude);
      printf("   %-6s  %-8s  %-5s  %-12s  %12.1f  %12.1f  %8lld  %8lld\n", "", "", "",
             link_names[l], d.null_db[0], d.null_db[1], d.link_hits, d.out_hits);
      if (l == 0 && chips > 1) worst_design = fmin(worst_design, fmin(d.null_db[0], d.null_db[1]));
    }
  }
  printf("   ======  ========  =====  ============  ============  ============  ========  ========\n\n");

  if (worst_design >= REQUIRED_NULL_DB) {
    printf("Requirement, nulls at least 50 dB below the main lobe at 2 and 4 chips with W 24 and "
           "G 4: met (worst %.1f dB).\n", worst_design);
  } else {
    printf("Requirement, nulls at least 50 dB below the main lobe at 2 and 4 chips with W 24 and "
           "G 4: NOT met (worst %.1f dB).\n", worst_design);
    status = 1;
  }
  return status;
}
