/* Narmada-DBF reference model, double-precision scene and optimum */
#ifndef NDB_SCENE_H
#define NDB_SCENE_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Array and sampling */
#define NDB_CARRIER_HZ 28.0e9
#define NDB_SAMPLE_RATE_HZ 737.28e6
#define NDB_MAX_ELEM 16
#define NDB_TAPS 4
#define NDB_MAX_DIM (NDB_MAX_ELEM * NDB_TAPS)
#define NDB_MAX_SOURCES 8
#define NDB_MAX_CONSTRAINTS 8
#define NDB_LANE_TAPS 4
#define NDB_RAW_FULL_SCALE 2047

/* Source defaults: 600 MHz at the 3 dB points, 660 MHz occupied */
#define NDB_DEFAULT_SYMBOL_RATE_HZ 600.0e6
#define NDB_DEFAULT_ROLLOFF 0.1

enum { NDB_SOURCE_QAM16 = 0, NDB_SOURCE_NOISE = 1 };
enum { NDB_CONSTRAINT_LOOK = 0, NDB_CONSTRAINT_DERIVATIVE = 1 };

/*
 * Matrices are passed as separate real and imaginary arrays of doubles.
 * A covariance is dim x dim, row-major. Constraint and blocking matrices
 * are stored column by column (column m starts at m * dim). A space-time
 * entry index is 4 * element + tap, with tap 0 the current sample.
 */

typedef struct ndb_scene ndb_scene;

/* Random numbers (xoshiro256**, seeded by splitmix64) */
typedef struct {
  uint64_t s[4];
} ndb_rng;

void ndb_rng_seed(ndb_rng *rng, uint64_t seed, uint64_t stream);
uint64_t ndb_rng_next(ndb_rng *rng);
double ndb_rng_uniform(ndb_rng *rng);
#ifndef __cplusplus
_Complex double ndb_rng_gauss(ndb_rng *rng);
_Complex double ndb_rng_qam16(ndb_rng *rng);
#endif

/* Pulse shapes, x and t in symbols */
double ndb_sincn(double x);
double ndb_bessel_i0(double x);
double ndb_rrc(double t, double alpha);
double ndb_raised_cosine(double x, double alpha);

/* Scene */
ndb_scene *ndb_scene_new(int num_elem, long long seed);
void ndb_scene_free(ndb_scene *scene);
int ndb_scene_num_elem(const ndb_scene *scene);
int ndb_scene_num_sources(const ndb_scene *scene);
int ndb_scene_add_source(ndb_scene *scene, int kind, double angle_deg, double power_db,
                         double symbol_rate_hz, double rolloff);
int ndb_scene_set_snr(ndb_scene *scene, double snr_db);
int ndb_scene_set_backoff(ndb_scene *scene, double backoff_db);
int ndb_scene_set_lane(ndb_scene *scene, int elem, double gain_db, double phase_deg, int taps,
                       const double *fir_re, const double *fir_im);
double ndb_scene_scale(const ndb_scene *scene);
void ndb_scene_reset(ndb_scene *scene);
int ndb_scene_next(ndb_scene *scene, double *re, double *im, int *i12, int *q12);
void ndb_scene_snapshot(const ndb_scene *scene, double *re, double *im, int *i12, int *q12);

/* Covariance */
int ndb_scene_covariance(const ndb_scene *scene, unsigned source_mask, int with_noise,
                         double *r_re, double *r_im);
int ndb_scene_sample_covariance(ndb_scene *scene, int num_snapshots, int interval, double *r_re,
                                double *r_im);

/* Steering and constraints */
int ndb_steering(int num_elem, double angle_deg, double freq_hz, double *re, double *im);
int ndb_steering_derivative(int num_elem, double angle_deg, double freq_hz, double *re,
                            double *im);
int ndb_constraints(int num_elem, double look_deg, int num, const int *kinds,
                    const double *freqs_hz, double *c_re, double *c_im, double *f_re,
                    double *f_im);

/* Optimum weights */
int ndb_lcmv(int dim, const double *r_re, const double *r_im, int num, const double *c_re,
             const double *c_im, const double *f_re, const double *f_im, double *w_re,
             double *w_im);
int ndb_quiescent(int dim, int num, const double *c_re, const double *c_im, const double *f_re,
                  const double *f_im, double *wd_re, double *wd_im);
int ndb_blocking(int dim, int num, const double *c_re, const double *c_im, double *b_re,
                 double *b_im);
int ndb_gsc(int dim, const double *r_re, const double *r_im, int num, const double *wd_re,
            const double *wd_im, const double *b_re, const double *b_im, double *wa_re,
            double *wa_im, double *w_re, double *w_im);

/* Figures of merit */
double ndb_sinr(int dim, const double *rs_re, const double *rs_im, const double *rin_re,
                const double *rin_im, const double *w_re, const double *w_im);
double ndb_sinr_bound(int dim, const double *rs_re, const double *rs_im, const double *rin_re,
                      const double *rin_im);
double ndb_covariance_ratio(int dim, const double *r_re, const double *r_im, const double *rhat_re,
                            const double *rhat_im);
void ndb_response(int num_elem, const double *w_re, const double *w_im, double angle_deg,
                  double freq_hz, double *out_re, double *out_im);
void ndb_scene_response(const ndb_scene *scene, const double *w_re, const double *w_im,
                        double angle_deg, double freq_hz, double *out_re, double *out_im);
double ndb_null_depth(int num_elem, const double *w_re, const double *w_im, double look_deg,
                      double null_deg, int num_freq, double half_band_hz, double *level_db);

#ifdef __cplusplus
}
#endif

#endif
