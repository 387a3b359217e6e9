/* ============================================================================
 * fr_target_noise.c
 * Noise margin of the clock recovery lock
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

#define GROUPS       8
#define SEEDS        8
#define PPM          200.0
#define HOLD_LIMIT   (1.0 / 16.0)
#define RMS_LIMIT    (1.0 / 32.0)
#define HOLD_FROM    3000
#define RMS_FROM     4000
#define CLOCKS       12000
#define RELEASE_WAIT 20

/* Equalizer of the lock channel */
#define TAP_LO   0x0150F801
#define TAP_HI   0xFFFF06F3
#define FFE_CTRL 0x00000206
#define DFE_H1   58
#define ALIGN    5

static const double noise_points[] = {1.0, 1.25, 1.5, 1.6, 1.7, 1.8, 1.9, 2.0, 2.1, 2.2, 2.4};

/* ----------------------------------------------------------------------------
 * Driver
 * ------------------------------------------------------------------------- */
typedef struct {
  void *m;
  int   code_after_last;
  int   code_after_previous;
} bench;

static int transfer(bench *b, int write, int addr, int wdata) {
  int data;
  int error;

  fr_afe_step(b->m, b->code_after_previous);
  error = fr_rx_apb(b->m, write, addr, wdata, 0xF, &data);
  fr_rx_edge(b->m);
  b->code_after_previous = b->code_after_last;
  b->code_after_last = fr_rx_code(b->m);
  return error;
}

static void tick(bench *b) {
  transfer(b, 0, FR_ID, 0);
}

/* ----------------------------------------------------------------------------
 * One run
 * ------------------------------------------------------------------------- */
typedef struct {
  long   hold_clock;
  double rms;
  long   symbols;
  long   errors;
  int    setup_errors;
} outcome;

static void run(const char *path, int symbols, int seed, double ppm, double noise, outcome *result) {
  bench b;
  fr_model *model;
  fr_random random;
  double sum_square = 0.0;
  long samples = 0;
  int64_t words_seen = 0;
  int error = 0;

  memset(result, 0, sizeof *result);
  memset(&b, 0, sizeof b);

  /* reset and channel */
  b.m = fr_model_new(symbols, GROUPS, seed);
  model = (fr_model *)b.m;
  for (int i = 0; i < 3; i++) {
    fr_afe_step(b.m, 0);
    fr_rx_reset(b.m);
  }
  for (int i = 0; i < FR_SYNC_EDGES; i++) tick(&b);
  fr_random_seed(&random, 0x10C4000ull + (uint64_t)seed);
  error |= fr_model_load(b.m, path) != 0;
  error |= fr_model_set(b.m, "ppm", ppm) != 0;
  error |= fr_model_set(b.m, "delay", fr_random_uniform(&random)) != 0;
  error |= fr_model_set(b.m, "noise_rms", noise) != 0;

  /* equalizer, release and takeover with every loop setting at reset */
  error |= transfer(&b, 1, FR_FFE_TAP_LO, TAP_LO);
  error |= transfer(&b, 1, FR_FFE_TAP_HI, (int)TAP_HI);
  error |= transfer(&b, 1, FR_FFE_CTRL, FFE_CTRL);
  error |= transfer(&b, 1, FR_DFE, DFE_H1);
  error |= transfer(&b, 1, FR_ALIGN, ALIGN);
  error |= transfer(&b, 1, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  error |= transfer(&b, 1, FR_CTRL, 0);
  for (int i = 0; i < RELEASE_WAIT; i++) tick(&b);
  fr_model_true_phase(b.m);
  error |= transfer(&b, 1, FR_CDR_CTRL, (int)(FR_CDR_CTRL_RESET(symbols) | FR_CDR_CTRL_LOOP));
  result->setup_errors = error;

  for (long clock = 1; clock <= CLOCKS; clock++) {
    double worst = 0.0;

    tick(&b);

    /* phase error of the word this edge captured */
    for (int slot = 0; slot < symbols; slot++) {
      double e = fr_afe_slot_phase_error(b.m, slot);
      if (fabs(e) > worst) worst = fabs(e);
      if (clock >= RMS_FROM) {
        sum_square += e * e;
        samples++;
      }
    }
    if (worst > HOLD_LIMIT) result->hold_clock = clock;

    /* slicer decisions of the word that left the DFE at this edge */
    if (model->rx.aligned_count > words_seen) {
      const fr_aligned_word *word = &model->rx.aligned[(model->rx.aligned_count - 1) % FR_DETECT_RING];
      words_seen = model->rx.aligned_count;
      for (int slot = 0; clock >= RMS_FROM && slot < symbols; slot++) {
        if (word->symbol[slot] < 0) continue;
        result->symbols++;
        result->errors += word->decision[slot] != fr_channel_tx_level(&model->channel, word->symbol[slot]);
      }
    }
  }

  result->rms = samples ? sqrt(sum_square / samples) : NAN;
  free(b.m);
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(int argc, char **argv) {
  const char *path = (argc > 1) ? argv[1] : "dv/tests/cases/target_lock.scn";
  int only_size = (argc > 2) ? atoi(argv[2]) : 0;
  const int sizes[] = {128, 16};
  clock_t start = clock();

  printf("Lock under noise: |phase error| <= 1/16 UI from clock %d after takeover, RMS over clocks %d to %d "
         "<= 1/32 UI,\n%d seeds, +%.0f ppm on odd and -%.0f ppm on even seeds, every loop setting at reset.\n"
         "SER is the slicer symbol error rate over clocks %d to %d of the runs that lock.\n",
         HOLD_FROM, RMS_FROM, CLOCKS, SEEDS, PPM, PPM, RMS_FROM, CLOCKS);

  for (size_t s = 0; s < sizeof sizes / sizeof sizes[0]; s++) {
    int symbols = sizes[s];
    double margin = 0.0;
    int all_locked = 1;

    if (only_size && symbols != only_size) continue;
    printf("\n%d symbols, channel %s\n", symbols, path);
    printf("  noise LSB  SER       locked  latest hold  worst RMS\n");
    for (size_t p = 0; p < sizeof noise_points / sizeof noise_points[0]; p++) {
      long symbols_counted = 0;
      long errors = 0;
      long latest = 0;
      double worst_rms = 0.0;
      int locked = 0;
      double ser;

      for (int seed = 1; seed <= SEEDS; seed++) {
        outcome result;
        double ppm = (seed % 2) ? PPM : -PPM;

        run(path, symbols, seed, ppm, noise_points[p], &result);
        int ok = !result.setup_errors && result.hold_clock < HOLD_FROM && result.rms <= RMS_LIMIT;

        locked += ok;
        if (ok) {
          symbols_counted += result.symbols;
          errors += result.errors;
        }
        if (result.hold_clock > latest) latest = result.hold_clock;
        if (!(result.rms <= worst_rms)) worst_rms = result.rms;
      }
      ser = symbols_counted ? (double)errors / symbols_counted : NAN;
      printf("  %9.2f  %8.2e  %d of %d  %11ld  %9.5f\n", noise_points[p], ser, locked, SEEDS, latest, worst_rms);
      fflush(stdout);
      if (locked == SEEDS && all_locked) margin = ser;
      else all_locked = 0;
    }
    printf("  every run locks up to a slicer SER of %.1e\n", margin);
  }

  printf("\nRun time %.1f s\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  return 0;
}
