/* ============================================================================
 * fr_mlse.h
 * Sliding-block Viterbi of the fixed-point and double models
 * ============================================================================
 */
#ifndef FR_MLSE_H
#define FR_MLSE_H

#define FR_MLSE_BLOCK     16
#define FR_MLSE_WARMUP    16
#define FR_MLSE_LOOKAHEAD 12
#define FR_MLSE_STEPS     (FR_MLSE_WARMUP + FR_MLSE_BLOCK + FR_MLSE_LOOKAHEAD)
#define FR_MLSE_SPREAD    12288
#define FR_DETECT_DELAY   52

/* one observation with the settings of its own word */
typedef struct {
  int y;
  int a;
  int nrz;
} fr_mlse_obs;

/* branch metric from state from to state to */
int fr_mlse_branch(int y, int a, int from, int to);

/* Forward pass over FR_MLSE_STEPS observations, the first FR_MLSE_WARMUP of
 * them warm-up, and traceback from the best final state. previous_nrz is the
 * line code of the observation before the first one. Writes the
 * FR_MLSE_BLOCK decisions and returns the largest spread of the path metrics
 * of a step's state set over the pass. */
int fr_mlse_block(const fr_mlse_obs *obs, int previous_nrz, int *decision);

/* Unbounded double-precision Viterbi over a whole sequence on 1 + a D with
 * levels at -3, -1, 1, 3 times unit, starting from previous level index
 * first_state. A negative first_state leaves the previous level open. */
void fr_mlse_double(const double *y, int count, double a, double unit, int nrz,
                    int first_state, int *decision);

#endif
