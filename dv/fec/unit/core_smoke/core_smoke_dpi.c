/* ============================================================================
 * core_smoke_dpi.c
 * RS(544,514) encoder and checks of the decoder core bench
 * ============================================================================
 */
#include <stdint.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#define FIELD_BITS 10
#define ORDER 1023
#define POLYNOMIAL 0x409
#define CODE_N 544
#define CODE_K 514
#define PARITY 30

static int power[2 * ORDER];
static int logarithm[ORDER + 1];
static int generator[PARITY + 1];
static uint64_t state = 1;

static int received[CODE_N];
static int injected[CODE_N];
static int expected[CODE_N];

/* ----------------------------------------------------------------------------
 * Field and generator
 * ------------------------------------------------------------------------- */
static int multiply(int a, int b) {
  if (a == 0 || b == 0) return 0;
  return power[logarithm[a] + logarithm[b]];
}

static int inverse(int a) { return power[(ORDER - logarithm[a]) % ORDER]; }

static int alpha(int n) {
  n %= ORDER;
  if (n < 0) n += ORDER;
  return power[n];
}

static void tables(void) {
  int value = 1;
  for (int n = 0; n < ORDER; n++) {
    power[n] = value;
    power[n + ORDER] = value;
    logarithm[value] = n;
    value <<= 1;
    if (value >> FIELD_BITS) value ^= POLYNOMIAL;
  }

  /* Product of (x + alpha^j), j = 0..29, coefficient i of x^i */
  memset(generator, 0, sizeof generator);
  generator[0] = 1;
  for (int j = 0; j < PARITY; j++) {
    for (int i = j + 1; i > 0; i--) {
      generator[i] = generator[i - 1] ^ multiply(generator[i], alpha(j));
    }
    generator[0] = multiply(generator[0], alpha(j));
  }
}

/* xorshift64* */
static uint32_t next_random(void) {
  state ^= state >> 12;
  state ^= state << 25;
  state ^= state >> 27;
  return (uint32_t)((state * 0x2545f4914f6cdd1dULL) >> 32);
}

static int random_below(int limit) { return (int)(next_random() % (uint32_t)limit); }

/* ----------------------------------------------------------------------------
 * Code
 * ------------------------------------------------------------------------- */
/* Symbol 0 is the coefficient of x^543 and symbols 514..543 the parity */
static void encode(int *word) {
  int remainder[PARITY];
  memset(remainder, 0, sizeof remainder);
  for (int k = 0; k < CODE_K; k++) {
    int feedback = word[k] ^ remainder[PARITY - 1];
    for (int i = PARITY - 1; i > 0; i--) {
      remainder[i] = remainder[i - 1] ^ multiply(feedback, generator[i]);
    }
    remainder[0] = multiply(feedback, generator[0]);
  }
  for (int i = 0; i < PARITY; i++) word[CODE_K + i] = remainder[PARITY - 1 - i];
}

static void syndromes(const int *word, int *syndrome) {
  for (int j = 0; j < PARITY; j++) {
    int sum = 0;
    for (int k = 0; k < CODE_N; k++) sum ^= multiply(word[k], alpha(j * (CODE_N - 1 - k)));
    syndrome[j] = sum;
  }
}

static void random_codeword(int *word) {
  for (int k = 0; k < CODE_K; k++) word[k] = random_below(ORDER + 1);
  encode(word);
}

/* ----------------------------------------------------------------------------
 * Calls of the bench
 * ------------------------------------------------------------------------- */
void smoke_seed(int seed) {
  tables();
  state = 0x9e3779b97f4a7c15ULL ^ (uint64_t)(uint32_t)seed;
  for (int n = 0; n < 8; n++) next_random();
}

/* A codeword with errors of random nonzero value at distinct places */
void smoke_case_random(int errors) {
  random_codeword(received);
  memset(injected, 0, sizeof injected);
  for (int placed = 0; placed < errors;) {
    int k = random_below(CODE_N);
    if (injected[k] != 0) continue;
    injected[k] = 1 + random_below(ORDER);
    received[k] ^= injected[k];
    placed++;
  }
  memcpy(expected, injected, sizeof expected);
}

/* Errors of random nonzero value at the given places */
void smoke_case_places(const int *places, int count) {
  random_codeword(received);
  memset(injected, 0, sizeof injected);
  for (int n = 0; n < count; n++) {
    injected[places[n]] = 1 + random_below(ORDER);
    received[places[n]] ^= injected[places[n]];
  }
  memcpy(expected, injected, sizeof expected);
}

/* T + 1 errors that take the word within T of another codeword. The
 * generator times x^shift is a codeword of weight 31, and 16 of its symbols
 * are added, so the nearest codeword lies 15 symbols away, at the others. */
void smoke_case_neighbour(void) {
  int shift = random_below(CODE_K);
  int chosen[PARITY + 1];
  memset(chosen, 0, sizeof chosen);
  for (int placed = 0; placed < PARITY / 2 + 1;) {
    int i = random_below(PARITY + 1);
    if (chosen[i]) continue;
    chosen[i] = 1;
    placed++;
  }

  random_codeword(received);
  memset(injected, 0, sizeof injected);
  memset(expected, 0, sizeof expected);
  for (int i = 0; i <= PARITY; i++) {
    int k = CODE_N - 1 - shift - i;
    if (chosen[i]) {
      injected[k] = generator[i];
      received[k] ^= generator[i];
    } else {
      expected[k] = generator[i];
    }
  }
}

/* A codeword plus a pattern on the parity symbols whose syndromes are the
 * targets. Symbol 543 - p is the coefficient of x^p, so the pattern solves
 * sum_p e_p alpha^(jp) = target_j by elimination. */
static void case_syndromes(const int *target) {
  int matrix[PARITY][PARITY + 1];
  for (int j = 0; j < PARITY; j++) {
    for (int p = 0; p < PARITY; p++) matrix[j][p] = alpha(j * p);
    matrix[j][PARITY] = target[j];
  }
  for (int column = 0; column < PARITY; column++) {
    int pivot = column;
    while (matrix[pivot][column] == 0) pivot++;
    if (pivot != column) {
      for (int c = 0; c <= PARITY; c++) {
        int held = matrix[pivot][c];
        matrix[pivot][c] = matrix[column][c];
        matrix[column][c] = held;
      }
    }
    int scale = inverse(matrix[column][column]);
    for (int c = 0; c <= PARITY; c++) matrix[column][c] = multiply(matrix[column][c], scale);
    for (int row = 0; row < PARITY; row++) {
      int factor = matrix[row][column];
      if (row == column || factor == 0) continue;
      for (int c = 0; c <= PARITY; c++) matrix[row][c] ^= multiply(factor, matrix[column][c]);
    }
  }

  random_codeword(received);
  memset(injected, 0, sizeof injected);
  memset(expected, 0, sizeof expected);
  for (int p = 0; p < PARITY; p++) {
    injected[CODE_N - 1 - p] = matrix[p][PARITY];
    received[CODE_N - 1 - p] ^= matrix[p][PARITY];
  }
}

/* The syndromes of review case F1: S0 = 1, Sj = alpha^(100(j-1)) */
void smoke_case_short_lambda(void) {
  int target[PARITY];
  target[0] = 1;
  for (int j = 1; j < PARITY; j++) target[j] = alpha(100 * (j - 1));
  case_syndromes(target);
}

int smoke_received(int k) { return received[k]; }

int smoke_expected(int k) { return expected[k]; }

/* A random integer from 0 to limit - 1 */
int smoke_random(int limit) { return random_below(limit); }

/* 1 when every syndrome of the word is zero */
int smoke_is_codeword(const int *word) {
  int syndrome[PARITY];
  syndromes(word, syndrome);
  for (int j = 0; j < PARITY; j++) {
    if (syndrome[j] != 0) return 0;
  }
  return 1;
}

/* 1 when the encoder's own output passes the syndrome check, and a word with
 * one symbol changed fails it */
int smoke_self_check(void) {
  int word[CODE_N];
  random_codeword(word);
  if (!smoke_is_codeword(word)) return 0;
  word[random_below(CODE_N)] ^= 1 + random_below(ORDER);
  return !smoke_is_codeword(word);
}

#ifdef __cplusplus
}
#endif
