/* ============================================================================
 * fr_cal_bench.h
 * Scene, engine driver and numerics of the engine targets
 * ============================================================================
 */
#ifndef FR_CAL_BENCH_H
#define FR_CAL_BENCH_H

#include <complex.h>
#include <stdint.h>

#include "fr_cal_model.h"
#include "fr_cal_regs.h"
#include "fr_core.h"

/* ----------------------------------------------------------------------------
 * Scene
 * ------------------------------------------------------------------------- */
#define BENCH_SYMBOLS    128
#define BENCH_GROUPS     8
#define BENCH_SEEDS      8
#define BENCH_CHANNEL    "dv/tests/cases/target_loss.scn"

/* Fixed-point receiver of the loss target at a SER of 1e-4, mean of its
 * 8 seeds (21.106 to 21.164 dB) */
#define BENCH_SNR_DB     21.14

#define BENCH_SKEW       0.1
#define BENCH_GAIN       0.05
#define BENCH_OFFSET     1.0

/* Equalizer of the loss target */
#define BENCH_CURSOR     2
#define BENCH_THRESHOLD  48

typedef struct {
  int        seed;
  fr_channel channel;
  fr_fix_set fix;
  fr_dp_regs regs;
  int        order[BENCH_GROUPS];
  double     gain[BENCH_GROUPS];
  double     offset[BENCH_GROUPS];
  double     drawn_skew[BENCH_GROUPS];
  double     skew[BENCH_GROUPS];
  double     lock_phase;
} bench_scene;

/* Channel of the scenario file at snr_db (NAN keeps the file's noise), with
 * the interleave order, gain and offset mismatch and skews drawn by the seed,
 * the receiver's equalizer and trims, and its lock phase with no skew.
 * Returns nonzero when the file does not load or no lock phase exists. */
int  bench_scene_load(bench_scene *scene, const char *path, int seed, double snr_db);

/* Static skews of the sub-ADCs, with the mean sampling instant placed at
 * the lock phase plus phase_offset */
void bench_scene_skew(bench_scene *scene, const double *skew, double phase_offset);

/* ORDER register value of the scene's interleave */
uint32_t bench_order_word(const int *order);

/* ----------------------------------------------------------------------------
 * Engine on the channel
 * ------------------------------------------------------------------------- */
typedef struct {
  fr_cal_model *engine;
  fr_channel   *channel;
  int           code[BENCH_GROUPS];
  int           code_before[BENCH_GROUPS];
  long          clock;
  int           errors;
} bench_drive;

/* Engine out of reset on the channel, ORDER written and ctrl written to
 * CTRL, with the register writes of setting[0..count-1] (address, value)
 * before it. Clock 0 is the edge at which the CTRL write lands. */
int  bench_drive_start(bench_drive *drive, fr_channel *channel, const int *order, const uint32_t *setting,
                       int count, uint32_t ctrl);
void bench_drive_edge(bench_drive *drive);
int  bench_drive_write(bench_drive *drive, uint32_t addr, uint32_t data);
void bench_drive_free(bench_drive *drive);

/* Sampling instant of every sub-ADC less the mean of the eight, for the word
 * built by the last step */
void bench_residuals(const fr_channel *channel, double *residual);

/* ----------------------------------------------------------------------------
 * Numerics
 * ------------------------------------------------------------------------- */
/* Eigenvalues of a real n x n matrix, n at most BENCH_GROUPS. Returns
 * nonzero when the iteration does not converge. */
int  bench_eigenvalues(int n, const double matrix[BENCH_GROUPS][BENCH_GROUPS], double complex *value);

/* Singular values, largest first */
void bench_singular_values(int n, const double matrix[BENCH_GROUPS][BENCH_GROUPS], double *value);

double bench_seconds(void);

#endif
