/* ============================================================================
 * fr_target_adapt.c
 * Adaptation convergence and the eye histogram
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_core.h"
#include "fr_model.h"
#include "fr_regs.h"

#define SYMBOLS       16
#define GROUPS        8
#define CURSOR        2
#define COARSE_WORDS  20000
#define FINE_WORDS    20000
#define CHECK_WORDS   4000
#define TRACE_WORDS   100
#define NOISE_RMS     0.5

/* Tolerances against the double-precision design, in LSB of each value */
#define TAP_TOLERANCE   3
#define H1_TOLERANCE    4
#define AGC_TOLERANCE   4
#define LEVEL_TOLERANCE 2

#define STEPS(tap, h1, a, level, agc) ((tap) | (h1) << 4 | (a) << 8 | (level) << 12 | (agc) << 16)

static int misses;

/* ----------------------------------------------------------------------------
 * Bench
 * ------------------------------------------------------------------------- */
typedef struct {
  void *m;
  int   code_after_last;
  int   code_after_previous;
  long  edge;
} bench;

static void tick(bench *b) {
  fr_afe_step(b->m, b->code_after_previous);
  fr_rx_edge(b->m);
  b->edge++;
  b->code_after_previous = b->code_after_last;
  b->code_after_last = fr_rx_code(b->m);
}

static int transfer(bench *b, int write, int addr, int wdata) {
  int data;

  if (fr_rx_apb_wait(b->m, write, addr)) tick(b);
  fr_afe_step(b->m, b->code_after_previous);
  if (fr_rx_apb(b->m, write, addr, wdata, 0xF, &data)) {
    printf("unexpected pslverr at 0x%04x\n", addr);
    misses++;
  }
  fr_rx_edge(b->m);
  b->edge++;
  b->code_after_previous = b->code_after_last;
  b->code_after_last = fr_rx_code(b->m);
  return data;
}

static fr_rx_model *receiver(bench *b) {
  return &((fr_model *)b->m)->rx;
}

/* ----------------------------------------------------------------------------
 * Cases
 * ------------------------------------------------------------------------- */
typedef struct {
  const char *name;
  int         nrz;
  int         mlse;
  double      pulse[4];
  int         h1;
  int         a;
  int         agc;
  int         tap[FR_FFE_TAPS];
  uint32_t    level;
  uint32_t    thresh;
} adapt_case;

/* First post-cursor tap left to h1 and a, which cancel the same ISI */
#define TAPS_ADAPTED (0xFFu & ~(1u << CURSOR) & ~(1u << (CURSOR + 1)))

static const adapt_case cases[] = {
    {"PAM4 slicer", 0, 0, {0.6, 5.0, 2.0, 0.5}, 20, 0, 150, {8, -6, 64, 0, 6, -4, 0, 3},
     0x4818E8B8u, 0x003000D0u},
    {"PAM4 MLSE", 0, 1, {0.5, 5.0, 3.2, 0.6}, 50, 20, 110, {0, 0, 64, 0, 0, 0, 0, 0},
     0x4818E8B8u, 0x003000D0u},
    {"NRZ slicer", 1, 0, {0.6, 5.0, 2.0, 0.5}, 0, 0, 110, {6, 0, 64, 0, -6, 0, 0, 0},
     0x641810D8u, 0x003C1EE0u},
    {"NRZ MLSE", 1, 1, {0.5, 5.0, 3.2, 0.6}, 30, 0, 140, {0, 0, 64, 0, 0, 0, 0, 0},
     0x4818E8B8u, 0x003000D0u},
};

/* ----------------------------------------------------------------------------
 * Ideal settings
 * ------------------------------------------------------------------------- */
typedef struct {
  double tap[FR_FFE_TAPS];
  double h1;
  double agc;
} ideal_set;

static double pulse_at(const adapt_case *c, int index) {
  return (index >= 0 && index < 4) ? c->pulse[index] : 0.0;
}

/* Least squares on the sampled pulse with the cursor tap at unity and the
 * AGC free. w_k is the effective tap 4 g c_k / 64 in FFE output units per
 * ADC LSB, the response at lag 0 is one level unit, lag 1 is left to h1 and
 * a, and the noise enters as sigma^2 / Es on the diagonal. */
static void design(const adapt_case *c, double noise, ideal_set *ideal) {
  enum { N = FR_FFE_TAPS };
  double matrix[N][N + 1];
  double w[N];
  double es = c->nrz ? 9.0 : 5.0;
  double lag1 = 0.0;

  memset(matrix, 0, sizeof matrix);
  for (int k = 0; k < N; k++) matrix[k][k] = noise * noise / es;
  for (int lag = -12; lag <= 12; lag++) {
    double row[N];
    double target = (lag == 0) ? FR_LEVEL_UNIT : 0.0;
    if (lag == 1) continue;
    for (int k = 0; k < N; k++) row[k] = (k == CURSOR + 1) ? 0.0 : pulse_at(c, lag + CURSOR + 1 - k);
    for (int i = 0; i < N; i++) {
      for (int k = 0; k < N; k++) matrix[i][k] += row[i] * row[k];
      matrix[i][N] += row[i] * target;
    }
  }
  matrix[CURSOR + 1][CURSOR + 1] = 1.0;
  matrix[CURSOR + 1][N] = 0.0;

  for (int col = 0; col < N; col++) {
    for (int row = 0; row < N; row++) {
      double factor;
      if (row == col) continue;
      factor = matrix[row][col] / matrix[col][col];
      for (int i = col; i <= N; i++) matrix[row][i] -= factor * matrix[col][i];
    }
  }
  for (int k = 0; k < N; k++) w[k] = matrix[k][N] / matrix[k][k];

  for (int k = 0; k < N; k++) lag1 += w[k] * pulse_at(c, 1 + CURSOR + 1 - k);
  for (int k = 0; k < N; k++) ideal->tap[k] = 64.0 * w[k] / w[CURSOR];
  ideal->agc = 32.0 * w[CURSOR];
  ideal->h1 = 128.0 * lag1 / FR_LEVEL_UNIT;
}

static int byte_at(uint32_t word, int index) {
  return fr_sign_extend(word >> (8 * index), 8);
}

static int live_tap(const fr_dp_regs *active, int k) {
  return byte_at(k < 4 ? active->tap_lo : active->tap_hi, k % 4);
}

/* ----------------------------------------------------------------------------
 * Eye from the histogram
 * ------------------------------------------------------------------------- */
typedef struct {
  long   count[FR_LEVELS];
  double mean[FR_LEVELS];
  int    low[FR_LEVELS];
  int    high[FR_LEVELS];
} eye_figures;

static void read_eye(bench *b, eye_figures *eye) {
  double sum[FR_LEVELS] = {0, 0, 0, 0};

  while (transfer(b, 0, FR_HIST_STATUS, 0) & FR_HIST_STATUS_BUSY) {
  }
  for (int d = 0; d < FR_LEVELS; d++) {
    eye->count[d] = 0;
    eye->low[d] = 1000;
    eye->high[d] = -1000;
    for (int v = 0; v < 256; v++) {
      uint32_t count = (uint32_t)transfer(b, 0, (int)FR_HIST(256 * d + v), 0);
      if (!count) continue;
      eye->count[d] += count;
      sum[d] += (double)count * (v - 128);
      if (v - 128 < eye->low[d]) eye->low[d] = v - 128;
      if (v - 128 > eye->high[d]) eye->high[d] = v - 128;
    }
    eye->mean[d] = eye->count[d] ? sum[d] / eye->count[d] : NAN;
  }
}

/* Levels near their histogram means, thresholds at the midpoints, and for a
 * noise-free run every count inside its level's own threshold interval */
static int check_levels(const fr_dp_regs *live, const eye_figures *eye, long samples, int nrz, int noise_free) {
  int level[FR_LEVELS];
  int t[3];
  int ok = 1;
  long total = 0;

  for (int j = 0; j < FR_LEVELS; j++) level[j] = byte_at(live->level, j);
  for (int j = 0; j < 3; j++) t[j] = byte_at(live->thresh, j);
  ok &= t[0] == (level[0] + level[1]) >> 1 && t[2] == (level[2] + level[3]) >> 1;
  ok &= t[1] == (nrz ? (level[0] + level[3]) >> 1 : (level[1] + level[2]) >> 1);

  for (int d = 0; d < FR_LEVELS; d++) {
    int decided = !nrz || d == 0 || d == 3;
    int low = nrz ? (d == 0 ? -1000 : t[1]) : (d == 0 ? -1000 : t[d - 1]);
    int high = nrz ? (d == 0 ? t[1] : 1000) : (d == 3 ? 1000 : t[d]);
    total += eye->count[d];
    if (!decided) {
      ok &= eye->count[d] == 0;
      continue;
    }
    printf("  eye level %d: %ld counts, z %d to %d, mean %.2f, estimate %d\n", d, eye->count[d], eye->low[d],
           eye->high[d], eye->mean[d], level[d]);
    ok &= eye->count[d] > 0 && fabs(level[d] - eye->mean[d]) <= LEVEL_TOLERANCE;
    if (noise_free) ok &= eye->low[d] >= low && eye->high[d] < high;
  }
  if (total != samples) {
    printf("  histogram holds %ld samples of %ld\n", total, samples);
    ok = 0;
  }
  return ok;
}

/* ----------------------------------------------------------------------------
 * One case
 * ------------------------------------------------------------------------- */
static void set_channel(bench *b, const adapt_case *c, double noise) {
  char key[16];

  for (int k = 0; k < 4; k++) {
    snprintf(key, sizeof key, "pulse[%d]", k);
    fr_model_set(b->m, key, c->pulse[k]);
  }
  fr_model_set(b->m, "pulse_main", 1);
  fr_model_set(b->m, "tx_nrz", c->nrz);
  if (noise > 0.0) fr_model_set(b->m, "noise_rms", noise);
}

static void start(bench *b, const adapt_case *c, int seed, double noise) {
  uint32_t taps[2] = {0, 0};

  memset(b, 0, sizeof *b);
  b->m = fr_model_new(SYMBOLS, GROUPS, seed);
  for (int i = 0; i < 3; i++) {
    fr_afe_step(b->m, 0);
    fr_rx_reset(b->m);
  }
  tick(b);
  tick(b);
  set_channel(b, c, noise);

  for (int k = 0; k < FR_FFE_TAPS; k++) taps[k / 4] |= ((uint32_t)c->tap[k] & 0xFFu) << (8 * (k % 4));
  transfer(b, 1, FR_MODE, (c->nrz ? FR_MODE_NRZ : 0) | (c->mlse ? FR_MODE_MLSE : 0));
  transfer(b, 1, FR_FFE_TAP_LO, (int)taps[0]);
  transfer(b, 1, FR_FFE_TAP_HI, (int)taps[1]);
  transfer(b, 1, FR_FFE_CTRL, CURSOR << FR_FFE_CTRL_CURSOR_SHIFT | 6);
  transfer(b, 1, FR_DFE, c->h1);
  transfer(b, 1, FR_MLSE, c->a);
  transfer(b, 1, FR_AGC, c->agc);
  transfer(b, 1, FR_LEVEL, (int)c->level);
  transfer(b, 1, FR_THRESH, (int)c->thresh);
  transfer(b, 1, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  transfer(b, 1, FR_ADAPT_STEP, STEPS(3, 3, 3, 3, 3));
  transfer(b, 1, FR_ADAPT_CTRL,
           (int)(TAPS_ADAPTED | FR_ADAPT_CTRL_H1_EN | (c->mlse ? FR_ADAPT_CTRL_A_EN : 0) | FR_ADAPT_CTRL_LEVEL_EN |
                 FR_ADAPT_CTRL_AGC_EN));
  transfer(b, 1, FR_CTRL, 0);
}

/* Returns 1 when every adapted value is within tolerance */
static int within(const fr_dp_regs *active, const ideal_set *ideal, const adapt_case *c) {
  for (int k = 0; k < FR_FFE_TAPS; k++)
    if ((TAPS_ADAPTED >> k & 1u) && fabs(live_tap(active, k) - ideal->tap[k]) > TAP_TOLERANCE) return 0;
  if (fabs(byte_at(active->dfe, 0) - ideal->h1) > H1_TOLERANCE) return 0;
  if (c->mlse && fabs(byte_at(active->mlse, 0) - ideal->h1) > H1_TOLERANCE) return 0;
  return fabs((double)(active->agc & 0xFFu) - ideal->agc) <= AGC_TOLERANCE;
}

static void run_case(const adapt_case *c, int seed, double noise) {
  ideal_set ideal;
  bench b;
  long settled = 0;
  long words = 0;
  long errors;
  long bits;
  eye_figures eye;
  long clear_edge;
  long stop_edge;
  long samples;
  fr_dp_regs live;
  int ok;

  design(c, noise, &ideal);
  start(&b, c, seed, noise);

  /* coarse then fine steps */
  for (int phase = 0; phase < 2; phase++) {
    if (phase == 1) transfer(&b, 1, FR_ADAPT_STEP, STEPS(5, 5, 5, 4, 6));
    for (long i = 0; i < (phase ? FINE_WORDS : COARSE_WORDS); i++, words++) {
      tick(&b);
      if (words % TRACE_WORDS == 0 && !within(&receiver(&b)->active, &ideal, c)) settled = words + TRACE_WORDS;
    }
  }

  /* errors and the eye with the adaptation still running */
  transfer(&b, 1, FR_PRBS_CTRL, (int)(FR_PRBS_CTRL_RESET(SYMBOLS) | FR_PRBS_CTRL_RESEED));
  clear_edge = b.edge;
  transfer(&b, 1, FR_HIST_CTRL, FR_HIST_CTRL_RUN | FR_HIST_CTRL_CLEAR);
  for (int i = 0; i < 200; i++) tick(&b);
  transfer(&b, 1, FR_CNT_CTRL, FR_CNT_CTRL_CLEAR);
  for (long i = 0; i < CHECK_WORDS; i++) tick(&b);
  transfer(&b, 1, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  stop_edge = b.edge;
  transfer(&b, 1, FR_HIST_CTRL, 0);
  errors = (uint32_t)transfer(&b, 0, FR_CNT_PRBS_ERR, 0);
  bits = (uint32_t)transfer(&b, 0, FR_CNT_PRBS_BITS_LO, 0);

  live.tap_lo = (uint32_t)transfer(&b, 0, FR_LIVE_TAP_LO, 0);
  live.tap_hi = (uint32_t)transfer(&b, 0, FR_LIVE_TAP_HI, 0);
  live.dfe = (uint32_t)transfer(&b, 0, FR_LIVE_DFE, 0);
  live.mlse = (uint32_t)transfer(&b, 0, FR_LIVE_MLSE, 0);
  live.agc = (uint32_t)transfer(&b, 0, FR_LIVE_AGC, 0);
  live.level = (uint32_t)transfer(&b, 0, FR_LIVE_LEVEL, 0);
  live.thresh = (uint32_t)transfer(&b, 0, FR_LIVE_THRESH, 0);
  read_eye(&b, &eye);

  /* nothing in flight at the CLEAR, so the clear runs from E+1 */
  samples = stop_edge - (clear_edge + 1 + FR_HIST_RAM_WORDS) + 1;
  ok = within(&live, &ideal, c) && errors == 0 && bits > 0;
  printf("%-12s%s words %ld, within tolerance from word %ld, %ld PRBS errors in %ld bits\n", c->name, noise == 0.0 ? " noise-free" : "", words, settled,
         errors, bits);
  printf("  taps  ");
  for (int k = 0; k < FR_FFE_TAPS; k++) printf(" %4d", live_tap(&live, k));
  printf("\n  ideal ");
  for (int k = 0; k < FR_FFE_TAPS; k++) printf(" %4.1f", ideal.tap[k]);
  printf("\n  h1 %d, a %d, ideal %.1f; AGC %u, ideal %.1f\n", byte_at(live.dfe, 0), byte_at(live.mlse, 0), ideal.h1,
         live.agc, ideal.agc);
  printf("  levels %d %d %d %d, thresholds %d %d %d\n", byte_at(live.level, 0), byte_at(live.level, 1),
         byte_at(live.level, 2), byte_at(live.level, 3), byte_at(live.thresh, 0), byte_at(live.thresh, 1),
         byte_at(live.thresh, 2));
  ok &= check_levels(&live, &eye, samples, c->nrz, noise == 0.0);
  if (!ok) {
    printf("  MISS %s\n", c->name);
    misses++;
  }
  free(b.m);
}

int main(void) {
  printf("%d symbols, cursor %d, steps 1/8 LSB for %d words then 1/32 (levels 1/16, AGC 1/64) for %d\n", SYMBOLS,
         CURSOR, COARSE_WORDS, FINE_WORDS);
  for (size_t i = 0; i < sizeof cases / sizeof cases[0]; i++) run_case(&cases[i], 51 + (int)i, NOISE_RMS);
  run_case(&cases[0], 61, 0.0);
  printf("%s\n", misses ? "FAIL" : "PASS");
  return misses ? 1 : 0;
}
