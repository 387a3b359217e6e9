/* ============================================================================
 * fr_cal_target_converge.c
 * Skew convergence of the engine model at a fixed phase
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_cal_bench.h"

#define CONVERGE_CLOCK  (1L << 20)
#define RMS_CLOCKS      (1L << 18)
#define DRIFT_CLOCKS    (1L << 20)
#define HOLD_LIMIT      (1.0 / 128.0)
#define RMS_LIMIT       (1.0 / 256.0)
#define DRIFT_RATE      (1.0 / 128.0)
#define DRIFT_STREAM    0xD81F7000ull
#define MAX_SETTINGS    16

enum { PART_RANDOM = 1, PART_C2 = 2, PART_DRIFT = 4 };

typedef struct {
  long   last_outside;
  long   first_inside;
  double worst;
  double rms;
  double drift_worst;
  double drift_rms;
  double drift[BENCH_GROUPS];
  double residual[BENCH_GROUPS];
  int    code[BENCH_GROUPS];
  int    errors;
} outcome;

/* ----------------------------------------------------------------------------
 * One seed
 * ------------------------------------------------------------------------- */
static double largest(const double *residual) {
  double worst = 0.0;

  for (int g = 0; g < BENCH_GROUPS; g++) worst = fmax(worst, fabs(residual[g]));
  return worst;
}

static int run(bench_scene *scene, const double *skew, int drift, const uint32_t *setting, int count,
               outcome *result) {
  bench_drive drive;
  double residual[BENCH_GROUPS];
  double square = 0.0;
  long samples = 0;

  memset(result, 0, sizeof *result);
  result->last_outside = -1;
  result->first_inside = -1;
  bench_scene_skew(scene, skew, 0.0);
  if (bench_drive_start(&drive, &scene->channel, scene->order, setting, count, FR_CAL_CTRL_ENABLE)) {
    result->errors = 1;
    return 1;
  }

  /* acquisition, then the RMS window */
  while (drive.clock < CONVERGE_CLOCK + RMS_CLOCKS) {
    double worst;
    bench_drive_edge(&drive);
    bench_residuals(&scene->channel, residual);
    worst = largest(residual);
    if (worst > HOLD_LIMIT)
      result->last_outside = drive.clock;
    else if (result->first_inside < 0)
      result->first_inside = drive.clock;
    if (drive.clock > CONVERGE_CLOCK) {
      result->worst = fmax(result->worst, worst);
      for (int g = 0; g < BENCH_GROUPS; g++) square += residual[g] * residual[g];
      samples += BENCH_GROUPS;
    }
  }
  result->rms = sqrt(square / samples);

  /* Drift from the converged state on, with the static skew moved so that
   * every instant is continuous at the word where the drift starts */
  if (drift) {
    fr_random random;
    double start = (double)scene->channel.word / 1048576.0;
    fr_random_seed(&random, DRIFT_STREAM + (uint64_t)scene->seed);
    for (int g = 0; g < BENCH_GROUPS; g++) {
      result->drift[g] = (fr_random_next(&random) >> 63) ? DRIFT_RATE : -DRIFT_RATE;
      fr_channel_key(&scene->channel, "adc_drift", g, result->drift[g]);
      fr_channel_key(&scene->channel, "adc_skew", g, scene->skew[g] - result->drift[g] * start);
    }
    square = 0.0;
    samples = 0;
    for (long clock = 0; clock < DRIFT_CLOCKS; clock++) {
      bench_drive_edge(&drive);
      bench_residuals(&scene->channel, residual);
      result->drift_worst = fmax(result->drift_worst, largest(residual));
      for (int g = 0; g < BENCH_GROUPS; g++) square += residual[g] * residual[g];
      samples += BENCH_GROUPS;
    }
    result->drift_rms = sqrt(square / samples);
    for (int g = 0; g < BENCH_GROUPS; g++) fr_channel_key(&scene->channel, "adc_drift", g, 0.0);
  }

  memcpy(result->residual, residual, sizeof residual);
  memcpy(result->code, drive.code, sizeof drive.code);
  result->errors = drive.errors;
  bench_drive_free(&drive);
  return 0;
}

/* ----------------------------------------------------------------------------
 * Report
 * ------------------------------------------------------------------------- */
static void print_vector(const char *label, const double *value, double scale, const char *format) {
  printf("        %-9s", label);
  for (int g = 0; g < BENCH_GROUPS; g++) printf(format, value[g] * scale);
  printf("\n");
}

static int report(const bench_scene *scene, const double *skew, const outcome *result, int drift) {
  double code[BENCH_GROUPS];
  int held = result->last_outside < CONVERGE_CLOCK && result->errors == 0;
  int ok = held && result->rms <= RMS_LIMIT && (!drift || result->drift_worst <= HOLD_LIMIT);

  printf("  %4d  %+7.4f  %08X  %7ld  %7ld  %7.3f  %7.3f", scene->seed, scene->lock_phase,
         bench_order_word(scene->order), result->first_inside, result->last_outside,
         result->worst * 1024.0, result->rms * 1024.0);
  if (drift)
    printf("  %7.3f  %7.3f", result->drift_worst * 1024.0, result->drift_rms * 1024.0);
  printf("  %s\n", ok ? "PASS" : "FAIL");

  for (int g = 0; g < BENCH_GROUPS; g++) code[g] = result->code[g];
  print_vector("skew", skew, 1024.0, " %7.1f");
  print_vector("code", code, 1.0, " %7.0f");
  print_vector("residual", result->residual, 1024.0, " %7.2f");
  if (drift) print_vector("drift", result->drift, 1024.0, " %7.1f");
  if (result->errors) printf("        register access failed\n");
  return ok;
}

static void header(int drift) {
  printf("  seed  lock ph  ORDER     inside   outside  worst    RMS   ");
  if (drift) printf("  drift w  drift R");
  printf("\n");
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
/* Arguments: random, c2 or drift to run one part (all by default), and
 * ADDR=VALUE for an engine register written before ENABLE */
int main(int argc, char **argv) {
  uint32_t setting[2 * MAX_SETTINGS];
  int count = 0;
  int parts = 0;
  int passed = 0;
  int failed = 0;
  double start = bench_seconds();
  double worst_rms = 0.0;
  double worst_hold = 0.0;
  double worst_drift = 0.0;
  long latest = -1;

  setvbuf(stdout, NULL, _IOLBF, 0);
  for (int i = 1; i < argc; i++) {
    char *equals = strchr(argv[i], '=');
    if (!strcmp(argv[i], "random"))
      parts |= PART_RANDOM;
    else if (!strcmp(argv[i], "c2"))
      parts |= PART_C2;
    else if (!strcmp(argv[i], "drift"))
      parts |= PART_DRIFT | PART_RANDOM;
    else if (equals && count < MAX_SETTINGS) {
      setting[2 * count] = (uint32_t)strtoul(argv[i], NULL, 0);
      setting[2 * count + 1] = (uint32_t)strtoul(equals + 1, NULL, 0);
      count++;
    } else {
      printf("unknown argument %s\nFAIL\n", argv[i]);
      return 1;
    }
  }
  if (!parts) parts = PART_RANDOM | PART_C2 | PART_DRIFT;

  printf("Convergence: every residual within %.0f/1024 UI from clock %ld, RMS over the next %ld clocks at most "
         "%.0f/1024 UI\n", HOLD_LIMIT * 1024, CONVERGE_CLOCK, RMS_CLOCKS, RMS_LIMIT * 1024);
  printf("Channel %s at %.2f dB, phase fixed at the receiver's lock phase, %d symbols\n", BENCH_CHANNEL,
         BENCH_SNR_DB, BENCH_SYMBOLS);
  printf("Residuals, skews and codes in 1/1024 UI, clocks from the edge at which ENABLE lands\n");
  printf("Inside is the first clock with every residual within the limit, outside the last clock with one beyond "
         "it\n");
  for (int i = 0; i < count; i++) printf("Engine register 0x%03X written 0x%08X\n", setting[2 * i], setting[2 * i + 1]);

  for (int set = 0; set < 2; set++) {
    int drift = set == 0 && (parts & PART_DRIFT);
    if (set == 0 && !(parts & PART_RANDOM)) continue;
    if (set == 1 && !(parts & PART_C2)) continue;

    if (set == 0)
      printf("\nSkews uniform in +-%.1f UI%s\n", BENCH_SKEW,
             drift ? ", then a drift of 1/128 UI per 2^20 clocks for 2^20 clocks" : "");
    else
      printf("\nSkew set of seven sub-ADCs at +%.1f UI and one at -%.1f UI, the odd one chosen by the seed\n",
             BENCH_SKEW, BENCH_SKEW);
    header(drift);

    for (int seed = 1; seed <= BENCH_SEEDS; seed++) {
      bench_scene scene;
      outcome result;
      double skew[BENCH_GROUPS];
      int ok;

      if (bench_scene_load(&scene, BENCH_CHANNEL, seed, BENCH_SNR_DB)) {
        printf("  %4d  scene failed  FAIL\n", seed);
        failed++;
        continue;
      }
      for (int g = 0; g < BENCH_GROUPS; g++)
        skew[g] = set == 0 ? scene.drawn_skew[g] : (g == (seed - 1) % BENCH_GROUPS ? -BENCH_SKEW : BENCH_SKEW);
      run(&scene, skew, drift, setting, count, &result);
      ok = report(&scene, skew, &result, drift);
      passed += ok;
      failed += !ok;
      worst_rms = fmax(worst_rms, result.rms);
      worst_hold = fmax(worst_hold, result.worst);
      worst_drift = fmax(worst_drift, result.drift_worst);
      if (result.last_outside > latest) latest = result.last_outside;
    }
  }

  printf("\nLatest clock outside %ld (limit %ld), worst residual after it %.3f/1024 UI, worst RMS %.3f/1024 UI",
         latest, CONVERGE_CLOCK, worst_hold * 1024.0, worst_rms * 1024.0);
  if (parts & PART_DRIFT) printf(", worst under drift %.3f/1024 UI", worst_drift * 1024.0);
  printf("\nRun time %.1f s\n", bench_seconds() - start);
  printf("%s\n", failed || !passed ? "FAIL" : "PASS");
  printf("fr_cal_target_converge: %d passed, %d failed\n", passed, failed);
  return failed || !passed ? 1 : 0;
}
