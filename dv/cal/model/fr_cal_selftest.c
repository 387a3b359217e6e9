/* ============================================================================
 * fr_cal_selftest.c
 * Hand-worked checks of the calibration engine model
 * ============================================================================
 */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_cal_model.h"
#include "fr_cal_regs.h"

#define MAX_SYMBOLS 128
#define MAX_GROUPS  8
#define LEVEL       16
#define OPEN_GUARD  0x0000FF00u
#define NO_DEADBAND 0xFFFFFFFFu
#define ACQ_16      0x00400404u

static int failures;
static int checks;

static void expect(int condition, const char *what) {
  checks++;
  if (condition) return;
  failures++;
  printf("FAIL: %s\n", what);
}

static void expect_int(long got, long want, const char *what) {
  checks++;
  if (got == want) return;
  failures++;
  printf("FAIL: %s: got %ld, expected %ld\n", what, got, want);
}

/* ----------------------------------------------------------------------------
 * Bench
 * ------------------------------------------------------------------------- */
/* The line is a sign sequence in time. Slot s of a word repeats the sign of
 * slot s-1 with probability agree[(s-1) mod GROUPS] in 1/256, so the
 * agreements of each position can be set apart. Every sample is +LEVEL or
 * -LEVEL, which gives the sign exactly while |T| stays below 64 * LEVEL. */
typedef struct {
  fr_cal_model  *m;
  int            symbols;
  int            groups;
  int            per;
  long           edge;
  int            pi[MAX_GROUPS];
  int            agree[MAX_GROUPS];
  uint32_t       rng;
  int            last_sign;
  long           generated;
  long           capacity;
  unsigned char *line;
} bench;

static uint32_t next_random(uint32_t *state) {
  uint32_t x = *state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

static const unsigned char *line_word(bench *b, long edge) {
  while (b->generated <= edge) {
    unsigned char *t;
    if (b->generated == b->capacity) {
      b->capacity *= 2;
      b->line = (unsigned char *)realloc(b->line, (size_t)b->capacity * MAX_SYMBOLS);
      if (!b->line) {
        printf("FAIL: out of memory\n");
        exit(1);
      }
    }
    t = b->line + b->generated * MAX_SYMBOLS;
    for (int s = 0; s < b->symbols; s++) {
      int position = (s + b->groups - 1) % b->groups;
      int same = (int)(next_random(&b->rng) & 255u) < b->agree[position];
      t[s] = (unsigned char)(same ? b->last_sign : !b->last_sign);
      b->last_sign = t[s];
    }
    b->generated++;
  }
  return b->line + edge * MAX_SYMBOLS;
}

static void set_agreement(bench *b, int all, int position, int value) {
  for (int k = 0; k < b->groups; k++) b->agree[k] = all;
  if (position >= 0) b->agree[position] = value;
}

static bench *bench_open(int symbols, int groups, uint32_t seed) {
  bench *b = (bench *)calloc(1, sizeof *b);
  b->m = fr_cal_model_new(symbols, groups);
  if (!b->m) {
    printf("FAIL: no model at %d symbols and %d groups\n", symbols, groups);
    exit(1);
  }
  b->symbols = symbols;
  b->groups = groups;
  b->per = symbols / groups;
  b->rng = seed | 1u;
  b->capacity = 1024;
  b->line = (unsigned char *)malloc((size_t)b->capacity * MAX_SYMBOLS);
  for (int g = 0; g < groups; g++) b->pi[g] = g;
  set_agreement(b, 180, -1, 0);
  fr_cal_model_reset(b->m);
  return b;
}

static void bench_close(bench *b) {
  fr_cal_model_free(b->m);
  free(b->line);
  free(b);
}

static void build_word(const bench *b, const unsigned char *t, int *word) {
  for (int g = 0; g < b->groups; g++) {
    for (int j = 0; j < b->per; j++) {
      word[g * b->per + j] = t[b->groups * j + b->pi[g]] ? LEVEL : -LEVEL;
    }
  }
}

/* One edge with the line's word. The edge numbers count from the first edge
 * after the bench was opened. */
static void step_bus(bench *b, const fr_cal_apb_in *apb) {
  int word[MAX_SYMBOLS];
  b->edge++;
  build_word(b, line_word(b, b->edge), word);
  fr_cal_model_edge(b->m, 1, word, apb);
}

static void step(bench *b) {
  step_bus(b, NULL);
}

static void run_to(bench *b, long edge) {
  while (b->edge < edge) step(b);
}

/* A write of a whole register landing at the next edge */
static int land(bench *b, uint32_t addr, uint32_t data) {
  int error = fr_cal_model_write(b->m, addr, data);
  step(b);
  return error;
}

static int land_at(bench *b, long edge, uint32_t addr, uint32_t data) {
  run_to(b, edge - 1);
  return land(b, addr, data);
}

static uint32_t peek(const bench *b, uint32_t addr) {
  int error;
  return fr_cal_model_peek(b->m, addr, &error);
}

static int phase_of(const bench *b) {
  return (int)((peek(b, FR_CAL_STATUS) >> FR_CAL_STATUS_PHASE_SHIFT) & FR_CAL_STATUS_PHASE_MASK);
}

static int dp_bit(const bench *b) {
  return (int)(peek(b, FR_CAL_STATUS) & FR_CAL_STATUS_DP_IN_RESET);
}

/* Releases rst_n and runs until the datapath leaves reset, after edge 4 */
static void bench_release(bench *b) {
  run_to(b, 4);
}

static uint32_t mode_value(int block_log2, int step, int updates) {
  return (uint32_t)block_log2 | (uint32_t)step << 8 | (uint32_t)updates << 16;
}

/* ----------------------------------------------------------------------------
 * Reference of sections 5.2 to 6.3
 * ------------------------------------------------------------------------- */
typedef struct {
  int order[MAX_GROUPS];
  int block_log2;
  int step;
  int deadband;
  int low;
  int high;
  int freeze;
} block_plan;

typedef struct {
  int32_t c[MAX_GROUPS];
  int32_t d[MAX_GROUPS];
  int     guard_met;
  int     updated;
  int     saturations;
  int     codes[MAX_GROUPS];
} block_result;

/* The engine's time order of the line's word under the engine's ORDER */
static void engine_view(bench *b, long edge, const int *order, int *v) {
  const unsigned char *t = line_word(b, edge);
  for (int g = 0; g < b->groups; g++) {
    for (int j = 0; j < b->per; j++) v[b->groups * j + order[g]] = t[b->groups * j + b->pi[g]];
  }
}

static void reference_block(bench *b, long first, const block_plan *plan, const int *codes,
                            block_result *r) {
  int groups = b->groups;
  long words = 1L << plan->block_log2;
  long pairs = words * b->per;
  int v[MAX_SYMBOLS];
  int previous;
  int stepped[MAX_GROUPS];
  long sum = 0;
  long hold_numerator;
  int hold;

  memset(r, 0, sizeof *r);
  engine_view(b, first - 1, plan->order, v);
  previous = v[b->symbols - 1];
  for (long c = first; c < first + words; c++) {
    engine_view(b, c, plan->order, v);
    for (int s = 0; s < b->symbols; s++) {
      int earlier = s ? v[s - 1] : previous;
      if (earlier == v[s]) r->c[(s + groups - 1) % groups]++;
    }
    previous = v[b->symbols - 1];
  }

  r->guard_met = 1;
  for (int k = 0; k < groups; k++) {
    r->d[k] = r->c[k] - r->c[(k + groups - 1) % groups];
    if ((long)plan->low * pairs > 256L * r->c[k] || 256L * r->c[k] > (long)plan->high * pairs) {
      r->guard_met = 0;
    }
  }

  for (int g = 0; g < groups; g++) {
    int error = r->d[plan->order[g]];
    stepped[g] = codes[g];
    if (error > plan->deadband) stepped[g] -= plan->step;
    if (error < -plan->deadband) stepped[g] += plan->step;
    sum += stepped[g];
  }
  hold_numerator = sum + groups / 2;
  hold = (int)(hold_numerator >= 0 ? hold_numerator / groups : -((-hold_numerator + groups - 1) / groups));
  if (hold > plan->step) hold = plan->step;
  if (hold < -plan->step) hold = -plan->step;

  r->updated = r->guard_met && !plan->freeze;
  for (int g = 0; g < groups; g++) {
    int next = stepped[g] - hold;
    int saturated = next < -256 || next > 255;
    if (next < -256) next = -256;
    if (next > 255) next = 255;
    r->codes[g] = r->updated ? next : codes[g];
    if (r->updated && saturated) r->saturations++;
  }
}

static void plan_from_bench(const bench *b, block_plan *plan, int block_log2, int step, int deadband,
                            int low, int high) {
  memset(plan, 0, sizeof *plan);
  for (int g = 0; g < b->groups; g++) plan->order[g] = b->pi[g];
  plan->block_log2 = block_log2;
  plan->step = step;
  plan->deadband = deadband;
  plan->low = low;
  plan->high = high;
}

static void model_codes(const bench *b, int *codes) {
  for (int g = 0; g < b->groups; g++) codes[g] = fr_cal_model_code(b->m, g);
}

static int codes_equal(const bench *b, const int *codes) {
  for (int g = 0; g < b->groups; g++) {
    if (fr_cal_model_code(b->m, g) != codes[g]) return 0;
  }
  return 1;
}

static int code_sum(const bench *b) {
  int sum = 0;
  for (int g = 0; g < b->groups; g++) sum += fr_cal_model_code(b->m, g);
  return sum;
}

/* Codes written while ENABLE is 0, one transfer every other edge */
static void write_codes(bench *b, const int *codes) {
  for (int g = 0; g < b->groups; g++) {
    step(b);
    expect(!land(b, FR_CAL_CODE(g), (uint32_t)codes[g] & FR_CAL_CODE_MASK), "code write accepted");
  }
}

/* Runs to the decide edge u of a block starting at first, checking that the
 * codes hold until u, and checks the block against the reference there */
static void check_block(bench *b, long first, const block_plan *plan, block_result *r,
                        const char *what) {
  long decide_edge = first + (1L << plan->block_log2) - 1 + FR_CAL_DECIDE_LATENCY;
  int codes[MAX_GROUPS];
  int held = 1;
  char label[160];

  run_to(b, first - 1);
  model_codes(b, codes);
  reference_block(b, first, plan, codes, r);
  while (b->edge < decide_edge - 1) {
    step(b);
    held &= codes_equal(b, codes) && !fr_cal_model_event(b->m)->decided;
  }
  step(b);

  snprintf(label, sizeof label, "%s: codes hold and no decide before edge %ld", what, decide_edge);
  expect(held, label);
  snprintf(label, sizeof label, "%s: decide at edge %ld", what, decide_edge);
  expect(fr_cal_model_event(b->m)->decided, label);
  snprintf(label, sizeof label, "%s: codes after the decide edge", what);
  expect(codes_equal(b, r->codes), label);
  for (int k = 0; k < b->groups; k++) {
    snprintf(label, sizeof label, "%s: C(%d) and D(%d)", what, k, k);
    expect(fr_cal_model_last_count(b->m, k) == r->c[k] && fr_cal_model_last_diff(b->m, k) == r->d[k],
           label);
  }
  snprintf(label, sizeof label, "%s: guard outcome", what);
  expect(fr_cal_model_event(b->m)->skipped == !r->guard_met, label);
  snprintf(label, sizeof label, "%s: saturations of the edge", what);
  expect_int(fr_cal_model_event(b->m)->saturations, r->saturations, label);
}

/* ----------------------------------------------------------------------------
 * Reset
 * ------------------------------------------------------------------------- */
static void reset_checks(void) {
  bench *b = bench_open(16, 8, 11);
  fr_cal_apb_in write = {1, 1, 1, FR_CAL_SETTLE, 0x55u, 0xFu};
  int word[MAX_SYMBOLS];
  int rising = 1;
  uint32_t data;
  int error;

  /* pready low through two edges, and nothing lands */
  expect(!fr_cal_model_respond(b->m, &write, &data, &error), "pready low in reset");
  step_bus(b, &write);
  expect(!fr_cal_model_respond(b->m, &write, &data, &error), "pready low after the first edge");
  step_bus(b, &write);
  expect(fr_cal_model_respond(b->m, &write, &data, &error), "pready high after the second edge");
  expect_int(peek(b, FR_CAL_SETTLE), FR_CAL_SETTLE_RESET, "no write lands while pready is low");

  /* Every sample high from edge 3, so T rises from the first accepted word */
  for (int i = 0; i < b->symbols; i++) word[i] = 31;
  for (long edge = 3; edge <= 12; edge++) {
    long want = edge >= 6 ? edge - 5 : 0;
    fr_cal_model_edge(b->m, 1, word, NULL);
    b->edge++;
    rising &= fr_cal_model_thresh(b->m, 0) == want && fr_cal_model_thresh(b->m, 7) == want;
  }
  expect(rising, "first ADC word accepted at the fifth edge after rst_n rises");

  /* Reset values */
  expect_int(peek(b, FR_CAL_CTRL), 0, "CTRL reset");
  expect_int(peek(b, FR_CAL_ORDER), 0x76543210, "ORDER reset");
  expect_int(peek(b, FR_CAL_ACQ), 0x0040040A, "ACQ reset");
  expect_int(peek(b, FR_CAL_TRACK), 0x0000010E, "TRACK reset");
  expect_int(peek(b, FR_CAL_GUARD), 0x0000F090, "GUARD reset");
  expect_int(peek(b, FR_CAL_DEADBAND), 0, "DEADBAND reset");
  expect_int(peek(b, FR_CAL_PARAM), 0x00080810, "PARAM at 16 symbols");
  expect_int(peek(b, FR_CAL_STATUS), 0, "STATUS after release");

  /* rst_n low mid-run clears everything at once */
  fr_cal_model_write(b->m, FR_CAL_CODE(3), 0x1F0u);
  step(b);
  expect_int(fr_cal_model_code(b->m, 3), -16, "code written");
  fr_cal_model_edge(b->m, 0, word, NULL);
  expect(fr_cal_model_code(b->m, 3) == 0 && !fr_cal_model_ready(b->m) && fr_cal_model_thresh(b->m, 0) == 0,
         "rst_n clears codes, thresholds and pready");
  bench_close(b);
}

static void dp_reset_checks(void) {
  bench *b = bench_open(16, 8, 12);
  int word[MAX_SYMBOLS];
  int threshold;
  long set_edge, clear_edge, first, decide_edge;
  block_plan plan;
  block_result r;
  int codes[MAX_GROUPS];
  uint32_t blocks;

  bench_release(b);
  for (int i = 0; i < b->symbols; i++) word[i] = 31;
  for (int i = 0; i < 20; i++) {
    fr_cal_model_edge(b->m, 1, word, NULL);
    b->edge++;
  }
  threshold = fr_cal_model_thresh(b->m, 2);
  expect(threshold > 0, "thresholds rise before the datapath reset");

  /* Set at E: datapath in reset just after E */
  set_edge = b->edge + 1;
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_DP_RESET);
  expect(dp_bit(b) && peek(b, FR_CAL_THRESH(2)) == 0, "DP_IN_RESET read at E+1 after a set shows 1");
  run_to(b, set_edge + 5);
  expect(dp_bit(b), "datapath held in reset");

  /* Clear at E: DP_IN_RESET reads 1 up to E+2, 0 from E+3 */
  clear_edge = b->edge + 1;
  land(b, FR_CAL_CTRL, 0);
  expect(dp_bit(b), "DP_IN_RESET read at E+1 after a clear");
  step(b);
  expect(dp_bit(b), "DP_IN_RESET read at E+2 after a clear");
  step(b);
  expect(!dp_bit(b), "DP_IN_RESET read at E+3 after a clear");

  /* First accepted word at E+3, so T is 1 after E+4 */
  for (int i = 0; i < b->symbols; i++) word[i] = 31;
  fr_cal_model_edge(b->m, 1, word, NULL);
  b->edge++;
  expect_int(fr_cal_model_thresh(b->m, 2), 0, "threshold after E+3");
  fr_cal_model_edge(b->m, 1, word, NULL);
  b->edge++;
  expect_int(fr_cal_model_thresh(b->m, 2), 1, "threshold after E+4");
  expect_int(b->edge, clear_edge + 4, "edge count of the release check");

  /* Release with ENABLE set starts the cycle at E+3 */
  land(b, FR_CAL_SETTLE, 5);
  land(b, FR_CAL_GUARD, OPEN_GUARD);
  land(b, FR_CAL_ACQ, mode_value(4, 4, 64));
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_DP_RESET);
  step(b);
  clear_edge = b->edge + 1;
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
  run_to(b, clear_edge + 2);
  expect_int(phase_of(b), FR_CAL_PHASE_IDLE, "controller idle up to E+2 after a clear");
  step(b);
  expect_int(phase_of(b), FR_CAL_PHASE_SETTLE, "settle after E+3");
  first = clear_edge + 5 + 4;
  run_to(b, first - 1);
  expect(!fr_cal_model_event(b->m)->block_start, "no start before E+SETTLE+4");
  step(b);
  expect(fr_cal_model_event(b->m)->block_start, "first block after release at E+SETTLE+4");

  /* A decide edge at the landing edge of DP_RESET completes */
  plan_from_bench(b, &plan, 4, 4, 0, 0, 255);
  decide_edge = first + 15 + 8;
  model_codes(b, codes);
  reference_block(b, first, &plan, codes, &r);
  expect(r.guard_met, "guard met in the reset block");
  land_at(b, decide_edge, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_DP_RESET);
  expect(fr_cal_model_event(b->m)->decided && codes_equal(b, r.codes), "decide at the DP_RESET edge lands");
  expect(dp_bit(b) && phase_of(b) == FR_CAL_PHASE_IDLE && fr_cal_model_updates(b->m) == 0,
         "datapath idle after the set");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS), 1, "block counted at the DP_RESET edge");
  model_codes(b, codes);

  /* Set at u-1 drops the block, and codes and counters are kept */
  step(b);
  clear_edge = b->edge + 1;
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
  first = clear_edge + 5 + 4;
  decide_edge = first + 15 + 8;
  blocks = fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS);
  land_at(b, decide_edge - 1, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_DP_RESET);
  step(b);
  expect(!fr_cal_model_event(b->m)->decided && codes_equal(b, codes), "DP_RESET at u-1 drops the block");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS), blocks, "counters kept by DP_RESET");
  bench_close(b);
}

/* ----------------------------------------------------------------------------
 * Thresholds
 * ------------------------------------------------------------------------- */
static void threshold_checks(void) {
  bench *b = bench_open(16, 8, 13);
  int word[MAX_SYMBOLS];
  int ok = 1;

  bench_release(b);

  /* Group 0 high, group 1 low, group 2 split, the rest at zero */
  for (int g = 0; g < 8; g++) {
    for (int j = 0; j < 2; j++) {
      int value = 0;
      if (g == 0) value = 20;
      if (g == 1) value = -20;
      if (g == 2) value = j ? 20 : -20;
      word[g * 2 + j] = value;
    }
  }
  for (int i = 0; i < 100; i++) {
    fr_cal_model_edge(b->m, 1, word, NULL);
    b->edge++;
  }
  expect_int(fr_cal_model_thresh(b->m, 0), 99, "threshold rises by one a word");
  expect_int(fr_cal_model_thresh(b->m, 1), -99, "threshold falls by one a word");
  expect_int(fr_cal_model_thresh(b->m, 2), 0, "threshold holds on a split word");
  expect_int(fr_cal_model_thresh(b->m, 3), -1, "a zero sample is not above T = 0");
  expect_int(peek(b, FR_CAL_THRESH(1)), 0xFFFu & (uint32_t)-99, "THRESH reads 12 bits");

  /* A sample of 1 is above 63 and not above 64, so T dithers there */
  for (int i = 0; i < 16; i++) word[i] = 1;
  for (int i = 0; i < 300; i++) {
    fr_cal_model_edge(b->m, 1, word, NULL);
    b->edge++;
    if (i > 200) ok &= fr_cal_model_thresh(b->m, 0) == 63 || fr_cal_model_thresh(b->m, 0) == 64;
  }
  expect(ok, "64 x > T is strict at T = 64");

  /* The lower rail */
  for (int i = 0; i < 16; i++) word[i] = -32;
  for (int i = 0; i < 2200; i++) {
    fr_cal_model_edge(b->m, 1, word, NULL);
    b->edge++;
  }
  expect_int(fr_cal_model_thresh(b->m, 4), -2048, "threshold stops at -2048");
  bench_close(b);
}

/* ----------------------------------------------------------------------------
 * Cycle timing
 * ------------------------------------------------------------------------- */
/* Phases after each edge for ENABLE set at E, from the edges of section 6.1 */
static void cycle_checks(int symbols, int settle, int acq_log2, int track_log2, int acq_updates) {
  bench *b = bench_open(symbols, 8, 20 + (uint32_t)settle);
  long enable_edge, first, decide_edge;
  int ok_phase = 1;
  int ok_events = 1;
  int block = 0;
  int updates = 0;
  block_plan plan;
  block_result r;
  char label[160];

  bench_release(b);
  land(b, FR_CAL_SETTLE, (uint32_t)settle);
  land(b, FR_CAL_ACQ, mode_value(acq_log2, 3, acq_updates));
  land(b, FR_CAL_TRACK, mode_value(track_log2, 1, 0));
  land(b, FR_CAL_GUARD, OPEN_GUARD);
  step(b);
  enable_edge = b->edge + 1;
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
  expect_int(phase_of(b), FR_CAL_PHASE_IDLE, "idle after the ENABLE edge");

  first = enable_edge + settle + 2;
  for (block = 0; block < 4; block++) {
    int tracking = updates >= acq_updates;
    int log2 = tracking ? track_log2 : acq_log2;
    long words = 1L << log2;
    decide_edge = first + words - 1 + FR_CAL_DECIDE_LATENCY;
    plan_from_bench(b, &plan, log2, tracking ? 1 : 3, 0, 0, 255);

    /* Settle before the block */
    while (b->edge < first - 1) {
      step(b);
      ok_phase &= phase_of(b) == FR_CAL_PHASE_SETTLE;
      ok_events &= !fr_cal_model_event(b->m)->block_start;
    }
    snprintf(label, sizeof label, "block %d of SETTLE %d: start at edge %ld", block, settle, first);
    step(b);
    expect(fr_cal_model_event(b->m)->block_start && phase_of(b) == FR_CAL_PHASE_GATHER, label);
    snprintf(label, sizeof label, "block %d of SETTLE %d: TRACKING", block, settle);
    expect_int((peek(b, FR_CAL_STATUS) & FR_CAL_STATUS_TRACKING) != 0, tracking, label);

    /* Gather and decide */
    {
      int codes[MAX_GROUPS];
      model_codes(b, codes);
      reference_block(b, first, &plan, codes, &r);
    }
    while (b->edge < decide_edge - 1) {
      long edge = b->edge + 1;
      step(b);
      int want = edge < first + words ? (int)FR_CAL_PHASE_GATHER : (int)FR_CAL_PHASE_DECIDE;
      ok_phase &= phase_of(b) == want;
      ok_events &= !fr_cal_model_event(b->m)->decided;
    }
    step(b);
    snprintf(label, sizeof label, "block %d of SETTLE %d: decide at b + L - 1 + 8", block, settle);
    expect(fr_cal_model_event(b->m)->decided && phase_of(b) == FR_CAL_PHASE_SETTLE, label);
    snprintf(label, sizeof label, "block %d of SETTLE %d: codes of the decide", block, settle);
    expect(codes_equal(b, r.codes), label);
    if (r.updated) updates++;
    snprintf(label, sizeof label, "block %d of SETTLE %d: update count", block, settle);
    expect_int(fr_cal_model_updates(b->m), updates, label);
    expect_int((peek(b, FR_CAL_STATUS) >> FR_CAL_STATUS_UPDATES_SHIFT) & 0xFFu, updates,
               "STATUS.UPDATES");
    first = decide_edge + settle + 1;
  }
  snprintf(label, sizeof label, "SETTLE %d: phases between starts and decides", settle);
  expect(ok_phase && ok_events, label);
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_UPDATES_ACQ) +
                 fr_cal_model_counter(b->m, FR_CAL_COUNTER_UPDATES_TRACK),
             updates, "updates counted by mode");
  expect(updates >= 3, "the open guard lets the blocks update");
  bench_close(b);
}

/* ----------------------------------------------------------------------------
 * Guard
 * ------------------------------------------------------------------------- */
/* Enables with the given guard and returns the start of the first block */
static long enable_with(bench *b, uint32_t acq, uint32_t guard, uint32_t deadband, int settle) {
  land(b, FR_CAL_SETTLE, (uint32_t)settle);
  land(b, FR_CAL_ACQ, acq);
  land(b, FR_CAL_DEADBAND, deadband);
  land(b, FR_CAL_GUARD, guard);
  step(b);
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
  return b->edge + settle + 2;
}

/* With N = 32 pairs a position, the window edge for a count C is 8 C */
static void guard_case(int low_offset, int high_offset, int want_met) {
  bench *b = bench_open(16, 8, 31);
  block_plan plan;
  block_result r;
  long first;
  int low, high;
  int32_t lowest = 1 << 30, highest = 0;
  int codes[MAX_GROUPS];
  char label[160];

  bench_release(b);
  set_agreement(b, 200, 3, 150);
  plan_from_bench(b, &plan, 4, 4, 0, 0, 255);
  first = b->edge + 8;
  model_codes(b, codes);
  reference_block(b, first, &plan, codes, &r);
  for (int k = 0; k < 8; k++) {
    if (r.c[k] < lowest) lowest = r.c[k];
    if (r.c[k] > highest) highest = r.c[k];
  }
  low = 8 * lowest + low_offset;
  high = 8 * highest + high_offset;
  expect(low >= 0 && high <= 255, "guard case inside the 8-bit window");

  expect_int(enable_with(b, ACQ_16, (uint32_t)low | (uint32_t)high << 8, 0, 0), first, "guard block start");
  plan.low = low;
  plan.high = high;
  snprintf(label, sizeof label, "guard LOW %d HIGH %d on C %d to %d", low, high, lowest, highest);
  check_block(b, first, &plan, &r, label);
  expect_int(r.guard_met, want_met, label);
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_SKIPPED), !want_met, "skipped count");
  bench_close(b);
}

static void guard_checks(void) {
  guard_case(0, 0, 1);
  guard_case(1, 0, 0);
  guard_case(0, -1, 0);
  guard_case(-1, 1, 1);
}

/* Dead bands equal to an |D| of the block, in both modes */
static void deadband_checks(void) {
  for (int tracking = 0; tracking < 2; tracking++) {
    bench *b = bench_open(16, 8, 27);
    block_plan plan;
    block_result r;
    long first;
    int codes[MAX_GROUPS] = {0};
    int band = 0;
    uint32_t acq = mode_value(4, 4, tracking ? 0 : 64);
    const char *what = tracking ? "tracking dead band at |D|" : "acquisition dead band at |D|";

    bench_release(b);
    set_agreement(b, 190, 2, 120);
    first = b->edge + 14;
    plan_from_bench(b, &plan, 4, tracking ? 2 : 4, 0, 0, 255);
    reference_block(b, first, &plan, codes, &r);
    for (int k = 0; k < 8; k++) {
      int size = r.d[k] < 0 ? -r.d[k] : r.d[k];
      if (size > band && size < 12) band = size;
    }
    expect(band > 0, "dead band case has a nonzero D");
    plan.deadband = band;
    land(b, FR_CAL_TRACK, mode_value(4, 2, 0));
    land(b, FR_CAL_GUARD, OPEN_GUARD);
    expect_int(enable_with(b, acq, OPEN_GUARD, tracking ? (uint32_t)band << 16 | 0x7FFFu
                                                        : (uint32_t)band | 0x7FFF0000u, 4),
               first, "dead band block start");
    check_block(b, first, &plan, &r, what);
    expect_int(fr_cal_model_event(b->m)->tracking, tracking, what);
    bench_close(b);
  }
}

/* ----------------------------------------------------------------------------
 * Common-mode hold and rails
 * ------------------------------------------------------------------------- */
/* Dead band above every |D|, so every step is 0 and n = code - q */
static void hold_checks(void) {
  static const struct {
    int sum;
    int q;
  } cases[] = {
    {-13, -2}, {-12, -1}, {-5, -1}, {-4, 0}, {3, 0}, {4, 1}, {11, 1}, {12, 2}, {100, 4}, {-100, -4},
  };
  int n = (int)(sizeof cases / sizeof cases[0]);

  for (int i = 0; i < n; i++) {
    bench *b = bench_open(16, 8, 40 + (uint32_t)i);
    int codes[MAX_GROUPS] = {0};
    int want[MAX_GROUPS];
    block_plan plan;
    block_result r;
    long first;
    char label[160];

    bench_release(b);
    codes[0] = cases[i].sum - 7;
    for (int g = 1; g < 8; g++) codes[g] = 1;
    write_codes(b, codes);
    first = enable_with(b, ACQ_16, OPEN_GUARD, NO_DEADBAND, 3);
    plan_from_bench(b, &plan, 4, 4, 0xFFFF, 0, 255);
    for (int g = 0; g < 8; g++) want[g] = codes[g] - cases[i].q;
    snprintf(label, sizeof label, "hold with a code sum of %d", cases[i].sum);
    check_block(b, first, &plan, &r, label);
    expect(r.guard_met && codes_equal(b, want), label);
    bench_close(b);
  }
}

static void rail_checks(void) {
  bench *b = bench_open(16, 8, 50);
  int codes[MAX_GROUPS] = {255, -256, -8, 0, 0, 0, 0, 0};
  int want_low[MAX_GROUPS] = {255, -255, -7, 1, 1, 1, 1, 1};
  block_plan plan;
  block_result r;
  long first;
  uint32_t rail;

  /* S = -9, so q = -1: code 0 passes 255 and saturates */
  bench_release(b);
  write_codes(b, codes);
  rail = (peek(b, FR_CAL_STATUS) >> FR_CAL_STATUS_RAIL_SHIFT) & 0xFFu;
  expect_int(rail, 0x03, "RAIL shows written codes at -256 and 255");
  first = enable_with(b, ACQ_16, OPEN_GUARD, NO_DEADBAND, 2);
  plan_from_bench(b, &plan, 4, 4, 0xFFFF, 0, 255);
  check_block(b, first, &plan, &r, "rail at 255");
  expect(codes_equal(b, want_low), "hand-worked codes of the rail at 255");
  expect_int(fr_cal_model_event(b->m)->saturations, 1, "one saturation at 255");
  rail = (peek(b, FR_CAL_STATUS) >> FR_CAL_STATUS_RAIL_SHIFT) & 0xFFu;
  expect_int(rail, 0x01, "RAIL after the update");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_SATURATIONS), 1, "saturation counter");

  /* Two codes at 255 with q = -1 saturate together */
  step(b);
  land(b, FR_CAL_CTRL, 0);
  {
    int second[MAX_GROUPS] = {255, 255, -256, -256, -8, 0, 0, 0};
    int want[MAX_GROUPS] = {255, 255, -255, -255, -7, 1, 1, 1};
    write_codes(b, second);
    step(b);
    land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
    first = b->edge + 2 + 2;
    check_block(b, first, &plan, &r, "two codes at 255");
    expect(codes_equal(b, want), "hand-worked codes of two rails");
    expect_int(fr_cal_model_event(b->m)->saturations, 2, "two saturations in one update");
    expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_SATURATIONS), 3, "saturations add up");
  }

  /* Frozen blocks count no saturation */
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_FREEZE);
  while (!fr_cal_model_event(b->m)->decided) step(b);
  expect(fr_cal_model_event(b->m)->frozen && fr_cal_model_event(b->m)->saturations == 0,
         "frozen block saturates nothing");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_SATURATIONS), 3, "no saturation counted frozen");
  bench_close(b);
}

/* ----------------------------------------------------------------------------
 * Requests that meet at block and decide edges
 * ------------------------------------------------------------------------- */
static void settings_edge_checks(void) {
  for (int late = 0; late < 2; late++) {
    bench *b = bench_open(16, 8, 60);
    block_plan plan;
    block_result r;
    long first;
    const char *what = late ? "GUARD written at b" : "GUARD written at b-1";

    bench_release(b);
    first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 6);
    land_at(b, first - 1 + late, FR_CAL_GUARD, 0x0000FFFFu);
    plan_from_bench(b, &plan, 4, 4, 0, late ? 0 : 255, 255);
    check_block(b, first, &plan, &r, what);
    expect_int(fr_cal_model_event(b->m)->skipped, !late, what);
    bench_close(b);
  }

  /* ORDER written at b-1 orders the carried word and the block, at b neither */
  for (int late = 0; late < 2; late++) {
    static const int swapped[MAX_GROUPS] = {1, 0, 2, 3, 4, 5, 7, 6};
    bench *b = bench_open(16, 8, 61);
    block_plan plan;
    block_result r;
    long first;
    uint32_t order = 0;
    const char *what = late ? "ORDER written at b" : "ORDER written at b-1";

    for (int g = 0; g < 8; g++) order |= (uint32_t)swapped[g] << (4 * g);
    bench_release(b);
    first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 6);
    expect(!land_at(b, first - 1 + late, FR_CAL_ORDER, order), "ORDER write");
    plan_from_bench(b, &plan, 4, 4, 0, 0, 255);
    if (!late) memcpy(plan.order, swapped, sizeof swapped);
    check_block(b, first, &plan, &r, what);
    bench_close(b);
  }

  /* BLOCK_LOG2 written at b-1 sets the length of that block */
  for (int late = 0; late < 2; late++) {
    bench *b = bench_open(16, 8, 62);
    block_plan plan;
    block_result r;
    long first;
    const char *what = late ? "BLOCK_LOG2 written at b" : "BLOCK_LOG2 written at b-1";

    bench_release(b);
    first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 6);
    land_at(b, first - 1 + late, FR_CAL_ACQ, mode_value(2, 4, 64));
    plan_from_bench(b, &plan, late ? 4 : 2, 4, 0, 0, 255);
    check_block(b, first, &plan, &r, what);
    bench_close(b);
  }
}

static long first_decide(long first) {
  return first + 15 + FR_CAL_DECIDE_LATENCY;
}

static void decide_edge_checks(void) {
  static const struct {
    uint32_t ctrl;
    int      offset;
    int      decided;
    int      updated;
    const char *what;
  } cases[] = {
    {0, 0, 1, 1, "ENABLE cleared at u keeps the update"},
    {0, -1, 0, 0, "ENABLE cleared at u-1 drops the block"},
    {FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_FREEZE, 0, 1, 1, "FREEZE set at u keeps the update"},
    {FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_FREEZE, -1, 1, 0, "FREEZE set at u-1 holds the codes"},
  };

  for (int i = 0; i < 4; i++) {
    bench *b = bench_open(16, 8, 70);
    block_plan plan;
    block_result r;
    long first, decide_edge;
    int codes[MAX_GROUPS];

    bench_release(b);
    first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 4);
    decide_edge = first_decide(first);
    plan_from_bench(b, &plan, 4, 4, 0, 0, 255);
    plan.freeze = cases[i].ctrl & FR_CAL_CTRL_FREEZE && cases[i].offset < 0;
    run_to(b, first - 1);
    model_codes(b, codes);
    reference_block(b, first, &plan, codes, &r);
    land_at(b, decide_edge + cases[i].offset, FR_CAL_CTRL, cases[i].ctrl);
    run_to(b, decide_edge);
    expect(r.guard_met, "guard met in the decide edge case");
    expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS), cases[i].decided, cases[i].what);
    expect(codes_equal(b, cases[i].updated ? r.codes : codes), cases[i].what);
    expect_int(fr_cal_model_updates(b->m), cases[i].updated, cases[i].what);
    bench_close(b);
  }

  /* FREEZE cleared at u-1 lets the block update */
  {
    bench *b = bench_open(16, 8, 71);
    block_plan plan;
    block_result r;
    long first, decide_edge;

    bench_release(b);
    first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 4);
    land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_FREEZE);
    decide_edge = first_decide(first);
    plan_from_bench(b, &plan, 4, 4, 0, 0, 255);
    run_to(b, first - 1);
    {
      int codes[MAX_GROUPS];
      model_codes(b, codes);
      reference_block(b, first, &plan, codes, &r);
    }
    land_at(b, decide_edge - 1, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
    step(b);
    expect(fr_cal_model_event(b->m)->updated && codes_equal(b, r.codes), "FREEZE cleared at u-1 updates");
    bench_close(b);
  }

  /* A frozen decide still counts a block and leaves C and D */
  {
    bench *b = bench_open(16, 8, 72);
    block_plan plan;
    block_result r;
    long first;

    bench_release(b);
    first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 4);
    land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE | FR_CAL_CTRL_FREEZE);
    plan_from_bench(b, &plan, 4, 4, 0, 0, 255);
    plan.freeze = 1;
    check_block(b, first, &plan, &r, "frozen block");
    expect(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS) == 1 &&
               fr_cal_model_counter(b->m, FR_CAL_COUNTER_UPDATES_ACQ) == 0 && fr_cal_model_updates(b->m) == 0,
           "frozen block counted as decided alone");
    bench_close(b);
  }
}

/* The update count stops at 255, and ACQ.UPDATES of 255 then selects tracking */
static void update_limit_checks(void) {
  bench *b = bench_open(128, 8, 28);
  int updates = 0;
  int modes = 1;
  long decided = 0;

  bench_release(b);
  land(b, FR_CAL_TRACK, mode_value(0, 1, 0));
  enable_with(b, mode_value(0, 1, 255), OPEN_GUARD, 0, 0);
  while (updates < 270 && b->edge < 20000) {
    const fr_cal_event *event;
    step(b);
    event = fr_cal_model_event(b->m);
    if (!event->decided) continue;
    decided++;
    modes &= event->tracking == (updates >= 255);
    updates += event->updated;
    modes &= fr_cal_model_updates(b->m) == (updates < 255 ? updates : 255);
  }
  expect_int(updates, 270, "updates of the limit run");
  expect(modes, "update count stops at 255 and the mode follows it");
  expect_int((peek(b, FR_CAL_STATUS) >> FR_CAL_STATUS_UPDATES_SHIFT) & 0xFFu, 255, "STATUS.UPDATES at the limit");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_UPDATES_ACQ), 255, "acquisition updates at the limit");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_UPDATES_TRACK), 15, "tracking updates past it");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS), decided, "blocks of the limit run");
  bench_close(b);
}

/* ENABLE cleared in gather and set again */
static void restart_checks(void) {
  bench *b = bench_open(16, 8, 25);
  long first, decide_edge, clear_edge, enable_edge;
  uint32_t status;

  bench_release(b);
  land(b, FR_CAL_TRACK, mode_value(4, 1, 0));
  first = enable_with(b, mode_value(4, 4, 1), OPEN_GUARD, 0, 2);
  decide_edge = first_decide(first);
  run_to(b, decide_edge);
  expect_int(fr_cal_model_updates(b->m), 1, "first block updates");
  first = decide_edge + 2 + 1;
  run_to(b, first);
  expect((peek(b, FR_CAL_STATUS) & FR_CAL_STATUS_TRACKING) != 0, "second block in tracking mode");

  clear_edge = first + 5;
  land_at(b, clear_edge, FR_CAL_CTRL, 0);
  step(b);
  status = peek(b, FR_CAL_STATUS);
  expect_int((status >> FR_CAL_STATUS_PHASE_SHIFT) & 3u, FR_CAL_PHASE_IDLE, "idle after E+1 of a clear");
  expect_int(status & FR_CAL_STATUS_TRACKING, 0, "TRACKING 0 while idle");
  expect_int((status >> FR_CAL_STATUS_UPDATES_SHIFT) & 0xFFu, 1, "update count held while idle");
  run_to(b, clear_edge + 40);
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS), 1, "dropped block not counted");

  enable_edge = b->edge + 1;
  land(b, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
  step(b);
  status = peek(b, FR_CAL_STATUS);
  expect_int((status >> FR_CAL_STATUS_PHASE_SHIFT) & 3u, FR_CAL_PHASE_SETTLE, "settle after a new ENABLE");
  expect_int(status & FR_CAL_STATUS_TRACKING, 0, "TRACKING 0 in the settle after idle");
  expect_int((status >> FR_CAL_STATUS_UPDATES_SHIFT) & 0xFFu, 0, "update count 0 on leaving idle");
  first = enable_edge + 2 + 2;
  run_to(b, first);
  expect(fr_cal_model_event(b->m)->block_start && !(peek(b, FR_CAL_STATUS) & FR_CAL_STATUS_TRACKING),
         "block after a new ENABLE in acquisition mode");
  run_to(b, first_decide(first));
  expect(fr_cal_model_event(b->m)->decided && !fr_cal_model_event(b->m)->tracking,
         "decide of the block after a new ENABLE");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_UPDATES_ACQ), 2, "acquisition updates");
  bench_close(b);
}

/* A block dropped in gather leaves nothing in the next one, even when the
 * next starts while the dropped words are still in the pipeline */
static void drop_checks(void) {
  bench *b = bench_open(16, 8, 26);
  block_plan plan;
  block_result r;
  long first, clear_edge;

  bench_release(b);
  first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 0);
  clear_edge = first + 6;
  land_at(b, clear_edge, FR_CAL_CTRL, 0);
  land_at(b, clear_edge + 2, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE);
  plan_from_bench(b, &plan, 4, 4, 0, 0, 255);
  check_block(b, clear_edge + 4, &plan, &r, "block right after a drop");
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS), 1, "only the new block decided");
  bench_close(b);
}

/* ----------------------------------------------------------------------------
 * Snapshot and clear
 * ------------------------------------------------------------------------- */
static void snapshot_case(int offset, uint32_t command, uint32_t want_snapshot, uint32_t want_live,
                          const char *what) {
  bench *b = bench_open(16, 8, 80);
  long first, decide_edge;

  bench_release(b);
  first = enable_with(b, ACQ_16, OPEN_GUARD, 0, 4);
  decide_edge = first_decide(first);
  land_at(b, decide_edge + offset, FR_CAL_CNT_CTRL, command);
  run_to(b, decide_edge + 2);
  expect_int(peek(b, FR_CAL_CNT_BLOCKS), want_snapshot, what);
  expect_int(fr_cal_model_counter(b->m, FR_CAL_COUNTER_BLOCKS), want_live, what);
  if (want_snapshot) {
    expect_int(peek(b, FR_CAL_SNAP_C(5)), fr_cal_model_last_count(b->m, 5), "SNAP_C of the block");
    expect_int(fr_cal_sign_extend(peek(b, FR_CAL_SNAP_D(5)), 18), fr_cal_model_last_diff(b->m, 5),
               "SNAP_D of the block");
  } else {
    expect_int(peek(b, FR_CAL_SNAP_C(5)), 0, "SNAP_C before the block");
  }
  expect_int(peek(b, FR_CAL_CNT_CTRL), 0, "command bits read 0");
  bench_close(b);
}

static void snapshot_checks(void) {
  snapshot_case(0, FR_CAL_CNT_CTRL_SNAPSHOT, 0, 1, "SNAPSHOT at u takes the counts before u");
  snapshot_case(-1, FR_CAL_CNT_CTRL_SNAPSHOT, 0, 1, "SNAPSHOT at u-1 takes no block");
  snapshot_case(1, FR_CAL_CNT_CTRL_SNAPSHOT, 1, 1, "SNAPSHOT at u+1 takes the block");
  snapshot_case(0, FR_CAL_CNT_CTRL_CLEAR, 0, 1, "CLEAR at u keeps the count of u");
  snapshot_case(1, FR_CAL_CNT_CTRL_CLEAR, 0, 0, "CLEAR at u+1 clears the block");
  snapshot_case(1, FR_CAL_CNT_CTRL_SNAPSHOT | FR_CAL_CNT_CTRL_CLEAR, 1, 0, "SNAPSHOT and CLEAR at u+1");
  snapshot_case(0, FR_CAL_CNT_CTRL_SNAPSHOT | FR_CAL_CNT_CTRL_CLEAR, 0, 1, "SNAPSHOT and CLEAR at u");
}

/* A command without the strobe of byte 0 does nothing */
static void strobe_checks(void) {
  bench *b = bench_open(16, 8, 81);
  fr_cal_apb_in command = {1, 1, 1, FR_CAL_CNT_CTRL, FR_CAL_CNT_CTRL_SNAPSHOT, 0xEu};
  long decide_edge;

  bench_release(b);
  decide_edge = first_decide(enable_with(b, ACQ_16, OPEN_GUARD, 0, 4));
  run_to(b, decide_edge + 1);
  step_bus(b, &command);
  expect_int(peek(b, FR_CAL_CNT_BLOCKS), 0, "SNAPSHOT without its byte strobe");
  command.pstrb = 0x1u;
  step_bus(b, &command);
  expect_int(peek(b, FR_CAL_CNT_BLOCKS), 1, "SNAPSHOT with its byte strobe");
  bench_close(b);
}

/* ----------------------------------------------------------------------------
 * Registers and errors
 * ------------------------------------------------------------------------- */
static int bus_transfer(bench *b, int write, uint32_t addr, uint32_t data, uint32_t strobe,
                        uint32_t *read) {
  fr_cal_apb_in setup = {1, 0, write, addr, data, strobe};
  fr_cal_apb_in access = {1, 1, write, addr, data, strobe};
  uint32_t prdata;
  int pslverr;

  fr_cal_model_respond(b->m, &setup, &prdata, &pslverr);
  expect(prdata == 0 && !pslverr, "no response in the setup phase");
  step_bus(b, &setup);
  expect(fr_cal_model_respond(b->m, &access, &prdata, &pslverr), "pready in the access phase");
  if (read) *read = prdata;
  step_bus(b, &access);
  return pslverr;
}

static void register_checks(int symbols, int groups) {
  bench *b = bench_open(symbols, groups, 90);
  uint32_t value = 0;
  uint32_t identity = groups == 8 ? 0x76543210u : 0x3210u;

  bench_release(b);

  expect(bus_transfer(b, 0, 0x028, 0, 0, &value) && value == 0, "unmapped read answers PSLVERR");
  if (groups < 8) {
    expect(bus_transfer(b, 0, FR_CAL_CODE(groups), 0, 0, &value), "CODE above GROUPS unmapped");
    expect(bus_transfer(b, 0, FR_CAL_THRESH(groups), 0, 0, &value), "THRESH above GROUPS unmapped");
    expect(bus_transfer(b, 0, FR_CAL_SNAP_C(groups), 0, 0, &value), "SNAP_C above GROUPS unmapped");
    expect(bus_transfer(b, 0, FR_CAL_SNAP_D(groups), 0, 0, &value), "SNAP_D above GROUPS unmapped");
    expect(bus_transfer(b, 1, FR_CAL_CODE(groups), 0, 0xF, NULL), "CODE write above GROUPS");
  }
  expect(bus_transfer(b, 0, 0x0D4, 0, 0, &value), "address past the counters unmapped");
  expect(bus_transfer(b, 1, FR_CAL_STATUS, 1, 0xF, NULL), "STATUS is read-only");
  expect(bus_transfer(b, 1, FR_CAL_PARAM, 1, 0xF, NULL), "PARAM is read-only");
  expect(bus_transfer(b, 1, FR_CAL_CNT_BLOCKS, 1, 0xF, NULL), "counters are read-only");
  expect(bus_transfer(b, 1, FR_CAL_THRESH(0), 1, 0xF, NULL), "THRESH is read-only");
  expect(!bus_transfer(b, 0, FR_CAL_PARAM | 3u, 0, 0, &value), "low address bits ignored");
  expect_int(value, (uint32_t)symbols | (uint32_t)groups << 8 | 8u << 16, "PARAM");

  /* Reserved bits and strobes */
  expect(!bus_transfer(b, 1, FR_CAL_SETTLE, 0xFFFFFF21u, 0xF, NULL), "SETTLE write");
  bus_transfer(b, 0, FR_CAL_SETTLE, 0, 0, &value);
  expect_int(value, 0x21, "SETTLE reserved bits read 0");
  expect(!bus_transfer(b, 1, FR_CAL_ACQ, 0xFFFFFFFFu, 0x4, NULL), "ACQ byte 2 write");
  bus_transfer(b, 0, FR_CAL_ACQ, 0, 0, &value);
  expect_int(value, 0x00FF040A, "ACQ takes the strobed byte alone");
  expect(!bus_transfer(b, 1, FR_CAL_DEADBAND, 0x12345678u, 0xC, NULL), "DEADBAND upper half");
  bus_transfer(b, 0, FR_CAL_DEADBAND, 0, 0, &value);
  expect_int(value, 0x12340000, "DEADBAND strobes");

  /* ORDER checks the merged value */
  if (groups == 8) {
    expect(bus_transfer(b, 1, FR_CAL_ORDER, 0x76543211u, 0xF, NULL), "ORDER with two equal fields");
    expect(bus_transfer(b, 1, FR_CAL_ORDER, 0x00000022u, 0x1, NULL), "ORDER byte that repeats a field");
    expect(!bus_transfer(b, 1, FR_CAL_ORDER, 0xFFFFFF01u, 0x1, NULL), "ORDER byte swap");
    bus_transfer(b, 0, FR_CAL_ORDER, 0, 0, &value);
    expect_int(value, 0x76543201, "ORDER merged");
    expect(!bus_transfer(b, 1, FR_CAL_ORDER, 0xF6543210u | 0x08888888u, 0xF, NULL),
           "ORDER ignores reserved bits");
    bus_transfer(b, 0, FR_CAL_ORDER, 0, 0, &value);
    expect_int(value, identity, "ORDER reserved bits read 0");
  } else {
    expect(bus_transfer(b, 1, FR_CAL_ORDER, 0x00003410u, 0xF, NULL), "ORDER field of GROUPS");
    expect(!bus_transfer(b, 1, FR_CAL_ORDER, 0x76540123u, 0xF, NULL), "ORDER ignores fields past GROUPS");
    bus_transfer(b, 0, FR_CAL_ORDER, 0, 0, &value);
    expect_int(value, 0x0123, "ORDER at 4 groups");
  }

  /* Code writes */
  expect(!bus_transfer(b, 1, FR_CAL_CODE(1), 0x100u, 0x2, NULL), "CODE upper byte");
  expect_int(fr_cal_model_code(b->m, 1), -256, "CODE bit 8 from byte 1");
  bus_transfer(b, 0, FR_CAL_CODE(1), 0, 0, &value);
  expect_int(value, 0x100, "CODE reads 9 bits");
  bus_transfer(b, 1, FR_CAL_CTRL, FR_CAL_CTRL_ENABLE, 0xF, NULL);
  expect(bus_transfer(b, 1, FR_CAL_CODE(1), 5, 0xF, NULL), "CODE write while enabled");
  expect_int(fr_cal_model_code(b->m, 1), -256, "refused CODE write changes nothing");
  expect(bus_transfer(b, 1, FR_CAL_CODE(1), 5, 0x0, NULL), "CODE write without strobes while enabled");
  bus_transfer(b, 1, FR_CAL_CTRL, 0, 0xF, NULL);
  expect(!bus_transfer(b, 1, FR_CAL_CODE(1), 0xFFFFFE05u, 0xF, NULL), "CODE write while disabled");
  expect_int(fr_cal_model_code(b->m, 1), 5, "CODE reserved bits ignored");
  bench_close(b);
}

/* ----------------------------------------------------------------------------
 * Bound of the code sum
 * ------------------------------------------------------------------------- */
static void bound_checks(int symbols, int groups) {
  uint32_t seed = 1000u + (uint32_t)groups;
  int updates = 0;
  int kept = 1;
  int matched = 1;
  char label[160];

  for (int start = 0; start < 12; start++) {
    bench *b = bench_open(symbols, groups, seed + (uint32_t)start);
    int codes[MAX_GROUPS];
    uint32_t r = seed * 7u + (uint32_t)start;
    int step_size = 1 + (int)(next_random(&r) % 15u);
    int target = (int)(next_random(&r) % (uint32_t)(groups + 1)) - groups / 2;
    int sum = 0;
    long first;
    block_plan plan;

    for (int k = 0; k < groups; k++) b->agree[k] = 130 + (int)(next_random(&r) % 80u);
    for (int g = 0; g < groups; g += 2) {
      codes[g] = (int)(next_random(&r) % 401u) - 200;
      codes[g + 1] = -codes[g];
    }
    codes[0] += target;
    for (int g = 0; g < groups; g++) sum += codes[g];
    expect_int(sum, target, "start sum of the bound run");

    bench_release(b);
    write_codes(b, codes);
    first = enable_with(b, mode_value(4, step_size, 255), OPEN_GUARD, 0, 0);
    plan_from_bench(b, &plan, 4, step_size, 0, 0, 255);

    for (int block = 0; block < 150; block++) {
      block_result result;
      int rail = 0;
      int now;
      check_block(b, first, &plan, &result, "bound block");
      matched &= codes_equal(b, result.codes);
      for (int g = 0; g < groups; g++) {
        int code = fr_cal_model_code(b->m, g);
        rail |= code == -256 || code == 255;
      }
      now = code_sum(b);
      if (result.updated) updates++;
      if (!rail) kept &= now >= -groups / 2 && now <= groups / 2;
      first += 16 + FR_CAL_DECIDE_LATENCY;
      if (block % 10 == 9) {
        for (int k = 0; k < groups; k++) b->agree[k] = 130 + (int)(next_random(&r) % 80u);
      }
    }
    bench_close(b);
  }
  snprintf(label, sizeof label, "code sum within +-%d at %d groups", groups / 2, groups);
  expect(kept, label);
  expect(matched, "bound run codes against the reference");
  expect(updates > 1000, "bound runs update");
}

/* ----------------------------------------------------------------------------
 * DPI layer
 * ------------------------------------------------------------------------- */
void *fr_cal_new(int symbols, int groups);
void  fr_cal_free(void *m);
void  fr_cal_reset(void *m);
void  fr_cal_sample(void *m, int group, int index, int value);
void  fr_cal_edge(void *m, int rst_n, int psel, int penable, int pwrite, int paddr, int pwdata,
                  int pstrb);
int   fr_cal_respond(void *m, int psel, int penable, int pwrite, int paddr, int pwdata, int pstrb,
                     int *prdata, int *pslverr);
int   fr_cal_code(void *m, int group);
int   fr_cal_peek(void *m, int addr);
int   fr_cal_thresh(void *m, int group);
int   fr_cal_phase(void *m);
int   fr_cal_updates(void *m);

static void dpi_checks(void) {
  void *m = fr_cal_new(16, 8);
  int prdata, pslverr, ready;

  expect(fr_cal_new(16, 3) == NULL && fr_cal_new(256, 8) == NULL, "DPI refuses unbuilt sizes");
  fr_cal_reset(m);
  for (int g = 0; g < 8; g++) {
    for (int j = 0; j < 2; j++) fr_cal_sample(m, g, j, g == 5 ? 0x1F : 0x20);
  }
  for (int edge = 1; edge <= 8; edge++) fr_cal_edge(m, 1, 0, 0, 0, 0, 0, 0);
  expect_int(fr_cal_thresh(m, 5), 3, "DPI word: 6-bit samples, group 5 high");
  expect_int(fr_cal_thresh(m, 4), -3, "DPI word: raw 0x20 is -32");

  fr_cal_edge(m, 1, 1, 0, 1, FR_CAL_CODE(2), 0x1FF, 0xF);
  ready = fr_cal_respond(m, 1, 1, 1, FR_CAL_CODE(2), 0x1FF, 0xF, &prdata, &pslverr);
  expect(ready && !pslverr && !prdata, "DPI write response");
  fr_cal_edge(m, 1, 1, 1, 1, FR_CAL_CODE(2), 0x1FF, 0xF);
  expect_int(fr_cal_code(m, 2), -1, "DPI code write lands");
  ready = fr_cal_respond(m, 1, 1, 0, FR_CAL_CODE(2), 0, 0, &prdata, &pslverr);
  expect(ready && !pslverr && prdata == 0x1FF, "DPI read response");
  expect_int(fr_cal_peek(m, FR_CAL_PARAM), 0x00080810, "DPI peek");
  expect(fr_cal_phase(m) == FR_CAL_PHASE_IDLE && fr_cal_updates(m) == 0, "DPI phase and updates");
  fr_cal_edge(m, 0, 0, 0, 0, 0, 0, 0);
  expect(!fr_cal_respond(m, 0, 0, 0, 0, 0, 0, &prdata, &pslverr) && fr_cal_code(m, 2) == 0,
         "DPI rst_n at an edge");
  fr_cal_free(m);
}

/* ----------------------------------------------------------------------------
 * Main
 * ------------------------------------------------------------------------- */
int main(void) {
  reset_checks();
  dp_reset_checks();
  threshold_checks();
  cycle_checks(16, 16, 4, 5, 2);
  cycle_checks(128, 0, 0, 1, 1);
  cycle_checks(16, 3, 3, 0, 3);
  guard_checks();
  deadband_checks();
  hold_checks();
  rail_checks();
  settings_edge_checks();
  decide_edge_checks();
  restart_checks();
  update_limit_checks();
  drop_checks();
  snapshot_checks();
  strobe_checks();
  register_checks(16, 8);
  register_checks(8, 4);
  register_checks(128, 8);
  bound_checks(16, 8);
  bound_checks(8, 4);
  dpi_checks();

  printf("%d checks, %d failed\n", checks, failures);
  if (failures) return 1;
  printf("PASS fr_cal_selftest\n");
  return 0;
}
