/* ============================================================================
 * fr_target_loss.c
 * Fixed-point implementation loss at a SER of 1e-4
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "fr_core.h"

#define SYMBOLS        128
#define GROUPS         8
#define SEEDS          8
#define CURSOR         2
#define THRESHOLD      48
#define TARGET_SER     1e-4
#define LOSS_LIMIT     0.25
#define POINT_SYMBOLS  3000000
#define SKIP_WORDS     2
#define GRID_BELOW     0.25
#define GRID_STEP      0.25
#define GRID_POINTS    10
#define FIT_ERRORS     20
#define FIT_SER_LOW    1e-5
#define FIT_SER_HIGH   1e-3
#define DESIGN_PASSES  4

/* 1.5 Q(3.82) is 1e-4 */
#define Q_TARGET       3.82

/* ----------------------------------------------------------------------------
 * Equalizer design
 * ------------------------------------------------------------------------- */
static double response(const fr_channel *channel, const double *tap, int lag) {
  double sum = 0.0;

  for (int k = 0; k < FR_FFE_TAPS; k++) {
    int j = lag - k + CURSOR + channel->pulse_main;
    if (j >= 0 && j < FR_PULSE_TAPS) sum += 4.0 * tap[k] * channel->pulse[j];
  }
  return sum;
}

/* MMSE with the DFE taking lag 1. With independent symbols of mean square
 * 5 this is least squares on the combined response with the noise term
 * 16 sigma^2 / 5 on the diagonal. */
static void design(const fr_channel *channel, double sigma, double *tap, double *h1) {
  double matrix[FR_FFE_TAPS][FR_FFE_TAPS + 1];
  int first = -CURSOR - channel->pulse_main;
  int last = FR_FFE_TAPS - 1 + FR_PULSE_TAPS - 1 - CURSOR - channel->pulse_main;

  memset(matrix, 0, sizeof matrix);
  for (int k = 0; k < FR_FFE_TAPS; k++) matrix[k][k] = 16.0 * sigma * sigma / 5.0;
  for (int lag = first; lag <= last; lag++) {
    double row[FR_FFE_TAPS];
    if (lag == 1) continue;
    for (int k = 0; k < FR_FFE_TAPS; k++) {
      int j = lag - k + CURSOR + channel->pulse_main;
      row[k] = (j >= 0 && j < FR_PULSE_TAPS) ? 4.0 * channel->pulse[j] : 0.0;
    }
    for (int a = 0; a < FR_FFE_TAPS; a++) {
      for (int b = 0; b < FR_FFE_TAPS; b++) matrix[a][b] += row[a] * row[b];
      if (lag == 0) matrix[a][FR_FFE_TAPS] += row[a] * FR_LEVEL_UNIT;
    }
  }
  fr_solve_taps(matrix, tap);
  *h1 = response(channel, tap, 1) / FR_LEVEL_UNIT;
}

/* SNR at which noise alone gives the target SER after the FFE */
static double predicted_snr(const fr_channel *channel, const double *tap) {
  double noise_gain = 0.0;
  double power = 0.0;

  for (int k = 0; k < FR_FFE_TAPS; k++) noise_gain += 16.0 * tap[k] * tap[k];
  for (int j = 0; j < FR_PULSE_TAPS; j++) power += channel->pulse[j] * channel->pulse[j];
  return 10.0 * log10(5.0 * power * Q_TARGET * Q_TARGET * noise_gain / (FR_LEVEL_UNIT * FR_LEVEL_UNIT));
}

static double sigma_at(const fr_channel *channel, double snr_db) {
  double power = 0.0;

  for (int j = 0; j < FR_PULSE_TAPS; j++) power += channel->pulse[j] * channel->pulse[j];
  return sqrt(5.0 * power / pow(10.0, snr_db / 10.0));
}

static void quantize(const double *tap, double h1, fr_fix_set *fix) {
  double largest = 0.0;
  int shift = 0;

  memset(fix, 0, sizeof *fix);
  for (int k = 0; k < FR_FFE_TAPS; k++) largest = fmax(largest, fabs(tap[k]));
  while (shift < 15 && largest * (1 << (shift + 1)) < 127.5) shift++;

  for (int k = 0; k < FR_FFE_TAPS; k++) fix->tap[k] = (int)lround(tap[k] * (1 << shift));
  fix->shift = shift;
  fix->cursor = CURSOR;
  fix->h1 = (int)fmin(127.0, fmax(-128.0, (double)lround(h1 * 128.0)));
  fix->agc = 128;
  for (int g = 0; g < GROUPS; g++) {
    fix->order[g] = g;
    fix->trim_gain[g] = 128;
  }
  fix->thresh[0] = -THRESHOLD;
  fix->thresh[2] = THRESHOLD;
}

/* ----------------------------------------------------------------------------
 * One SNR point, both receivers on the same ADC codes
 * ------------------------------------------------------------------------- */
static long run_point(const fr_channel *base, uint32_t seed, double snr_db, const fr_fix_set *fix,
                      const fr_dbl_set *dbl, long *fixed_errors, long *double_errors) {
  static fr_channel channel;
  fr_fix_rx fix_rx;
  fr_dbl_rx dbl_rx;
  fr_rx_out fix_out;
  fr_rx_out dbl_out;
  int words = POINT_SYMBOLS / SYMBOLS + SKIP_WORDS;
  long checked = 0;

  channel = *base;
  fr_channel_reseed(&channel, seed);
  fr_channel_key(&channel, "snr_db", -1, snr_db);
  fr_fix_rx_start(&fix_rx, SYMBOLS, GROUPS, 0);
  fr_dbl_rx_start(&dbl_rx, SYMBOLS, GROUPS, 0);
  *fixed_errors = 0;
  *double_errors = 0;

  for (int word = 0; word < words; word++) {
    fr_channel_step(&channel, 0);
    fr_fix_rx_word(&fix_rx, fix, channel.sample, &fix_out);
    fr_dbl_rx_word(&dbl_rx, dbl, channel.analog, &dbl_out);
    if (word < SKIP_WORDS) continue;

    /* slot i decides aligned sample S*n + i - 7 */
    for (int i = 0; i < SYMBOLS; i++) {
      int sent = fr_channel_tx_level(&channel, (int64_t)word * SYMBOLS + i - 7);
      *fixed_errors += fix_out.decision[i] != sent;
      *double_errors += dbl_out.decision[i] != sent;
      checked++;
    }
  }
  return checked;
}

/* Weighted least-squares quadratic of ln(SER) against SNR over the points
 * with enough errors, solved for the target by bisection. The weight of a
 * point is its error count, the inverse variance of its ln(SER). */
static double fitted(const double *coef, double x) {
  return coef[0] + x * (coef[1] + x * coef[2]);
}

static int crossing(const double *snr, const long *errors, long checked, int points, double *result) {
  double normal[3][4];
  double coef[3];
  double low = 0.0;
  double high = 0.0;
  double target = log(TARGET_SER);
  int used = 0;

  memset(normal, 0, sizeof normal);
  for (int p = 0; p < points; p++) {
    double ser = (double)errors[p] / checked;
    double power[3] = {1.0, snr[p], snr[p] * snr[p]};
    if (errors[p] < FIT_ERRORS || ser < FIT_SER_LOW || ser > FIT_SER_HIGH) continue;
    for (int a = 0; a < 3; a++) {
      for (int b = 0; b < 3; b++) normal[a][b] += errors[p] * power[a] * power[b];
      normal[a][3] += errors[p] * power[a] * log(ser);
    }
    if (used == 0) low = snr[p];
    high = snr[p];
    used++;
  }
  if (used < 4) return -1;

  /* Gauss-Jordan on the 3 x 3 normal equations */
  for (int col = 0; col < 3; col++) {
    for (int row = 0; row < 3; row++) {
      double factor = normal[row][col] / normal[col][col];
      if (row == col) continue;
      for (int i = col; i < 4; i++) normal[row][i] -= factor * normal[col][i];
    }
  }
  for (int k = 0; k < 3; k++) coef[k] = normal[k][3] / normal[k][k];

  if (!(fitted(coef, low) > target && fitted(coef, high) < target)) return -1;
  for (int step = 0; step < 60; step++) {
    double middle = 0.5 * (low + high);
    if (fitted(coef, middle) > target)
      low = middle;
    else
      high = middle;
  }
  *result = 0.5 * (low + high);
  return 0;
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(int argc, char **argv) {
  const char *path = (argc > 1) ? argv[1] : "dv/tests/cases/target_loss.scn";
  static fr_channel base;
  double tap[FR_FFE_TAPS];
  double h1;
  double design_snr;
  double predicted;
  double snr[GRID_POINTS];
  fr_fix_set fix;
  fr_dbl_set dbl;
  clock_t start = clock();
  int passed = 0;

  fr_channel_init(&base, SYMBOLS, GROUPS, 0);
  if (fr_scenario_load(&base, path)) {
    printf("FAIL cannot load %s\n", path);
    return 1;
  }

  /* equalizer, designed at the SNR that it needs */
  memset(tap, 0, sizeof tap);
  design(&base, 0.0, tap, &h1);
  for (int pass = 0; pass < DESIGN_PASSES; pass++) {
    design_snr = predicted_snr(&base, tap);
    design(&base, sigma_at(&base, design_snr), tap, &h1);
  }
  predicted = predicted_snr(&base, tap);
  quantize(tap, h1, &fix);
  fr_dbl_set_from_fix(&dbl, &fix);
  memcpy(dbl.tap, tap, sizeof tap);
  dbl.h1 = h1;

  printf("Channel %s, cursor %d, MMSE FFE and h1 designed at %.2f dB\n", path, CURSOR, design_snr);
  printf("  tap   double     fixed (shift %d)\n", fix.shift);
  for (int k = 0; k < FR_FFE_TAPS; k++) printf("  c%d  %9.5f  %4d  (%9.5f)\n", k, tap[k], fix.tap[k], fix.tap[k] / (double)(1 << fix.shift));
  printf("  h1  %9.5f  %4d  (%9.5f)\n", h1, fix.h1, fix.h1 / 128.0);
  printf("The double receiver uses the unquantized taps and h1.\n");

  /* sweep around the SNR predicted from the FFE noise gain */
  for (int p = 0; p < GRID_POINTS; p++) snr[p] = round((predicted - GRID_BELOW) * 4.0) / 4.0 + p * GRID_STEP;
  printf("SNR grid %.2f to %.2f dB, %d symbols a point\n\n", snr[0], snr[GRID_POINTS - 1], POINT_SYMBOLS);

  printf("  seed  SNR fixed  SNR double  loss dB  result\n");
  for (int seed = 1; seed <= SEEDS; seed++) {
    long fixed_errors[GRID_POINTS];
    long double_errors[GRID_POINTS];
    double at_fixed = 0.0;
    double at_double = 0.0;
    long checked = 0;
    int ok;

    for (int p = 0; p < GRID_POINTS; p++)
      checked = run_point(&base, (uint32_t)(1000 * seed + p), snr[p], &fix, &dbl, &fixed_errors[p], &double_errors[p]);

    if (crossing(snr, fixed_errors, checked, GRID_POINTS, &at_fixed) ||
        crossing(snr, double_errors, checked, GRID_POINTS, &at_double)) {
      printf("  %4d  no crossing of SER %.0e in the grid  FAIL\n", seed, TARGET_SER);
      continue;
    }
    ok = at_fixed - at_double <= LOSS_LIMIT;
    passed += ok;
    printf("  %4d  %9.3f  %10.3f  %7.3f  %s\n", seed, at_fixed, at_double, at_fixed - at_double, ok ? "PASS" : "FAIL");
  }

  printf("\nLoss limit %.2f dB, run time %.1f s\n", LOSS_LIMIT, (double)(clock() - start) / CLOCKS_PER_SEC);
  printf("%s\n", passed == SEEDS ? "PASS" : "FAIL");
  printf("fr_target_loss: %d passed, %d failed\n", passed, SEEDS - passed);
  return passed == SEEDS ? 0 : 1;
}
