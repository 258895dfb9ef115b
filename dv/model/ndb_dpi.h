/* Narmada-DBF DPI-C glue, C-side access for other DPI files */
#ifndef NDB_DPI_H
#define NDB_DPI_H

#include <stdint.h>

#include "ndb_model.h"

/* The full-rate model the scoreboard runs */
ndb_model *ndb_dpi_model(void);

/* Element-stream beat of the aligned lanes at stream position u */
void ndb_dpi_beat_in(int64_t u, ndb_beat_in *in);

/*
 * Lane stimulus from precomputed 12-bit samples, laid out as
 * [elem][2 * (u - u0) + sample][re, im]. The stimulus frees them.
 */
int ndb_dpi_stim_samples(int64_t u0, int64_t u1, int16_t *samples);

/* Trajectory record the engine model offered for the snapshot at sample index */
void ndb_cal_traj_note(int beam, uint32_t passes, int64_t index, const int32_t *w_re,
                       const int32_t *w_im);

#endif
