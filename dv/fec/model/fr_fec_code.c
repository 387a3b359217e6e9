/* ============================================================================
 * fr_fec_code.c
 * GF(2^10) arithmetic, RS(544,514) encoder, decoder and checks
 * ============================================================================
 */
#include <stdio.h>
#include <string.h>

#include "fr_fec_core.h"

/* ----------------------------------------------------------------------------
 * GF(2^10)
 * ------------------------------------------------------------------------- */
static gf_t exp_table[2 * FEC_FIELD_ORDER];
static int log_table[FEC_FIELD_ORDER + 1];
static gf_t generator[FEC_PARITY + 1];
static int generator_log[FEC_PARITY + 1];
static int ready;

/* Product with a factor given by its logarithm, 0 <= factor_log < 1023 */
static inline gf_t mul_log(gf_t a, int factor_log) {
  return a ? exp_table[log_table[a] + factor_log] : 0;
}

static void generator_init(void) {
  memset(generator, 0, sizeof generator);
  generator[0] = 1;
  for (int i = 0; i < FEC_PARITY; i++) {
    gf_t root = gf_pow_alpha(i);
    for (int d = i + 1; d > 0; d--) generator[d] = generator[d - 1] ^ gf_mul(root, generator[d]);
    generator[0] = gf_mul(root, generator[0]);
  }
  for (int d = 0; d <= FEC_PARITY; d++) generator_log[d] = log_table[generator[d]];
}

void gf_init(void) {
  unsigned value = 1;

  if (ready) return;
  for (int n = 0; n < FEC_FIELD_ORDER; n++) {
    exp_table[n] = (gf_t)value;
    exp_table[n + FEC_FIELD_ORDER] = (gf_t)value;
    log_table[value] = n;
    value <<= 1;
    if (value & (1u << FEC_SYMBOL_BITS)) value ^= FEC_POLYNOMIAL;
  }
  log_table[0] = -1;
  ready = 1;
  generator_init();
}

gf_t gf_mul(gf_t a, gf_t b) {
  if (!a || !b) return 0;
  return exp_table[log_table[a] + log_table[b]];
}

gf_t gf_inv(gf_t a) {
  if (!a) return 0;
  return exp_table[(FEC_FIELD_ORDER - log_table[a]) % FEC_FIELD_ORDER];
}

gf_t gf_div(gf_t a, gf_t b) {
  return gf_mul(a, gf_inv(b));
}

gf_t gf_pow_alpha(int n) {
  n %= FEC_FIELD_ORDER;
  if (n < 0) n += FEC_FIELD_ORDER;
  return exp_table[n];
}

int gf_log(gf_t a) {
  return log_table[a];
}

/* ----------------------------------------------------------------------------
 * Encoder
 * ------------------------------------------------------------------------- */
/* Symbol i is the coefficient of x^(543 - i). The parity is the remainder of
 * m(x) x^30 by the generator, c[514] its coefficient of x^29. */
void rs_encode(const gf_t *message, gf_t *codeword) {
  gf_t remainder[FEC_PARITY];

  memset(remainder, 0, sizeof remainder);
  for (int i = 0; i < FEC_K; i++) {
    gf_t feedback = message[i] ^ remainder[FEC_PARITY - 1];
    codeword[i] = message[i];
    if (!feedback) {
      memmove(remainder + 1, remainder, (FEC_PARITY - 1) * sizeof *remainder);
      remainder[0] = 0;
      continue;
    }

    /* Every generator coefficient is nonzero, so the products are taken in
     * the log domain with the feedback's logarithm found once */
    int feedback_log = log_table[feedback];
    for (int d = FEC_PARITY - 1; d > 0; d--) {
      remainder[d] = remainder[d - 1] ^ exp_table[feedback_log + generator_log[d]];
    }
    remainder[0] = exp_table[feedback_log + generator_log[0]];
  }
  for (int d = 0; d < FEC_PARITY; d++) codeword[FEC_K + FEC_PARITY - 1 - d] = remainder[d];
}

void rs_syndromes(const gf_t *word, gf_t *syndrome) {
  for (int j = 0; j < FEC_PARITY; j++) {
    gf_t sum = 0;
    for (int i = 0; i < FEC_N; i++) sum = mul_log(sum, j) ^ word[i];
    syndrome[j] = sum;
  }
}

int rs_is_codeword(const gf_t *word) {
  gf_t again[FEC_N];

  rs_encode(word, again);
  return memcmp(again, word, sizeof again) == 0;
}

int rs_distance(const gf_t *a, const gf_t *b) {
  int distance = 0;
  for (int i = 0; i < FEC_N; i++) distance += a[i] != b[i];
  return distance;
}

/* ----------------------------------------------------------------------------
 * Decoder
 * ------------------------------------------------------------------------- */
static gf_t poly_eval(const gf_t *poly, int degree, gf_t x) {
  gf_t sum = 0;
  int x_log;
  if (!x) return poly[0];
  x_log = log_table[x];
  for (int d = degree; d >= 0; d--) sum = mul_log(sum, x_log) ^ poly[d];
  return sum;
}

/* Berlekamp-Massey on S_0..S_29, then Chien over the 544 positions and
 * Forney for the first consecutive root alpha^0 */
void rs_decode(const gf_t *received, fec_decode_t *result) {
  gf_t syndrome[FEC_PARITY];
  gf_t locator[FEC_PARITY + 1] = {1};
  gf_t previous[FEC_PARITY + 1] = {1};
  gf_t evaluator[FEC_PARITY];
  gf_t derivative[FEC_PARITY + 1];
  gf_t previous_discrepancy = 1;
  int length = 0;
  int shift = 1;
  int degree = 0;
  int roots = 0;
  int root_position[FEC_PARITY + 1];

  memset(result, 0, sizeof *result);
  memcpy(result->corrected, received, sizeof result->corrected);
  rs_syndromes(received, syndrome);
  for (int j = 0; j < FEC_PARITY; j++) result->nonzero |= syndrome[j] != 0;
  if (!result->nonzero) {
    result->correctable = 1;
    return;
  }

  for (int n = 0; n < FEC_PARITY; n++) {
    gf_t discrepancy = syndrome[n];
    for (int i = 1; i <= length; i++) discrepancy ^= gf_mul(locator[i], syndrome[n - i]);
    if (!discrepancy) {
      shift++;
      continue;
    }
    gf_t scale = gf_div(discrepancy, previous_discrepancy);
    gf_t saved[FEC_PARITY + 1];
    memcpy(saved, locator, sizeof saved);
    for (int i = 0; i + shift <= FEC_PARITY; i++) locator[i + shift] ^= gf_mul(scale, previous[i]);
    if (2 * length <= n) {
      length = n + 1 - length;
      memcpy(previous, saved, sizeof previous);
      previous_discrepancy = discrepancy;
      shift = 1;
    } else {
      shift++;
    }
  }

  for (int d = 0; d <= FEC_PARITY; d++) {
    if (locator[d]) degree = d;
  }
  if (length > FEC_T || degree != length) return;

  for (int i = 0; i < FEC_N && roots <= length; i++) {
    gf_t inverse = gf_pow_alpha(-(FEC_N - 1 - i));
    if (!poly_eval(locator, degree, inverse)) {
      if (roots < FEC_PARITY + 1) root_position[roots] = i;
      roots++;
    }
  }
  if (roots != length) return;

  for (int k = 0; k < FEC_PARITY; k++) {
    gf_t sum = 0;
    for (int i = 0; i <= k && i <= degree; i++) sum ^= gf_mul(syndrome[k - i], locator[i]);
    evaluator[k] = sum;
  }
  memset(derivative, 0, sizeof derivative);
  for (int d = 1; d <= degree; d += 2) derivative[d - 1] = locator[d];

  for (int r = 0; r < roots; r++) {
    int i = root_position[r];
    gf_t location = gf_pow_alpha(FEC_N - 1 - i);
    gf_t inverse = gf_inv(location);
    gf_t numerator = gf_mul(location, poly_eval(evaluator, FEC_PARITY - 1, inverse));
    gf_t denominator = poly_eval(derivative, degree, inverse);
    if (!denominator) return;
    result->error[i] = gf_div(numerator, denominator);
  }

  for (int i = 0; i < FEC_N; i++) {
    if (!result->error[i]) continue;
    result->corrected[i] ^= result->error[i];
    result->symbols++;
    result->bits += __builtin_popcount(result->error[i]);
  }
  if (result->symbols != length) {
    memcpy(result->corrected, received, sizeof result->corrected);
    memset(result->error, 0, sizeof result->error);
    result->symbols = 0;
    result->bits = 0;
    return;
  }
  result->correctable = 1;
}

/* ----------------------------------------------------------------------------
 * Independent check
 * ------------------------------------------------------------------------- */
/* The decoded message is encoded again and the distance rule applied. Where
 * the word that was sent is known, a word within 15 of it must come back as
 * exactly that word. */
int rs_check(const gf_t *received, const fec_decode_t *result, const gf_t *sent, char *why,
             int why_size) {
  int distance;

  if (result->nonzero == rs_is_codeword(received)) {
    snprintf(why, why_size, "nonzero flag %d disagrees with the re-encoding", result->nonzero);
    return 1;
  }
  if (result->correctable) {
    if (!rs_is_codeword(result->corrected)) {
      snprintf(why, why_size, "corrected word is no codeword");
      return 1;
    }
    distance = rs_distance(received, result->corrected);
    if (distance > FEC_T || distance != result->symbols) {
      snprintf(why, why_size, "corrected at distance %d with %d symbols counted", distance,
               result->symbols);
      return 1;
    }
    int bits = 0;
    for (int i = 0; i < FEC_N; i++) bits += __builtin_popcount(received[i] ^ result->corrected[i]);
    if (bits != result->bits) {
      snprintf(why, why_size, "%d bits corrected, %d counted", bits, result->bits);
      return 1;
    }
  } else if (memcmp(result->corrected, received, sizeof result->corrected)) {
    snprintf(why, why_size, "uncorrectable word changed");
    return 1;
  }
  if (sent) {
    distance = rs_distance(received, sent);
    if (distance <= FEC_T &&
        (!result->correctable || memcmp(result->corrected, sent, sizeof result->corrected))) {
      snprintf(why, why_size, "word at distance %d from the one sent not restored", distance);
      return 1;
    }
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Error pattern for given syndromes
 * ------------------------------------------------------------------------- */
/* Error values at 30 distinct positions whose syndromes are the given ones,
 * by Gaussian elimination. Returns nonzero when the system is singular. */
int rs_error_for_syndromes(const gf_t *syndrome, const int *positions, gf_t *error) {
  gf_t matrix[FEC_PARITY][FEC_PARITY + 1];

  for (int j = 0; j < FEC_PARITY; j++) {
    for (int k = 0; k < FEC_PARITY; k++) {
      matrix[j][k] = gf_pow_alpha(j * (FEC_N - 1 - positions[k]));
    }
    matrix[j][FEC_PARITY] = syndrome[j];
  }
  for (int column = 0; column < FEC_PARITY; column++) {
    int pivot = column;
    while (pivot < FEC_PARITY && !matrix[pivot][column]) pivot++;
    if (pivot == FEC_PARITY) return 1;
    if (pivot != column) {
      for (int k = 0; k <= FEC_PARITY; k++) {
        gf_t t = matrix[column][k];
        matrix[column][k] = matrix[pivot][k];
        matrix[pivot][k] = t;
      }
    }
    gf_t scale = gf_inv(matrix[column][column]);
    for (int k = 0; k <= FEC_PARITY; k++) matrix[column][k] = gf_mul(matrix[column][k], scale);
    for (int row = 0; row < FEC_PARITY; row++) {
      if (row == column || !matrix[row][column]) continue;
      gf_t factor = matrix[row][column];
      for (int k = 0; k <= FEC_PARITY; k++) matrix[row][k] ^= gf_mul(factor, matrix[column][k]);
    }
  }
  memset(error, 0, FEC_N * sizeof *error);
  for (int k = 0; k < FEC_PARITY; k++) error[positions[k]] = matrix[k][FEC_PARITY];
  return 0;
}

/* ----------------------------------------------------------------------------
 * Marker
 * ------------------------------------------------------------------------- */
fec_marker_t marker_bits(unsigned lane, unsigned count) {
  fec_marker_t marker;
  uint64_t head = FEC_SYNC;

  head |= (uint64_t)(lane & 0xFF) << 40;
  head |= (uint64_t)(~lane & 0xFF) << 48;
  head |= (uint64_t)(count & 0xF) << 56;
  head |= (uint64_t)(~count & 0xF) << 60;
  marker.low = head;
  marker.high = ~head & ((1ULL << 56) - 1);
  return marker;
}
