/* ============================================================================
 * fr_mlse.c
 * Sliding-block and unbounded Viterbi detectors
 * ============================================================================
 */
#include <float.h>
#include <stdint.h>
#include <stdlib.h>

#include "fr_mlse.h"

#define METRIC_MASK  0xFFFFu
#define METRIC_SIGN  0x8000u
#define STATES       4

static int line(int state) {
  return 2 * state - 3;
}

static int in_set(int nrz, int state) {
  return !nrz || state == 0 || state == STATES - 1;
}

/* ----------------------------------------------------------------------------
 * Fixed-point branch metric
 * ------------------------------------------------------------------------- */
int fr_mlse_branch(int y, int a, int from, int to) {
  int u = 128 * line(to) + a * line(from);
  int square = (3 * u * u) >> 9;
  int product = (a * y) >> 4;

  return square - 8 * line(to) * y - line(from) * product;
}

/* A is below B when the 16-bit difference is negative */
static int below(unsigned a, unsigned b) {
  return ((a - b) & METRIC_SIGN) != 0;
}

static int difference(unsigned a, unsigned b) {
  int value = (int)((a - b) & METRIC_MASK);

  return value >= (int)METRIC_SIGN ? value - (int)(METRIC_MASK + 1) : value;
}

/* ----------------------------------------------------------------------------
 * Sliding block
 * ------------------------------------------------------------------------- */
int fr_mlse_block(const fr_mlse_obs *obs, int previous_nrz, int *decision) {
  unsigned metric[STATES] = {0, 0, 0, 0};
  unsigned char survivor[FR_MLSE_STEPS][STATES];
  int from_nrz = previous_nrz;
  int spread = 0;
  int state = -1;

  /* forward pass */
  for (int step = 0; step < FR_MLSE_STEPS; step++) {
    const fr_mlse_obs *o = &obs[step];
    unsigned next[STATES] = {0, 0, 0, 0};

    for (int to = 0; to < STATES; to++) {
      int chosen = -1;
      unsigned best = 0;
      if (!in_set(o->nrz, to)) continue;
      for (int from = 0; from < STATES; from++) {
        unsigned candidate;
        if (!in_set(from_nrz, from)) continue;
        candidate = (metric[from] + (unsigned)fr_mlse_branch(o->y, o->a, from, to)) & METRIC_MASK;
        if (chosen < 0 || below(candidate, best)) {
          chosen = from;
          best = candidate;
        }
      }
      next[to] = best;
      survivor[step][to] = (unsigned char)chosen;
    }

    for (int x = 0; x < STATES; x++) {
      metric[x] = next[x];
      if (!in_set(o->nrz, x)) continue;
      for (int other = 0; other < x; other++) {
        int gap;
        if (!in_set(o->nrz, other)) continue;
        gap = abs(difference(metric[x], metric[other]));
        if (gap > spread) spread = gap;
      }
    }
    from_nrz = o->nrz;
  }

  /* best final state */
  for (int x = 0; x < STATES; x++)
    if (in_set(from_nrz, x) && (state < 0 || below(metric[x], metric[state]))) state = x;

  /* traceback */
  for (int step = FR_MLSE_STEPS - 1; step >= FR_MLSE_WARMUP; step--) {
    if (step < FR_MLSE_WARMUP + FR_MLSE_BLOCK) decision[step - FR_MLSE_WARMUP] = state;
    state = survivor[step][state];
  }
  return spread;
}

/* ----------------------------------------------------------------------------
 * Unbounded double-precision Viterbi
 * ------------------------------------------------------------------------- */
/* A negative first_state starts every state of the set at 0 */
void fr_mlse_double(const double *y, int count, double a, double unit, int nrz, int first_state,
                    int *decision) {
  unsigned char *survivor;
  double metric[STATES];
  int state = -1;

  if (count <= 0) return;
  survivor = (unsigned char *)malloc((size_t)count * STATES);
  if (!survivor) abort();

  for (int x = 0; x < STATES; x++) {
    metric[x] = DBL_MAX;
    if (in_set(nrz, x) && (first_state < 0 || x == first_state)) metric[x] = 0.0;
  }

  /* forward pass */
  for (int m = 0; m < count; m++) {
    double next[STATES];
    for (int to = 0; to < STATES; to++) {
      int chosen = 0;
      double best = DBL_MAX;
      if (in_set(nrz, to)) {
        for (int from = 0; from < STATES; from++) {
          double error = y[m] - unit * (line(to) + a * line(from));
          double candidate;
          if (metric[from] == DBL_MAX) continue;
          candidate = metric[from] + error * error;
          if (candidate < best) {
            best = candidate;
            chosen = from;
          }
        }
      }
      next[to] = best;
      survivor[(size_t)m * STATES + to] = (unsigned char)chosen;
    }

    /* keep the metrics small to hold their precision */
    {
      double smallest = DBL_MAX;
      for (int x = 0; x < STATES; x++)
        if (next[x] < smallest) smallest = next[x];
      for (int x = 0; x < STATES; x++) metric[x] = (next[x] == DBL_MAX) ? DBL_MAX : next[x] - smallest;
    }
  }

  /* full traceback */
  for (int x = 0; x < STATES; x++)
    if (metric[x] != DBL_MAX && (state < 0 || metric[x] < metric[state])) state = x;
  for (int m = count - 1; m >= 0; m--) {
    decision[m] = state;
    state = survivor[(size_t)m * STATES + state];
  }
  free(survivor);
}
