/* Narmada-DBF reference model, double-precision optimum of a cascaded line array */
#include "ndb_cascade_optimum.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#define PI 3.14159265358979323846
#define CARRIER_HZ 28.0e9
#define SAMPLE_RATE_HZ 737.28e6
#define HALF_BAND_HZ 300.0e6
#define NUM_FREQ 33
#define TAPS NDB_CASCADE_TAPS
#define MAX_DIM NDB_CASCADE_MAX_DIM
#define USER_DEG NDB_CASCADE_USER_DEG
#define FIRST_DEG NDB_CASCADE_FIRST_DEG
#define SECOND_DEG NDB_CASCADE_SECOND_DEG
#define INTERFERER_DB 10.0
#define SNR_DB 20.0

typedef double complex cplx;

static const double look_freqs[3] = {-200.0e6, 0.0, 200.0e6};

static double band_freq(int i) { return -HALF_BAND_HZ + 2.0 * HALF_BAND_HZ * i / (NUM_FREQ - 1); }

/* Space-time steering of a half-wavelength line array, entry 4e + t */
void ndb_cascade_steering(int elems, double angle_deg, double freq, cplx *a) {
  for (int e = 0; e < elems; e++) {
    double delay = e * sin(angle_deg * PI / 180.0) / (2.0 * CARRIER_HZ);
    for (int t = 0; t < TAPS; t++) {
      double phase = -2.0 * PI * ((CARRIER_HZ + freq) * delay + freq * t / SAMPLE_RATE_HZ);
      a[TAPS * e + t] = cexp(I * phase);
    }
  }
}

/* In-place Cholesky of a Hermitian positive definite matrix, lower triangle */
static int cholesky(int n, cplx *r) {
  for (int j = 0; j < n; j++) {
    double d = creal(r[j * n + j]);
    for (int k = 0; k < j; k++) d -= creal(r[j * n + k] * conj(r[j * n + k]));
    if (d <= 0.0) return -1;
    d = sqrt(d);
    r[j * n + j] = d;
    for (int i = j + 1; i < n; i++) {
      cplx s = r[i * n + j];
      for (int k = 0; k < j; k++) s -= r[i * n + k] * conj(r[j * n + k]);
      r[i * n + j] = s / d;
    }
  }
  return 0;
}

static void cholesky_solve(int n, const cplx *l, const cplx *b, cplx *x) {
  for (int i = 0; i < n; i++) {
    cplx s = b[i];
    for (int k = 0; k < i; k++) s -= l[i * n + k] * x[k];
    x[i] = s / l[i * n + i];
  }
  for (int i = n - 1; i >= 0; i--) {
    cplx s = x[i];
    for (int k = i + 1; k < n; k++) s -= conj(l[k * n + i]) * x[k];
    x[i] = s / l[i * n + i];
  }
}

/* LCMV weights w = R^-1 C (C^H R^-1 C)^-1 f, with three look constraints */
void ndb_cascade_optimum(int elems, cplx *w) {
  int dim = TAPS * elems;
  cplx *r = calloc((size_t)dim * dim, sizeof *r);
  cplx a[MAX_DIM], c[3][MAX_DIM], rc[3][MAX_DIM];
  double angles[2] = {FIRST_DEG, SECOND_DEG};
  double power = pow(10.0, INTERFERER_DB / 10.0);
  double noise = pow(10.0, -SNR_DB / 10.0);
  if (!r) exit(2);

  /* interferers with a flat spectrum over the band, and white noise */
  for (int j = 0; j < 2; j++) {
    for (int i = 0; i < NUM_FREQ; i++) {
      ndb_cascade_steering(elems, angles[j], band_freq(i), a);
      for (int p = 0; p < dim; p++)
        for (int q = 0; q < dim; q++) r[p * dim + q] += power / NUM_FREQ * a[p] * conj(a[q]);
    }
  }
  for (int p = 0; p < dim; p++) r[p * dim + p] += noise;
  if (cholesky(dim, r)) {
    fprintf(stderr, "cascade_study: covariance not positive definite\n");
    exit(2);
  }

  cplx g[3][3], u[3];
  for (int m = 0; m < 3; m++) {
    ndb_cascade_steering(elems, USER_DEG, look_freqs[m], c[m]);
    cholesky_solve(dim, r, c[m], rc[m]);
  }
  for (int m = 0; m < 3; m++)
    for (int k = 0; k < 3; k++) {
      g[m][k] = 0.0;
      for (int p = 0; p < dim; p++) g[m][k] += conj(c[m][p]) * rc[k][p];
    }

  /* 3 x 3 solve g u = f by Gauss-Jordan */
  for (int m = 0; m < 3; m++) u[m] = 1.0;
  for (int col = 0; col < 3; col++) {
    int pivot = col;
    for (int row = col + 1; row < 3; row++)
      if (cabs(g[row][col]) > cabs(g[pivot][col])) pivot = row;
    for (int k = 0; k < 3; k++) {
      cplx t = g[col][k];
      g[col][k] = g[pivot][k];
      g[pivot][k] = t;
    }
    cplx t = u[col];
    u[col] = u[pivot];
    u[pivot] = t;
    for (int row = 0; row < 3; row++) {
      if (row == col) continue;
      cplx f = g[row][col] / g[col][col];
      for (int k = 0; k < 3; k++) g[row][k] -= f * g[col][k];
      u[row] -= f * u[col];
    }
  }
  for (int m = 0; m < 3; m++) u[m] /= g[m][m];
  for (int p = 0; p < dim; p++) {
    w[p] = 0.0;
    for (int m = 0; m < 3; m++) w[p] += rc[m][p] * u[m];
  }
  free(r);
}

