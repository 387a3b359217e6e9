/* ============================================================================
 * fr_target_mlse.c
 * MLSE loss against an unbounded double Viterbi
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "fr_core.h"
#include "fr_mlse.h"

#define SYMBOLS        128
#define GROUPS         8
#define SEEDS          8
#define CURSOR         2
#define POST_CURSOR    0.6
#define COEFFICIENT    77
#define TARGET_SER     1e-4
#define LOSS_LIMIT     0.5
#define POINT_WORDS    8000
#define SKIP_WORDS     2
#define GRID_STEP      0.25
#define GRID_LIMIT     16
#define DESIGN_PASSES  4

/* Single-symbol error events at distance 2 sqrt(1 + 0.36) level units, and
 * 1.5 Q(3.82) is 1e-4 */
#define Q_TARGET       3.82

enum { FIXED, DOUBLE, RECEIVERS };

typedef struct {
  fr_fix_set fix;
  fr_dbl_set dbl;
} receivers;

/* ----------------------------------------------------------------------------
 * Equalizer design
 * ------------------------------------------------------------------------- */
static double target_response(int lag) {
  if (lag == 0) return FR_LEVEL_UNIT;
  if (lag == 1) return FR_LEVEL_UNIT * POST_CURSOR;
  return 0.0;
}

/* MMSE towards 1 + 0.6D, with the noise term 16 sigma^2 / 5 on the diagonal
 * for symbols of mean square 5 */
static void design(const fr_channel *channel, double sigma, double *tap) {
  double matrix[FR_FFE_TAPS][FR_FFE_TAPS + 1];
  int first = -CURSOR - channel->pulse_main;
  int last = FR_FFE_TAPS - 1 + FR_PULSE_TAPS - 1 - CURSOR - channel->pulse_main;

  memset(matrix, 0, sizeof matrix);
  for (int k = 0; k < FR_FFE_TAPS; k++) matrix[k][k] = 16.0 * sigma * sigma / 5.0;
  for (int lag = first; lag <= last; lag++) {
    double row[FR_FFE_TAPS];
    for (int k = 0; k < FR_FFE_TAPS; k++) {
      int j = lag - k + CURSOR + channel->pulse_main;
      row[k] = (j >= 0 && j < FR_PULSE_TAPS) ? 4.0 * channel->pulse[j] : 0.0;
    }
    for (int a = 0; a < FR_FFE_TAPS; a++) {
      for (int b = 0; b < FR_FFE_TAPS; b++) matrix[a][b] += row[a] * row[b];
      matrix[a][FR_FFE_TAPS] += row[a] * target_response(lag);
    }
  }
  fr_solve_taps(matrix, tap);
}

static double response(const fr_channel *channel, const double *tap, int lag) {
  double sum = 0.0;

  for (int k = 0; k < FR_FFE_TAPS; k++) {
    int j = lag - k + CURSOR + channel->pulse_main;
    if (j >= 0 && j < FR_PULSE_TAPS) sum += 4.0 * tap[k] * channel->pulse[j];
  }
  return sum;
}

static double pulse_power(const fr_channel *channel) {
  double power = 0.0;

  for (int j = 0; j < FR_PULSE_TAPS; j++) power += channel->pulse[j] * channel->pulse[j];
  return power;
}

/* SNR at which white noise alone after the FFE gives the target SER */
static double predicted_snr(const fr_channel *channel, const double *tap) {
  double distance = 2.0 * FR_LEVEL_UNIT * sqrt(1.0 + POST_CURSOR * POST_CURSOR);
  double sigma_y = distance / (2.0 * Q_TARGET);
  double noise_gain = 0.0;

  for (int k = 0; k < FR_FFE_TAPS; k++) noise_gain += 16.0 * tap[k] * tap[k];
  return 10.0 * log10(5.0 * pulse_power(channel) * noise_gain / (sigma_y * sigma_y));
}

static double sigma_at(const fr_channel *channel, double snr_db) {
  return sqrt(5.0 * pulse_power(channel) / pow(10.0, snr_db / 10.0));
}

static void quantize(const double *tap, fr_fix_set *fix) {
  double largest = 0.0;
  int shift = 0;

  memset(fix, 0, sizeof *fix);
  for (int k = 0; k < FR_FFE_TAPS; k++) largest = fmax(largest, fabs(tap[k]));
  while (shift < 15 && largest * (1 << (shift + 1)) < 127.5) shift++;

  for (int k = 0; k < FR_FFE_TAPS; k++) fix->tap[k] = (int)lround(tap[k] * (1 << shift));
  fix->shift = shift;
  fix->cursor = CURSOR;
  fix->agc = 128;
  for (int g = 0; g < GROUPS; g++) {
    fix->order[g] = g;
    fix->trim_gain[g] = 128;
  }
}

/* ----------------------------------------------------------------------------
 * One SNR point
 * ------------------------------------------------------------------------- */
/* Every point of a seed draws the same data and the same unit noise, scaled
 * to the SNR, so that the SER of a seed falls smoothly with SNR and the two
 * receivers see the same samples. */
static void run_point(const fr_channel *base, const receivers *rx, uint32_t seed, double snr_db,
                      const int *wanted, double *ser) {
  enum { LENGTH = POINT_WORDS * SYMBOLS };
  static fr_channel channel;
  static int y_fixed[LENGTH];
  static double y_double[LENGTH];
  static signed char sent[LENGTH];
  static int decision[LENGTH];
  fr_fix_rx fix_rx;
  fr_dbl_rx dbl_rx;
  fr_rx_out out;
  long errors;
  long checked;
  int first = SKIP_WORDS * SYMBOLS;
  int last = (POINT_WORDS - 1) * SYMBOLS;

  channel = *base;
  fr_channel_reseed(&channel, seed);
  fr_channel_key(&channel, "snr_db", -1, snr_db);
  fr_fix_rx_start(&fix_rx, SYMBOLS, GROUPS, 0);
  fr_dbl_rx_start(&dbl_rx, SYMBOLS, GROUPS, 0);

  /* slot i decides aligned sample S*n + i - 7 */
  for (int word = 0; word < POINT_WORDS; word++) {
    int offset = word * SYMBOLS;
    fr_channel_step(&channel, 0);
    if (wanted[FIXED]) {
      fr_fix_rx_word(&fix_rx, &rx->fix, channel.sample, &out);
      memcpy(y_fixed + offset, out.y, sizeof(int) * SYMBOLS);
    }
    if (wanted[DOUBLE]) {
      fr_dbl_rx_word(&dbl_rx, &rx->dbl, channel.analog, &out);
      memcpy(y_double + offset, out.y_double, sizeof(double) * SYMBOLS);
    }
    for (int i = 0; i < SYMBOLS; i++) sent[offset + i] = (signed char)fr_channel_tx_level(&channel, offset + i - 7);
  }

  /* sliding blocks of the fixed-point detector */
  if (wanted[FIXED]) {
    errors = 0;
    checked = 0;
    for (int m0 = first; m0 < last; m0 += FR_MLSE_BLOCK) {
      fr_mlse_obs obs[FR_MLSE_STEPS];
      int block[FR_MLSE_BLOCK];
      for (int step = 0; step < FR_MLSE_STEPS; step++) {
        obs[step].y = y_fixed[m0 - FR_MLSE_WARMUP + step];
        obs[step].a = COEFFICIENT;
        obs[step].nrz = 0;
      }
      fr_mlse_block(obs, 0, block);
      for (int i = 0; i < FR_MLSE_BLOCK; i++) errors += block[i] != sent[m0 + i];
      checked += FR_MLSE_BLOCK;
    }
    ser[FIXED] = (double)errors / checked;
  }

  /* whole-sequence double detector */
  if (wanted[DOUBLE]) {
    errors = 0;
    fr_mlse_double(y_double, LENGTH, POST_CURSOR, FR_LEVEL_UNIT, 0, -1, decision);
    for (int m = first; m < last; m++) errors += decision[m] != sent[m];
    ser[DOUBLE] = (double)errors / (last - first);
  }
}

/* ----------------------------------------------------------------------------
 * SNR at the target SER
 * ------------------------------------------------------------------------- */
/* ln(SER) is interpolated linearly between the two points that bracket the
 * target. A point with no errors cannot be interpolated, so it only bounds. */
static double interpolate(double snr_low, double ser_low, double snr_high, double ser_high) {
  double target = log(TARGET_SER);

  if (ser_high <= 0.0) return snr_high;
  return snr_low + (snr_high - snr_low) * (log(ser_low) - target) / (log(ser_low) - log(ser_high));
}

/* Grid steps from the start until the target is bracketed, then one step of
 * regula falsi at the interpolated SNR. Returns -1 when no bracket is found. */
static int crossing(const fr_channel *base, const receivers *rx, uint32_t seed, int which, double start,
                    double *result, int *points) {
  int wanted[RECEIVERS] = {0, 0};
  double ser[RECEIVERS];
  double low = start;
  double high = start;
  double ser_low;
  double ser_high;
  double middle;
  double ser_middle;

  wanted[which] = 1;
  run_point(base, rx, seed, start, wanted, ser);
  (*points)++;
  ser_low = ser_high = ser[which];

  for (int step = 0; step < GRID_LIMIT && !(ser_low > TARGET_SER && ser_high <= TARGET_SER); step++) {
    if (ser_low <= TARGET_SER) {
      high = low;
      ser_high = ser_low;
      low -= GRID_STEP;
      run_point(base, rx, seed, low, wanted, ser);
      ser_low = ser[which];
    } else {
      low = high;
      ser_low = ser_high;
      high += GRID_STEP;
      run_point(base, rx, seed, high, wanted, ser);
      ser_high = ser[which];
    }
    (*points)++;
  }
  if (!(ser_low > TARGET_SER && ser_high <= TARGET_SER)) return -1;

  middle = interpolate(low, ser_low, high, ser_high);
  run_point(base, rx, seed, middle, wanted, ser);
  (*points)++;
  ser_middle = ser[which];
  if (ser_middle > TARGET_SER)
    *result = interpolate(middle, ser_middle, high, ser_high);
  else if (ser_middle > 0.0)
    *result = interpolate(low, ser_low, middle, ser_middle);
  else
    *result = middle;
  return 0;
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(int argc, char **argv) {
  const char *path = (argc > 1) ? argv[1] : "dv/tests/cases/target_mlse.scn";
  static fr_channel base;
  double tap[FR_FFE_TAPS];
  double design_snr = 0.0;
  double predicted;
  double worst = -INFINITY;
  receivers rx;
  clock_t start = clock();
  int passed = 0;

  fr_channel_init(&base, SYMBOLS, GROUPS, 0);
  if (fr_scenario_load(&base, path)) {
    printf("FAIL cannot load %s\n", path);
    return 1;
  }

  /* equalizer, designed at the SNR that it needs */
  design(&base, 0.0, tap);
  for (int pass = 0; pass < DESIGN_PASSES; pass++) {
    design_snr = predicted_snr(&base, tap);
    design(&base, sigma_at(&base, design_snr), tap);
  }
  predicted = predicted_snr(&base, tap);
  quantize(tap, &rx.fix);
  fr_dbl_set_from_fix(&rx.dbl, &rx.fix);
  memcpy(rx.dbl.tap, tap, sizeof tap);

  printf("Channel %s, cursor %d, MMSE FFE towards 1 + %.1fD designed at %.2f dB\n", path, CURSOR, POST_CURSOR,
         design_snr);
  printf("  tap   double     fixed (shift %d)\n", rx.fix.shift);
  for (int k = 0; k < FR_FFE_TAPS; k++)
    printf("  c%d  %9.5f  %4d  (%9.5f)\n", k, tap[k], rx.fix.tap[k], rx.fix.tap[k] / (double)(1 << rx.fix.shift));
  printf("Equalized response, level units:");
  for (int lag = -2; lag <= 3; lag++) printf(" %+.3f", response(&base, tap, lag) / FR_LEVEL_UNIT);
  printf("\nFixed-point MLSE with a = %d (%.4f), double Viterbi with a = %.1f over the whole sequence\n",
         COEFFICIENT, COEFFICIENT / 128.0, POST_CURSOR);
  printf("%d symbols a point, same data and unit noise at every point of a seed\n\n", (POINT_WORDS - SKIP_WORDS - 1) * SYMBOLS);

  /* each seed starts its search where the one before it crossed */
  printf("  seed  SNR fixed  SNR double  loss dB  points  result\n");
  for (int seed = 1; seed <= SEEDS; seed++) {
    double at_fixed = 0.0;
    double at_double = 0.0;
    int points = 0;
    int ok;

    if (crossing(&base, &rx, (uint32_t)(7000 + seed), DOUBLE, round(predicted * 4.0) / 4.0, &at_double, &points) ||
        crossing(&base, &rx, (uint32_t)(7000 + seed), FIXED, round(at_double * 4.0) / 4.0, &at_fixed, &points)) {
      printf("  %4d  no crossing of SER %.0e within %d grid steps  FAIL\n", seed, TARGET_SER, GRID_LIMIT);
      worst = INFINITY;
      continue;
    }
    predicted = at_double;
    ok = at_fixed - at_double <= LOSS_LIMIT;
    passed += ok;
    if (at_fixed - at_double > worst) worst = at_fixed - at_double;
    printf("  %4d  %9.3f  %10.3f  %7.3f  %6d  %s\n", seed, at_fixed, at_double, at_fixed - at_double, points,
           ok ? "PASS" : "FAIL");
  }

  printf("\nWorst loss %.3f dB, limit %.2f dB, run time %.1f s\n", worst, LOSS_LIMIT,
         (double)(clock() - start) / CLOCKS_PER_SEC);
  printf("%s\n", passed == SEEDS ? "PASS" : "FAIL");
  printf("fr_target_mlse: %d passed, %d failed\n", passed, SEEDS - passed);
  return passed == SEEDS ? 0 : 1;
}
