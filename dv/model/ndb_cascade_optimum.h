/* Narmada-DBF reference model, double-precision optimum of a cascaded line array */
#ifndef NDB_CASCADE_OPTIMUM_H
#define NDB_CASCADE_OPTIMUM_H

#include <complex.h>

#define NDB_CASCADE_CHIP_ELEM 16
#define NDB_CASCADE_TAPS 4
#define NDB_CASCADE_MAX_DIM (4 * NDB_CASCADE_CHIP_ELEM * NDB_CASCADE_TAPS)

/* Scenario of the null-depth study: user and two interferers 10 dB above it, 20 dB SNR */
#define NDB_CASCADE_USER_DEG 10.0
#define NDB_CASCADE_FIRST_DEG -30.0
#define NDB_CASCADE_SECOND_DEG 45.0

/* Space-time steering of a half-wavelength line array, entry 4e + t */
void ndb_cascade_steering(int elems, double angle_deg, double freq_hz, double complex *a);

/* LCMV weights of the scenario with look constraints at -200, 0 and 200 MHz */
void ndb_cascade_optimum(int elems, double complex *w);

#endif
