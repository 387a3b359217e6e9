/* ============================================================================
 * fr_cal_target_loss.c
 * Receiver SER with calibrated, absent and uncorrected skews
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "fr_cal_bench.h"

#define ENGINE_CLOCKS   (1L << 17)
#define HOLD_LIMIT      (1.0 / 128.0)
#define LOSS_LIMIT      0.1
#define TARGET_SER      1e-4
#define POINT_SYMBOLS   500000
#define PROBE_SYMBOLS   (POINT_SYMBOLS / 8)
#define SKIP_WORDS      2
#define GRID_FIRST      20.25
#define GRID_STEP       0.25
#define COARSE_STEP     1.0
#define COARSE_SER      2e-3
#define GRID_LAST       32.0
#define MAX_POINTS      64
#define FIT_ERRORS      20
#define FIT_SER_LOW     1e-5
#define FIT_SER_HIGH    1e-3

enum { CASE_CLEAN, CASE_CALIBRATED, CASE_RAW, CASES };

static const char *case_names[CASES] = {"no skew", "calibrated", "uncalibrated"};

/* ----------------------------------------------------------------------------
 * Calibrated codes
 * ------------------------------------------------------------------------- */
/* Engine at reset settings on the skewed channel. Returns the largest
 * residual at the end of the run. */
static double calibrate(const bench_scene *base, int *code) {
  static bench_scene scene;
  bench_drive drive;
  double residual[BENCH_GROUPS];
  double worst = 0.0;

  scene = *base;
  if (bench_drive_start(&drive, &scene.channel, scene.order, NULL, 0, FR_CAL_CTRL_ENABLE)) return INFINITY;
  while (drive.clock < ENGINE_CLOCKS) bench_drive_edge(&drive);
  bench_residuals(&scene.channel, residual);
  for (int g = 0; g < BENCH_GROUPS; g++) worst = fmax(worst, fabs(residual[g]));
  memcpy(code, drive.code, sizeof drive.code);
  worst = drive.errors ? INFINITY : worst;
  bench_drive_free(&drive);
  return worst;
}

/* ----------------------------------------------------------------------------
 * SER search
 * ------------------------------------------------------------------------- */
/* Errors of the fixed-point receiver at one SNR. The data and noise seed
 * follows the SNR, so every case sees the same line at a given point. */
static long run_point(const bench_scene *base, const int *code, double snr_db, long symbols, long *checked) {
  static fr_channel channel;
  fr_fix_rx rx;
  fr_rx_out out;
  int words = (int)(symbols / BENCH_SYMBOLS) + SKIP_WORDS;
  long errors = 0;

  channel = base->channel;
  fr_channel_reseed(&channel, (uint32_t)(1000 * base->seed + (int)lround(snr_db * 4.0)));
  fr_channel_key(&channel, "snr_db", -1, snr_db);
  fr_fix_rx_start(&rx, BENCH_SYMBOLS, BENCH_GROUPS, 0);
  *checked = 0;

  for (int word = 0; word < words; word++) {
    fr_channel_skew_code(&channel, code);
    fr_channel_step(&channel, 0);
    fr_fix_rx_word(&rx, &base->fix, channel.sample, &out);
    if (word < SKIP_WORDS) continue;

    /* slot i decides aligned sample S*n + i - 7 */
    for (int i = 0; i < BENCH_SYMBOLS; i++) {
      int sent = fr_channel_tx_level(&channel, (int64_t)word * BENCH_SYMBOLS + i - 7);
      errors += out.decision[i] != sent;
      (*checked)++;
    }
  }
  return errors;
}

/* Weighted least-squares quadratic of ln(SER) against SNR over the points
 * with enough errors, solved for the target by bisection */
static double fitted(const double *coef, double x) {
  return coef[0] + x * (coef[1] + x * coef[2]);
}

static int crossing(const double *snr, const long *errors, const long *checked, int points, double *result) {
  double normal[3][4];
  double coef[3];
  double low = 0.0;
  double high = 0.0;
  double target = log(TARGET_SER);
  int used = 0;

  memset(normal, 0, sizeof normal);
  for (int p = 0; p < points; p++) {
    double ser = (double)errors[p] / checked[p];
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

/* Points rise from GRID_FIRST until too few errors are left to fit. A short
 * probe first finds the points whose SER is too high to fit, and those are
 * stepped over coarsely. */
static int search(const bench_scene *scene, const int *code, double *result, double *last_snr) {
  double snr[MAX_POINTS];
  long errors[MAX_POINTS];
  long checked[MAX_POINTS];
  double point = GRID_FIRST;
  int points = 0;

  while (points < MAX_POINTS && point <= GRID_LAST) {
    snr[points] = point;
    errors[points] = run_point(scene, code, point, PROBE_SYMBOLS, &checked[points]);
    if (errors[points] > COARSE_SER * checked[points]) {
      points++;
      point += COARSE_STEP;
      continue;
    }
    errors[points] = run_point(scene, code, point, POINT_SYMBOLS, &checked[points]);
    points++;
    if (errors[points - 1] < FIT_ERRORS) break;
    point += GRID_STEP;
  }
  *last_snr = snr[points - 1];
  return crossing(snr, errors, checked, points, result);
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(void) {
  double start = bench_seconds();
  double worst_loss = -INFINITY;
  int passed = 0;
  int failed = 0;

  printf("SER 1e-4 of the fixed-point receiver in slicer mode, %s, phase fixed at its lock phase\n", BENCH_CHANNEL);
  printf("Calibrated codes after %ld clocks of the engine at reset settings, %d symbols a point\n", ENGINE_CLOCKS,
         POINT_SYMBOLS);
  printf("\n  seed  residual  SNR no skew  SNR calibrated  loss dB  SNR uncalibrated  loss dB  result\n");

  for (int seed = 1; seed <= BENCH_SEEDS; seed++) {
    static bench_scene clean;
    static bench_scene skewed;
    const int zero[BENCH_GROUPS] = {0};
    int code[BENCH_GROUPS];
    double at[CASES];
    double last[CASES];
    int found[CASES];
    double residual;
    int ok;

    if (bench_scene_load(&clean, BENCH_CHANNEL, seed, BENCH_SNR_DB)) {
      printf("  %4d  scene failed  FAIL\n", seed);
      failed++;
      continue;
    }
    skewed = clean;
    bench_scene_skew(&skewed, clean.drawn_skew, 0.0);
    residual = calibrate(&skewed, code);

    found[CASE_CLEAN] = !search(&clean, zero, &at[CASE_CLEAN], &last[CASE_CLEAN]);
    found[CASE_CALIBRATED] = !search(&skewed, code, &at[CASE_CALIBRATED], &last[CASE_CALIBRATED]);
    found[CASE_RAW] = !search(&skewed, zero, &at[CASE_RAW], &last[CASE_RAW]);

    ok = found[CASE_CLEAN] && found[CASE_CALIBRATED] && residual <= HOLD_LIMIT &&
         at[CASE_CALIBRATED] - at[CASE_CLEAN] <= LOSS_LIMIT;
    passed += ok;
    failed += !ok;
    if (found[CASE_CLEAN] && found[CASE_CALIBRATED])
      worst_loss = fmax(worst_loss, at[CASE_CALIBRATED] - at[CASE_CLEAN]);

    printf("  %4d  %8.2f", seed, residual * 1024.0);
    for (int c = 0; c < CASES; c++) {
      if (!found[c]) {
        printf("  none to %.2f dB", last[c]);
        continue;
      }
      if (c == CASE_CLEAN)
        printf("  %11.3f", at[c]);
      else
        printf("  %*.3f  %+7.3f", c == CASE_RAW ? 16 : 14, at[c], at[c] - at[CASE_CLEAN]);
    }
    printf("  %s\n", ok ? "PASS" : "FAIL");
  }

  printf("\nResidual is the largest of the calibrated run in 1/1024 UI (limit %.0f). Loss limit %.2f dB, cases %s, "
         "%s and %s.\n", HOLD_LIMIT * 1024.0, LOSS_LIMIT, case_names[0], case_names[1], case_names[2]);
  printf("Worst calibrated loss %.3f dB, run time %.1f s\n", worst_loss, bench_seconds() - start);
  printf("%s\n", failed ? "FAIL" : "PASS");
  printf("fr_cal_target_loss: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
