/* ============================================================================
 * fr_cal_target_detector.c
 * Agreement fractions, gain and linearized detector
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "fr_cal_bench.h"

#define BLOCK_CLOCKS    (1 << ((FR_CAL_ACQ_RESET >> FR_CAL_MODE_BLOCK_LOG2_SHIFT) & FR_CAL_MODE_BLOCK_LOG2_MASK))
#define BLOCK_PAIRS     (BLOCK_CLOCKS * (BENCH_SYMBOLS / BENCH_GROUPS))
#define WARM_BLOCKS     1
#define LIVE_BLOCKS     8
#define GUARD_BLOCKS    16
#define MATRIX_BLOCKS   8
#define MATRIX_STEP     (32.0 / 1024.0)
#define PHASE_SIDE      0.125
#define GUARD_LOW       ((FR_CAL_GUARD_RESET >> FR_CAL_GUARD_LOW_SHIFT) & FR_CAL_GUARD_MASK)
#define GUARD_HIGH      ((FR_CAL_GUARD_RESET >> FR_CAL_GUARD_HIGH_SHIFT) & FR_CAL_GUARD_MASK)
#define FROZEN          (FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_FREEZE)

/* J times the common shift at most this part of the smallest other
 * singular value, which is at least this part of the largest */
#define NULL_LIMIT      0.25
#define SPREAD_LIMIT    0.05

typedef struct {
  const char *name;
  const char *path;
  double      snr_db;
} channel_case;

static const channel_case channels[] = {
    {"loss", BENCH_CHANNEL, BENCH_SNR_DB},
    {"lock", "dv/tests/cases/target_lock.scn", NAN},
    {"mlse", "dv/tests/cases/target_mlse.scn", BENCH_SNR_DB},
};

#define CHANNELS ((int)(sizeof channels / sizeof channels[0]))

enum { LINE_LIVE, LINE_NOISE, LINE_PERIOD };

/* skews about their mean, or each on its own with the delay left alone */
enum { SKEW_CENTRED, SKEW_ALONE };

/* ----------------------------------------------------------------------------
 * Counts of the engine over whole blocks
 * ------------------------------------------------------------------------- */
typedef struct {
  double count[BENCH_GROUPS];
  double diff[BENCH_GROUPS];
  double low;
  double high;
  long   blocks;
  long   skipped;
  int    moved;
  int    errors;
} tally;

/* Replace the transmitter by a repeating 3, 3, 0, 0. The ring is indexed by
 * the symbol count modulo a multiple of 4, so filling it once and marking
 * every symbol as sent keeps the pattern for the whole run. */
static void period_line(fr_channel *channel) {
  static const int8_t pattern[4] = {3, 3, 0, 0};

  for (int i = 0; i < FR_TX_RING; i++) channel->level[i] = pattern[i & 3];
  channel->next_symbol = INT64_MAX / 2;
}

/* Silence the line and keep the noise of the SNR point */
static void noise_line(fr_channel *channel) {
  double sigma = fr_channel_sigma(channel);

  for (int k = 0; k < FR_PULSE_TAPS; k++) fr_channel_key(channel, "pulse", k, 0.0);
  fr_channel_key(channel, "noise_rms", -1, sigma);
}

/* Codes held by FREEZE unless ctrl clears it. The first decided block, whose
 * thresholds start from 0, is left out. */
static void measure(const bench_scene *base, const double *skew, int placing, double phase_offset, int line,
                    uint32_t ctrl, int blocks, tally *result) {
  static bench_scene scene;
  bench_drive drive;
  long limit;
  int decided = 0;

  memset(result, 0, sizeof *result);
  result->low = 1.0;
  scene = *base;
  bench_scene_skew(&scene, placing == SKEW_CENTRED ? skew : NULL, phase_offset);
  if (placing == SKEW_ALONE)
    for (int g = 0; g < BENCH_GROUPS; g++) fr_channel_key(&scene.channel, "adc_skew", g, skew[g]);
  if (line == LINE_PERIOD) period_line(&scene.channel);
  if (line == LINE_NOISE) noise_line(&scene.channel);
  if (bench_drive_start(&drive, &scene.channel, scene.order, NULL, 0, ctrl)) {
    result->errors = 1;
    return;
  }

  limit = 2L * (blocks + WARM_BLOCKS + 1) * BLOCK_CLOCKS;
  while (decided < blocks + WARM_BLOCKS && drive.clock < limit) {
    const fr_cal_event *event;
    bench_drive_edge(&drive);
    event = fr_cal_model_event(drive.engine);
    if (!event->decided) continue;
    decided++;
    if (decided <= WARM_BLOCKS) continue;
    result->blocks++;
    result->skipped += event->skipped;
    for (int k = 0; k < BENCH_GROUPS; k++) {
      double fraction = fr_cal_model_last_count(drive.engine, k) / (double)BLOCK_PAIRS;
      result->count[k] += fr_cal_model_last_count(drive.engine, k);
      result->diff[k] += fr_cal_model_last_diff(drive.engine, k);
      result->low = fmin(result->low, fraction);
      result->high = fmax(result->high, fraction);
    }
  }
  for (int k = 0; k < BENCH_GROUPS; k++) {
    result->count[k] /= (double)result->blocks * BLOCK_PAIRS;
    result->diff[k] /= (double)result->blocks * BLOCK_PAIRS;
  }
  for (int g = 0; g < BENCH_GROUPS; g++) result->moved |= drive.code[g] != 0;
  result->errors = drive.errors || result->blocks != blocks;
  bench_drive_free(&drive);
}

/* ----------------------------------------------------------------------------
 * Agreement fractions and the guard
 * ------------------------------------------------------------------------- */
static int live_fractions(const channel_case *which, double *low, double *high) {
  int ok = 1;

  *low = 1.0;
  *high = 0.0;
  printf("\n%s channel, live line at the lock phase, codes frozen at 0, %d blocks a seed\n", which->name,
         LIVE_BLOCKS);
  printf("  seed  largest skew  agreement by time position                                   skipped\n");
  for (int seed = 1; seed <= BENCH_SEEDS; seed++) {
    static bench_scene scene;
    tally live;
    double largest = 0.0;

    if (bench_scene_load(&scene, which->path, seed, which->snr_db)) return 0;
    measure(&scene, scene.drawn_skew, SKEW_CENTRED, 0.0, LINE_LIVE, FROZEN, LIVE_BLOCKS, &live);
    for (int g = 0; g < BENCH_GROUPS; g++) largest = fmax(largest, fabs(scene.drawn_skew[g]));
    printf("  %4d  %8.4f UI ", seed, largest);
    for (int k = 0; k < BENCH_GROUPS; k++) printf(" %6.4f", live.count[k]);
    printf("  %3ld/%ld\n", live.skipped, live.blocks);
    *low = fmin(*low, live.low);
    *high = fmax(*high, live.high);
    ok &= live.skipped == 0 && !live.errors;
  }
  printf("  block fractions %.4f to %.4f, guard window %.4f to %.4f\n", *low, *high, GUARD_LOW / 256.0,
         GUARD_HIGH / 256.0);
  return ok;
}

static int guard_line(const channel_case *which, int line) {
  static bench_scene scene;
  tally dead;
  int ok;

  if (bench_scene_load(&scene, which->path, 1, which->snr_db)) return 0;
  measure(&scene, scene.drawn_skew, SKEW_CENTRED, 0.0, line, FR_CAL_CTRL_ENABLE, GUARD_BLOCKS, &dead);
  ok = dead.skipped == dead.blocks && !dead.moved && !dead.errors;
  printf("  %-9s", line == LINE_NOISE ? "noise" : "3300");
  for (int k = 0; k < BENCH_GROUPS; k++) printf(" %6.4f", dead.count[k]);
  printf("  %3ld/%ld  %s  %s\n", dead.skipped, dead.blocks, dead.moved ? "moved" : "held ", ok ? "PASS" : "FAIL");
  return ok;
}

/* ----------------------------------------------------------------------------
 * Linearized detector
 * ------------------------------------------------------------------------- */
/* J[a][b] is dD(ORDER[a]) / d skew[b], per pair and UI, by central
 * differences on the same data and noise */
static int jacobian(const bench_scene *scene, double phase_offset, double matrix[BENCH_GROUPS][BENCH_GROUPS]) {
  int errors = 0;

  for (int b = 0; b < BENCH_GROUPS; b++) {
    double skew[BENCH_GROUPS] = {0};
    tally late;
    tally early;

    skew[b] = MATRIX_STEP;
    measure(scene, skew, SKEW_ALONE, phase_offset, LINE_LIVE, FROZEN, MATRIX_BLOCKS, &late);
    skew[b] = -MATRIX_STEP;
    measure(scene, skew, SKEW_ALONE, phase_offset, LINE_LIVE, FROZEN, MATRIX_BLOCKS, &early);
    errors += late.errors + early.errors;
    for (int a = 0; a < BENCH_GROUPS; a++)
      matrix[a][b] = (late.diff[scene->order[a]] - early.diff[scene->order[a]]) / (2.0 * MATRIX_STEP);
  }
  return errors;
}

static int analyse(const char *label, double matrix[BENCH_GROUPS][BENCH_GROUPS], double *gain) {
  double complex value[BENCH_GROUPS];
  double projected[BENCH_GROUPS][BENCH_GROUPS];
  double singular[BENCH_GROUPS];
  double common = 0.0;
  double smallest = INFINITY;
  int null_index = 0;
  int ok;

  /* response to the common shift, and J with that direction removed */
  for (int a = 0; a < BENCH_GROUPS; a++) {
    double row = 0.0;
    for (int b = 0; b < BENCH_GROUPS; b++) row += matrix[a][b];
    common += row * row;
    for (int b = 0; b < BENCH_GROUPS; b++) projected[a][b] = matrix[a][b] - row / BENCH_GROUPS;
  }
  common = sqrt(common / BENCH_GROUPS);
  bench_singular_values(BENCH_GROUPS, projected, singular);

  ok = !bench_eigenvalues(BENCH_GROUPS, matrix, value);
  for (int i = 0; i < BENCH_GROUPS; i++)
    if (cabs(value[i]) < smallest) {
      smallest = cabs(value[i]);
      null_index = i;
    }
  for (int i = 0; i < BENCH_GROUPS; i++)
    if (i != null_index && !(creal(value[i]) > 0.0)) ok = 0;
  ok &= common <= NULL_LIMIT * singular[BENCH_GROUPS - 2];
  ok &= singular[BENCH_GROUPS - 2] >= SPREAD_LIMIT * singular[0];

  *gain = 0.0;
  for (int g = 0; g < BENCH_GROUPS; g++) *gain += matrix[g][g] / BENCH_GROUPS;

  printf("  %-14s  |J1|/|1| %7.4f  sigma %7.4f to %7.4f  gain %7.4f  ", label, common,
         singular[BENCH_GROUPS - 2], singular[0], *gain);
  printf("%s\n", ok ? "PASS" : "FAIL");
  printf("                  eigenvalues");
  for (int i = 0; i < BENCH_GROUPS; i++) {
    printf(" %+.3f%+.3fi", creal(value[i]), cimag(value[i]));
    if (i == 3) printf("\n                             ");
  }
  printf("\n");
  return ok;
}

/* Rows and columns in time order, where the matrix is a circulant */
static void print_matrix(double matrix[BENCH_GROUPS][BENCH_GROUPS], const int *order) {
  int at[BENCH_GROUPS];

  for (int g = 0; g < BENCH_GROUPS; g++) at[order[g]] = g;
  printf("                  J by time position\n");
  for (int a = 0; a < BENCH_GROUPS; a++) {
    printf("                 ");
    for (int b = 0; b < BENCH_GROUPS; b++) printf(" %+7.4f", matrix[at[a]][at[b]]);
    printf("\n");
  }
}

/* D of one sub-ADC skewed alone by +-BENCH_SKEW, per pair and UI */
static double large_gain(const bench_scene *scene, int group) {
  double skew[BENCH_GROUPS] = {0};
  tally late;
  tally early;

  skew[group] = BENCH_SKEW;
  measure(scene, skew, SKEW_ALONE, 0.0, LINE_LIVE, FROZEN, MATRIX_BLOCKS, &late);
  skew[group] = -BENCH_SKEW;
  measure(scene, skew, SKEW_ALONE, 0.0, LINE_LIVE, FROZEN, MATRIX_BLOCKS, &early);
  return (late.diff[scene->order[group]] - early.diff[scene->order[group]]) / (2.0 * BENCH_SKEW);
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(void) {
  double start = bench_seconds();
  double low = 1.0;
  double high = 0.0;
  int failed = 0;
  int checks = 0;

  printf("Detector of the engine model, reset settings, %d symbols, %d pairs a position in a block\n",
         BENCH_SYMBOLS, BLOCK_PAIRS);
  printf("Fractions are agreements per pair. J is dD/d(skew) per pair and UI, by central differences of "
         "%.0f/1024 UI over %d blocks.\n", MATRIX_STEP * 1024.0, MATRIX_BLOCKS);

  for (int c = 0; c < CHANNELS; c++) {
    double live_low;
    double live_high;
    static bench_scene scene;
    int ok = live_fractions(&channels[c], &live_low, &live_high);
    failed += !ok;
    checks++;
    low = fmin(low, live_low);
    high = fmax(high, live_high);

    printf("  line       agreement by time position                                   skipped\n");
    for (int line = LINE_NOISE; line <= LINE_PERIOD; line++) {
      failed += !guard_line(&channels[c], line);
      checks++;
    }

    if (bench_scene_load(&scene, channels[c].path, 1, channels[c].snr_db)) {
      failed++;
      continue;
    }
    printf("  lock phase %+.4f UI (seed 1), ORDER %08X\n", scene.lock_phase, bench_order_word(scene.order));
    for (int side = -1; side <= 1; side++) {
      double matrix[BENCH_GROUPS][BENCH_GROUPS];
      double gain;
      char label[32];
      snprintf(label, sizeof label, "phase %+.3f UI", side * PHASE_SIDE);
      if (jacobian(&scene, side * PHASE_SIDE, matrix)) {
        printf("  %s  register access failed  FAIL\n", label);
        failed++;
        continue;
      }
      failed += !analyse(label, matrix, &gain);
      checks++;
      if (side == 0) {
        double large = large_gain(&scene, 0);
        print_matrix(matrix, scene.order);
        printf("  detector gain at the lock phase: %.4f per pair and UI small-signal (%.2f counts per code in a "
               "block of %d clocks), %.4f for sub-ADC 0 at +-%.1f UI\n",
               gain, gain * BLOCK_PAIRS / FR_CAL_CODE_PER_UI, BLOCK_CLOCKS, large, BENCH_SKEW);
      }
    }
  }

  printf("\nLive line block fractions %.4f to %.4f on every channel\n", low, high);
  printf("Run time %.1f s\n", bench_seconds() - start);
  printf("%s\n", failed ? "FAIL" : "PASS");
  printf("fr_cal_target_detector: %d passed, %d failed\n", checks - failed, failed);
  return failed ? 1 : 0;
}
