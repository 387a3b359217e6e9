/* ============================================================================
 * fr_target_selftest.c
 * Corner values and end-to-end checks of the C model
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_core.h"
#include "fr_mlse.h"
#include "fr_model.h"
#include "fr_regs.h"

static int passed;
static int failed;

#define CHECK(condition, ...)        \
  do {                               \
    if (condition) {                 \
      passed++;                      \
    } else {                         \
      failed++;                      \
      printf("FAIL " __VA_ARGS__);   \
      printf("\n");                  \
    }                                \
  } while (0)

/* ----------------------------------------------------------------------------
 * Testbench-style driver
 * ------------------------------------------------------------------------- */
typedef struct {
  void *m;
  int   code_after_last;
  int   code_after_previous;
  long  edge;
} bench;

static void finish_edge(bench *b) {
  b->code_after_previous = b->code_after_last;
  b->code_after_last = fr_rx_code(b->m);
  b->edge++;
}

static void tick(bench *b) {
  fr_afe_step(b->m, b->code_after_previous);
  fr_rx_edge(b->m);
  finish_edge(b);
}

static int transfer(bench *b, int write, int addr, int wdata, int strb, int *rdata) {
  int error;

  fr_afe_step(b->m, b->code_after_previous);
  error = fr_rx_apb(b->m, write, addr, wdata, strb, rdata);
  fr_rx_edge(b->m);
  finish_edge(b);
  return error;
}

static int reg_read(bench *b, int addr) {
  int data;

  transfer(b, 0, addr, 0, 0, &data);
  return data;
}

static int reg_write(bench *b, int addr, int wdata) {
  int data;

  return transfer(b, 1, addr, wdata, 0xF, &data);
}

static void start(bench *b, int symbols, int seed) {
  memset(b, 0, sizeof *b);
  b->m = fr_model_new(symbols, 8, seed);
  for (int i = 0; i < 3; i++) {
    fr_afe_step(b->m, 0);
    fr_rx_reset(b->m);
    finish_edge(b);
  }
  tick(b);
  tick(b);
}

/* ----------------------------------------------------------------------------
 * Number formats and decode
 * ------------------------------------------------------------------------- */
static void test_numeric(void) {
  int saturated;

  CHECK(fr_round(1, 1) == 1 && fr_round(-1, 1) == 0 && fr_round(-3, 1) == -1, "round half up");
  CHECK(fr_round(8191, 14) == 0 && fr_round(8192, 14) == 1 && fr_round(-8192, 14) == 0, "round_14 midpoints");
  CHECK(fr_round(-8193, 14) == -1 && fr_round(5, 0) == 5, "round_14 below and round_0");
  CHECK(fr_sat8(127, &saturated) == 127 && !saturated, "sat8 of 127");
  CHECK(fr_sat8(128, &saturated) == 127 && saturated, "sat8 of 128");
  CHECK(fr_sat8(-128, &saturated) == -128 && !saturated, "sat8 of -128");
  CHECK(fr_sat8(-129, &saturated) == -128 && saturated, "sat8 of -129");
  CHECK(fr_round(77 * -72, 7) == -43 && fr_round(77 * 24, 7) == 14, "h1 compensation of 0.6");

  /* Gray: 0 -> 00, 1 -> 01, 2 -> 11, 3 -> 10 */
  CHECK(fr_decode(0, 0, 0, 1, 0) == 0 && fr_decode(1, 0, 0, 1, 0) == 1, "Gray decode 0 and 1");
  CHECK(fr_decode(2, 0, 0, 1, 0) == 3 && fr_decode(3, 0, 0, 1, 0) == 2, "Gray decode 2 and 3");
  CHECK(fr_decode(1, 3, 0, 0, 1) == 0 && fr_decode(2, 1, 0, 0, 1) == 3, "PAM4 precode decode");
  CHECK(fr_decode(3, 0, 1, 0, 1) == 1 && fr_decode(3, 3, 1, 0, 1) == 0, "NRZ precode decode");
  CHECK(fr_decode(3, 3, 1, 1, 0) == 1 && fr_decode(0, 3, 1, 1, 0) == 0, "NRZ ignores Gray");
}

/* ----------------------------------------------------------------------------
 * Reset and registers
 * ------------------------------------------------------------------------- */
static void test_registers(void) {
  static const struct {
    int addr;
    int value;
  } resets[] = {
      {FR_ID, 0x46520001},  {FR_PARAM, 0x06010810},    {FR_CTRL, 0x1},         {FR_STATUS, 0x1},
      {FR_MODE, 0x0},       {FR_ALIGN, 0x0},           {FR_ORDER, 0x76543210}, {FR_AGC, 0x80},
      {FR_TRIM(0), 0x8000}, {FR_TRIM(7), 0x8000},      {FR_FFE_TAP_LO, 0x40},  {FR_FFE_TAP_HI, 0x0},
      {FR_FFE_CTRL, 0x6},   {FR_DFE, 0x0},             {FR_THRESH, 0x3000D0},  {FR_CDR_MANUAL, 0x0},
      {FR_PRBS_CTRL, (int)FR_PRBS_CTRL_RESET(16)}, {FR_CNT_CTRL, 0x0}, {FR_CNT_WORDS, 0},      {FR_CNT_PRBS_BITS_HI, 0},
      {FR_CDR_CTRL, 0x00000210}, {FR_CDR_FD, 0x1B0C1000},   {FR_CDR_LOCK, 0x00180100},
      {FR_AFE_LATENCY, 0x2},     {FR_CDR_PHASE, 0x0},       {FR_CDR_FREQ, 0x0},     {FR_CNT_SLIP_FWD, 0},
      {FR_CNT_SLIP_BWD, 0},      {FR_CNT_DROPPED, 0},       {FR_DETECT, 0x34},
      {FR_MLSE, 0x0},            {FR_LEVEL, 0x4818E8B8},    {FR_ADAPT_CTRL, 0x0},   {FR_ADAPT_STEP, 0x66666},
      {FR_LIVE_TAP_LO, 0x40},    {FR_LIVE_TAP_HI, 0x0},     {FR_LIVE_DFE, 0x0},     {FR_LIVE_MLSE, 0x0},
      {FR_LIVE_THRESH, 0x3000D0}, {FR_LIVE_LEVEL, 0x4818E8B8}, {FR_LIVE_AGC, 0x80},  {FR_HIST_CTRL, 0x0},
      {FR_HIST_STATUS, 0x1},     {FR_HIST(0), 0x0},         {FR_HIST(1023), 0x0},
  };
  static const int unmapped[] = {0x05C, 0x074, 0x0A8, 0x0AC, 0x0B8, 0x0BC, 0x0CC, 0x108,
                                 0x10C, 0x12C, 0x148, 0x200, 0xFFC};
  static const int read_only[] = {FR_ID,           FR_PARAM,        FR_STATUS,      FR_CNT_WORDS, FR_CNT_PRBS_BITS_HI,
                                  FR_CNT_SLIP_FWD, FR_CNT_SLIP_BWD, FR_CNT_DROPPED, FR_CDR_PHASE, FR_CDR_FREQ,
                                  FR_DETECT,       FR_LIVE_TAP_LO,  FR_LIVE_TAP_HI, FR_LIVE_DFE,  FR_LIVE_MLSE,
                                  FR_LIVE_THRESH,  FR_LIVE_LEVEL,   FR_LIVE_AGC,    FR_HIST_STATUS, FR_HIST(0),
                                  FR_HIST(1023)};
  static const int latency_refused[] = {0, 9, 15, 0x10};
  bench b;
  int data;

  /* two synchronizer edges */
  b.m = fr_model_new(16, 8, 1);
  fr_afe_step(b.m, 0);
  fr_rx_reset(b.m);
  CHECK(!fr_rx_pready(b.m), "pready in reset");
  fr_afe_step(b.m, 0);
  fr_rx_edge(b.m);
  CHECK(!fr_rx_pready(b.m), "pready after the first edge");
  fr_afe_step(b.m, 0);
  fr_rx_edge(b.m);
  CHECK(fr_rx_pready(b.m), "pready after the second edge");

  start(&b, 16, 1);
  for (size_t i = 0; i < sizeof resets / sizeof resets[0]; i++)
    CHECK(reg_read(&b, resets[i].addr) == resets[i].value, "reset value at 0x%03x", resets[i].addr);
  CHECK(reg_read(&b, FR_ID + 3) == 0x46520001, "paddr[1:0] ignored");

  /* errors */
  for (size_t i = 0; i < sizeof unmapped / sizeof unmapped[0]; i++) {
    CHECK(transfer(&b, 0, unmapped[i], 0, 0, &data) == 1 && data == 0, "read of unmapped 0x%03x", unmapped[i]);
    CHECK(reg_write(&b, unmapped[i], 1) == 1, "write of unmapped 0x%03x", unmapped[i]);
  }
  for (size_t i = 0; i < sizeof read_only / sizeof read_only[0]; i++)
    CHECK(reg_write(&b, read_only[i], 0) == 1, "write of read-only 0x%03x", read_only[i]);
  CHECK(reg_write(&b, FR_ORDER, 0x76543211) == 1 && reg_read(&b, FR_ORDER) == 0x76543210, "ORDER repeat refused");
  CHECK(reg_write(&b, FR_ALIGN, 16) == 1 && reg_read(&b, FR_ALIGN) == 0, "ALIGN of SYMBOLS refused");
  CHECK(reg_write(&b, FR_ALIGN, 15) == 0 && reg_read(&b, FR_ALIGN) == 15, "ALIGN below SYMBOLS");

  /* strobes and reserved bits */
  CHECK(transfer(&b, 1, FR_ORDER, 0x01, 0x1, &data) == 0 && reg_read(&b, FR_ORDER) == 0x76543201, "ORDER byte merge");
  CHECK(transfer(&b, 1, FR_ORDER, 0x00000022, 0x1, &data) == 1, "ORDER byte merge repeat");
  CHECK(transfer(&b, 1, FR_FFE_TAP_LO, (int)0xAABBCCDD, 0x2, &data) == 0 && reg_read(&b, FR_FFE_TAP_LO) == 0xCC40,
        "FFE_TAP_LO byte 1");
  CHECK(reg_write(&b, FR_MODE, 0xFF) == 0 && reg_read(&b, FR_MODE) == 0xF, "MODE reserved bits");
  CHECK(reg_write(&b, FR_MLSE, -2) == 0 && reg_read(&b, FR_MLSE) == 0xFE, "MLSE reserved bits");
  CHECK(reg_write(&b, FR_ADAPT_CTRL, -1) == 0 && reg_read(&b, FR_ADAPT_CTRL) == 0xFFF, "ADAPT_CTRL fields");
  CHECK(reg_write(&b, FR_ADAPT_CTRL, 0) == 0 && reg_write(&b, FR_ADAPT_STEP, -1) == 0 &&
        reg_read(&b, FR_ADAPT_STEP) == 0xFFFFF, "ADAPT_STEP fields");
  CHECK(reg_write(&b, FR_HIST_CTRL, -2) == 0 && reg_read(&b, FR_HIST_CTRL) == 0, "HIST_CTRL CLEAR reads 0");
  CHECK(reg_write(&b, FR_LEVEL, 0x12345678) == 0 && reg_read(&b, FR_LEVEL) == 0x12345678, "LEVEL reads the shadow");
  CHECK(reg_read(&b, FR_LIVE_LEVEL) == 0x4818E8B8, "LIVE_LEVEL before APPLY");
  CHECK(transfer(&b, 1, FR_MLSE, 0x4D00, 0x2, &data) == 0 && reg_read(&b, FR_MLSE) == 0xFE, "MLSE without its byte");
  CHECK(reg_write(&b, FR_FFE_CTRL, -1) == 0 && reg_read(&b, FR_FFE_CTRL) == 0x70F, "FFE_CTRL reserved bits");
  CHECK(reg_write(&b, FR_PRBS_CTRL, -1) == 0 && reg_read(&b, FR_PRBS_CTRL) == 0xFF01FF, "PRBS_CTRL command reads 0");
  CHECK(reg_write(&b, FR_CTRL, 3) == 0 && reg_read(&b, FR_CTRL) == 1, "APPLY reads 0");
  CHECK(transfer(&b, 1, FR_CTRL, 0, 0x0, &data) == 0 && reg_read(&b, FR_CTRL) == 1, "CTRL without strobe");

  /* clock recovery fields */
  CHECK(reg_write(&b, FR_CDR_CTRL, -1) == 0 && reg_read(&b, FR_CDR_CTRL) == 0x00000FF1, "CDR_CTRL fields");
  CHECK(reg_write(&b, FR_CDR_FD, -1) == 0 && reg_read(&b, FR_CDR_FD) == 0x3FFFFFFF, "CDR_FD fields");
  CHECK(reg_write(&b, FR_CDR_LOCK, -1) == 0 && reg_read(&b, FR_CDR_LOCK) == 0x003F03FF, "CDR_LOCK fields");
  CHECK(reg_write(&b, 0x0B0, -1) == 1, "0x0B0 is unmapped");
  CHECK(reg_write(&b, FR_CDR_MANUAL, -1) == 0 && reg_read(&b, FR_CDR_MANUAL) == 0x7F, "CDR_MANUAL field");
  for (size_t i = 0; i < sizeof latency_refused / sizeof latency_refused[0]; i++)
    CHECK(reg_write(&b, FR_AFE_LATENCY, latency_refused[i]) == 1 && reg_read(&b, FR_AFE_LATENCY) == 2,
          "AFE_LATENCY %d refused", latency_refused[i]);
  CHECK(reg_write(&b, FR_AFE_LATENCY, 1) == 0 && reg_read(&b, FR_AFE_LATENCY) == 1, "AFE_LATENCY 1");
  CHECK(reg_write(&b, FR_AFE_LATENCY, 0xF8) == 0 && reg_read(&b, FR_AFE_LATENCY) == 8, "AFE_LATENCY 8, reserved bits");
  CHECK(transfer(&b, 1, FR_AFE_LATENCY, 0, 0x2, &data) == 0 && reg_read(&b, FR_AFE_LATENCY) == 8,
        "AFE_LATENCY without its byte");

  /* build-dependent reset values at 128 symbols */
  start(&b, 128, 1);
  CHECK(reg_read(&b, FR_CDR_CTRL) == 0x00000540, "CDR_CTRL reset at 128");
  CHECK(reg_read(&b, FR_CDR_FD) == 0x36588000 && reg_read(&b, FR_CDR_LOCK) == 0x00080200, "CDR_FD and CDR_LOCK reset at 128");
  free(b.m);
}

/* ----------------------------------------------------------------------------
 * Release, latencies and counters
 * ------------------------------------------------------------------------- */
static void test_timing(void) {
  bench b;
  long release;
  long first_valid = -1;
  long snapshot_edge;
  long reset_edge;
  long held = -2;
  int words;

  start(&b, 16, 2);
  reg_write(&b, FR_CDR_MANUAL, 5);
  CHECK(fr_rx_code(b.m) == 0, "code holds in datapath reset");

  release = b.edge;
  reg_write(&b, FR_CTRL, 0);
  tick(&b);
  CHECK(reg_read(&b, FR_STATUS) & FR_STATUS_DP_IN_RESET, "DP_IN_RESET at E+2");
  CHECK(fr_rx_code(b.m) == 0, "code before the first accepted word");
  CHECK(!(reg_read(&b, FR_STATUS) & FR_STATUS_DP_IN_RESET), "DP_IN_RESET clear at E+3");
  CHECK(fr_rx_code(b.m) == 5, "code loaded with the first accepted word");

  /* the first output word is aligned word 0, whose first 7 slots decide the
   * zero samples held at release */
  while (b.edge < release + 20 + FR_DETECT_DELAY) {
    tick(&b);
    if (first_valid < 0 && fr_rx_valid(b.m)) {
      first_valid = b.edge - 1;
      held = fr_rx_symbol(b.m, 6);
      if (fr_rx_symbol(b.m, 7) < 0) held = -2;
    }
  }
  CHECK(first_valid == release + FR_RELEASE_LATENCY + FR_RX_LATENCY + FR_DETECT_DELAY,
        "first valid at E+61, seen at E+%ld", first_valid - release);
  CHECK(held == -1, "first output word starts with the held zero samples");

  /* manual code */
  reg_write(&b, FR_CDR_MANUAL, 9);
  CHECK(fr_rx_code(b.m) == 5, "code at the write edge");
  tick(&b);
  CHECK(fr_rx_code(b.m) == 9, "code after E+1");

  /* snapshot holds the words with r <= E-5 */
  for (int i = 0; i < 30; i++) tick(&b);
  snapshot_edge = b.edge;
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  words = reg_read(&b, FR_CNT_WORDS);
  CHECK(words == snapshot_edge - 5 - first_valid + 1, "snapshot words %d", words);

  /* clear with snapshot loses no count */
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT | FR_CNT_CTRL_CLEAR);
  for (int i = 0; i < 10; i++) tick(&b);
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  CHECK(reg_read(&b, FR_CNT_WORDS) == 11, "count after clear");

  /* datapath reset keeps counts landed by E */
  reset_edge = b.edge;
  reg_write(&b, FR_CTRL, 1);
  CHECK(!fr_rx_valid(b.m), "valid low at the reset edge");
  for (int i = 0; i < 10; i++) tick(&b);
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  /* the clear landed at snapshot_edge + 2 */
  CHECK(reg_read(&b, FR_CNT_WORDS) == (int)(reset_edge - (snapshot_edge + 2)) + 1, "count kept through datapath reset");
  CHECK(reg_read(&b, FR_STATUS) == FR_STATUS_DP_IN_RESET, "checker seeding in reset");
}

/* ----------------------------------------------------------------------------
 * End to end, checked by the PRBS checker
 * ------------------------------------------------------------------------- */
static void run_link(const char *name, int symbols, const char *const *keys, const double *values, int key_count,
                     const int *writes, int write_count) {
  bench b;
  int errors;
  int bits;

  start(&b, symbols, 7);
  for (int i = 0; i < key_count; i++) CHECK(fr_model_set(b.m, keys[i], values[i]) == 0, "%s: key %s", name, keys[i]);
  for (int i = 0; i < write_count; i += 2) CHECK(reg_write(&b, writes[i], writes[i + 1]) == 0, "%s: write", name);
  reg_write(&b, FR_CTRL, FR_CTRL_APPLY);
  for (int i = 0; i < 4; i++) tick(&b);
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 20 + FR_DETECT_DELAY; i++) tick(&b);

  reg_write(&b, FR_PRBS_CTRL, (int)(FR_PRBS_CTRL_RESET(symbols) | FR_PRBS_CTRL_RESEED));
  for (int i = 0; i < 10; i++) tick(&b);
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_CLEAR);
  for (int i = 0; i < 200; i++) tick(&b);
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);

  errors = reg_read(&b, FR_CNT_PRBS_ERR);
  bits = reg_read(&b, FR_CNT_PRBS_BITS_LO);
  CHECK(errors == 0 && bits > 100 * symbols, "%s: %d errors in %d bits", name, errors, bits);
  CHECK(reg_read(&b, FR_STATUS) == FR_STATUS_PRBS_LOCKED, "%s: locked", name);
}

static void test_links(void) {
  static const char *const coded_keys[] = {"tx_gray", "tx_precode"};
  static const double coded_values[] = {1, 1};
  static const int coded_writes[] = {FR_MODE, FR_MODE_GRAY | FR_MODE_PRECODE};
  static const char *const nrz_keys[] = {"tx_nrz", "tx_precode"};
  static const double nrz_values[] = {1, 1};
  static const int nrz_writes[] = {FR_MODE, FR_MODE_NRZ | FR_MODE_PRECODE};
  static const char *const isi_keys[] = {"pulse[1]"};
  static const double isi_values[] = {3.0};
  static const int isi_writes[] = {FR_DFE, 64};
  static const char *const order_keys[] = {"afe_order[0]", "afe_order[1]", "afe_order[2]", "afe_order[3]",
                                           "afe_order[4]", "afe_order[5]", "afe_order[6]", "afe_order[7]"};
  static const double order_values[] = {3, 6, 1, 0, 7, 2, 5, 4};
  static const int order_writes[] = {FR_ORDER, 0x45270163, FR_ALIGN, 5};

  run_link("PAM4", 16, NULL, NULL, 0, NULL, 0);
  run_link("PAM4 at 128", 128, NULL, NULL, 0, NULL, 0);
  run_link("Gray and precode", 16, coded_keys, coded_values, 2, coded_writes, 2);
  run_link("NRZ precode", 16, nrz_keys, nrz_values, 2, nrz_writes, 2);
  run_link("DFE h1 0.5", 16, isi_keys, isi_values, 1, isi_writes, 2);
  run_link("interleave and align", 16, order_keys, order_values, 8, order_writes, 4);
}

/* ----------------------------------------------------------------------------
 * Channel and AFE phase
 * ------------------------------------------------------------------------- */
static void test_channel(void) {
  static fr_channel whole;
  static fr_channel shifted;
  double largest = 0.0;
  int code = 0;

  /* interpolation meets the taps at whole UI */
  fr_channel_init(&whole, 16, 8, 3);
  fr_scenario_set(&whole, "pulse[0]", 0.5);
  fr_scenario_set(&whole, "pulse[1]", 5.0);
  fr_scenario_set(&whole, "pulse[2]", 2.5);
  fr_scenario_set(&whole, "pulse_main", 1);
  fr_scenario_set(&whole, "quantize", 0);
  shifted = whole;
  fr_scenario_set(&shifted, "delay", 1e-9);
  for (int word = 0; word < 8; word++) {
    fr_channel_step(&whole, 0);
    fr_channel_step(&shifted, 0);
    for (int i = 0; i < 16; i++)
      if (fabs(whole.analog[i] - shifted.analog[i]) > largest) largest = fabs(whole.analog[i] - shifted.analog[i]);
  }
  CHECK(largest < 1e-6, "interpolated pulse off by %g LSB", largest);

  /* a rising code slips forward each time u reaches 192 */
  fr_channel_init(&whole, 16, 8, 3);
  for (int step = 0; step < 110; step++) {
    if (step < 100) code += 8;
    fr_channel_step(&whole, code & 127);
  }
  CHECK(whole.forward_slips == 5 && whole.backward_slips == 0 && whole.unwrapped == 160, "forward slips %ld, u %d",
        (long)whole.forward_slips, whole.unwrapped);

  /* dither at the window edge slips once */
  for (int step = 0; step < 40; step++) fr_channel_step(&whole, (step & 1) ? 64 : 63);
  CHECK(whole.forward_slips == 6 && whole.backward_slips == 0, "dither slips %ld", (long)whole.forward_slips);
  for (int step = 0; step < 100; step++) {
    code -= 8;
    fr_channel_step(&whole, code & 127);
  }
  CHECK(whole.backward_slips > 0, "falling code slips backward");
}

/* ----------------------------------------------------------------------------
 * Loop filter and rotation vote
 * ------------------------------------------------------------------------- */
static fr_cdr_regs loop_regs(uint32_t ctrl, uint32_t lock) {
  fr_cdr_regs regs;

  memset(&regs, 0, sizeof regs);
  regs.manual = 0x55;
  regs.ctrl = ctrl;
  regs.fd = 0x000C8000;
  regs.lock = lock;
  regs.afe_latency = 2;
  return regs;
}

static void step_word(fr_loop_state *loop, const fr_cdr_regs *regs, int valid, int detector, int open) {
  fr_loop_entry word = {0, valid, detector, open};

  fr_loop_step(loop, regs, &word);
}

static void test_loop(void) {
  /* KP 4, KI 5 */
  fr_cdr_regs regs = loop_regs(0x00000541, 256);
  fr_loop_state loop;
  int votes[8];

  /* proportional and integral paths, FREQ taken from before the edge */
  memset(&loop, 0, sizeof loop);
  loop.phase = 0x1000;
  loop.freq = 256;
  step_word(&loop, &regs, 1, 100, 0);
  CHECK(loop.phase == 4104 && loop.freq == 259, "loop step +100: phase %u freq %d", loop.phase, loop.freq);
  step_word(&loop, &regs, 1, -100, 0);
  CHECK(loop.phase == 4099 && loop.freq == 255, "loop step -100 floors: phase %u freq %d", loop.phase, loop.freq);
  step_word(&loop, &regs, 0, 5000, 0);
  CHECK(loop.phase == 4100 && loop.freq == 255, "invalid word adds FREQ only: phase %u", loop.phase);

  /* wrap and saturation */
  loop.phase = 0;
  loop.freq = -300;
  step_word(&loop, &regs, 0, 0, 0);
  CHECK(loop.phase == 65533 && loop.freq == -300, "PHASE wraps below 0: %u", loop.phase);
  loop.freq = (1 << 19) - 10;
  step_word(&loop, &regs, 1, 10000, 0);
  CHECK(loop.freq == (1 << 19) - 1, "FREQ saturates high: %d", loop.freq);
  loop.freq = -(1 << 19) + 5;
  step_word(&loop, &regs, 1, -10000, 0);
  CHECK(loop.freq == -(1 << 19), "FREQ saturates low: %d", loop.freq);

  /* KI_OPEN keeps closed words out of the integral only */
  regs = loop_regs(0x00000541, 256);
  regs.fd |= FR_CDR_FD_KI_OPEN;
  memset(&loop, 0, sizeof loop);
  step_word(&loop, &regs, 1, 100, 11);
  CHECK(loop.phase == 6 && loop.freq == 0, "closed word with KI_OPEN: phase %u freq %d", loop.phase, loop.freq);
  step_word(&loop, &regs, 1, 100, 12);
  CHECK(loop.phase == 12 && loop.freq == 3, "open word with KI_OPEN: phase %u freq %d", loop.phase, loop.freq);

  /* PAM4_ONLY takes both guards off an NRZ line only */
  regs = loop_regs(0x00000541, 0x00080200);
  regs.fd |= FR_CDR_FD_KI_OPEN | FR_CDR_FD_PAM4_ONLY;
  {
    fr_cdr_regs pam4 = fr_loop_guard(&regs, 0);
    fr_cdr_regs nrz = fr_loop_guard(&regs, FR_MODE_NRZ | FR_MODE_MLSE);
    fr_cdr_regs plain;
    CHECK(pam4.fd == regs.fd && pam4.lock == regs.lock, "PAM4_ONLY keeps the guards on PAM4");
    CHECK(nrz.fd == (regs.fd & ~FR_CDR_FD_KI_OPEN) && nrz.lock == 0x200 && nrz.ctrl == regs.ctrl,
          "PAM4_ONLY clears KI_OPEN and VOTE_WORDS on NRZ: fd %08x lock %08x", nrz.fd, nrz.lock);
    regs.fd &= ~FR_CDR_FD_PAM4_ONLY;
    plain = fr_loop_guard(&regs, FR_MODE_NRZ);
    CHECK(plain.fd == regs.fd && plain.lock == regs.lock, "NRZ keeps the guards without PAM4_ONLY");
  }

  /* manual mode */
  regs = loop_regs(0x00000540, 256);
  step_word(&loop, &regs, 1, 100, 100);
  CHECK(loop.phase == 0xAA00 && loop.freq == 0 && !loop.inside, "manual mode loads the code");

  /* vote +1: entered negative, left positive */
  memset(&loop, 0, sizeof loop);
  votes[0] = fr_loop_vote(&loop, 50, 5, 12, 256, 3, 0);
  CHECK(votes[0] == 0 && !loop.inside, "closed word outside");
  votes[0] = fr_loop_vote(&loop, -50, 12, 12, 256, 3, 0);
  votes[1] = fr_loop_vote(&loop, 50, 16, 12, 256, 3, 0);
  votes[2] = fr_loop_vote(&loop, 50, 3, 12, 256, 3, 0);
  votes[3] = fr_loop_vote(&loop, -50, 3, 12, 256, 3, 0);
  CHECK(loop.inside && loop.entry_neg && !loop.exit_neg && loop.open_run == 2 && loop.closed_run == 2, "vote state");
  votes[4] = fr_loop_vote(&loop, -50, 3, 12, 256, 3, 0);
  CHECK(!votes[0] && !votes[1] && !votes[2] && !votes[3] && votes[4] == 1, "vote +1 on the third closed word");
  CHECK(!loop.inside && loop.open_run == 0 && loop.closed_run == 0, "vote leaves the eye");

  /* vote -1, and no vote when entry and exit agree */
  votes[0] = fr_loop_vote(&loop, 50, 12, 12, 256, 3, 0);
  votes[1] = fr_loop_vote(&loop, -50, 0, 12, 256, 3, 0);
  votes[2] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 0);
  votes[3] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 0);
  CHECK(votes[3] == -1, "vote -1");
  votes[0] = fr_loop_vote(&loop, 50, 12, 12, 256, 3, 0);
  for (int i = 1; i < 4; i++) votes[i] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 0);
  CHECK(votes[3] == 0 && !loop.inside, "no vote for equal signs");

  /* an open word ends a closed run, and the exit sign is the first of three */
  votes[0] = fr_loop_vote(&loop, -50, 12, 12, 256, 3, 0);
  votes[1] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 0);
  votes[2] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 0);
  votes[3] = fr_loop_vote(&loop, 50, 12, 12, 256, 3, 0);
  votes[4] = fr_loop_vote(&loop, -50, 0, 12, 256, 3, 0);
  votes[5] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 0);
  votes[6] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 0);
  CHECK(!votes[2] && !votes[5] && votes[6] == 0 && !loop.inside, "open word restarts the closed run");

  /* a passage shorter than VOTE_WORDS leaves without a vote */
  votes[0] = fr_loop_vote(&loop, -50, 12, 12, 256, 3, 2);
  for (int i = 1; i < 4; i++) votes[i] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 2);
  CHECK(votes[3] == 0 && !loop.inside, "no vote from one open word with VOTE_WORDS 2");
  votes[0] = fr_loop_vote(&loop, -50, 12, 12, 256, 3, 2);
  votes[1] = fr_loop_vote(&loop, -50, 12, 12, 256, 3, 2);
  for (int i = 2; i < 5; i++) votes[i] = fr_loop_vote(&loop, 50, 0, 12, 256, 3, 2);
  CHECK(votes[4] == 1 && !loop.inside, "vote +1 from two open words with VOTE_WORDS 2");

  /* lock after LOCK_WORDS open words, and no vote from a locked run */
  regs = loop_regs(0x00000541, 4);
  regs.fd = 0x000C8000;
  memset(&loop, 0, sizeof loop);
  for (int i = 0; i < 3; i++) step_word(&loop, &regs, 1, -2, 12);
  CHECK(!loop.locked && loop.open_run == 3, "not locked at 3 of 4");
  step_word(&loop, &regs, 0, 0, 0);
  CHECK(!loop.locked, "invalid word leaves the run");
  step_word(&loop, &regs, 1, 2, 14);
  CHECK(loop.locked && loop.open_run == 4, "locked at 4 of 4");
  step_word(&loop, &regs, 1, 2, 16);
  CHECK(loop.locked && loop.open_run == 4, "open run holds at LOCK_WORDS");
  loop.freq = 0;
  for (int i = 0; i < 3; i++) step_word(&loop, &regs, 1, 0, 0);
  CHECK(!loop.locked && !loop.inside && loop.freq == 0, "locked run leaves without a vote");

  /* FD_STEP enters FREQ with the vote */
  memset(&loop, 0, sizeof loop);
  step_word(&loop, &regs, 1, -1, 12);
  for (int i = 0; i < 3; i++) step_word(&loop, &regs, 1, 0, 0);
  CHECK(loop.freq == 0x8000 - 1, "FD_STEP added by a vote: FREQ %d", loop.freq);
}

/* ----------------------------------------------------------------------------
 * Detector on crafted words
 * ------------------------------------------------------------------------- */
static void test_detector(void) {
  /* computed from the formulas by a separate script: identity FFE, h1 0.5 */
  static const int adc[3][8] = {{7, -15, -10, -9, 9, -4, -19, -19},
                                {18, -4, -9, -3, -8, -22, -7, -8},
                                {7, -2, -8, -4, 2, 8, -8, 3}};
  static const int expected[3][2] = {{-80, 1}, {-172, 3}, {228, 3}};
  fr_dp_regs regs;
  fr_fix_set set;
  fr_fix_rx rx;
  fr_rx_out out;

  fr_dp_regs_reset(&regs, 8);
  regs.ffe_ctrl = 0x006;
  regs.dfe = 64;
  fr_fix_set_decode(&set, &regs, 8);
  fr_fix_rx_start(&rx, 8, 8, 0);
  for (int n = 0; n < 3; n++) {
    fr_fix_rx_word(&rx, &set, adc[n], &out);
    CHECK(out.detector == expected[n][0] && out.open == expected[n][1], "detector word %d: T %d, open %d", n,
          out.detector, out.open);
  }
}

/* ----------------------------------------------------------------------------
 * Slip stage against the stream it must cut
 * ------------------------------------------------------------------------- */
static void test_slip_stage(void) {
  enum { SYMBOLS = 16, WORDS = 40, ALIGN = 2 };
  static const int slips[WORDS] = {[3] = FR_SLIP_FORWARD,  [5] = FR_SLIP_FORWARD,  [6] = FR_SLIP_FORWARD,
                                   [8] = FR_SLIP_BACKWARD, [10] = FR_SLIP_FORWARD, [11] = FR_SLIP_FORWARD,
                                   [30] = FR_SLIP_FORWARD};
  static int64_t stream[SYMBOLS * WORDS + ALIGN];
  int adc[SYMBOLS];
  int64_t ids[SYMBOLS];
  int length = ALIGN;
  int valid_words = 0;
  int drops = 0;
  int mismatches = 0;
  fr_dp_regs regs;
  fr_fix_set set;
  fr_fix_rx rx;
  fr_rx_out out;

  fr_dp_regs_reset(&regs, 8);
  fr_fix_set_decode(&set, &regs, 8);
  fr_fix_rx_start(&rx, SYMBOLS, 8, ALIGN);
  for (int i = 0; i < ALIGN; i++) stream[i] = -1;

  for (int n = 0; n < WORDS; n++) {
    int valid;

    /* sample j of group g holds time slot 8j + g */
    for (int g = 0; g < 8; g++)
      for (int j = 0; j < 2; j++) {
        adc[2 * g + j] = 0;
        ids[2 * g + j] = 1000 * n + 8 * j + g;
      }
    for (int slot = (slips[n] == FR_SLIP_FORWARD); slot < SYMBOLS; slot++) stream[length++] = 1000 * n + slot;

    valid = fr_fix_rx_slip_word(&rx, &set, adc, ids, slips[n], &out);
    CHECK(valid == (length >= SYMBOLS * (valid_words + 1)), "word %d leaves when the stream holds a word", n);
    if (!valid) {
      drops++;
      continue;
    }
    for (int i = 0; i < SYMBOLS; i++) {
      int m = SYMBOLS * valid_words + i - 7;
      mismatches += out.symbol[i] != (m < 0 ? -1 : stream[m]);
    }
    valid_words++;
  }
  CHECK(drops == 1 && mismatches == 0, "slip stage: %d drops, %d misplaced samples", drops, mismatches);
  CHECK(rx.fill == (ALIGN + SYMBOLS * WORDS - 6) % SYMBOLS, "fill after six forward slips: %d", rx.fill);
}

/* ----------------------------------------------------------------------------
 * Slip timing through the registers
 * ------------------------------------------------------------------------- */
static void test_slip_timing(void) {
  bench b;
  long write_edge;
  int valid[12];

  start(&b, 16, 4);
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 12 + FR_DETECT_DELAY; i++) tick(&b);

  /* u: 60, 120, 180, then 200 slips forward at fill 0 */
  reg_write(&b, FR_CDR_MANUAL, 60);
  reg_write(&b, FR_CDR_MANUAL, 120);
  reg_write(&b, FR_CDR_MANUAL, 52);
  tick(&b);
  write_edge = b.edge;
  reg_write(&b, FR_CDR_MANUAL, 72);
  for (int i = 1; i < 12; i++) {
    tick(&b);
    valid[i] = fr_rx_valid(b.m);
  }
  CHECK(valid[8] && !valid[9] && valid[10], "forward slip at fill 0 drops valid at E+9 only");
  CHECK(((fr_model *)b.m)->channel.forward_slips == 1, "AFE slipped forward once");

  /* counts land at t + 10 = E + 13 */
  while (b.edge < write_edge + 13) tick(&b);
  CHECK(((fr_model *)b.m)->rx.live.dropped == 0 && ((fr_model *)b.m)->rx.live.slip_forward == 0,
        "slip counts not landed after E+12");
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  CHECK(((fr_model *)b.m)->rx.live.dropped == 1 && ((fr_model *)b.m)->rx.live.slip_forward == 1,
        "slip counts landed at E+13");
  CHECK(reg_read(&b, FR_CNT_DROPPED) == 0 && reg_read(&b, FR_CNT_SLIP_FWD) == 0, "snapshot at E+13 misses them");
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  CHECK(reg_read(&b, FR_CNT_DROPPED) == 1 && reg_read(&b, FR_CNT_SLIP_FWD) == 1, "slip counts after E+13");

  /* u: 12, -48, then -108 slips backward */
  reg_write(&b, FR_CDR_MANUAL, 12);
  reg_write(&b, FR_CDR_MANUAL, 80);
  reg_write(&b, FR_CDR_MANUAL, 20);
  for (int i = 0; i < 16; i++) tick(&b);
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  CHECK(reg_read(&b, FR_CNT_SLIP_BWD) == 1 && reg_read(&b, FR_CNT_DROPPED) == 1, "backward slip counted, no drop");
  CHECK(fr_afe_lost(b.m) == 1, "AFE lost one symbol");

  /* a code reaches the AFE word captured two edges after it shows */
  write_edge = b.edge;
  reg_write(&b, FR_CDR_MANUAL, 36);
  tick(&b);
  CHECK(fr_rx_code(b.m) == 36, "code shows after E+1");
  tick(&b);
  CHECK(fabs(((fr_model *)b.m)->channel.slot_phase[0] - 20 / 128.0) < 1e-9, "word at E+2 keeps the old code");
  tick(&b);
  CHECK(fabs(((fr_model *)b.m)->channel.slot_phase[0] - 36 / 128.0) < 1e-9, "word at E+3 uses the new code");

  /* rst_n restarts the tracker and the AFE at 0 */
  fr_afe_step(b.m, b.code_after_previous);
  fr_rx_reset(b.m);
  CHECK(((fr_model *)b.m)->channel.unwrapped == 0 && fr_rx_code(b.m) == 0, "rst_n restarts u and the code");
  fr_afe_step(b.m, 36);
  CHECK(((fr_model *)b.m)->channel.unwrapped == 0, "first code after rst_n taken as 0");
  free(b.m);
}

/* ----------------------------------------------------------------------------
 * Manual ramps that follow a frequency offset across many slips
 * ------------------------------------------------------------------------- */
static void run_ramp(const char *name, double ppm, int forward) {
  enum { SYMBOLS = 16, CLOCKS = 1600, ALIGN = 3, HOLD = 10, SETTLED = 200, TAIL = 16 + FR_DETECT_DELAY };
  double codes_per_clock = -ppm * 1e-6 * SYMBOLS * 128.0;
  long repeats = 0;
  long gaps = 0;
  long last = -1;
  long errors_settled = 0;
  long slips;
  long dropped;
  long errors;
  long words;
  int data;
  bench b;

  start(&b, SYMBOLS, 9);
  CHECK(fr_model_set(b.m, "ppm", ppm) == 0, "%s: ppm", name);
  reg_write(&b, FR_ALIGN, ALIGN);
  reg_write(&b, FR_CTRL, 0);
  for (int clock = 0; clock < CLOCKS + TAIL; clock++) {
    /* the code reaches the AFE word three edges after its write */
    int code = (int)lround(codes_per_clock * (double)(b.edge + 3)) & 127;

    /* startup errors are taken off, and a held code for the last clocks
     * leaves no slip in flight */
    if (clock == SETTLED)
      reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
    else if (clock == SETTLED + 1)
      errors_settled = reg_read(&b, FR_CNT_PRBS_ERR);
    else if (clock >= CLOCKS - HOLD)
      transfer(&b, 0, FR_ID, 0, 0, &data);
    else
      reg_write(&b, FR_CDR_MANUAL, code);

    if (!fr_rx_valid(b.m)) continue;
    for (int slot = 0; slot < SYMBOLS; slot++) {
      long symbol = (long)fr_rx_symbol(b.m, slot);
      if (symbol < 0) continue;
      repeats += last >= 0 && symbol <= last;
      gaps += (last >= 0 && symbol > last + 1) ? symbol - last - 1 : 0;
      if (symbol > last) last = symbol;
    }
  }
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  slips = reg_read(&b, forward ? FR_CNT_SLIP_FWD : FR_CNT_SLIP_BWD);
  dropped = reg_read(&b, FR_CNT_DROPPED);
  errors = reg_read(&b, FR_CNT_PRBS_ERR) - errors_settled;
  words = reg_read(&b, FR_CNT_WORDS);

  if (forward) {
    CHECK(slips >= 10 && repeats == 0 && gaps == 0, "%s: %ld slips, %ld repeats, %ld gaps", name, slips, repeats, gaps);
    CHECK(errors == 0 && words > 1000, "%s: %ld PRBS errors in %ld words", name, errors, words);
    CHECK(dropped == (slips > ALIGN ? (slips - ALIGN - 1) / SYMBOLS + 1 : 0) && dropped > 0, "%s: %ld dropped", name,
          dropped);
  } else {
    CHECK(slips >= 10 && repeats == 0 && gaps == fr_afe_lost(b.m), "%s: %ld slips, %ld gaps, %lld lost", name, slips,
          gaps, fr_afe_lost(b.m));
    CHECK(dropped == 0 && errors > 0, "%s: no drops, %ld PRBS errors from lost symbols", name, errors);
  }
  free(b.m);
}

static void test_ramps(void) {
  run_ramp("ramp up, -500 ppm", -500.0, 1);
  run_ramp("ramp down, +500 ppm", 500.0, 0);
}

/* ----------------------------------------------------------------------------
 * Loop latency from a phase step in the AFE
 * ------------------------------------------------------------------------- */
/* Two instances see the same data and noise, and one of them steps its
 * sampling phase from AFE word STEP_WORD on. That word is captured at the
 * edge of the same number, and its detector output reaches PHASE nine edges
 * later, so CDR_PHASE must differ first after edge STEP_WORD + 9. */
static void test_loop_latency(void) {
  enum { STEP_WORD = 400, LAST_EDGE = 420 };
  static const char *const keys[] = {"pulse[0]", "pulse[1]", "pulse[2]", "pulse[3]", "pulse_main", "noise_rms"};
  static const double values[] = {0.5, 5.0, 2.25, 0.75, 1, 1.0};
  bench plain;
  bench stepped;
  long first_difference = -1;
  int data;

  start(&plain, 16, 11);
  start(&stepped, 16, 11);
  for (size_t i = 0; i < sizeof keys / sizeof keys[0]; i++) {
    fr_model_set(plain.m, keys[i], values[i]);
    fr_model_set(stepped.m, keys[i], values[i]);
  }
  CHECK(fr_model_set(stepped.m, "phase_step", 0.25) == 0 && fr_model_set(stepped.m, "phase_step_word", STEP_WORD) == 0,
        "phase step keys");

  for (bench *b = &plain; b; b = (b == &plain) ? &stepped : NULL) {
    reg_write(b, FR_FFE_TAP_LO, 0x0150F801);
    reg_write(b, FR_FFE_TAP_HI, (int)0xFFFF06F3);
    reg_write(b, FR_FFE_CTRL, 0x206);
    reg_write(b, FR_DFE, 58);
    reg_write(b, FR_ALIGN, 5);
    reg_write(b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
    reg_write(b, FR_CTRL, 0);
    for (int i = 0; i < 10; i++) tick(b);
    reg_write(b, FR_CDR_CTRL, (int)(FR_CDR_CTRL_RESET(16) | FR_CDR_CTRL_LOOP));
  }

  while (plain.edge <= LAST_EDGE) {
    long edge = plain.edge;
    int phase_plain = 0;
    int phase_stepped = 0;
    transfer(&plain, 0, FR_CDR_PHASE, 0, 0, &data);
    transfer(&stepped, 0, FR_CDR_PHASE, 0, 0, &data);
    phase_plain = (int)((fr_model *)plain.m)->rx.loop.phase;
    phase_stepped = (int)((fr_model *)stepped.m)->rx.loop.phase;
    if (first_difference < 0 && phase_plain != phase_stepped) first_difference = edge;
  }
  CHECK(first_difference == STEP_WORD + 9, "phase step at word %d first moves PHASE after edge %ld",
        STEP_WORD, first_difference);
  free(plain.m);
  free(stepped.m);
}

/* ----------------------------------------------------------------------------
 * Datapath reset and rst_n while the loop tracks
 * ------------------------------------------------------------------------- */
static void setup_target_channel(bench *b) {
  static const char *const keys[] = {"pulse[0]", "pulse[1]", "pulse[2]", "pulse[3]", "pulse_main", "noise_rms"};
  static const double values[] = {0.5, 5.0, 2.25, 0.75, 1, 1.0};

  for (size_t i = 0; i < sizeof keys / sizeof keys[0]; i++) fr_model_set(b->m, keys[i], values[i]);
  reg_write(b, FR_FFE_TAP_LO, 0x0150F801);
  reg_write(b, FR_FFE_TAP_HI, (int)0xFFFF06F3);
  reg_write(b, FR_FFE_CTRL, 0x206);
  reg_write(b, FR_DFE, 58);
  reg_write(b, FR_ALIGN, 5);
  reg_write(b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
}

static void test_cdr_reset(void) {
  bench b;
  uint32_t phase_before;
  int code_before;
  int freq;
  int status;

  start(&b, 16, 12);
  setup_target_channel(&b);
  fr_model_set(b.m, "ppm", 200.0);
  reg_write(&b, FR_CTRL, 0);
  reg_write(&b, FR_CDR_CTRL, (int)(FR_CDR_CTRL_RESET(16) | FR_CDR_CTRL_LOOP));
  for (int i = 0; i < 1500; i++) tick(&b);
  freq = reg_read(&b, FR_CDR_FREQ);
  status = reg_read(&b, FR_STATUS);
  /* +200 ppm at 16 symbols is -0.41 codes a clock, -26844 in FREQ */
  CHECK(freq > -29500 && freq < -24200 && (status & FR_STATUS_CDR_LOCKED), "tracking +200 ppm: FREQ %d, STATUS 0x%x",
        freq, status);
  CHECK(fabs(fr_afe_phase_error(b.m)) < 1.0 / 16, "tracking within 1/16 UI");

  /* datapath reset holds PHASE from the edge after it lands and clears FREQ
   * and the lock at once */
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET);
  phase_before = ((fr_model *)b.m)->rx.loop.phase;
  code_before = fr_rx_code(b.m);
  for (int i = 0; i < 5; i++) tick(&b);
  CHECK(reg_read(&b, FR_CDR_PHASE) == (int)phase_before && reg_read(&b, FR_CDR_FREQ) == 0, "PHASE holds, FREQ 0");
  CHECK(reg_read(&b, FR_STATUS) == FR_STATUS_DP_IN_RESET && fr_rx_code(b.m) == code_before, "lock clear, code holds");

  /* the loop takes up again from the held phase with FREQ 0 */
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 1500; i++) tick(&b);
  CHECK(fabs(fr_afe_phase_error(b.m)) < 1.0 / 16 && (reg_read(&b, FR_STATUS) & FR_STATUS_CDR_LOCKED),
        "tracking again after the datapath reset");

  /* rst_n clears PHASE and FREQ */
  for (int i = 0; i < 2; i++) {
    fr_afe_step(b.m, b.code_after_previous);
    fr_rx_reset(b.m);
    finish_edge(&b);
  }
  tick(&b);
  tick(&b);
  CHECK(reg_read(&b, FR_CDR_PHASE) == 0 && reg_read(&b, FR_CDR_FREQ) == 0 && fr_rx_code(b.m) == 0,
        "rst_n clears the loop");
  CHECK(reg_read(&b, FR_CDR_CTRL) == 0x00000210, "rst_n returns CDR_CTRL to manual");
  free(b.m);
}

/* ----------------------------------------------------------------------------
 * MLSE against a full-precision reference
 * ------------------------------------------------------------------------- */
static int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;

  return (value % divisor != 0 && value < 0) ? quotient - 1 : quotient;
}

static int allowed(int nrz, int state) {
  return !nrz || state == 0 || state == 3;
}

/* The same metric as a quadratic in the level values, with floor division
 * for the two truncations */
static int64_t reference_branch(int y, int a, int from, int to) {
  int64_t level = 2 * to - 3;
  int64_t previous = 2 * from - 3;
  int64_t u = 128 * level + (int64_t)a * previous;

  return floor_div(3 * u * u, 512) - 8 * level * y - previous * floor_div((int64_t)a * y, 16);
}

/* Unwrapped 64-bit metrics over a table of every step */
static void reference_block(const fr_mlse_obs *obs, int previous_nrz, int *decision) {
  int64_t metric[FR_MLSE_STEPS + 1][4];
  int survivor[FR_MLSE_STEPS][4];
  int state = -1;

  for (int x = 0; x < 4; x++) metric[0][x] = allowed(previous_nrz, x) ? 0 : INT64_MAX;
  for (int step = 0; step < FR_MLSE_STEPS; step++) {
    for (int to = 0; to < 4; to++) {
      metric[step + 1][to] = INT64_MAX;
      survivor[step][to] = -1;
      if (!allowed(obs[step].nrz, to)) continue;
      for (int from = 3; from >= 0; from--) {
        int64_t candidate;
        if (metric[step][from] == INT64_MAX) continue;
        candidate = metric[step][from] + reference_branch(obs[step].y, obs[step].a, from, to);
        if (candidate <= metric[step + 1][to]) {
          metric[step + 1][to] = candidate;
          survivor[step][to] = from;
        }
      }
    }
  }
  for (int x = 3; x >= 0; x--)
    if (metric[FR_MLSE_STEPS][x] != INT64_MAX && (state < 0 || metric[FR_MLSE_STEPS][x] <= metric[FR_MLSE_STEPS][state]))
      state = x;
  for (int step = FR_MLSE_STEPS - 1; step >= 0; step--) {
    if (step >= FR_MLSE_WARMUP && step < FR_MLSE_WARMUP + FR_MLSE_BLOCK) decision[step - FR_MLSE_WARMUP] = state;
    state = survivor[step][state];
  }
}

static int random_below(fr_random *random, int count) {
  return (int)(fr_random_next(random) % (uint64_t)count);
}

static int clip8(int value) {
  return value > 127 ? 127 : value < -128 ? -128 : value;
}

/* Kinds of input: uniform, full scale, constant -128, and near the levels */
static void fill_block(fr_random *random, fr_mlse_obs *obs, int a, int kind, int code) {
  int nrz = code == 1;
  int previous = 0;

  for (int step = 0; step < FR_MLSE_STEPS; step++) {
    int level = fr_level(random_below(random, 4));
    if (code == 2 && random_below(random, 8) == 0) nrz = !nrz;
    if (code == 3) nrz = random_below(random, 2);
    obs[step].a = a;
    obs[step].nrz = nrz;
    switch (kind) {
      case 0:  obs[step].y = random_below(random, 256) - 128; break;
      case 1:  obs[step].y = random_below(random, 2) ? 127 : -128; break;
      case 2:  obs[step].y = -128; break;
      default: obs[step].y = clip8(level + previous * a / 128 + random_below(random, 41) - 20); break;
    }
    previous = level;
  }
}

static void test_mlse_branch(void) {
  int lowest = 0;
  int highest = 0;
  int widest = 0;
  int widest_at_corner = 0;

  for (int a = -128; a < 128; a++)
    for (int y = -128; y < 128; y++) {
      int low = 1 << 30;
      int high = -(1 << 30);
      for (int from = 0; from < 4; from++)
        for (int to = 0; to < 4; to++) {
          int metric = fr_mlse_branch(y, a, from, to);
          if (metric != reference_branch(y, a, from, to)) {
            CHECK(0, "branch metric at a %d, y %d, %d to %d", a, y, from, to);
            return;
          }
          if (metric < low) low = metric;
          if (metric > high) high = metric;
        }
      if (low < lowest) lowest = low;
      if (high > highest) highest = high;
      if (high - low > widest) widest = high - low;
      if (a == -128 && y == -128) widest_at_corner = high - low;
    }
  CHECK(lowest >= -6144 && highest <= 9600, "branch metrics span %d to %d", lowest, highest);
  CHECK(widest == FR_MLSE_SPREAD && widest_at_corner == FR_MLSE_SPREAD, "branch spread %d, %d at a = y = -128",
        widest, widest_at_corner);
  CHECK(fr_mlse_branch(0, 0, 1, 2) == 96 && fr_mlse_branch(72, 0, 0, 3) == 864 - 1728, "branch metric values");
}

static void test_mlse_reference(void) {
  fr_random random;
  fr_mlse_obs obs[FR_MLSE_STEPS];
  int decision[FR_MLSE_BLOCK];
  int expected[FR_MLSE_BLOCK];
  int spread = 0;
  int mismatches = 0;
  int blocks = 0;
  int outside = 0;

  fr_random_seed(&random, 0x3175E);

  /* every a, every kind of input and every mix of line codes */
  for (int a = -128; a < 128; a++)
    for (int kind = 0; kind < 4; kind++)
      for (int code = 0; code < 4; code++)
        for (int repeat = 0; repeat < 3; repeat++) {
          int previous_nrz = random_below(&random, 2);
          int block_spread;
          fill_block(&random, obs, a, kind, code);
          block_spread = fr_mlse_block(obs, previous_nrz, decision);
          reference_block(obs, previous_nrz, expected);
          if (block_spread > spread) spread = block_spread;
          for (int i = 0; i < FR_MLSE_BLOCK; i++) {
            mismatches += decision[i] != expected[i];
            outside += obs[FR_MLSE_WARMUP + i].nrz && decision[i] != 0 && decision[i] != 3;
          }
          blocks++;
        }
  CHECK(spread <= FR_MLSE_SPREAD, "path metric spread %d over %d blocks", spread, blocks);
  CHECK(mismatches == 0, "MLSE against the full-precision reference: %d of %d decisions differ", mismatches,
        blocks * FR_MLSE_BLOCK);
  CHECK(outside == 0, "NRZ observations decided 1 or 2: %d", outside);
  printf("MLSE: %d blocks, largest path metric spread %d\n", blocks, spread);
}

/* NRZ blocks decide only 0 and 3 */
static void test_mlse_nrz(void) {
  fr_random random;
  fr_mlse_obs obs[FR_MLSE_STEPS];
  int decision[FR_MLSE_BLOCK];
  int outside = 0;
  int seen[4] = {0, 0, 0, 0};

  fr_random_seed(&random, 0x2E0);
  for (int block = 0; block < 2000; block++) {
    fill_block(&random, obs, random_below(&random, 256) - 128, block % 4, 1);
    fr_mlse_block(obs, 1, decision);
    for (int i = 0; i < FR_MLSE_BLOCK; i++) {
      seen[decision[i]]++;
      outside += decision[i] == 1 || decision[i] == 2;
    }
  }
  CHECK(outside == 0 && seen[0] > 0 && seen[3] > 0, "NRZ blocks: %d decisions of 1 or 2", outside);
}

/* Sliding blocks over a clean 1 + aD stream give back what was sent */
static void test_mlse_clean(void) {
  enum { LENGTH = 16 * 400 };
  static const int coefficients[] = {77, -77, 40, 0, 100, -100};
  static int level[LENGTH];
  static fr_mlse_obs stream[LENGTH];
  fr_random random;

  fr_random_seed(&random, 0x1A6D);
  for (size_t c = 0; c < sizeof coefficients / sizeof coefficients[0]; c++)
    for (int nrz = 0; nrz < 2; nrz++) {
      int a = coefficients[c];
      int errors = 0;
      int previous = random_below(&random, 4);
      for (int m = 0; m < LENGTH; m++) {
        int value = nrz ? 3 * random_below(&random, 2) : random_below(&random, 4);
        double ideal = fr_level(value) + a * fr_level(previous) / 128.0;
        level[m] = value;
        stream[m].y = clip8((int)lround(ideal) + random_below(&random, 7) - 3);
        stream[m].a = a;
        stream[m].nrz = nrz;
        previous = value;
      }
      for (int m0 = 0; m0 + FR_MLSE_BLOCK + FR_MLSE_LOOKAHEAD <= LENGTH; m0 += FR_MLSE_BLOCK) {
        fr_mlse_obs obs[FR_MLSE_STEPS];
        int decision[FR_MLSE_BLOCK];
        int previous_nrz = 0;
        for (int step = 0; step < FR_MLSE_STEPS; step++) {
          int m = m0 - FR_MLSE_WARMUP + step;
          fr_mlse_obs none = {0, 0, 0};
          obs[step] = (m < 0) ? none : stream[m];
        }
        if (m0 - FR_MLSE_WARMUP - 1 >= 0) previous_nrz = stream[m0 - FR_MLSE_WARMUP - 1].nrz;
        fr_mlse_block(obs, previous_nrz, decision);
        for (int i = 0; i < FR_MLSE_BLOCK; i++) errors += decision[i] != level[m0 + i];
      }
      CHECK(errors == 0, "clean 1 + %dD %s stream: %d errors", a, nrz ? "NRZ" : "PAM4", errors);
    }
}

/* Exact ties take the lowest predecessor and the lowest final state */
static void test_mlse_ties(void) {
  fr_mlse_obs obs[FR_MLSE_STEPS];
  int decision[FR_MLSE_BLOCK];
  int expected[FR_MLSE_BLOCK];
  int ones = 0;
  int nrz_zeros = 0;
  int alternating = 0;
  int agree = 0;
  int cases = 0;

  /* a = 0 and y = 0: levels 1 and 2 tie at every step */
  for (int step = 0; step < FR_MLSE_STEPS; step++) obs[step] = (fr_mlse_obs){0, 0, 0};
  fr_mlse_block(obs, 0, decision);
  for (int i = 0; i < FR_MLSE_BLOCK; i++) ones += decision[i] == 1;
  CHECK(ones == FR_MLSE_BLOCK, "tie of levels 1 and 2 takes 1: %d of 16", ones);

  /* the same in NRZ, where 0 and 3 tie */
  for (int step = 0; step < FR_MLSE_STEPS; step++) obs[step].nrz = 1;
  fr_mlse_block(obs, 1, decision);
  for (int i = 0; i < FR_MLSE_BLOCK; i++) nrz_zeros += decision[i] == 0;
  CHECK(nrz_zeros == FR_MLSE_BLOCK, "NRZ tie of 0 and 3 takes 0: %d of 16", nrz_zeros);

  /* NRZ with a > 0 and y = 0: the two alternating paths tie only at the end,
   * so the final state 0 fixes the phase of the alternation */
  for (int step = 0; step < FR_MLSE_STEPS; step++) obs[step] = (fr_mlse_obs){0, 77, 1};
  fr_mlse_block(obs, 1, decision);
  for (int i = 0; i < FR_MLSE_BLOCK; i++) alternating += decision[i] == ((FR_MLSE_BLOCK - 1 - i) % 2 ? 3 : 0);
  CHECK(alternating == FR_MLSE_BLOCK, "final tie between alternating paths takes state 0: %d of 16", alternating);

  /* PAM4 and NRZ with y = 0 are symmetric under x to 3 - x, so metrics tie
   * in pairs at every step */
  for (int a = -128; a < 128; a += 5)
    for (int nrz = 0; nrz < 2; nrz++) {
      for (int step = 0; step < FR_MLSE_STEPS; step++) obs[step] = (fr_mlse_obs){0, a, nrz};
      fr_mlse_block(obs, nrz, decision);
      reference_block(obs, nrz, expected);
      agree += !memcmp(decision, expected, sizeof decision);
      cases++;
    }
  CHECK(agree == cases, "symmetric ties: %d of %d blocks agree with the reference", agree, cases);
}

static void test_mlse_double(void) {
  enum { LENGTH = 20000 };
  static double y[LENGTH];
  static int level[LENGTH];
  static int decision[LENGTH];
  fr_random random;
  int errors = 0;
  int previous = 2;

  fr_random_seed(&random, 0xD0B1E);
  for (int m = 0; m < LENGTH; m++) {
    level[m] = random_below(&random, 4);
    y[m] = 24.0 * ((2 * level[m] - 3) + 0.6 * (2 * previous - 3)) + 4.0 * fr_random_gauss(&random);
    previous = level[m];
  }
  fr_mlse_double(y, LENGTH, 0.6, 24.0, 0, 2, decision);
  for (int m = 0; m < LENGTH; m++) errors += decision[m] != level[m];
  CHECK(errors == 0, "double Viterbi on 1 + 0.6D at sigma 4: %d errors", errors);

  for (int m = 0; m < LENGTH; m++) y[m] = -y[m];
  fr_mlse_double(y, LENGTH, 0.6, 24.0, 0, -1, decision);
  errors = 0;
  for (int m = 0; m < LENGTH; m++) errors += decision[m] != 3 - level[m];
  CHECK(errors == 0, "double Viterbi from an open start: %d errors", errors);
}

/* ----------------------------------------------------------------------------
 * MLSE at the top level
 * ------------------------------------------------------------------------- */
static void test_mlse_links(void) {
  static const char *const keys[] = {"pulse[1]"};
  static const double values[] = {3.6};
  static const int writes[] = {FR_MODE, FR_MODE_MLSE, FR_MLSE, 77};
  static const char *const coded_keys[] = {"pulse[1]", "tx_gray", "tx_precode"};
  static const double coded_values[] = {3.6, 1, 1};
  static const int coded_writes[] = {FR_MODE, FR_MODE_MLSE | FR_MODE_GRAY | FR_MODE_PRECODE, FR_MLSE, 77};
  static const char *const nrz_keys[] = {"pulse[1]", "tx_nrz", "tx_precode"};
  static const double nrz_values[] = {3.6, 1, 1};
  static const int nrz_writes[] = {FR_MODE, FR_MODE_MLSE | FR_MODE_NRZ | FR_MODE_PRECODE, FR_MLSE, 77};

  run_link("MLSE on 1 + 0.6D", 16, keys, values, 1, writes, 4);
  run_link("MLSE on 1 + 0.6D at 128", 128, keys, values, 1, writes, 4);
  run_link("MLSE with Gray and precode", 16, coded_keys, coded_values, 3, coded_writes, 4);
  run_link("MLSE NRZ precode", 16, nrz_keys, nrz_values, 3, nrz_writes, 4);
}

/* Symbol errors of the word on rx_data, for PAM4 without Gray or precode */
static int word_errors(bench *b, int symbols) {
  fr_channel *channel = &((fr_model *)b->m)->channel;
  int errors = 0;

  for (int i = 0; i < symbols; i++) {
    long long symbol = fr_rx_symbol(b->m, i);
    int bits = (int)(((uint32_t)fr_rx_data(b->m, i / 16) >> (2 * (i % 16))) & 3u);
    if (symbol >= 0) errors += bits != fr_channel_tx_level(channel, symbol);
  }
  return errors;
}

/* Follows the words on rx_data for a number of edges. Returns the symbol
 * errors, and notes repeated or skipped symbols and the errors of the words
 * before and from the edge given. */
typedef struct {
  long last;
  long disorder;
  long errors_before;
  long errors_from;
  int  words_with_errors;
} traffic;

static void follow(bench *b, int symbols, int edges, long from_edge, traffic *seen) {
  for (int i = 0; i < edges; i++) {
    long edge = b->edge;
    int errors;
    tick(b);
    if (!fr_rx_valid(b->m)) continue;
    errors = word_errors(b, symbols);
    if (edge < from_edge) {
      seen->errors_before += errors;
      if (edge == from_edge - 1 && errors > 0) seen->words_with_errors++;
    } else {
      seen->errors_from += errors;
    }
    for (int slot = 0; slot < symbols; slot++) {
      long symbol = (long)fr_rx_symbol(b->m, slot);
      if (symbol < 0) continue;
      seen->disorder += seen->last >= 0 && symbol != seen->last + 1;
      seen->last = symbol;
    }
  }
}

/* With h1 at 0 the slicer errs on 1 + 0.6D and the MLSE does not, so the
 * errors of each word show which detector it took */
static void test_mlse_switch(void) {
  enum { SYMBOLS = 16, SWITCH = FR_APPLY_LATENCY + FR_RX_LATENCY + FR_DETECT_DELAY };
  traffic seen = {-1, 0, 0, 0, 0};
  long apply_edge;
  bench b;

  start(&b, SYMBOLS, 21);
  fr_model_set(b.m, "pulse[1]", 3.6);
  reg_write(&b, FR_MLSE, 77);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_CTRL, 0);
  follow(&b, SYMBOLS, 100, b.edge + 100, &seen);
  CHECK(seen.errors_before > 100, "slicer without h1 errs on 1 + 0.6D: %ld errors", seen.errors_before);

  /* to the MLSE: the first MLSE word leaves 61 edges after the APPLY */
  reg_write(&b, FR_MODE, FR_MODE_MLSE);
  apply_edge = b.edge;
  reg_write(&b, FR_CTRL, FR_CTRL_APPLY);
  memset(&seen, 0, sizeof seen);
  seen.last = -1;
  follow(&b, SYMBOLS, 200, apply_edge + SWITCH, &seen);
  CHECK(seen.words_with_errors == 1 && seen.errors_from == 0, "switch to MLSE at E+61: last slicer word %s, %ld errors after",
        seen.words_with_errors ? "errs" : "clean", seen.errors_from);
  CHECK(seen.disorder == 0, "switch to MLSE: %ld symbols out of order", seen.disorder);

  /* and back */
  reg_write(&b, FR_MODE, 0);
  apply_edge = b.edge;
  reg_write(&b, FR_CTRL, FR_CTRL_APPLY);
  memset(&seen, 0, sizeof seen);
  seen.last = -1;
  follow(&b, SYMBOLS, SWITCH, apply_edge + SWITCH, &seen);
  CHECK(seen.errors_before == 0, "MLSE words up to E+60: %ld errors", seen.errors_before);
  tick(&b);
  CHECK(fr_rx_valid(b.m) && word_errors(&b, SYMBOLS) > 0, "first slicer word at E+61 errs");
  CHECK(seen.disorder == 0, "switch to the slicer: %ld symbols out of order", seen.disorder);
  CHECK(((fr_model *)b.m)->rx.mlse_spread > 0 && ((fr_model *)b.m)->rx.mlse_spread <= FR_MLSE_SPREAD,
        "path metric spread %d in the receiver", ((fr_model *)b.m)->rx.mlse_spread);
  free(b.m);
}

/* Detector switches under coded traffic, with both detectors right, lose
 * no PRBS bit */
static void test_mlse_coded_switch(void) {
  bench b;
  int errors;
  int bits;

  start(&b, 16, 22);
  fr_model_set(b.m, "pulse[1]", 3.6);
  fr_model_set(b.m, "tx_gray", 1);
  fr_model_set(b.m, "tx_precode", 1);
  reg_write(&b, FR_MLSE, 77);
  reg_write(&b, FR_DFE, 77);
  reg_write(&b, FR_MODE, FR_MODE_GRAY | FR_MODE_PRECODE);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 80; i++) tick(&b);
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_CLEAR);
  for (int round = 0; round < 12; round++) {
    reg_write(&b, FR_MODE, FR_MODE_GRAY | FR_MODE_PRECODE | ((round & 1) ? 0 : FR_MODE_MLSE));
    reg_write(&b, FR_CTRL, FR_CTRL_APPLY);
    for (int i = 0; i < 7 + round; i++) tick(&b);
  }
  for (int i = 0; i < 80; i++) tick(&b);
  reg_write(&b, FR_CNT_CTRL, FR_CNT_CTRL_SNAPSHOT);
  errors = reg_read(&b, FR_CNT_PRBS_ERR);
  bits = reg_read(&b, FR_CNT_PRBS_BITS_LO);
  CHECK(errors == 0 && bits > 200 * 32, "coded detector switches: %d errors in %d bits", errors, bits);
  CHECK(reg_read(&b, FR_CNT_PRBS_RESEED) == 0, "coded detector switches: no reseed");
  free(b.m);
}

/* A second receiver in the test, fed the same ADC words, gives the FFE
 * stream. The decisions of each word are then formed on that flat stream
 * with the reference detector and the settings that the test applied, and
 * must be on rx_data 58 edges after the word was captured. */
static void test_mlse_stream(void) {
  enum { SYMBOLS = 16, WORDS = 400, LATENCY = FR_RX_LATENCY + FR_DETECT_DELAY, EDGES = WORDS + 3 + LATENCY };
  /* edge after the release of the MODE write, then MLSE and APPLY */
  static const int schedule[][3] = {
      {40, FR_MODE_MLSE, 60},   {90, FR_MODE_MLSE | FR_MODE_NRZ, 60},  {93, FR_MODE_MLSE, 77},
      {150, 0, 77},             {153, FR_MODE_MLSE, 77},               {200, FR_MODE_MLSE | FR_MODE_NRZ, -90},
      {260, FR_MODE_MLSE, -90}, {263, FR_MODE_MLSE | FR_MODE_NRZ, 77}, {266, FR_MODE_MLSE, 77},
  };
  static int adc[WORDS][SYMBOLS];
  static int y[WORDS * SYMBOLS];
  static int slicer[WORDS * SYMBOLS];
  static fr_fix_set sets[WORDS];
  static uint32_t data[EDGES];
  static int valid[EDGES];
  fr_dp_regs active[EDGES];
  fr_dp_regs shadow;
  fr_fix_rx rx;
  fr_rx_out out;
  int entry = 0;
  int early = 0;
  int mismatches = 0;
  int checked = 0;
  bench b;

  start(&b, SYMBOLS, 24);
  fr_model_set(b.m, "pulse[1]", 3.6);
  fr_model_set(b.m, "noise_rms", 1.5);
  fr_model_set(b.m, "tx_random", 1);
  fr_dp_regs_reset(&shadow, 8);
  shadow.mode = FR_MODE_MLSE;
  shadow.mlse = 77;
  shadow.dfe = 77;
  reg_write(&b, FR_MODE, (int)shadow.mode);
  reg_write(&b, FR_MLSE, (int)shadow.mlse);
  reg_write(&b, FR_DFE, (int)shadow.dfe);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_CTRL, 0);
  active[0] = shadow;

  /* word n is captured at offset 3 + n and takes the set active after
   * offset n */
  for (int offset = 1; offset < EDGES; offset++) {
    int phase = (entry < (int)(sizeof schedule / sizeof schedule[0])) ? offset - schedule[entry][0] : -1;
    active[offset] = active[offset - 1];
    if (phase == 0) {
      shadow.mode = (uint32_t)schedule[entry][1];
      reg_write(&b, FR_MODE, (int)shadow.mode);
    } else if (phase == 1) {
      shadow.mlse = (uint32_t)schedule[entry][2] & 0xFFu;
      reg_write(&b, FR_MLSE, (int)shadow.mlse);
    } else if (phase == 2) {
      reg_write(&b, FR_CTRL, FR_CTRL_APPLY);
      active[offset] = shadow;
      entry++;
    } else {
      tick(&b);
    }
    if (offset >= 3 && offset - 3 < WORDS) memcpy(adc[offset - 3], ((fr_model *)b.m)->channel.sample, sizeof adc[0]);
    valid[offset] = fr_rx_valid(b.m);
    data[offset] = (uint32_t)fr_rx_data(b.m, 0);
  }
  free(b.m);

  /* FFE stream and slicer decisions of the second receiver */
  fr_fix_rx_start(&rx, SYMBOLS, 8, 0);
  for (int n = 0; n < WORDS; n++) {
    fr_fix_set_decode(&sets[n], &active[n], 8);
    fr_fix_rx_word(&rx, &sets[n], adc[n], &out);
    memcpy(y + n * SYMBOLS, out.y, sizeof out.y[0] * SYMBOLS);
    memcpy(slicer + n * SYMBOLS, out.decision, sizeof out.decision[0] * SYMBOLS);
  }

  for (int offset = 0; offset < 3 + LATENCY; offset++) early += valid[offset];
  for (int n = 0; n + 1 < WORDS; n++) {
    fr_mlse_obs obs[FR_MLSE_STEPS];
    int decision[FR_MLSE_BLOCK];
    int first = n * SYMBOLS - FR_MLSE_WARMUP;
    int previous_nrz = (first - 1 < 0) ? 0 : sets[(first - 1) / SYMBOLS].nrz;
    uint32_t expected = 0;

    for (int step = 0; step < FR_MLSE_STEPS; step++) {
      int m = first + step;
      obs[step] = (fr_mlse_obs){0, 0, 0};
      if (m >= 0) obs[step] = (fr_mlse_obs){y[m], sets[m / SYMBOLS].a, sets[m / SYMBOLS].nrz};
    }
    reference_block(obs, previous_nrz, decision);
    for (int i = 0; i < SYMBOLS; i++) {
      int d = sets[n].mlse ? decision[i] : slicer[n * SYMBOLS + i];
      expected |= (uint32_t)(sets[n].nrz ? d >> 1 : d) << (2 * i);
    }
    checked++;
    mismatches += !valid[3 + n + LATENCY] || data[3 + n + LATENCY] != expected;
  }
  CHECK(early == 0, "no valid word before the delay fills: %d", early);
  CHECK(mismatches == 0 && entry == (int)(sizeof schedule / sizeof schedule[0]),
        "MLSE stream with mode, a and line code switches: %d of %d words differ", mismatches, checked);
}

/* Under noise the MLSE makes fewer errors than the slicer with h1 */
static void test_mlse_noise(void) {
  int errors[2];

  for (int mlse = 0; mlse < 2; mlse++) {
    traffic seen = {-1, 0, 0, 0, 0};
    bench b;
    start(&b, 16, 23);
    fr_model_set(b.m, "pulse[1]", 3.6);
    fr_model_set(b.m, "noise_rms", 2.4);
    reg_write(&b, FR_MLSE, 77);
    reg_write(&b, FR_DFE, 77);
    reg_write(&b, FR_MODE, mlse ? FR_MODE_MLSE : 0);
    reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
    reg_write(&b, FR_CTRL, 0);
    follow(&b, 16, 3000, b.edge + 3000, &seen);
    errors[mlse] = (int)seen.errors_before;
    free(b.m);
  }
  printf("Noisy 1 + 0.6D: slicer %d, MLSE %d symbol errors\n", errors[0], errors[1]);
  CHECK(errors[1] > 0 && errors[1] * 3 < errors[0] * 2, "noisy 1 + 0.6D: slicer %d, MLSE %d errors", errors[0],
        errors[1]);
}

/* ----------------------------------------------------------------------------
 * Adaptation
 * ------------------------------------------------------------------------- */
#define STEPS(tap, h1, a, level, agc) ((tap) | (h1) << 4 | (a) << 8 | (level) << 12 | (agc) << 16)

static int live_byte(bench *b, int addr, int index) {
  return fr_sign_extend((uint32_t)reg_read(b, addr) >> (8 * index), 8);
}

static fr_rx_model *receiver(bench *b) {
  return &((fr_model *)b->m)->rx;
}

/* Settings written and applied while the datapath is in reset, where no
 * update lands */
static void test_adapt_apply(void) {
  bench b;
  int data;

  start(&b, 16, 31);
  reg_write(&b, FR_DFE, 10);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_DFE) == 10, "APPLY of a disabled h1");

  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_H1_EN);
  reg_write(&b, FR_DFE, 20);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_DFE) == 10 && reg_read(&b, FR_DFE) == 20, "APPLY leaves an enabled h1");
  reg_write(&b, FR_ADAPT_CTRL, 0);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_DFE) == 10, "APPLY keeps a frozen h1 whose register was not written");
  reg_write(&b, FR_DFE, 20);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_DFE) == 20, "a write that changes nothing still marks DFE");
  reg_write(&b, FR_DFE, 30);
  transfer(&b, 1, FR_DFE, 40, 0x0, &data);
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_H1_EN);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_ADAPT_CTRL, 0);
  transfer(&b, 1, FR_DFE, 40, 0x0, &data);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_DFE) == 20, "a write without strobes does not mark DFE");

  /* taps field by field */
  reg_write(&b, FR_ADAPT_CTRL, (int)FR_ADAPT_CTRL_TAP_EN(1));
  reg_write(&b, FR_FFE_TAP_LO, 0x04030201);
  reg_write(&b, FR_FFE_TAP_HI, 0x08070605);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_TAP_LO) == 0x04030001 && reg_read(&b, FR_LIVE_TAP_HI) == 0x08070605,
        "APPLY skips the enabled tap only: 0x%08x", reg_read(&b, FR_LIVE_TAP_LO));

  /* thresholds belong to the level adaptation */
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_LEVEL_EN | FR_ADAPT_CTRL_AGC_EN | FR_ADAPT_CTRL_A_EN);
  reg_write(&b, FR_THRESH, 0x00201000);
  reg_write(&b, FR_LEVEL, 0x40102030);
  reg_write(&b, FR_AGC, 100);
  reg_write(&b, FR_MLSE, 50);
  reg_write(&b, FR_MODE, FR_MODE_NRZ);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_THRESH) == 0x3000D0 && reg_read(&b, FR_LIVE_LEVEL) == 0x4818E8B8,
        "APPLY leaves thresholds and levels while LEVEL_EN is 1");
  CHECK(reg_read(&b, FR_LIVE_AGC) == 0x80 && reg_read(&b, FR_LIVE_MLSE) == 0, "APPLY leaves an enabled AGC and a");
  CHECK(receiver(&b)->active.mode == FR_MODE_NRZ, "APPLY still moves MODE");
  reg_write(&b, FR_ADAPT_CTRL, 0);
  reg_write(&b, FR_THRESH, 0x00201000);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  CHECK(reg_read(&b, FR_LIVE_THRESH) == 0x201000 && reg_read(&b, FR_LIVE_LEVEL) == 0x4818E8B8,
        "APPLY moves only the thresholds written since the last APPLY");

  /* rst_n returns the reset values */
  for (int i = 0; i < 3; i++) {
    fr_afe_step(b.m, 0);
    fr_rx_reset(b.m);
    finish_edge(&b);
  }
  tick(&b);
  tick(&b);
  CHECK(reg_read(&b, FR_LIVE_TAP_LO) == 0x40 && reg_read(&b, FR_LIVE_THRESH) == 0x3000D0 &&
        reg_read(&b, FR_LIVE_DFE) == 0 && reg_read(&b, FR_ADAPT_STEP) == 0x66666,
        "rst_n restores the live values");
  free(b.m);
}

/* With h1 at 0 on a 1/6 post-cursor, every sample moves h1 up while it is
 * below 19 */
static void test_adapt_timing(void) {
  bench b;
  long enable_edge;
  long reset_edge;
  long release_edge;
  int steady = 1;
  int value;

  start(&b, 16, 32);
  fr_model_set(b.m, "pulse[1]", 1.0);
  reg_write(&b, FR_ADAPT_STEP, STEPS(6, 0, 6, 6, 6));
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 30; i++) tick(&b);

  /* first update lands one edge after the enable */
  enable_edge = b.edge;
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_H1_EN);
  for (long edge = enable_edge + 1; edge < enable_edge + 16; edge++) {
    value = reg_read(&b, FR_LIVE_DFE);
    steady &= value == (int)(edge - 1 - enable_edge);
  }
  CHECK(steady, "h1 moves once an edge from E+1 after the enable");
  reg_write(&b, FR_ADAPT_CTRL, 0);
  value = reg_read(&b, FR_LIVE_DFE);
  for (int i = 0; i < 5; i++) tick(&b);
  CHECK(value == 16 && reg_read(&b, FR_LIVE_DFE) == 16, "the disable edge takes its update, then h1 freezes at %d",
        value);

  /* a fraction left by a small step is dropped while disabled */
  reg_write(&b, FR_ADAPT_STEP, STEPS(6, 4, 6, 6, 6));
  enable_edge = b.edge;
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_H1_EN);
  while (b.edge < enable_edge + 8) tick(&b);
  reg_write(&b, FR_ADAPT_CTRL, 0);
  CHECK(receiver(&b)->acc.h1 == 16 * 256 + 8 * 16, "8 steps of 1/16: accumulator %d", receiver(&b)->acc.h1);
  tick(&b);
  CHECK(receiver(&b)->acc.h1 == 16 * 256, "accumulator follows the live value while disabled");
  enable_edge = b.edge;
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_H1_EN);
  while (b.edge < enable_edge + 16) tick(&b);
  value = reg_read(&b, FR_LIVE_DFE);
  CHECK(value == 16 && reg_read(&b, FR_LIVE_DFE) == 17, "16 steps of 1/16 from a zero fraction: %d", value);

  /* a datapath reset loses the update of its own edge */
  reg_write(&b, FR_ADAPT_CTRL, 0);
  reg_write(&b, FR_DFE, 0);
  reg_write(&b, FR_CTRL, FR_CTRL_APPLY);
  reg_write(&b, FR_ADAPT_STEP, STEPS(6, 0, 6, 6, 6));
  enable_edge = b.edge;
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_H1_EN);
  while (b.edge < enable_edge + 5) tick(&b);
  reset_edge = b.edge;
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET);
  for (int i = 0; i < 5; i++) tick(&b);
  CHECK(reg_read(&b, FR_LIVE_DFE) == (int)(reset_edge - enable_edge - 1), "updates up to E-1 kept through the reset");

  /* ADAPT_LATENCY: the first word after release is captured at R+3 */
  release_edge = b.edge;
  reg_write(&b, FR_CTRL, 0);
  while (b.edge < release_edge + FR_RELEASE_LATENCY + FR_ADAPT_LATENCY) tick(&b);
  value = reg_read(&b, FR_LIVE_DFE);
  CHECK(value == 4 && reg_read(&b, FR_LIVE_DFE) != 4, "first update after release lands at R+12 (h1 %d)", value);
  free(b.m);
}

/* A 1/6 pre-cursor with the cursor at 1 */
static void test_adapt_cursor(void) {
  bench b;
  long loop_edge;
  int frozen;

  start(&b, 16, 33);
  fr_model_set(b.m, "pulse[0]", 1.0);
  fr_model_set(b.m, "pulse[1]", 6.0);
  fr_model_set(b.m, "pulse_main", 1);
  reg_write(&b, FR_FFE_TAP_LO, 0x4000);
  reg_write(&b, FR_FFE_CTRL, 0x106);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_CDR_FD, 0);
  reg_write(&b, FR_CDR_CTRL, 0xFFFF0 | FR_CDR_CTRL_LOOP);
  reg_write(&b, FR_ADAPT_STEP, STEPS(0, 6, 6, 6, 6));
  reg_write(&b, FR_ADAPT_CTRL, 0x3);
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 40; i++) tick(&b);
  frozen = reg_read(&b, FR_LIVE_TAP_LO);
  CHECK(frozen == 0x4000, "cursor tap fixed, tap p-1 frozen while LOOP is 1: 0x%08x", frozen);

  loop_edge = b.edge;
  reg_write(&b, FR_CDR_CTRL, 0xFFFF0);
  CHECK(live_byte(&b, FR_LIVE_TAP_LO, 0) == 0, "tap p-1 still frozen by LOOP before E");
  while (b.edge < loop_edge + 6) tick(&b);
  CHECK(live_byte(&b, FR_LIVE_TAP_LO, 0) == -5 && live_byte(&b, FR_LIVE_TAP_LO, 1) == 64,
        "tap p-1 adapts from E+1 after LOOP clears: %d", live_byte(&b, FR_LIVE_TAP_LO, 0));
  free(b.m);
}

static int midpoints_hold(const fr_dp_regs *active, int nrz) {
  int level[4];
  int t[3];

  for (int j = 0; j < 4; j++) level[j] = fr_sign_extend(active->level >> (8 * j), 8);
  for (int j = 0; j < 3; j++) t[j] = fr_sign_extend(active->thresh >> (8 * j), 8);
  return t[0] == (level[0] + level[1]) >> 1 && t[2] == (level[2] + level[3]) >> 1 &&
         t[1] == (nrz ? (level[0] + level[3]) >> 1 : (level[1] + level[2]) >> 1);
}

static void run_levels(int nrz) {
  bench b;
  int midpoints = 1;
  int level;
  const char *name = nrz ? "NRZ" : "PAM4";

  start(&b, 16, 34);
  if (nrz) fr_model_set(b.m, "tx_nrz", 1);
  reg_write(&b, FR_MODE, nrz ? FR_MODE_NRZ : 0);
  reg_write(&b, FR_LEVEL, 0x5010E2C4);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_ADAPT_STEP, STEPS(6, 6, 6, 0, 6));
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_LEVEL_EN);
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 15; i++) tick(&b);
  for (int i = 0; i < 400; i++) {
    tick(&b);
    midpoints &= midpoints_hold(&receiver(&b)->active, nrz);
  }
  level = reg_read(&b, FR_LIVE_LEVEL);
  CHECK(midpoints, "%s thresholds sit at the level midpoints after every update", name);
  CHECK(level == (nrz ? 0x4810E2B8 : 0x4818E8B8), "%s levels reach the signal: 0x%08x", name, level);
  CHECK(reg_read(&b, FR_LIVE_THRESH) == (nrz ? 0x2C00CD : 0x3000D0), "%s thresholds 0x%06x", name,
        reg_read(&b, FR_LIVE_THRESH));
  free(b.m);
}

static void test_adapt_levels(void) {
  run_levels(0);
  run_levels(1);
}

static void test_adapt_saturation(void) {
  fr_dp_regs active;
  fr_adapt_acc acc;
  fr_adapt_sample sample;
  bench b;

  /* AGC climbs to 255 on a small NRZ signal */
  start(&b, 16, 35);
  fr_model_set(b.m, "tx_nrz", 1);
  fr_model_set(b.m, "pulse[0]", 2.0);
  reg_write(&b, FR_MODE, FR_MODE_NRZ);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_ADAPT_STEP, STEPS(6, 6, 6, 6, 0));
  reg_write(&b, FR_ADAPT_CTRL, FR_ADAPT_CTRL_AGC_EN);
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 300; i++) tick(&b);
  CHECK(reg_read(&b, FR_LIVE_AGC) == 255 && receiver(&b)->acc.agc == 65535, "AGC saturates at 255, accumulator %d",
        receiver(&b)->acc.agc);
  free(b.m);

  /* signed accumulators at both ends */
  fr_dp_regs_reset(&active, 8);
  fr_adapt_load(&acc, &active);
  memset(&sample, 0, sizeof sample);
  acc.tap[3] = 32767 - 100;
  acc.h1 = -32768 + 100;
  sample.error_sign = 1;
  sample.input_sign[3] = -1;
  sample.previous_sign = -1;
  sample.decision = 1;
  fr_adapt_land(&acc, &active, &sample, FR_ADAPT_CTRL_TAP_EN(3) | FR_ADAPT_CTRL_H1_EN, 0, 0);
  CHECK(acc.tap[3] == 32767 && acc.h1 == -32768, "signed accumulators saturate: %d %d", acc.tap[3], acc.h1);
  CHECK(active.tap_lo == 0x7F000040 && active.dfe == 0x80, "saturated live values 0x%08x 0x%02x", active.tap_lo,
        active.dfe);
}

/* The model's adaptation is run again here on a second receiver fed the same
 * ADC words. Word n is captured at offset 3 + n and takes the set active
 * after offset n, so the update from word n acts first on word n + 12. */
static int sign_of(int value) {
  return (value > 0) - (value < 0);
}

static int clamp(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static void reference_update(int *acc, fr_fix_set *set, const fr_rx_out *out, int slot, int loop) {
  int d = out->decision[slot];
  int previous = slot ? out->decision[slot - 1] : out->carried;
  int e = sign_of(out->error[slot]);
  int ea = sign_of(out->y[slot] - (int)fr_round((int64_t)set->a * fr_level(previous), 7) - fr_level(d));
  int up = previous >= 2 ? 1 : -1;

  /* accumulators: taps 0..7, h1, a, levels 10..13, AGC; steps 1/4, 1, 1/2, 1, 1/8 */
  for (int k = 0; k < 8; k++) {
    int x = out->input[7 + slot + set->cursor - k];
    if (k == set->cursor || (loop && k == set->cursor - 1)) continue;
    acc[k] = clamp(acc[k] - 64 * e * sign_of(x), -32768, 32767);
  }
  acc[8] = clamp(acc[8] + 256 * e * up, -32768, 32767);
  acc[9] = clamp(acc[9] + 128 * ea * up, -32768, 32767);
  acc[10 + d] = clamp(acc[10 + d] + 256 * sign_of(out->z[slot] - (acc[10 + d] >> 8)), -32768, 32767);
  if (d == 0 || d == 3) acc[14] = clamp(acc[14] - 32 * e * (d == 3 ? 1 : -1), 0, 65535);
}

static void reference_set(fr_fix_set *set, const int *acc, int nrz) {
  for (int k = 0; k < 8; k++) set->tap[k] = acc[k] >> 8;
  set->h1 = acc[8] >> 8;
  set->a = acc[9] >> 8;
  set->thresh[0] = ((acc[10] >> 8) + (acc[11] >> 8)) >> 1;
  set->thresh[1] = nrz ? ((acc[10] >> 8) + (acc[13] >> 8)) >> 1 : ((acc[11] >> 8) + (acc[12] >> 8)) >> 1;
  set->thresh[2] = ((acc[12] >> 8) + (acc[13] >> 8)) >> 1;
  set->agc = acc[14] >> 8;
}

static void test_adapt_stream(void) {
  enum { SYMBOLS = 16, WORDS = 3000, EDGES = WORDS + 3 };
  static int adc[WORDS][SYMBOLS];
  static fr_dp_regs active[EDGES];
  int acc[15];
  int pending[WORDS][15];
  fr_fix_set set;
  fr_fix_rx rx;
  fr_rx_out out;
  int mismatches = 0;
  int moved = 0;
  bench b;

  start(&b, SYMBOLS, 36);
  fr_model_set(b.m, "pulse[0]", 0.8);
  fr_model_set(b.m, "pulse[1]", 5.0);
  fr_model_set(b.m, "pulse[2]", 2.0);
  fr_model_set(b.m, "pulse_main", 1);
  fr_model_set(b.m, "noise_rms", 1.0);
  fr_model_set(b.m, "tx_random", 1);
  reg_write(&b, FR_FFE_CTRL, 0x206);
  reg_write(&b, FR_FFE_TAP_LO, 0x00400000);
  reg_write(&b, FR_AGC, 120);
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET | FR_CTRL_APPLY);
  reg_write(&b, FR_ADAPT_STEP, STEPS(2, 0, 1, 0, 3));
  reg_write(&b, FR_ADAPT_CTRL, 0xFFF);
  reg_write(&b, FR_CTRL, 0);
  for (int offset = 1; offset < EDGES; offset++) {
    tick(&b);
    active[offset] = receiver(&b)->active;
    if (offset >= 3) memcpy(adc[offset - 3], ((fr_model *)b.m)->channel.sample, sizeof adc[0]);
  }
  free(b.m);

  fr_dp_regs_reset(&active[0], 8);
  active[0].ffe_ctrl = 0x206;
  active[0].tap_lo = 0x00400000;
  active[0].agc = 120;
  fr_fix_set_decode(&set, &active[0], 8);
  for (int k = 0; k < 8; k++) acc[k] = set.tap[k] * 256;
  acc[8] = 0;
  acc[9] = 0;
  for (int j = 0; j < 4; j++) acc[10 + j] = fr_level(j) * 256;
  acc[14] = 120 * 256;

  fr_fix_rx_start(&rx, SYMBOLS, 8, 0);
  for (int n = 0; n < WORDS; n++) {
    fr_fix_set expected;
    if (n >= 12) reference_set(&set, pending[n - 12], 0);
    fr_fix_set_decode(&expected, &active[n], 8);
    mismatches += memcmp(&expected, &set, sizeof set) != 0;
    fr_fix_rx_word(&rx, &set, adc[n], &out);
    reference_update(acc, &set, &out, n % SYMBOLS, 0);
    memcpy(pending[n], acc, sizeof acc);
  }
  for (int k = 0; k < 8; k++) moved += set.tap[k] != (k == 2 ? 64 : 0);
  CHECK(mismatches == 0 && moved >= 4 && set.h1 != 0 && set.a != 0 && set.agc != 120,
        "adaptation of every value over %d words matches a second implementation: %d sets differ", WORDS,
        mismatches);
}

/* ----------------------------------------------------------------------------
 * Eye histogram
 * ------------------------------------------------------------------------- */
/* A served bin read takes one wait state, which the bench spends as a plain
 * edge before the transfer lands */
static int hist_read(bench *b, int bin, int *data) {
  if (fr_rx_apb_wait(b->m, 0, FR_HIST(bin))) tick(b);
  return transfer(b, 0, FR_HIST(bin), 0, 0, data);
}

static long hist_sum(bench *b, int *errors, int *outside) {
  static const int nominal[4] = {56, 360, 664, 968};
  long sum = 0;
  int data;

  *errors = 0;
  *outside = 0;
  for (int bin = 0; bin < 1024; bin++) {
    *errors += hist_read(b, bin, &data);
    sum += (uint32_t)data;
    if (data && bin != nominal[bin / 256]) (*outside)++;
  }
  return sum;
}

static void test_hist(void) {
  bench b;
  long run_edge;
  long stop_edge;
  long clear_edge;
  long reset_edge;
  long sum;
  int errors;
  int outside;
  int data;
  int busy_ok = 1;

  /* the clear after reset */
  start(&b, 16, 41);
  CHECK(reg_read(&b, FR_HIST_STATUS) == 1, "BUSY during the clear after reset");
  reg_write(&b, FR_CTRL, 0);
  for (int i = 0; i < 130; i++) tick(&b);
  CHECK(reg_read(&b, FR_HIST_STATUS) == 0, "clear after reset ends");

  /* samples enter at edges with RUN 1 before them */
  run_edge = b.edge;
  reg_write(&b, FR_HIST_CTRL, FR_HIST_CTRL_RUN);
  for (int i = 0; i < 300; i++) tick(&b);
  CHECK(transfer(&b, 0, FR_HIST(3), 0, 0, &data) == 1 && !fr_rx_apb_wait(b.m, 0, FR_HIST(3)),
        "bin read refused while RUN is 1");
  stop_edge = b.edge;
  reg_write(&b, FR_HIST_CTRL, 0);
  CHECK(reg_read(&b, FR_HIST_STATUS) == 1 && reg_read(&b, FR_HIST_STATUS) == 1 && reg_read(&b, FR_HIST_STATUS) == 0,
        "BUSY until the last sample is counted at E+2");
  CHECK(fr_rx_apb_wait(b.m, 0, FR_HIST(56)) && !fr_rx_apb_wait(b.m, 1, FR_HIST(56)) &&
        !fr_rx_apb_wait(b.m, 0, FR_LIVE_AGC), "wait state only for a served bin read");
  CHECK(transfer(&b, 1, FR_HIST(56), 0, 0xF, &data) == 1, "bin write refused");
  sum = hist_sum(&b, &errors, &outside);
  CHECK(errors == 0 && outside == 0 && sum == stop_edge - run_edge,
        "noise-free counts at the nominal bins: %ld of %ld, %d refused, %d outside", sum, stop_edge - run_edge, errors,
        outside);

  /* clear with RUN: starts at E+2, sampling again from C+128 */
  reg_write(&b, FR_HIST_CTRL, FR_HIST_CTRL_RUN);
  for (int i = 0; i < 50; i++) tick(&b);
  clear_edge = b.edge;
  reg_write(&b, FR_HIST_CTRL, FR_HIST_CTRL_RUN | FR_HIST_CTRL_CLEAR);
  for (long edge = clear_edge + 1; edge <= clear_edge + 132; edge++) {
    int expected = edge <= clear_edge + 2 + 127 || edge >= clear_edge + 2 + 129;
    busy_ok &= reg_read(&b, FR_HIST_STATUS) == expected;
  }
  CHECK(busy_ok, "BUSY through the clear and again from the first new sample");
  stop_edge = b.edge;
  reg_write(&b, FR_HIST_CTRL, 0);
  for (int i = 0; i < 3; i++) tick(&b);
  sum = hist_sum(&b, &errors, &outside);
  CHECK(errors == 0 && sum == stop_edge - (clear_edge + 2 + 128) + 1, "counts after the clear: %ld, expected %ld", sum,
        stop_edge - (clear_edge + 2 + 128) + 1);

  /* a datapath reset keeps the samples that have entered */
  reg_write(&b, FR_HIST_CTRL, FR_HIST_CTRL_CLEAR);
  for (int i = 0; i < 135; i++) tick(&b);
  run_edge = b.edge;
  reg_write(&b, FR_HIST_CTRL, FR_HIST_CTRL_RUN);
  for (int i = 0; i < 40; i++) tick(&b);
  reset_edge = b.edge;
  reg_write(&b, FR_CTRL, FR_CTRL_DP_RESET);
  reg_write(&b, FR_HIST_CTRL, 0);
  for (int i = 0; i < 3; i++) tick(&b);
  CHECK(reg_read(&b, FR_HIST_STATUS) == 0, "no sample in flight after a datapath reset");
  sum = hist_sum(&b, &errors, &outside);
  CHECK(errors == 0 && sum == reset_edge - run_edge, "counts through a datapath reset: %ld, expected %ld", sum,
        reset_edge - run_edge);

  /* saturation */
  receiver(&b)->hist.bin[664] = 0xFFFFFFFEu;
  reg_write(&b, FR_CTRL, 0);
  reg_write(&b, FR_HIST_CTRL, FR_HIST_CTRL_RUN);
  for (int i = 0; i < 60; i++) tick(&b);
  reg_write(&b, FR_HIST_CTRL, 0);
  for (int i = 0; i < 3; i++) tick(&b);
  hist_read(&b, 664, &data);
  CHECK((uint32_t)data == 0xFFFFFFFFu, "bin saturates at 2^32 - 1: 0x%08x", data);

  /* rst_n */
  for (int i = 0; i < 3; i++) {
    fr_afe_step(b.m, 0);
    fr_rx_reset(b.m);
    finish_edge(&b);
  }
  for (int i = 0; i < 130; i++) tick(&b);
  CHECK(hist_read(&b, 664, &data) == 0 && data == 0, "rst_n clears the bins");
  free(b.m);
}

int main(void) {
  test_numeric();
  test_mlse_branch();
  test_mlse_reference();
  test_mlse_nrz();
  test_mlse_clean();
  test_mlse_ties();
  test_mlse_double();
  test_channel();
  test_registers();
  test_timing();
  test_links();
  test_mlse_links();
  test_mlse_switch();
  test_mlse_coded_switch();
  test_mlse_noise();
  test_mlse_stream();
  test_loop();
  test_detector();
  test_slip_stage();
  test_slip_timing();
  test_ramps();
  test_loop_latency();
  test_cdr_reset();
  test_adapt_apply();
  test_adapt_timing();
  test_adapt_cursor();
  test_adapt_levels();
  test_adapt_saturation();
  test_adapt_stream();
  test_hist();
  printf("%s\n", failed ? "FAIL" : "PASS");
  printf("fr_target_selftest: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
