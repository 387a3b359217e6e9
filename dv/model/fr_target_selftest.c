/* ============================================================================
 * fr_target_selftest.c
 * Corner values and end-to-end checks of the C model
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <string.h>

#include "fr_core.h"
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
  };
  static const int unmapped[] = {0x058, 0x05C, 0x064, 0x074, 0x09C, 0x100, 0x1000, 0x1FFC};
  static const int read_only[] = {FR_ID, FR_PARAM, FR_STATUS, FR_CNT_WORDS, FR_CNT_PRBS_BITS_HI};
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
  CHECK(reg_write(&b, FR_MODE, 0xFF) == 0 && reg_read(&b, FR_MODE) == 0xD, "MODE reserved bits");
  CHECK(reg_write(&b, FR_FFE_CTRL, -1) == 0 && reg_read(&b, FR_FFE_CTRL) == 0x70F, "FFE_CTRL reserved bits");
  CHECK(reg_write(&b, FR_PRBS_CTRL, -1) == 0 && reg_read(&b, FR_PRBS_CTRL) == 0xFF01FF, "PRBS_CTRL command reads 0");
  CHECK(reg_write(&b, FR_CTRL, 3) == 0 && reg_read(&b, FR_CTRL) == 1, "APPLY reads 0");
  CHECK(transfer(&b, 1, FR_CTRL, 0, 0x0, &data) == 0 && reg_read(&b, FR_CTRL) == 1, "CTRL without strobe");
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

  while (b.edge < release + 20) {
    tick(&b);
    if (first_valid < 0 && fr_rx_valid(b.m)) first_valid = b.edge - 1;
  }
  CHECK(first_valid == release + FR_RELEASE_LATENCY + FR_RX_LATENCY, "first valid at E+9, seen at E+%ld",
        first_valid - release);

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
  CHECK(words == snapshot_edge - 5 - (release + 9) + 1, "snapshot words %d", words);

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
  for (int i = 0; i < 20; i++) tick(&b);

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

int main(void) {
  test_numeric();
  test_channel();
  test_registers();
  test_timing();
  test_links();
  printf("%s\n", failed ? "FAIL" : "PASS");
  printf("fr_target_selftest: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
