/* ============================================================================
 * fr_cal_target_loop.c
 * Engine beside the receiver with its loop closed
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_cal_bench.h"
#include "fr_model.h"
#include "fr_regs.h"

#define CONVERGE_CLOCK  (1L << 20)
#define RMS_CLOCKS      (1L << 18)
#define HOLD_LIMIT      (1.0 / 128.0)
#define RMS_LIMIT       (1.0 / 256.0)
#define PPM             200.0
#define ALIGN           5
#define RELEASE_WAIT    20
#define START_STREAM    0x10C4000ull
#define MAX_SETTINGS    16

typedef struct {
  long   last_outside;
  double worst;
  double rms;
  double mean[BENCH_GROUPS];
  int    code[BENCH_GROUPS];
  long   slips;
  int    errors;
} outcome;

/* ----------------------------------------------------------------------------
 * Receiver model and engine at one edge
 * ------------------------------------------------------------------------- */
typedef struct {
  void         *m;
  fr_cal_model *engine;
  int           pi_after_last;
  int           pi_after_previous;
  int           code[BENCH_GROUPS];
  int           code_before[BENCH_GROUPS];
  long          clock;
  int           errors;
} bench;

static fr_channel *channel_of(const bench *b) {
  return &((fr_model *)b->m)->channel;
}

/* One edge, with a receiver transfer landing at it when write is 0 or 1 */
static void edge(bench *b, int write, uint32_t addr, uint32_t data, int engine_rst_n) {
  int rdata;

  for (int g = 0; g < BENCH_GROUPS; g++) fr_afe_skew_code(b->m, g, b->code_before[g]);
  fr_afe_step(b->m, b->pi_after_previous);
  fr_cal_model_edge(b->engine, engine_rst_n, channel_of(b)->sample, NULL);
  if (write >= 0) b->errors += fr_rx_apb(b->m, write, (int)addr, (int)data, 0xF, &rdata);
  fr_rx_edge(b->m);

  b->pi_after_previous = b->pi_after_last;
  b->pi_after_last = fr_rx_code(b->m);
  memcpy(b->code_before, b->code, sizeof b->code);
  for (int g = 0; g < BENCH_GROUPS; g++) b->code[g] = fr_cal_model_code(b->engine, g);
  b->clock++;
}

static void rx_write(bench *b, uint32_t addr, uint32_t data) {
  edge(b, 1, addr, data, 1);
}

static void engine_write(bench *b, uint32_t addr, uint32_t data) {
  b->errors += fr_cal_model_write(b->engine, addr, data);
  edge(b, -1, 0, 0, 1);
}

static int set_key(void *m, const char *key, int index, double value) {
  char name[32];

  snprintf(name, sizeof name, "%s[%d]", key, index);
  return fr_model_set(m, name, value) != 0;
}

/* ----------------------------------------------------------------------------
 * One run
 * ------------------------------------------------------------------------- */
static void run(const bench_scene *scene, double ppm, const uint32_t *setting, int count, outcome *result) {
  bench b;
  fr_random random;
  double residual[BENCH_GROUPS];
  double square = 0.0;
  long samples = 0;
  int error = 0;

  memset(result, 0, sizeof *result);
  memset(&b, 0, sizeof b);
  result->last_outside = -1;

  /* both blocks in reset, then the receiver's channel and equalizer */
  b.m = fr_model_new(BENCH_SYMBOLS, BENCH_GROUPS, scene->seed);
  b.engine = fr_cal_model_new(BENCH_SYMBOLS, BENCH_GROUPS);
  for (int i = 0; i < 3; i++) {
    fr_afe_step(b.m, 0);
    fr_rx_reset(b.m);
    fr_cal_model_edge(b.engine, 0, NULL, NULL);
  }
  for (int i = 0; i < FR_SYNC_EDGES; i++) edge(&b, -1, 0, 0, 1);

  fr_random_seed(&random, START_STREAM + (uint64_t)scene->seed);
  error |= fr_model_load(b.m, BENCH_CHANNEL) != 0;
  error |= fr_model_set(b.m, "snr_db", BENCH_SNR_DB) != 0;
  error |= fr_model_set(b.m, "ppm", ppm) != 0;
  error |= fr_model_set(b.m, "delay", fr_random_uniform(&random)) != 0;
  for (int g = 0; g < BENCH_GROUPS; g++) {
    error |= set_key(b.m, "afe_order", g, scene->order[g]);
    error |= set_key(b.m, "adc_gain", g, scene->gain[g]);
    error |= set_key(b.m, "adc_offset", g, scene->offset[g]);
    error |= set_key(b.m, "adc_skew", g, scene->drawn_skew[g]);
  }

  rx_write(&b, FR_ORDER, scene->regs.order);
  for (int g = 0; g < BENCH_GROUPS; g++) rx_write(&b, FR_TRIM(g), scene->regs.trim[g]);
  rx_write(&b, FR_FFE_TAP_LO, scene->regs.tap_lo);
  rx_write(&b, FR_FFE_TAP_HI, scene->regs.tap_hi);
  rx_write(&b, FR_FFE_CTRL, scene->regs.ffe_ctrl);
  rx_write(&b, FR_DFE, scene->regs.dfe);
  rx_write(&b, FR_THRESH, scene->regs.thresh);
  rx_write(&b, FR_ALIGN, ALIGN);
  rx_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  rx_write(&b, FR_CTRL, 0);
  for (int i = 0; i < RELEASE_WAIT; i++) edge(&b, -1, 0, 0, 1);

  /* loop takeover, then the engine, whose enable is clock 0 */
  rx_write(&b, FR_CDR_CTRL, FR_CDR_CTRL_RESET(BENCH_SYMBOLS) | FR_CDR_CTRL_LOOP);
  engine_write(&b, FR_CAL_ORDER, bench_order_word(scene->order));
  for (int i = 0; i < count; i++) engine_write(&b, setting[2 * i], setting[2 * i + 1]);
  engine_write(&b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
  b.clock = 0;

  while (b.clock < CONVERGE_CLOCK + RMS_CLOCKS) {
    double worst = 0.0;
    edge(&b, -1, 0, 0, 1);
    bench_residuals(channel_of(&b), residual);
    for (int g = 0; g < BENCH_GROUPS; g++) worst = fmax(worst, fabs(residual[g]));
    if (worst > HOLD_LIMIT) result->last_outside = b.clock;
    if (b.clock > CONVERGE_CLOCK) {
      result->worst = fmax(result->worst, worst);
      for (int g = 0; g < BENCH_GROUPS; g++) {
        square += residual[g] * residual[g];
        result->mean[g] += residual[g] / RMS_CLOCKS;
      }
      samples += BENCH_GROUPS;
    }
  }

  result->rms = sqrt(square / samples);
  result->slips = (long)(channel_of(&b)->forward_slips + channel_of(&b)->backward_slips);
  memcpy(result->code, b.code, sizeof b.code);
  result->errors = error || b.errors;
  fr_cal_model_free(b.engine);
  free(b.m);
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
/* Sub-ADCs beside the word-boundary pair, which is always counted at the
 * last time position */
static void boundary(const bench_scene *scene, int *before, int *after) {
  for (int g = 0; g < BENCH_GROUPS; g++) {
    if (scene->order[g] == BENCH_GROUPS - 1) *before = g;
    if (scene->order[g] == 0) *after = g;
  }
}

/* Arguments: the first and last seed (1 and 8 by default), and ADDR=VALUE
 * for an engine register written before ENABLE */
int main(int argc, char **argv) {
  static const double ppms[3] = {PPM, -PPM, 0.0};
  uint32_t setting[2 * MAX_SETTINGS];
  int count = 0;
  int seeds[2] = {1, BENCH_SEEDS};
  int given = 0;
  double start = bench_seconds();
  double worst_rms = 0.0;
  double worst_hold = 0.0;
  double largest_bias = 0.0;
  double bias_sum[2][2] = {{0.0}};
  double bias_square[2][2] = {{0.0}};
  int bias_seeds = 0;
  long latest = -1;
  int passed = 0;
  int failed = 0;

  setvbuf(stdout, NULL, _IOLBF, 0);
  for (int i = 1; i < argc; i++) {
    char *equals = strchr(argv[i], '=');
    if (equals && count < MAX_SETTINGS) {
      setting[2 * count] = (uint32_t)strtoul(argv[i], NULL, 0);
      setting[2 * count + 1] = (uint32_t)strtoul(equals + 1, NULL, 0);
      count++;
    } else if (!equals && given < 2) {
      seeds[given++] = atoi(argv[i]);
    } else {
      printf("unknown argument %s\nFAIL\n", argv[i]);
      return 1;
    }
  }
  if (given == 1) seeds[1] = seeds[0];

  printf("Loop simulation: receiver model with its loop closed and the engine model, %s at %.2f dB\n",
         BENCH_CHANNEL, BENCH_SNR_DB);
  printf("Every residual within %.0f/1024 UI from clock %ld, RMS over the next %ld clocks at most %.0f/1024 UI\n",
         HOLD_LIMIT * 1024, CONVERGE_CLOCK, RMS_CLOCKS, RMS_LIMIT * 1024);
  printf("Mean residuals over that window in 1/1024 UI. The word-boundary pair sits between time positions %d "
         "and 0.\n", BENCH_GROUPS - 1);
  for (int i = 0; i < count; i++) printf("Engine register 0x%03X written 0x%08X\n", setting[2 * i], setting[2 * i + 1]);
  printf("\n");
  printf("  seed   ppm  outside  worst    RMS    slips  mean before  mean after  bias before  bias after  result\n");

  for (int seed = seeds[0]; seed <= seeds[1]; seed++) {
    static bench_scene scene;
    outcome result[3];
    int before = 0;
    int after = 0;

    if (bench_scene_load(&scene, BENCH_CHANNEL, seed, BENCH_SNR_DB)) {
      printf("  %4d  scene failed  FAIL\n", seed);
      failed++;
      continue;
    }
    boundary(&scene, &before, &after);
    for (int p = 0; p < 3; p++) run(&scene, ppms[p], setting, count, &result[p]);

    for (int p = 0; p < 3; p++) {
      const outcome *r = &result[p];
      int ok = r->last_outside < CONVERGE_CLOCK && r->rms <= RMS_LIMIT && !r->errors;
      double bias_before = r->mean[before] - result[2].mean[before];
      double bias_after = r->mean[after] - result[2].mean[after];

      passed += ok;
      failed += !ok;
      worst_rms = fmax(worst_rms, r->rms);
      worst_hold = fmax(worst_hold, r->worst);
      if (r->last_outside > latest) latest = r->last_outside;
      printf("  %4d  %+4.0f  %7ld  %6.3f  %6.3f  %5ld  %11.3f  %10.3f", seed, ppms[p], r->last_outside,
             r->worst * 1024.0, r->rms * 1024.0, r->slips, r->mean[before] * 1024.0, r->mean[after] * 1024.0);
      if (p < 2) {
        printf("  %+11.3f  %+10.3f", bias_before * 1024.0, bias_after * 1024.0);
        largest_bias = fmax(largest_bias, fmax(fabs(bias_before), fabs(bias_after)));
        bias_sum[p][0] += bias_before;
        bias_sum[p][1] += bias_after;
        bias_square[p][0] += bias_before * bias_before;
        bias_square[p][1] += bias_after * bias_after;
      } else {
        printf("  %11s  %10s", "", "");
      }
      printf("  %s%s\n", ok ? "PASS" : "FAIL", r->errors ? " (register access)" : "");
    }
    printf("        sub-ADCs %d and %d beside the boundary, ORDER %08X\n", before, after,
           bench_order_word(scene.order));
    bias_seeds++;
  }

  printf("\nLatest clock outside %ld (limit %ld), worst residual after it %.3f/1024 UI, worst RMS %.3f/1024 UI\n",
         latest, CONVERGE_CLOCK, worst_hold * 1024.0, worst_rms * 1024.0);
  printf("Largest bias of one seed at +-%.0f ppm against 0 ppm %.3f/1024 UI\n", PPM, largest_bias * 1024.0);

  /* mean over the seeds, with its standard error */
  for (int p = 0; p < 2 && bias_seeds > 1; p++) {
    printf("Mean bias at %+.0f ppm over %d seeds:", ppms[p], bias_seeds);
    for (int side = 0; side < 2; side++) {
      double mean = bias_sum[p][side] / bias_seeds;
      double spread = sqrt(fmax(0.0, bias_square[p][side] / bias_seeds - mean * mean) / (bias_seeds - 1));
      printf(" %s %+.3f +- %.3f", side ? "after" : "before", mean * 1024.0, spread * 1024.0);
    }
    printf(" (1/1024 UI)\n");
  }
  printf("Run time %.1f s\n", bench_seconds() - start);
  printf("%s\n", failed || !passed ? "FAIL" : "PASS");
  printf("fr_cal_target_loop: %d passed, %d failed\n", passed, failed);
  return failed || !passed ? 1 : 0;
}
