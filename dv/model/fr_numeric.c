/* ============================================================================
 * fr_numeric.c
 * Rounding, saturation and random numbers
 * ============================================================================
 */
#include <math.h>

#include "fr_core.h"

/* ----------------------------------------------------------------------------
 * Fixed point
 * ------------------------------------------------------------------------- */
int64_t fr_round(int64_t value, int shift) {
  if (shift <= 0) return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

int fr_sat8(int64_t value, int *saturated) {
  int result = (int)value;

  if (value > 127) result = 127;
  if (value < -128) result = -128;
  if (saturated) *saturated = (result != value);
  return result;
}

int fr_level(int decision) {
  return (2 * (decision & 3) - 3) * FR_LEVEL_UNIT;
}

int fr_sign_extend(uint32_t value, int bits) {
  uint32_t mask = (bits >= 32) ? 0xFFFFFFFFu : ((1u << bits) - 1u);
  uint32_t sign = 1u << (bits - 1);

  value &= mask;
  return (int)((value ^ sign) - sign);
}

/* ----------------------------------------------------------------------------
 * xoshiro256** seeded by splitmix64
 * ------------------------------------------------------------------------- */
static uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9E3779B97F4A7C15ull);

  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return z ^ (z >> 31);
}

static uint64_t rotate(uint64_t x, int k) {
  return (x << k) | (x >> (64 - k));
}

void fr_random_seed(fr_random *random, uint64_t seed) {
  uint64_t state = seed;

  for (int i = 0; i < 4; i++) random->state[i] = splitmix(&state);
  random->spare_valid = 0;
  random->spare = 0.0;
}

uint64_t fr_random_next(fr_random *random) {
  uint64_t *s = random->state;
  uint64_t result = rotate(s[1] * 5, 7) * 9;
  uint64_t t = s[1] << 17;

  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotate(s[3], 45);
  return result;
}

double fr_random_uniform(fr_random *random) {
  return (double)(fr_random_next(random) >> 11) * (1.0 / 9007199254740992.0);
}

/* Polar Box-Muller, keeping the second value of each pair */
double fr_random_gauss(fr_random *random) {
  double u, v, r;

  if (random->spare_valid) {
    random->spare_valid = 0;
    return random->spare;
  }

  do {
    u = 2.0 * fr_random_uniform(random) - 1.0;
    v = 2.0 * fr_random_uniform(random) - 1.0;
    r = u * u + v * v;
  } while (r >= 1.0 || r == 0.0);

  r = sqrt(-2.0 * log(r) / r);
  random->spare = v * r;
  random->spare_valid = 1;
  return u * r;
}

/* ----------------------------------------------------------------------------
 * Tap design
 * ------------------------------------------------------------------------- */
/* Gauss-Jordan with partial pivoting on the normal equations of an FFE design */
void fr_solve_taps(double matrix[FR_FFE_TAPS][FR_FFE_TAPS + 1], double *result) {
  for (int col = 0; col < FR_FFE_TAPS; col++) {
    int pivot = col;
    for (int row = col + 1; row < FR_FFE_TAPS; row++)
      if (fabs(matrix[row][col]) > fabs(matrix[pivot][col])) pivot = row;
    for (int i = 0; i <= FR_FFE_TAPS; i++) {
      double swap = matrix[col][i];
      matrix[col][i] = matrix[pivot][i];
      matrix[pivot][i] = swap;
    }
    for (int row = 0; row < FR_FFE_TAPS; row++) {
      double factor = matrix[row][col] / matrix[col][col];
      if (row == col) continue;
      for (int i = col; i <= FR_FFE_TAPS; i++) matrix[row][i] -= factor * matrix[col][i];
    }
  }
  for (int k = 0; k < FR_FFE_TAPS; k++) result[k] = matrix[k][FR_FFE_TAPS] / matrix[k][k];
}
