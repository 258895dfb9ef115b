/* Command-line driver for the double-precision scene and optimum */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "ndb_scene.h"

#define DIM_SQ (NDB_MAX_DIM * NDB_MAX_DIM)

typedef struct {
  int num_elem;
  double snr_db;
  double backoff_db;
  long long seed;
  double look_deg;
  int look_set;
  int num_sources;
  int kind[NDB_MAX_SOURCES];
  double angle[NDB_MAX_SOURCES];
  double power_db[NDB_MAX_SOURCES];
  double rate[NDB_MAX_SOURCES];
  double rolloff[NDB_MAX_SOURCES];
  int num_lanes;
  int lane_elem[NDB_MAX_ELEM];
  double lane_gain_db[NDB_MAX_ELEM];
  double lane_phase_deg[NDB_MAX_ELEM];
  int lane_taps[NDB_MAX_ELEM];
  double lane_re[NDB_MAX_ELEM][NDB_LANE_TAPS];
  double lane_im[NDB_MAX_ELEM][NDB_LANE_TAPS];
  int num_constraints;
  int constraint_kind[NDB_MAX_CONSTRAINTS];
  double constraint_freq[NDB_MAX_CONSTRAINTS];
  int num_freq;
  double half_band_hz;
} setup_t;

typedef struct {
  int dim;
  double r_re[DIM_SQ], r_im[DIM_SQ];
  double rs_re[DIM_SQ], rs_im[DIM_SQ];
  double rin_re[DIM_SQ], rin_im[DIM_SQ];
  double c_re[DIM_SQ], c_im[DIM_SQ];
  double f_re[NDB_MAX_CONSTRAINTS], f_im[NDB_MAX_CONSTRAINTS];
  double w_re[NDB_MAX_DIM], w_im[NDB_MAX_DIM];
  double wd_re[NDB_MAX_DIM], wd_im[NDB_MAX_DIM];
  double b_re[DIM_SQ], b_im[DIM_SQ];
  double wa_re[NDB_MAX_DIM], wa_im[NDB_MAX_DIM];
  double wg_re[NDB_MAX_DIM], wg_im[NDB_MAX_DIM];
  double sinr;
  double bound;
} optimum_t;

static void usage(void) {
  fprintf(stderr,
          "usage: ndb_scene optimum|selftest [options]\n"
          "  --elements N           array size (16)\n"
          "  --snr DB               user power over element noise power (20)\n"
          "  --backoff DB           full scale over rms of I or Q (12)\n"
          "  --seed N               random seed (1)\n"
          "  --source K,A,P[,R,B]   qam16|noise, angle deg, power dB, symbol rate Hz, rolloff\n"
          "  --lane E,G,P,RE,IM...  element, gain dB, phase deg, FIR taps as re,im pairs\n"
          "  --look A               look direction deg (angle of the first source)\n"
          "  --constraint K,F       look|derivative, frequency Hz\n");
}

static int split(char *text, char **field, int max) {
  int count = 0;
  for (char *tok = strtok(text, ","); tok && count < max; tok = strtok(NULL, ",")) {
    field[count++] = tok;
  }
  return count;
}

static int parse_setup(int argc, char **argv, setup_t *setup) {
  memset(setup, 0, sizeof *setup);
  setup->num_elem = NDB_MAX_ELEM;
  setup->snr_db = 20.0;
  setup->backoff_db = 12.0;
  setup->seed = 1;
  setup->num_freq = 33;
  setup->half_band_hz = 300.0e6;

  for (int i = 2; i < argc; i++) {
    char *opt = argv[i];
    if (i + 1 >= argc) return -1;
    char *arg = argv[++i];
    char *field[2 + 2 * NDB_LANE_TAPS + 1];
    if (!strcmp(opt, "--elements")) {
      setup->num_elem = atoi(arg);
    } else if (!strcmp(opt, "--snr")) {
      setup->snr_db = atof(arg);
    } else if (!strcmp(opt, "--backoff")) {
      setup->backoff_db = atof(arg);
    } else if (!strcmp(opt, "--seed")) {
      setup->seed = atoll(arg);
    } else if (!strcmp(opt, "--look")) {
      setup->look_deg = atof(arg);
      setup->look_set = 1;
    } else if (!strcmp(opt, "--source")) {
      int n = split(arg, field, 5);
      int s = setup->num_sources;
      if (n < 3 || s >= NDB_MAX_SOURCES) return -1;
      if (!strcmp(field[0], "qam16")) {
        setup->kind[s] = NDB_SOURCE_QAM16;
      } else if (!strcmp(field[0], "noise")) {
        setup->kind[s] = NDB_SOURCE_NOISE;
      } else {
        return -1;
      }
      setup->angle[s] = atof(field[1]);
      setup->power_db[s] = atof(field[2]);
      setup->rate[s] = n > 3 ? atof(field[3]) : NDB_DEFAULT_SYMBOL_RATE_HZ;
      setup->rolloff[s] = n > 4 ? atof(field[4]) : NDB_DEFAULT_ROLLOFF;
      setup->num_sources++;
    } else if (!strcmp(opt, "--lane")) {
      int n = split(arg, field, 3 + 2 * NDB_LANE_TAPS);
      int l = setup->num_lanes;
      if (n < 5 || (n - 3) % 2 || l >= NDB_MAX_ELEM) return -1;
      setup->lane_elem[l] = atoi(field[0]);
      setup->lane_gain_db[l] = atof(field[1]);
      setup->lane_phase_deg[l] = atof(field[2]);
      setup->lane_taps[l] = (n - 3) / 2;
      for (int m = 0; m < setup->lane_taps[l]; m++) {
        setup->lane_re[l][m] = atof(field[3 + 2 * m]);
        setup->lane_im[l][m] = atof(field[4 + 2 * m]);
      }
      setup->num_lanes++;
    } else if (!strcmp(opt, "--constraint")) {
      int n = split(arg, field, 2);
      int m = setup->num_constraints;
      if (n != 2 || m >= NDB_MAX_CONSTRAINTS) return -1;
      if (!strcmp(field[0], "look")) {
        setup->constraint_kind[m] = NDB_CONSTRAINT_LOOK;
      } else if (!strcmp(field[0], "derivative")) {
        setup->constraint_kind[m] = NDB_CONSTRAINT_DERIVATIVE;
      } else {
        return -1;
      }
      setup->constraint_freq[m] = atof(field[1]);
      setup->num_constraints++;
    } else {
      return -1;
    }
  }

  if (setup->num_sources < 1) return -1;
  if (!setup->look_set) setup->look_deg = setup->angle[0];
  if (setup->num_constraints == 0) {
    setup->constraint_kind[0] = NDB_CONSTRAINT_LOOK;
    setup->constraint_freq[0] = 0.0;
    setup->num_constraints = 1;
  }
  return 0;
}

static ndb_scene *build_scene(const setup_t *setup) {
  ndb_scene *scene = ndb_scene_new(setup->num_elem, setup->seed);
  if (!scene) return NULL;
  ndb_scene_set_snr(scene, setup->snr_db);
  ndb_scene_set_backoff(scene, setup->backoff_db);
  for (int s = 0; s < setup->num_sources; s++) {
    if (ndb_scene_add_source(scene, setup->kind[s], setup->angle[s], setup->power_db[s],
                             setup->rate[s], setup->rolloff[s]) < 0) {
      ndb_scene_free(scene);
      return NULL;
    }
  }
  for (int l = 0; l < setup->num_lanes; l++) {
    if (ndb_scene_set_lane(scene, setup->lane_elem[l], setup->lane_gain_db[l],
                           setup->lane_phase_deg[l], setup->lane_taps[l], setup->lane_re[l],
                           setup->lane_im[l])) {
      ndb_scene_free(scene);
      return NULL;
    }
  }
  return scene;
}

static int solve_optimum(const setup_t *setup, ndb_scene *scene, optimum_t *opt) {
  int num = setup->num_constraints;
  unsigned all = (1u << setup->num_sources) - 1u;
  opt->dim = ndb_scene_covariance(scene, all, 1, opt->r_re, opt->r_im);
  ndb_scene_covariance(scene, 1u, 0, opt->rs_re, opt->rs_im);
  ndb_scene_covariance(scene, all & ~1u, 1, opt->rin_re, opt->rin_im);
  if (ndb_constraints(setup->num_elem, setup->look_deg, num, setup->constraint_kind,
                      setup->constraint_freq, opt->c_re, opt->c_im, opt->f_re, opt->f_im) < 0) {
    return -1;
  }
  if (ndb_lcmv(opt->dim, opt->r_re, opt->r_im, num, opt->c_re, opt->c_im, opt->f_re, opt->f_im,
               opt->w_re, opt->w_im)) {
    return -1;
  }
  if (ndb_quiescent(opt->dim, num, opt->c_re, opt->c_im, opt->f_re, opt->f_im, opt->wd_re,
                    opt->wd_im)) {
    return -1;
  }
  if (ndb_blocking(opt->dim, num, opt->c_re, opt->c_im, opt->b_re, opt->b_im) < 0) return -1;
  if (ndb_gsc(opt->dim, opt->r_re, opt->r_im, num, opt->wd_re, opt->wd_im, opt->b_re, opt->b_im,
              opt->wa_re, opt->wa_im, opt->wg_re, opt->wg_im)) {
    return -1;
  }
  opt->sinr = ndb_sinr(opt->dim, opt->rs_re, opt->rs_im, opt->rin_re, opt->rin_im, opt->w_re,
                       opt->w_im);
  opt->bound = ndb_sinr_bound(opt->dim, opt->rs_re, opt->rs_im, opt->rin_re, opt->rin_im);
  return opt->bound > 0.0 ? 0 : -1;
}

/* Text dump for the SciPy cross-check */
static void print_matrix(const char *name, int rows, int cols, const double *re, const double *im,
                         int column_major) {
  printf("matrix %s %d %d\n", name, rows, cols);
  for (int i = 0; i < rows; i++) {
    for (int j = 0; j < cols; j++) {
      int k = column_major ? j * rows + i : i * cols + j;
      printf("%s%.17g %.17g", j ? " " : "", re[k], im[k]);
    }
    printf("\n");
  }
}

static int run_optimum(int argc, char **argv) {
  static setup_t setup;
  static optimum_t opt;
  static const char *kind_name[] = {"qam16", "noise"};
  static const char *constraint_name[] = {"look", "derivative"};

  if (parse_setup(argc, argv, &setup)) {
    usage();
    return 2;
  }
  ndb_scene *scene = build_scene(&setup);
  if (!scene) {
    fprintf(stderr, "ndb_scene: bad scene\n");
    return 2;
  }
  if (solve_optimum(&setup, scene, &opt)) {
    fprintf(stderr, "ndb_scene: optimum failed\n");
    ndb_scene_free(scene);
    return 1;
  }

  int dim = opt.dim;
  int num = setup.num_constraints;
  printf("elements %d\n", setup.num_elem);
  printf("snr_db %.17g\n", setup.snr_db);
  printf("look_deg %.17g\n", setup.look_deg);
  for (int s = 0; s < setup.num_sources; s++) {
    printf("source %d %s %.17g %.17g %.17g %.17g\n", s, kind_name[setup.kind[s]], setup.angle[s],
           setup.power_db[s], setup.rate[s], setup.rolloff[s]);
  }
  for (int l = 0; l < setup.num_lanes; l++) {
    printf("lane %d %.17g %.17g", setup.lane_elem[l], setup.lane_gain_db[l],
           setup.lane_phase_deg[l]);
    for (int m = 0; m < setup.lane_taps[l]; m++) {
      printf(" %.17g %.17g", setup.lane_re[l][m], setup.lane_im[l][m]);
    }
    printf("\n");
  }
  for (int m = 0; m < num; m++) {
    printf("constraint %s %.17g\n", constraint_name[setup.constraint_kind[m]],
           setup.constraint_freq[m]);
  }
  print_matrix("R", dim, dim, opt.r_re, opt.r_im, 0);
  print_matrix("Rs", dim, dim, opt.rs_re, opt.rs_im, 0);
  print_matrix("Rin", dim, dim, opt.rin_re, opt.rin_im, 0);
  print_matrix("C", dim, num, opt.c_re, opt.c_im, 1);
  print_matrix("f", num, 1, opt.f_re, opt.f_im, 1);
  print_matrix("w", dim, 1, opt.w_re, opt.w_im, 1);
  print_matrix("wd", dim, 1, opt.wd_re, opt.wd_im, 1);
  print_matrix("B", dim, dim - num, opt.b_re, opt.b_im, 1);
  print_matrix("wa", dim - num, 1, opt.wa_re, opt.wa_im, 1);
  print_matrix("w_gsc", dim, 1, opt.wg_re, opt.wg_im, 1);
  printf("sinr_db %.17g\n", 10.0 * log10(opt.sinr));
  printf("sinr_bound_db %.17g\n", 10.0 * log10(opt.bound));
  for (int s = 1; s < setup.num_sources; s++) {
    double depth = ndb_null_depth(setup.num_elem, opt.w_re, opt.w_im, setup.look_deg,
                                  setup.angle[s], setup.num_freq, setup.half_band_hz, NULL);
    printf("null_db %d %.17g\n", s, depth);
  }
  ndb_scene_free(scene);
  return 0;
}

/* Self-checks of the scene generator and the solvers */
static int failures;
static int checks;

static void check(const char *name, int ok, const char *detail) {
  checks++;
  if (!ok) failures++;
  printf("%-4s %-34s %s\n", ok ? "ok" : "FAIL", name, detail);
}

static double relative_difference(int n, const double *a_re, const double *a_im,
                                  const double *b_re, const double *b_im) {
  double diff = 0.0;
  double norm = 0.0;
  for (int k = 0; k < n; k++) {
    diff += (a_re[k] - b_re[k]) * (a_re[k] - b_re[k]) + (a_im[k] - b_im[k]) * (a_im[k] - b_im[k]);
    norm += b_re[k] * b_re[k] + b_im[k] * b_im[k];
  }
  return sqrt(diff / norm);
}

static int run_selftest(int argc, char **argv) {
  static setup_t setup;
  static optimum_t opt;
  static double sample_re[DIM_SQ], sample_im[DIM_SQ];
  char detail[160];
  char user[] = "qam16,10,0";
  char first_interferer[] = "noise,-30,10";
  char second_interferer[] = "noise,45,10";
  char source_opt[] = "--source";
  char *defaults[] = {argv[0],    argv[1],          source_opt, user,
                      source_opt, first_interferer, source_opt, second_interferer};

  if (argc > 2) {
    if (parse_setup(argc, argv, &setup)) {
      usage();
      return 2;
    }
  } else {
    parse_setup(8, defaults, &setup);
  }

  /* reproducible streams */
  ndb_scene *first = build_scene(&setup);
  ndb_scene *second = build_scene(&setup);
  setup.seed++;
  ndb_scene *other = build_scene(&setup);
  setup.seed--;
  if (!first || !second || !other) {
    fprintf(stderr, "ndb_scene: bad scene\n");
    return 2;
  }
  int same = 1;
  int differs = 0;
  for (int n = 0; n < 2000; n++) {
    double re1[NDB_MAX_ELEM], im1[NDB_MAX_ELEM], re2[NDB_MAX_ELEM], im2[NDB_MAX_ELEM];
    int i1[NDB_MAX_ELEM], q1[NDB_MAX_ELEM], i2[NDB_MAX_ELEM], q2[NDB_MAX_ELEM];
    ndb_scene_next(first, re1, im1, i1, q1);
    ndb_scene_next(second, re2, im2, i2, q2);
    for (int e = 0; e < setup.num_elem; e++) {
      same &= re1[e] == re2[e] && im1[e] == im2[e] && i1[e] == i2[e] && q1[e] == q2[e];
    }
    ndb_scene_next(other, re2, im2, i2, q2);
    differs |= re1[0] != re2[0];
  }
  check("same seed gives same samples", same, "2000 samples, all elements");
  check("other seed gives other samples", differs, "");
  ndb_scene_reset(second);
  ndb_scene_reset(first);
  same = 1;
  for (int n = 0; n < 100; n++) {
    int i1[NDB_MAX_ELEM], i2[NDB_MAX_ELEM];
    ndb_scene_next(first, NULL, NULL, i1, NULL);
    ndb_scene_next(second, NULL, NULL, i2, NULL);
    for (int e = 0; e < setup.num_elem; e++) same &= i1[e] == i2[e];
  }
  check("reset restarts the streams", same, "");
  ndb_scene_free(second);
  ndb_scene_free(other);

  /* element power and full scale */
  ndb_scene_reset(first);
  double expected = pow(10.0, -setup.snr_db / 10.0);
  for (int s = 0; s < setup.num_sources; s++) expected += pow(10.0, setup.power_db[s] / 10.0);
  double power = 0.0;
  double int_power = 0.0;
  long long clipped = 0;
  int count = 65536;
  for (int n = 0; n < count; n++) {
    double re[NDB_MAX_ELEM], im[NDB_MAX_ELEM];
    int iq[NDB_MAX_ELEM], qq[NDB_MAX_ELEM];
    clipped += ndb_scene_next(first, re, im, iq, qq);
    for (int e = 0; e < setup.num_elem; e++) {
      power += re[e] * re[e] + im[e] * im[e];
      int_power += (double)iq[e] * iq[e] + (double)qq[e] * qq[e];
    }
  }
  power /= (double)count * setup.num_elem;
  int_power /= (double)count * setup.num_elem;
  double rms_db = 10.0 * log10(0.5 * int_power) - 20.0 * log10(NDB_RAW_FULL_SCALE);
  snprintf(detail, sizeof detail, "measured %.4f expected %.4f", power, expected);
  check("element power within 3%", fabs(power / expected - 1.0) < 0.03, detail);
  snprintf(detail, sizeof detail, "I/Q rms %.2f dBFS, backoff %.1f dB, %lld clipped", rms_db,
           setup.backoff_db, clipped);
  check("12-bit rms within 0.2 dB of backoff", fabs(rms_db + setup.backoff_db) < 0.2, detail);

  /* exact optimum, constraint and blocking properties */
  if (solve_optimum(&setup, first, &opt)) {
    check("optimum solves", 0, "");
    return 1;
  }
  int dim = opt.dim;
  int num = setup.num_constraints;
  double worst = 0.0;
  for (int m = 0; m < num; m++) {
    double acc_re = 0.0, acc_im = 0.0;
    for (int k = 0; k < dim; k++) {
      double c_re = opt.c_re[m * dim + k], c_im = opt.c_im[m * dim + k];
      acc_re += c_re * opt.w_re[k] + c_im * opt.w_im[k];
      acc_im += c_re * opt.w_im[k] - c_im * opt.w_re[k];
    }
    worst = fmax(worst, hypot(acc_re - opt.f_re[m], acc_im - opt.f_im[m]));
  }
  snprintf(detail, sizeof detail, "max |C^H w - f| %.2e", worst);
  check("LCMV meets its constraints", worst < 1e-10, detail);

  worst = 0.0;
  double orth = 0.0;
  for (int l = 0; l < dim - num; l++) {
    for (int m = 0; m < num; m++) {
      double acc_re = 0.0, acc_im = 0.0;
      for (int k = 0; k < dim; k++) {
        double c_re = opt.c_re[m * dim + k], c_im = opt.c_im[m * dim + k];
        double b_re = opt.b_re[l * dim + k], b_im = opt.b_im[l * dim + k];
        acc_re += c_re * b_re + c_im * b_im;
        acc_im += c_re * b_im - c_im * b_re;
      }
      worst = fmax(worst, hypot(acc_re, acc_im));
    }
    for (int j = 0; j < dim - num; j++) {
      double acc_re = 0.0, acc_im = 0.0;
      for (int k = 0; k < dim; k++) {
        double a_re = opt.b_re[l * dim + k], a_im = opt.b_im[l * dim + k];
        double b_re = opt.b_re[j * dim + k], b_im = opt.b_im[j * dim + k];
        acc_re += a_re * b_re + a_im * b_im;
        acc_im += a_re * b_im - a_im * b_re;
      }
      orth = fmax(orth, hypot(acc_re - (l == j), acc_im));
    }
  }
  snprintf(detail, sizeof detail, "max |C^H B| %.2e, max |B^H B - I| %.2e", worst, orth);
  check("blocking matrix", worst < 1e-12 && orth < 1e-12, detail);

  double gap = relative_difference(dim, opt.wg_re, opt.wg_im, opt.w_re, opt.w_im);
  snprintf(detail, sizeof detail, "relative difference %.2e", gap);
  check("GSC optimum equals LCMV", gap < 1e-9, detail);

  snprintf(detail, sizeof detail, "LCMV %.3f dB, bound %.3f dB", 10.0 * log10(opt.sinr),
           10.0 * log10(opt.bound));
  check("SINR bound above LCMV SINR", opt.bound >= opt.sinr * (1.0 - 1e-12), detail);

  /*
   * The synthesized data agree with the exact covariance when tr(R^-1 Rhat)
   * is close to the dimension. A model error leaks source power into the
   * noise subspace of R, where it is weighed against the noise power. A 10%
   * error in the element delays moves the ratio by about 0.04, and its own
   * spread is about 1/sqrt(snapshots * dim), or 0.001.
   */
  for (int s = -1; s < setup.num_sources; s++) {
    static double rt_re[DIM_SQ], rt_im[DIM_SQ];
    setup_t part = setup;
    if (s >= 0) {
      part.num_sources = 1;
      part.kind[0] = setup.kind[s];
      part.angle[0] = setup.angle[s];
      part.power_db[0] = setup.power_db[s];
      part.rate[0] = setup.rate[s];
      part.rolloff[0] = setup.rolloff[s];
    }
    ndb_scene *scene = build_scene(&part);
    int snapshots = 16384;
    ndb_scene_sample_covariance(scene, snapshots, 4, sample_re, sample_im);
    ndb_scene_covariance(scene, (1u << part.num_sources) - 1u, 1, rt_re, rt_im);
    double ratio = ndb_covariance_ratio(dim, rt_re, rt_im, sample_re, sample_im);
    if (s >= 0) {
      snprintf(detail, sizeof detail, "source %d alone, %d snapshots, ratio %.5f", s, snapshots,
               ratio);
    } else {
      snprintf(detail, sizeof detail, "all sources, %d snapshots, ratio %.5f", snapshots, ratio);
    }
    check("data match exact covariance", fabs(ratio - 1.0) < 0.01, detail);
    ndb_scene_free(scene);
  }

  ndb_scene_free(first);
  printf("%d passed, %d failed\n", checks - failures, failures);
  return failures ? 1 : 0;
}

int main(int argc, char **argv) {
  if (argc < 2) {
    usage();
    return 2;
  }
  if (!strcmp(argv[1], "optimum")) return run_optimum(argc, argv);
  if (!strcmp(argv[1], "selftest")) return run_selftest(argc, argv);
  usage();
  return 2;
}
