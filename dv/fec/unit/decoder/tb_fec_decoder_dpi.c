/* ============================================================================
 * tb_fec_decoder_dpi.c
 * Reference calls of the decoder unit testbench
 * ============================================================================
 */
#include "fr_fec_ref.h"

#include <stdint.h>
#include <string.h>

/* ----------------------------------------------------------------------------
 * Stimulus kinds, the same numbers as the testbench's kind_e
 * ------------------------------------------------------------------------- */
enum {
  KIND_RANDOM,
  KIND_PARITY,
  KIND_ENDS,
  KIND_WORD_ENDS,
  KIND_BURST,
  KIND_BURST_FULL,
  KIND_ONE_ROOT,
  KIND_GEOMETRIC,
  KIND_S0_CHANGED,
  KIND_OUTSIDE
};

enum { FILL_RANDOM, FILL_ZERO, FILL_ONES };

#define SLOTS 64

typedef struct {
  fr_gf         received[FR_FEC_N];
  fr_gf         injected[FR_FEC_N];
  fr_gf         syndrome[FR_FEC_PARITY];
  int           injected_count;
  fr_fec_result result;
} codeword_t;

static codeword_t store[SLOTS][2];
static uint64_t   state = 1;
static int        staged_lambda[FR_FEC_T + 1];

/* ----------------------------------------------------------------------------
 * Random numbers
 * ------------------------------------------------------------------------- */
static uint64_t next(void) {
  uint64_t z = (state += 0x9e3779b97f4a7c15ULL);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
  return z ^ (z >> 31);
}

void fr_fec_tb_seed(int seed) {
  state = 0x5eed0000ULL + (uint64_t)(uint32_t)seed;
  for (int i = 0; i < 4; i++) next();
}

int fr_fec_tb_random(int range) {
  if (range <= 1) return 0;
  return (int)(next() % (uint64_t)range);
}

static fr_gf random_nonzero(void) { return (fr_gf)(1 + fr_fec_tb_random(FR_FEC_ORDER)); }

/* ----------------------------------------------------------------------------
 * Error patterns
 * ------------------------------------------------------------------------- */
/* Marks count distinct positions of [first, first + span) */
static void pick_positions(int *chosen, int count, int first, int span, fr_gf *pattern, int full) {
  int placed = 0;
  while (placed < count && placed < span) {
    int position = first + fr_fec_tb_random(span);
    if (chosen[position]) continue;
    chosen[position] = 1;
    pattern[position] = full ? (fr_gf)(FR_FEC_FIELD_SIZE - 1) : random_nonzero();
    placed++;
  }
}

static void syndromes_of_locators(const int *exponent, const fr_gf *value, int count,
                                  fr_gf syndrome[FR_FEC_PARITY]) {
  for (int j = 0; j < FR_FEC_PARITY; j++) {
    fr_gf sum = 0;
    for (int k = 0; k < count; k++) sum ^= fr_fec_gf_mul(value[k], fr_fec_gf_alpha(exponent[k] * j));
    syndrome[j] = sum;
  }
}

/* Directed syndromes, then the parity pattern that carries them */
static int directed(int kind, int count, fr_gf syndrome[FR_FEC_PARITY]) {
  int   exponent[FR_FEC_PARITY];
  fr_gf value[FR_FEC_PARITY];

  /* S_0 = 1 and S_j = alpha^(100 (j - 1)) leave a locator of degree 1 with
   * L = 2, one root at symbol 443 and no codeword within 15 */
  if (kind == KIND_ONE_ROOT) {
    syndrome[0] = 1;
    for (int j = 1; j < FR_FEC_PARITY; j++) syndrome[j] = fr_fec_gf_alpha(100 * (j - 1));
    return 0;
  }

  if (kind == KIND_GEOMETRIC) {
    fr_gf first = random_nonzero();
    fr_gf scale = random_nonzero();
    int   step = fr_fec_tb_random(FR_FEC_ORDER);
    /* A single error would have S_0 = scale / alpha^step */
    while (first == fr_fec_gf_mul(scale, fr_fec_gf_alpha(-step))) first = random_nonzero();
    syndrome[0] = first;
    for (int j = 1; j < FR_FEC_PARITY; j++) syndrome[j] = fr_fec_gf_mul(scale, fr_fec_gf_alpha(step * (j - 1)));
    return 0;
  }

  /* One error fewer with S_0 changed keeps L within 15 */
  if (count < 1) count = 1;
  if (count > FR_FEC_T) count = FR_FEC_T;
  if (kind == KIND_S0_CHANGED && count > FR_FEC_T - 1) count = FR_FEC_T - 1;
  for (int k = 0; k < count; k++) {
    int repeat;
    do {
      /* Locators beyond the 544 positions belong to the unshortened code */
      if (kind == KIND_OUTSIDE && k == 0) {
        exponent[k] = FR_FEC_N + fr_fec_tb_random(FR_FEC_ORDER - FR_FEC_N);
      } else if (kind == KIND_OUTSIDE && fr_fec_tb_random(2)) {
        exponent[k] = fr_fec_tb_random(FR_FEC_ORDER);
      } else {
        exponent[k] = fr_fec_tb_random(FR_FEC_N);
      }
      repeat = 0;
      for (int m = 0; m < k; m++) repeat |= exponent[m] == exponent[k];
    } while (repeat);
    value[k] = random_nonzero();
  }
  syndromes_of_locators(exponent, value, count, syndrome);
  if (kind == KIND_S0_CHANGED) syndrome[0] ^= random_nonzero();
  return 0;
}

/* ----------------------------------------------------------------------------
 * One codeword of a pair
 * ------------------------------------------------------------------------- */
/* Returns 0, or -1 when the reference disagrees with the injected errors */
int fr_fec_tb_make(int slot, int codeword, int kind, int count, int position, int fill, int units) {
  codeword_t *word = &store[slot % SLOTS][codeword & 1];
  fr_gf       message[FR_FEC_K];
  fr_gf       clean[FR_FEC_N];
  int         chosen[FR_FEC_N];

  fr_fec_gf_init();
  memset(word, 0, sizeof *word);
  memset(chosen, 0, sizeof chosen);
  for (int i = 0; i < FR_FEC_K; i++) {
    message[i] = fill == FILL_ZERO ? 0 : fill == FILL_ONES ? FR_FEC_FIELD_SIZE - 1 : (fr_gf)fr_fec_tb_random(FR_FEC_FIELD_SIZE);
  }
  fr_fec_encode(message, clean);

  if (kind == KIND_ONE_ROOT || kind == KIND_GEOMETRIC || kind == KIND_S0_CHANGED || kind == KIND_OUTSIDE) {
    fr_gf target[FR_FEC_PARITY];
    directed(kind, count, target);
    if (fr_fec_word_for_syndromes(target, clean, word->received) != 0) return -1;
    fr_fec_syndromes(word->received, word->syndrome);
    if (memcmp(target, word->syndrome, sizeof target) != 0) return -1;
    word->injected_count = -1;
    return fr_fec_decode(word->syndrome, &word->result);
  }

  if (count > FR_FEC_N) count = FR_FEC_N;
  switch (kind) {
    case KIND_PARITY:
      pick_positions(chosen, count, FR_FEC_K, FR_FEC_PARITY, word->injected, 0);
      break;
    case KIND_ENDS:
      chosen[0] = 1;
      chosen[FR_FEC_N - 1] = 1;
      word->injected[0] = random_nonzero();
      word->injected[FR_FEC_N - 1] = random_nonzero();
      pick_positions(chosen, count - 2, 0, FR_FEC_N, word->injected, 0);
      break;
    case KIND_WORD_ENDS: {
      int words = FR_FEC_N / units;
      int placed = 0;
      while (placed < count && placed < 2 * words) {
        int word_index = fr_fec_tb_random(words);
        int at = word_index * units + (fr_fec_tb_random(2) ? units - 1 : 0);
        if (chosen[at]) continue;
        chosen[at] = 1;
        word->injected[at] = random_nonzero();
        placed++;
      }
      break;
    }
    case KIND_BURST:
    case KIND_BURST_FULL: {
      int first = position >= 0 ? position : fr_fec_tb_random(FR_FEC_N - count + 1);
      if (first + count > FR_FEC_N) first = FR_FEC_N - count;
      for (int i = first; i < first + count; i++) {
        chosen[i] = 1;
        word->injected[i] = kind == KIND_BURST_FULL ? FR_FEC_FIELD_SIZE - 1 : random_nonzero();
      }
      break;
    }
    default:
      pick_positions(chosen, count, 0, FR_FEC_N, word->injected, 0);
      break;
  }

  for (int i = 0; i < FR_FEC_N; i++) {
    word->received[i] = clean[i] ^ word->injected[i];
    word->injected_count += word->injected[i] != 0;
  }
  fr_fec_syndromes(word->received, word->syndrome);
  if (fr_fec_decode(word->syndrome, &word->result) != 0) return -1;

  /* Within the correction radius the code gives back the injected errors */
  if (word->injected_count <= FR_FEC_T) {
    if (!word->result.correctable || word->result.symbols != word->injected_count) return -1;
    if (memcmp(word->result.error, word->injected, sizeof word->injected) != 0) return -1;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Results
 * ------------------------------------------------------------------------- */
static codeword_t *find(int slot, int codeword) { return &store[slot % SLOTS][codeword & 1]; }

int fr_fec_tb_received(int slot, int codeword, int position) { return find(slot, codeword)->received[position]; }
int fr_fec_tb_error(int slot, int codeword, int position) { return find(slot, codeword)->result.error[position]; }
int fr_fec_tb_syndrome(int slot, int codeword, int j) { return find(slot, codeword)->syndrome[j]; }
int fr_fec_tb_injected(int slot, int codeword) { return find(slot, codeword)->injected_count; }
int fr_fec_tb_nonzero(int slot, int codeword) { return find(slot, codeword)->result.nonzero; }
int fr_fec_tb_length(int slot, int codeword) { return find(slot, codeword)->result.length; }
int fr_fec_tb_degree(int slot, int codeword) { return find(slot, codeword)->result.degree; }
int fr_fec_tb_roots(int slot, int codeword) { return find(slot, codeword)->result.roots; }
int fr_fec_tb_correctable(int slot, int codeword) { return find(slot, codeword)->result.correctable; }
int fr_fec_tb_symbols(int slot, int codeword) { return find(slot, codeword)->result.symbols; }

/* ----------------------------------------------------------------------------
 * Locator up to a scale
 * ------------------------------------------------------------------------- */
void fr_fec_tb_lambda_put(int index, int value) {
  if (index >= 0 && index <= FR_FEC_T) staged_lambda[index] = value;
}

/* 1 when the staged locator is a nonzero multiple of the textbook one. The
 * scale is taken from the constant term, which is 1 in the textbook form. */
int fr_fec_tb_lambda_scaled(int slot, int codeword) {
  const fr_fec_result *result = &find(slot, codeword)->result;
  fr_gf                scale = (fr_gf)staged_lambda[0];

  if (result->degree > FR_FEC_T || scale == 0) return 0;
  for (int i = 0; i <= FR_FEC_T; i++) {
    if ((fr_gf)staged_lambda[i] != fr_fec_gf_mul(scale, result->lambda[i])) return 0;
  }
  return 1;
}

/* ----------------------------------------------------------------------------
 * Self test of the reference
 * ------------------------------------------------------------------------- */
/* Returns the number of failed checks */
int fr_fec_tb_selftest(void) {
  fr_gf    message[FR_FEC_K];
  fr_gf    clean[FR_FEC_N];
  fr_gf    word[FR_FEC_N];
  fr_gf    syndrome[FR_FEC_PARITY];
  fr_gf    target[FR_FEC_PARITY];
  uint64_t kept = state;
  int      failures = 0;

  fr_fec_gf_init();

  /* Field, alpha^10 = alpha^3 + 1 and alpha^1023 = 1 */
  failures += fr_fec_gf_alpha(10) != 0x009;
  failures += fr_fec_gf_alpha(FR_FEC_ORDER) != 1;
  for (int a = 1; a < FR_FEC_FIELD_SIZE; a++) failures += fr_fec_gf_mul((fr_gf)a, fr_fec_gf_inverse((fr_gf)a)) != 1;

  /* Encoder, every codeword has zero syndromes */
  for (int trial = 0; trial < 8; trial++) {
    for (int i = 0; i < FR_FEC_K; i++) message[i] = (fr_gf)fr_fec_tb_random(FR_FEC_FIELD_SIZE);
    fr_fec_encode(message, clean);
    fr_fec_syndromes(clean, syndrome);
    for (int j = 0; j < FR_FEC_PARITY; j++) failures += syndrome[j] != 0;
  }

  /* A single error at symbol 0 gives S_j = e alpha^(543 j) */
  memset(word, 0, sizeof word);
  word[0] = 5;
  fr_fec_syndromes(word, syndrome);
  for (int j = 0; j < FR_FEC_PARITY; j++) failures += syndrome[j] != fr_fec_gf_mul(5, fr_fec_gf_alpha(543 * j));

  /* The one-root syndromes give L = 2 and a locator of degree 1 */
  {
    fr_fec_result result;
    directed(KIND_ONE_ROOT, 0, target);
    failures += fr_fec_decode(target, &result) != 0;
    failures += result.length != 2 || result.degree != 1 || result.correctable;
    failures += result.lambda[1] != fr_fec_gf_alpha(100);
  }

  /* Received word for random syndromes */
  for (int trial = 0; trial < 4; trial++) {
    for (int j = 0; j < FR_FEC_PARITY; j++) target[j] = (fr_gf)fr_fec_tb_random(FR_FEC_FIELD_SIZE);
    failures += fr_fec_word_for_syndromes(target, clean, word) != 0;
    fr_fec_syndromes(word, syndrome);
    failures += memcmp(target, syndrome, sizeof target) != 0;
  }

  /* Every count up to 15 corrects back to the codeword */
  for (int count = 0; count <= FR_FEC_T; count++) failures += fr_fec_tb_make(0, 0, KIND_RANDOM, count, -1, FILL_RANDOM, 68) != 0;

  state = kept;
  return failures;
}
