/* ============================================================================
 * fr_target_lock.c
 * Clock recovery lock and phase error target
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "fr_core.h"
#include "fr_model.h"
#include "fr_regs.h"

#define GROUPS          8
#define SEEDS           8
#define PPM             200.0
#define HOLD_LIMIT      (1.0 / 16.0)
#define RMS_LIMIT       (1.0 / 32.0)
#define HOLD_FROM       3000
#define RMS_FROM        4000
#define RELEASE_WAIT    20
#define DRAIN_EDGES     16
#define BURST_FROM      4000
#define HISTORY         64
#define MAX_SKIPPED     4096
#define ACCOUNT_FROM    HOLD_FROM

/* ADC word captured at t to its slip counts readable by a snapshot at t + 11 */
#define COUNT_DELAY     (FR_RX_LATENCY + FR_COUNT_LATENCY + 1)

/* Equalizer of the target channel */
#define TAP_LO          0x0150F801
#define TAP_HI          0xFFFF06F3
#define FFE_CTRL        0x00000206
#define DFE_H1          58
#define ALIGN           5

typedef struct {
  int symbols;
  int clocks;
} plan;

static const plan plans[] = {
    {128, 20000},
    {16, 10000},
};

/* ----------------------------------------------------------------------------
 * Driver
 * ------------------------------------------------------------------------- */
typedef struct {
  void *m;
  int   code_after_last;
  int   code_after_previous;
  long  edge;
  long  lost[HISTORY];
  long  forward[HISTORY];
  long  last_symbol;
  long  skipped[MAX_SKIPPED];
  int   skipped_count;
  long  afe_breaks;
} bench;

/* AFE slip counts up to the word captured at each edge, and the symbol
 * that each backward slip skips */
static void finish_edge(bench *b) {
  int symbols = ((fr_model *)b->m)->channel.symbols;
  long lost = (long)fr_afe_lost(b->m);
  long forward = (long)((fr_model *)b->m)->channel.forward_slips;
  long first = (long)fr_afe_symbol(b->m, 0);
  long expected = b->last_symbol + 1;

  if (b->edge > 0 && lost > b->lost[(b->edge - 1) % HISTORY]) {
    expected++;
    if (b->skipped_count < MAX_SKIPPED) b->skipped[b->skipped_count++] = b->last_symbol + 1;
  }
  if (b->edge > 0 && forward > b->forward[(b->edge - 1) % HISTORY]) expected--;
  if (first != expected) b->afe_breaks++;
  b->last_symbol = (long)fr_afe_symbol(b->m, symbols - 1);

  b->code_after_previous = b->code_after_last;
  b->code_after_last = fr_rx_code(b->m);
  b->lost[b->edge % HISTORY] = lost;
  b->forward[b->edge % HISTORY] = forward;
  b->edge++;
}

static int was_skipped(const bench *b, long symbol) {
  for (int i = b->skipped_count - 1; i >= 0; i--)
    if (b->skipped[i] == symbol) return 1;
  return 0;
}

static long expected_drops(long forward, int symbols) {
  return forward > ALIGN ? (forward - ALIGN - 1) / symbols + 1 : 0;
}

static int transfer(bench *b, int write, int addr, int wdata, int *rdata) {
  int error;

  fr_afe_step(b->m, b->code_after_previous);
  error = fr_rx_apb(b->m, write, addr, wdata, 0xF, rdata);
  fr_rx_edge(b->m);
  finish_edge(b);
  return error;
}

static int reg_write(bench *b, int addr, int wdata) {
  int data;

  return transfer(b, 1, addr, wdata, &data);
}

static void tick(bench *b) {
  int data;

  transfer(b, 0, FR_ID, 0, &data);
}

static int reg_read(bench *b, int addr) {
  int data;

  transfer(b, 0, addr, 0, &data);
  return data;
}

/* ----------------------------------------------------------------------------
 * One run
 * ------------------------------------------------------------------------- */
typedef struct {
  double true_phase;
  double start_phase;
  long   lock_clock;
  long   locked_clock;
  double rms;
  double word_rms;
  double mean;
  double freq_ppm;
  long   slips_forward;
  long   slips_backward;
  long   dropped;
  long   lost;
  long   lost_checked;
  long   expected_forward;
  long   expected_backward;
  long   gaps;
  long   repeats;
  long   unexplained;
  long   afe_breaks;
  long   prbs_errors;
  long   bursts;
  double burst_mean;
  long   burst_min;
  long   burst_max;
  int    setup_errors;
  int    accounting_ok;
} outcome;

static void run(const char *path, int symbols, int clocks, int seed, double ppm, outcome *result) {
  bench b;
  fr_model *model;
  fr_random random;
  double sum_square = 0.0;
  double word_square = 0.0;
  double sum = 0.0;
  long samples = 0;
  long words = 0;
  long last_symbol = -1;
  long first_checked = -1;
  long snapshot_edge;
  long afe_breaks_before = 0;
  uint64_t slips_seen = 0;
  uint64_t errors_before = 0;
  int burst_open = 0;
  int error = 0;

  memset(result, 0, sizeof *result);
  memset(&b, 0, sizeof b);
  result->lock_clock = -1;
  result->locked_clock = -1;
  result->burst_min = -1;

  /* reset and channel */
  b.m = fr_model_new(symbols, GROUPS, seed);
  model = (fr_model *)b.m;
  for (int i = 0; i < 3; i++) {
    fr_afe_step(b.m, 0);
    fr_rx_reset(b.m);
    finish_edge(&b);
  }
  for (int i = 0; i < FR_SYNC_EDGES; i++) tick(&b);
  fr_random_seed(&random, 0x10C4000ull + (uint64_t)seed);
  result->start_phase = fr_random_uniform(&random);
  error = fr_model_load(b.m, path) != 0;
  error |= fr_model_set(b.m, "ppm", ppm) != 0;
  error |= fr_model_set(b.m, "delay", result->start_phase) != 0;

  /* equalizer and release in manual mode at code 0 */
  error |= reg_write(&b, FR_FFE_TAP_LO, TAP_LO);
  error |= reg_write(&b, FR_FFE_TAP_HI, (int)TAP_HI);
  error |= reg_write(&b, FR_FFE_CTRL, FFE_CTRL);
  error |= reg_write(&b, FR_DFE, DFE_H1);
  error |= reg_write(&b, FR_ALIGN, ALIGN);
  error |= reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  error |= reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < RELEASE_WAIT; i++) tick(&b);
  result->true_phase = fr_model_true_phase(b.m);

  /* takeover with the reset gains, clock 0 */
  error |= reg_write(&b, FR_CDR_CTRL, (int)(FR_CDR_CTRL_RESET(symbols) | FR_CDR_CTRL_LOOP));
  result->setup_errors = error;

  for (long clock = 1; clock <= clocks + DRAIN_EDGES; clock++) {
    int status = reg_read(&b, FR_STATUS);
    double worst = 0.0;

    if ((status & FR_STATUS_CDR_LOCKED) && result->locked_clock < 0) result->locked_clock = clock - 1;

    /* phase of the word this edge captured */
    if (clock <= clocks) {
      for (int slot = 0; slot < symbols; slot++) {
        double e = fr_afe_slot_phase_error(b.m, slot);
        if (fabs(e) > worst) worst = fabs(e);
        if (clock >= RMS_FROM) {
          sum_square += e * e;
          sum += e;
          samples++;
        }
      }
      if (clock >= RMS_FROM) {
        double e = fr_afe_phase_error(b.m);
        word_square += e * e;
        words++;
      }
      if (worst > HOLD_LIMIT) result->lock_clock = clock;
    }
    if (clock == ACCOUNT_FROM) afe_breaks_before = b.afe_breaks;
    if (clock == clocks) result->afe_breaks = b.afe_breaks - afe_breaks_before;

    /* symbols carried by the rx word once the loop holds */
    if (clock >= ACCOUNT_FROM && fr_rx_valid(b.m)) {
      for (int slot = 0; slot < symbols; slot++) {
        long symbol = (long)fr_rx_symbol(b.m, slot);
        if (symbol < 0) continue;
        if (first_checked < 0) first_checked = symbol;
        if (last_symbol >= 0 && symbol <= last_symbol) result->repeats++;
        for (long missing = last_symbol + 1; last_symbol >= 0 && missing < symbol; missing++) {
          result->gaps++;
          result->unexplained += !was_skipped(&b, missing);
        }
        if (symbol > last_symbol) last_symbol = symbol;
      }
    }

    /* PRBS errors between one backward slip count and the next */
    if (clock <= clocks) {
      uint64_t slips = model->rx.live.slip_backward;
      uint64_t errors = model->rx.live.prbs_err;
      if (slips != slips_seen && clock >= BURST_FROM) {
        if (burst_open) {
          long burst = (long)(errors - errors_before);
          result->bursts++;
          result->burst_mean += (double)burst;
          if (result->burst_min < 0 || burst < result->burst_min) result->burst_min = burst;
          if (burst > result->burst_max) result->burst_max = burst;
        }
        burst_open = 1;
        errors_before = errors;
      }
      slips_seen = slips;
    }
  }

  /* counters */
  snapshot_edge = b.edge;
  result->expected_forward = b.forward[(snapshot_edge - COUNT_DELAY) % HISTORY];
  result->expected_backward = b.lost[(snapshot_edge - COUNT_DELAY) % HISTORY];
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  result->slips_forward = (long)(unsigned)reg_read(&b, FR_CNT_SLIP_FWD);
  result->slips_backward = (long)(unsigned)reg_read(&b, FR_CNT_SLIP_BWD);
  result->dropped = (long)(unsigned)reg_read(&b, FR_CNT_DROPPED);
  result->prbs_errors = (long)(unsigned)reg_read(&b, FR_CNT_PRBS_ERR);
  result->freq_ppm = fr_sign_extend((uint32_t)reg_read(&b, FR_CDR_FREQ), 20) / 65536.0 / 128.0 / symbols * 1e6;
  result->lost = fr_afe_lost(b.m);

  result->rms = samples ? sqrt(sum_square / samples) : NAN;
  result->word_rms = words ? sqrt(word_square / words) : NAN;
  result->mean = samples ? sum / samples : NAN;
  if (result->bursts) result->burst_mean /= result->bursts;

  /* Once the loop holds, the rx symbols run on by one except where the AFE
   * skipped a symbol, no symbol comes twice, and the counters agree with the
   * AFE's own slips. */
  for (int i = 0; i < b.skipped_count; i++)
    if (b.skipped[i] > first_checked && b.skipped[i] < last_symbol) result->lost_checked++;
  result->accounting_ok = result->repeats == 0 && result->unexplained == 0 && result->gaps == result->lost_checked &&
                          result->afe_breaks == 0 && b.skipped_count < MAX_SKIPPED &&
                          result->slips_backward == result->expected_backward &&
                          result->slips_forward == result->expected_forward &&
                          result->dropped == expected_drops(result->slips_forward, symbols);
  free(b.m);
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(int argc, char **argv) {
  const char *path = (argc > 1) ? argv[1] : "dv/tests/cases/target_lock.scn";
  clock_t start = clock();
  int passed = 0;
  int failed = 0;

  printf("Lock target: |phase error| <= 1/16 UI from clock %d after takeover, RMS over clocks %d to the end <= 1/32 UI\n",
         HOLD_FROM, RMS_FROM);
  printf("Phase errors are taken per sample against the true phase. Word RMS uses the mean phase of each word.\n");

  for (size_t p = 0; p < sizeof plans / sizeof plans[0]; p++) {
    const plan *size = &plans[p];
    double worst_rms = 0.0;
    long worst_lock = 0;

    printf("\n%d symbols, %d clocks, channel %s\n", size->symbols, size->clocks, path);
    printf("  seed   ppm  start  true     lock  locked  RMS      word RMS  mean      FREQ ppm  fwd  bwd  drop  lost"
           "  PRBS err  result\n");
    for (int direction = 0; direction < 2; direction++) {
      double ppm = direction ? -PPM : PPM;
      for (int seed = 1; seed <= SEEDS; seed++) {
        outcome result;
        int ok;

        run(path, size->symbols, size->clocks, seed, ppm, &result);
        ok = !result.setup_errors && !isnan(result.true_phase) && result.lock_clock < HOLD_FROM &&
             result.rms <= RMS_LIMIT && result.accounting_ok;
        passed += ok;
        failed += !ok;
        if (result.rms > worst_rms) worst_rms = result.rms;
        if (result.lock_clock > worst_lock) worst_lock = result.lock_clock;
        printf("  %4d  %+4.0f  %5.3f  %+6.4f  %5ld  %6ld  %7.5f  %8.5f  %+8.5f  %+8.2f  %3ld  %3ld  %4ld  %4ld  %8ld  %s%s\n",
               seed, ppm, result.start_phase, result.true_phase, result.lock_clock, result.locked_clock, result.rms,
               result.word_rms, result.mean, result.freq_ppm, result.slips_forward, result.slips_backward,
               result.dropped, result.lost, result.prbs_errors, ok ? "PASS" : "FAIL",
               result.accounting_ok ? "" : " (symbol accounting)");
        if (!result.accounting_ok)
          printf("        repeats %ld, gaps %ld of %ld skipped, %ld unexplained, %ld AFE breaks, forward %ld of %ld, "
                 "backward %ld of %ld, dropped %ld of %ld\n",
                 result.repeats, result.gaps, result.lost_checked, result.unexplained, result.afe_breaks,
                 result.slips_forward, result.expected_forward, result.slips_backward, result.expected_backward,
                 result.dropped, expected_drops(result.slips_forward, size->symbols));
        if (direction == 0 && result.bursts)
          printf("        PRBS errors per backward slip from clock %d: mean %.1f, min %ld, max %ld over %ld slips\n",
                 BURST_FROM, result.burst_mean, result.burst_min, result.burst_max, result.bursts);
      }
    }
    printf("  worst lock clock %ld, worst RMS %.5f UI\n", worst_lock, worst_rms);
  }

  printf("\nRun time %.1f s\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  printf("%s\n", failed ? "FAIL" : "PASS");
  printf("fr_target_lock: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
