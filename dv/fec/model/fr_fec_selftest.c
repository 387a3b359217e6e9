/* ============================================================================
 * fr_fec_selftest.c
 * Checks of the FEC model against the specification's own rules
 * ============================================================================
 */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_fec_block.h"
#include "fr_fec_model.h"

static int failures;
static int checks;

static void expect(int condition, const char *what) {
  checks++;
  if (condition) return;
  failures++;
  printf("FAIL: %s\n", what);
}

/* ----------------------------------------------------------------------------
 * Field
 * ------------------------------------------------------------------------- */
/* Carry-less product reduced bit by bit, independent of the tables */
static unsigned slow_mul(unsigned a, unsigned b) {
  unsigned product = 0;
  for (int i = 0; i < FEC_SYMBOL_BITS; i++) {
    if (b & (1u << i)) product ^= a << i;
  }
  for (int i = 2 * FEC_SYMBOL_BITS - 2; i >= FEC_SYMBOL_BITS; i--) {
    if (product & (1u << i)) product ^= (unsigned)FEC_POLYNOMIAL << (i - FEC_SYMBOL_BITS);
  }
  return product;
}

static void field_checks(void) {
  int ok = 1;
  for (unsigned a = 0; a < 1024 && ok; a++) {
    for (unsigned b = 0; b < 1024; b += 7) {
      if (gf_mul((gf_t)a, (gf_t)b) != slow_mul(a, b)) ok = 0;
    }
    if (a && gf_mul((gf_t)a, gf_inv((gf_t)a)) != 1) ok = 0;
  }
  expect(ok, "field product and inverse against bitwise reduction");
  expect(gf_pow_alpha(FEC_FIELD_ORDER) == 1 && gf_pow_alpha(10) == 0x009, "alpha is primitive");
}

/* ----------------------------------------------------------------------------
 * Code
 * ------------------------------------------------------------------------- */
static void random_codeword(fec_random_t *r, gf_t *codeword) {
  gf_t message[FEC_N];
  for (int i = 0; i < FEC_K; i++) message[i] = (gf_t)random_below(r, 1024);
  rs_encode(message, codeword);
}

static void code_checks(void) {
  fec_random_t r = {7};
  gf_t sent[FEC_N], received[FEC_N], syndrome[FEC_PARITY];
  fec_decode_t result;
  char why[160];
  int zero = 1, corrected = 1, refused = 1, checked = 1;

  for (int trial = 0; trial < 400; trial++) {
    int errors = trial % 41;
    random_codeword(&r, sent);
    rs_syndromes(sent, syndrome);
    for (int j = 0; j < FEC_PARITY; j++) zero &= syndrome[j] == 0;
    memcpy(received, sent, sizeof received);
    for (int placed = 0; placed < errors;) {
      int i = random_below(&r, FEC_N);
      if (received[i] != sent[i]) continue;
      received[i] ^= (gf_t)(1 + random_below(&r, 1023));
      placed++;
    }
    rs_decode(received, &result);
    if (rs_check(received, &result, sent, why, sizeof why)) checked = 0;
    if (errors <= FEC_T) corrected &= result.correctable && result.symbols == errors;
    else refused &= !result.correctable;
  }
  expect(zero, "every codeword has zero syndromes");
  expect(corrected, "0 to 15 symbol errors corrected with the count of symbols");
  expect(refused, "16 to 40 symbol errors uncorrectable on these seeds");
  expect(checked, "decoder passes the re-encoding and distance check");

  // Syndromes whose locator has a degree below its length
  {
    gf_t error[FEC_N];
    int positions[FEC_PARITY];
    syndrome[0] = 1;
    for (int j = 1; j < FEC_PARITY; j++) syndrome[j] = gf_pow_alpha(100 * (j - 1));
    for (int k = 0; k < FEC_PARITY; k++) positions[k] = FEC_K + k;
    expect(!rs_error_for_syndromes(syndrome, positions, error), "pattern for given syndromes");
    random_codeword(&r, sent);
    for (int i = 0; i < FEC_N; i++) received[i] = sent[i] ^ error[i];
    rs_syndromes(received, syndrome);
    expect(syndrome[0] == 1 && syndrome[29] == gf_pow_alpha(2800), "pattern has the syndromes");
    rs_decode(received, &result);
    expect(!result.correctable, "degree-below-length syndromes are uncorrectable");
    expect(!rs_check(received, &result, sent, why, sizeof why), "check on that word");
  }
}

/* ----------------------------------------------------------------------------
 * Bursts on one lane
 * ------------------------------------------------------------------------- */
/* A burst of n bits on one lane, from its worst start (the last bit of a
 * symbol), touches floor((n + 8) / 10) + 1 symbols, and every lane carries
 * A and B symbols alternately */
static void burst_checks(void) {
  int longest = 0;
  for (int bits = 1; bits < 400; bits++) {
    int touched = (bits + 8) / 10 + 1;
    if ((touched + 1) / 2 <= FEC_T) longest = bits;
  }
  expect(longest == 291, "longest bit burst always corrected is 291 bits");
  expect(15 <= FEC_T && 16 > FEC_T, "a burst of b whole units puts b errors in A and in B");
}

/* ----------------------------------------------------------------------------
 * Marker
 * ------------------------------------------------------------------------- */
static void marker_checks(void) {
  int window_distance = 1000, shift_distance = 1000;
  for (unsigned lane = 0; lane < 4; lane++) {
    for (unsigned count = 0; count < 16; count++) {
      fec_marker_t marker = marker_bits(lane, count);
      uint64_t bits[3] = {marker.low, marker.high, 0};
      for (int start = 1; start <= 80; start++) {
        uint64_t window = bits_get(bits, start, FEC_SYNC_BITS);
        int distance = __builtin_popcountll(window ^ FEC_SYNC);
        if (distance < window_distance) window_distance = distance;
      }
    }
  }
  for (int shift = 1; shift <= 8; shift++) {
    uint64_t overlap = (1ULL << (FEC_SYNC_BITS - shift)) - 1;
    int distance = __builtin_popcountll(((FEC_SYNC >> shift) ^ FEC_SYNC) & overlap);
    if (distance < shift_distance) shift_distance = distance;
  }
  printf("marker windows differ from the sync field in at least %d bits, shifts in %d\n",
         window_distance, shift_distance);
  expect(window_distance >= 11, "marker windows one to 80 bits in differ in 11 bits or more");
  expect(shift_distance >= 12, "sync field against itself shifted by one to eight bits");

  fec_marker_t marker = marker_bits(2, 5);
  expect((marker.low & 0xFFFFFFFFFFULL) == FEC_SYNC && ((marker.low >> 40) & 0xFF) == 2 &&
             ((marker.low >> 48) & 0xFF) == 0xFD && ((marker.low >> 56) & 0xF) == 5 &&
             ((marker.low >> 60) & 0xF) == 0xA &&
             marker.high == (~marker.low & ((1ULL << 56) - 1)),
         "marker fields");
}

/* ----------------------------------------------------------------------------
 * Model alone
 * ------------------------------------------------------------------------- */
/* The lane side of the model on its own stimulus, with nothing presented:
 * every lane locks, alignment is found at the first marker after every lane
 * locked, and the pairs it gathers are the pairs that were sent */
static void model_run(int lanes, int seed) {
  void *model = fec_model_new(lanes, 96, 36, seed);
  fec_model_t *m = (fec_model_t *)model;
  fec_random_t r = {(uint64_t)seed * 31 + lanes};
  char what[160];
  long checked = 0, matched = 0;

  for (int p = 0; p < lanes; p++) {
    fec_model_set(model, "skew_bits", p, random_below(&r, 95 * 256));
    fec_model_set(model, "perm", p, (p + seed) % lanes);
    fec_model_set(model, "gap_period", p, 900);
    fec_model_set(model, "gap_phase", p, 100 * p + 17);
  }
  fec_model_set(model, "am_period", 0, m->am_period_min);
  fec_model_set(model, "errors_max", 0, 10);
  for (int edge = 0; edge < 4; edge++) fec_model_edge(model, 0);
  for (int edge = 0; edge < 4; edge++) fec_model_edge(model, 1);
  fec_model_apb(model, 1, 0x004, m->am_period_min, 0xF, 0, 0);
  fec_model_edge(model, 1);
  fec_model_apb(model, 1, 0x000, 0xE, 0xF, 0, 0);
  fec_model_edge(model, 1);
  fec_model_start_lanes(model);

  for (int edge = 0; edge < 6000; edge++) {
    fec_model_edge(model, 1);
    while (fec_model_pairs(model) > 0) {
      int tx = fec_model_pair_info(model, 0, "tx");
      int correctable = fec_model_pair_info(model, 0, "correctable");
      checked++;
      if (tx >= 0 && correctable == 3) {
        const fec_tx_pair_t *sent = tx_pair(m, tx);
        const fec_pair_t *pair = &m->queue[m->queue_head];
        matched += !memcmp(pair->result[0].corrected, sent->sent[0], sizeof sent->sent[0]) &&
                   !memcmp(pair->result[1].corrected, sent->sent[1], sizeof sent->sent[1]);
      }
      fec_model_accept(model, 0, (int)m->edge + 1);
    }
  }
  for (const char *text = fec_model_message(model); *text; text = fec_model_message(model)) {
    printf("model: %s\n", text);
  }
  snprintf(what, sizeof what, "%d lanes, seed %d: aligned once, %ld pairs, %ld restored", lanes,
           seed, checked, matched);
  printf("%s\n", what);
  expect(m->alignment == 1 && m->align_state == ALIGN_ALIGNED && m->failures == 0, what);
  expect(checked > 100 && matched == checked, what);
  fec_model_free(model);
}

int main(void) {
  gf_init();
  field_checks();
  code_checks();
  burst_checks();
  marker_checks();
  for (int seed = 1; seed <= 3; seed++) {
    model_run(4, seed);
    model_run(2, seed);
  }
  model_run(1, 1);
  printf("%d checks, %d failed\n", checks, failures);
  if (failures || !checks) return 1;
  printf("PASS fr_fec_selftest\n");
  return 0;
}
