/* Narmada-DBF reference model, double-precision scene and optimum of a cascaded array */
#ifndef NDB_CASCADE_SCENE_H
#define NDB_CASCADE_SCENE_H

#include <complex.h>
#include <stdint.h>

#include "ndb_cascade_optimum.h"

#define NDB_CASCADE_SCENE_SOURCES 4
#define NDB_CASCADE_SCENE_CONSTRAINTS 8

/*
 * Wideband plane waves on the line array of chips × 16 elements, element
 * 16c + e being element e of chip c. Matrices are dim × dim, row-major, with
 * dim = 64 × chips and entry 4 × element + tap.
 */
typedef struct ndb_cascade_scene ndb_cascade_scene;

enum { NDB_CASCADE_QAM16 = 0, NDB_CASCADE_NOISE = 1 };

ndb_cascade_scene *ndb_cascade_scene_new(int chips, uint64_t seed);
void ndb_cascade_scene_free(ndb_cascade_scene *scene);
int ndb_cascade_scene_add_source(ndb_cascade_scene *scene, int kind, double angle_deg,
                                 double power_db, double symbol_rate_hz, double rolloff);
void ndb_cascade_scene_set_snr(ndb_cascade_scene *scene, double snr_db);
void ndb_cascade_scene_set_backoff(ndb_cascade_scene *scene, double backoff_db);
int ndb_cascade_scene_dim(const ndb_cascade_scene *scene);

/* Calibrated snapshot of every chip (8 × the 12-bit sample), x_re[c][k] */
void ndb_cascade_scene_snapshot(ndb_cascade_scene *scene, int32_t x_re[][64], int32_t x_im[][64]);
long ndb_cascade_scene_clipped(const ndb_cascade_scene *scene);

/* Exact covariance of the sources in a mask, with or without the noise */
void ndb_cascade_scene_covariance(const ndb_cascade_scene *scene, unsigned sources, int with_noise,
                                  double complex *r);

/* Look and derivative constraints of the whole array, column m at m × dim */
void ndb_cascade_constraints(int elems, double look_deg, int num, const int *derivative,
                             const double *freqs_hz, double complex *c, double complex *f);

/*
 * Block-diagonal GSC: wd is the whole array's quiescent C (C^H C)^-1 f, and
 * the blocking columns of chip c span the null space of its own rows of C.
 * b holds chip c's aux columns of 64 entries at b + 64 × aux × c.
 */
int ndb_cascade_block_gsc_basis(int chips, int num, const double complex *c,
                                const double complex *f, double complex *wd, double complex *b);

/* Optimum weights and figures */
int ndb_cascade_lcmv(int dim, const double complex *r, int num, const double complex *c,
                     const double complex *f, double complex *w);
int ndb_cascade_block_gsc(int chips, int aux, const double complex *r, const double complex *wd,
                          const double complex *b, double complex *w);
double ndb_cascade_sinr(int dim, const double complex *rs, const double complex *rin,
                        const double complex *w);
double ndb_cascade_sinr_bound(int dim, const double complex *rs, const double complex *rin);

#endif
