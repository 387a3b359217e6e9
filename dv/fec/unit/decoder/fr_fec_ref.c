/* ============================================================================
 * fr_fec_ref.c
 * RS(544,514) reference encoder and decoder
 * ============================================================================
 */
#include "fr_fec_ref.h"

#include <string.h>

static fr_gf power[2 * FR_FEC_ORDER];
static int   logarithm[FR_FEC_FIELD_SIZE];
static fr_gf generator[FR_FEC_PARITY + 1];
static int   ready;

/* ----------------------------------------------------------------------------
 * Field
 * ------------------------------------------------------------------------- */
void fr_fec_gf_init(void) {
  int value = 1;

  if (ready) return;
  for (int n = 0; n < FR_FEC_ORDER; n++) {
    power[n] = (fr_gf)value;
    power[n + FR_FEC_ORDER] = (fr_gf)value;
    logarithm[value] = n;
    value <<= 1;
    if (value & FR_FEC_FIELD_SIZE) value ^= FR_FEC_POLYNOMIAL;
  }
  logarithm[0] = -1;

  /* Generator with the roots alpha^0 to alpha^29, g[k] the coefficient of x^k */
  memset(generator, 0, sizeof generator);
  generator[0] = 1;
  for (int root = 0; root < FR_FEC_PARITY; root++) {
    for (int k = root + 1; k > 0; k--) {
      generator[k] = generator[k - 1] ^ fr_fec_gf_mul(generator[k], power[root]);
    }
    generator[0] = fr_fec_gf_mul(generator[0], power[root]);
  }
  ready = 1;
}

fr_gf fr_fec_gf_mul(fr_gf a, fr_gf b) {
  if (a == 0 || b == 0) return 0;
  return power[logarithm[a] + logarithm[b]];
}

fr_gf fr_fec_gf_inverse(fr_gf a) {
  if (a == 0) return 0;
  return power[(FR_FEC_ORDER - logarithm[a]) % FR_FEC_ORDER];
}

fr_gf fr_fec_gf_alpha(int n) {
  n %= FR_FEC_ORDER;
  if (n < 0) n += FR_FEC_ORDER;
  return power[n];
}

static fr_gf evaluate(const fr_gf *coefficient, int degree, fr_gf x) {
  fr_gf sum = 0;
  for (int k = degree; k >= 0; k--) sum = fr_fec_gf_mul(sum, x) ^ coefficient[k];
  return sum;
}

/* ----------------------------------------------------------------------------
 * Encoder and syndromes
 * ------------------------------------------------------------------------- */
void fr_fec_encode(const fr_gf message[FR_FEC_K], fr_gf codeword[FR_FEC_N]) {
  fr_gf work[FR_FEC_N];

  fr_fec_gf_init();
  memcpy(work, message, FR_FEC_K * sizeof(fr_gf));
  memset(work + FR_FEC_K, 0, FR_FEC_PARITY * sizeof(fr_gf));

  /* Long division by the monic generator, highest power first */
  for (int i = 0; i < FR_FEC_K; i++) {
    fr_gf quotient = work[i];
    if (quotient == 0) continue;
    for (int k = 0; k <= FR_FEC_PARITY; k++) {
      work[i + k] ^= fr_fec_gf_mul(quotient, generator[FR_FEC_PARITY - k]);
    }
  }

  memcpy(codeword, message, FR_FEC_K * sizeof(fr_gf));
  memcpy(codeword + FR_FEC_K, work + FR_FEC_K, FR_FEC_PARITY * sizeof(fr_gf));
}

void fr_fec_syndromes(const fr_gf word[FR_FEC_N], fr_gf syndrome[FR_FEC_PARITY]) {
  fr_fec_gf_init();
  for (int j = 0; j < FR_FEC_PARITY; j++) {
    fr_gf sum = 0;
    for (int i = 0; i < FR_FEC_N; i++) sum = fr_fec_gf_mul(sum, power[j]) ^ word[i];
    syndrome[j] = sum;
  }
}

/* ----------------------------------------------------------------------------
 * Decoder
 * ------------------------------------------------------------------------- */
/* Berlekamp-Massey over S_0 to S_29, then a Chien search over the 544
 * positions and Forney's rule for a first root of alpha^0 */
int fr_fec_decode(const fr_gf syndrome[FR_FEC_PARITY], fr_fec_result *result) {
  fr_gf connection[FR_FEC_PARITY + 1];
  fr_gf previous[FR_FEC_PARITY + 1];
  fr_gf saved[FR_FEC_PARITY + 1];
  fr_gf evaluator[FR_FEC_PARITY];
  fr_gf check[FR_FEC_PARITY];
  fr_gf last_discrepancy = 1;
  int   length = 0;
  int   shift = 1;

  fr_fec_gf_init();
  memset(result, 0, sizeof *result);
  for (int j = 0; j < FR_FEC_PARITY; j++) result->nonzero |= syndrome[j] != 0;

  /* Berlekamp-Massey */
  memset(connection, 0, sizeof connection);
  memset(previous, 0, sizeof previous);
  connection[0] = 1;
  previous[0] = 1;
  for (int n = 0; n < FR_FEC_PARITY; n++) {
    fr_gf discrepancy = syndrome[n];
    for (int i = 1; i <= length; i++) discrepancy ^= fr_fec_gf_mul(connection[i], syndrome[n - i]);

    if (discrepancy == 0) {
      shift++;
      continue;
    }

    fr_gf scale = fr_fec_gf_mul(discrepancy, fr_fec_gf_inverse(last_discrepancy));
    memcpy(saved, connection, sizeof connection);
    for (int i = 0; i + shift <= FR_FEC_PARITY; i++) {
      connection[i + shift] ^= fr_fec_gf_mul(scale, previous[i]);
    }
    if (2 * length <= n) {
      length = n + 1 - length;
      memcpy(previous, saved, sizeof saved);
      last_discrepancy = discrepancy;
      shift = 1;
    } else {
      shift++;
    }
  }

  result->length = length;
  result->degree = 0;
  for (int i = 0; i <= FR_FEC_PARITY; i++) {
    result->lambda[i] = connection[i];
    if (connection[i] != 0) result->degree = i;
  }

  /* Chien search, position i has the locator alpha^(543 - i) */
  for (int i = 0; i < FR_FEC_N; i++) {
    if (evaluate(connection, result->degree, fr_fec_gf_alpha(-(FR_FEC_N - 1 - i))) == 0) result->roots++;
  }

  result->correctable = length <= FR_FEC_T && result->degree == length && result->roots == length;
  if (!result->correctable) return 0;
  result->symbols = length;
  if (length == 0) return 0;

  /* Forney, evaluator = S(x) lambda(x) mod x^30 */
  for (int k = 0; k < FR_FEC_PARITY; k++) {
    fr_gf sum = 0;
    for (int i = 0; i <= k && i <= result->degree; i++) sum ^= fr_fec_gf_mul(connection[i], syndrome[k - i]);
    evaluator[k] = sum;
  }
  for (int i = 0; i < FR_FEC_N; i++) {
    fr_gf locator = fr_fec_gf_alpha(FR_FEC_N - 1 - i);
    fr_gf inverse = fr_fec_gf_inverse(locator);
    fr_gf derivative = 0;

    if (evaluate(connection, result->degree, inverse) != 0) continue;
    for (int k = 1; k <= result->degree; k += 2) {
      derivative ^= fr_fec_gf_mul(connection[k], fr_fec_gf_alpha(-(FR_FEC_N - 1 - i) * (k - 1)));
    }
    if (derivative == 0) return -1;
    result->error[i] = fr_fec_gf_mul(locator, fr_fec_gf_mul(evaluate(evaluator, FR_FEC_PARITY - 1, inverse),
                                                            fr_fec_gf_inverse(derivative)));
    if (result->error[i] == 0) return -1;
  }

  /* The error pattern must carry the received syndromes */
  fr_fec_syndromes(result->error, check);
  return memcmp(check, syndrome, sizeof check) == 0 ? 0 : -1;
}

/* ----------------------------------------------------------------------------
 * Received word for given syndromes
 * ------------------------------------------------------------------------- */
/* Solves sum_p e_p alpha^(j p) = S_j for the parity symbol 543 - p by Gauss
 * elimination of the Vandermonde system */
int fr_fec_word_for_syndromes(const fr_gf syndrome[FR_FEC_PARITY], const fr_gf base[FR_FEC_N],
                              fr_gf word[FR_FEC_N]) {
  fr_gf system[FR_FEC_PARITY][FR_FEC_PARITY + 1];

  fr_fec_gf_init();
  for (int j = 0; j < FR_FEC_PARITY; j++) {
    for (int p = 0; p < FR_FEC_PARITY; p++) system[j][p] = fr_fec_gf_alpha(j * p);
    system[j][FR_FEC_PARITY] = syndrome[j];
  }

  for (int column = 0; column < FR_FEC_PARITY; column++) {
    int pivot = column;
    while (pivot < FR_FEC_PARITY && system[pivot][column] == 0) pivot++;
    if (pivot == FR_FEC_PARITY) return -1;
    if (pivot != column) {
      for (int k = 0; k <= FR_FEC_PARITY; k++) {
        fr_gf swap = system[column][k];
        system[column][k] = system[pivot][k];
        system[pivot][k] = swap;
      }
    }

    fr_gf scale = fr_fec_gf_inverse(system[column][column]);
    for (int k = 0; k <= FR_FEC_PARITY; k++) system[column][k] = fr_fec_gf_mul(system[column][k], scale);
    for (int row = 0; row < FR_FEC_PARITY; row++) {
      fr_gf factor = system[row][column];
      if (row == column || factor == 0) continue;
      for (int k = 0; k <= FR_FEC_PARITY; k++) system[row][k] ^= fr_fec_gf_mul(factor, system[column][k]);
    }
  }

  memcpy(word, base, FR_FEC_N * sizeof(fr_gf));
  for (int p = 0; p < FR_FEC_PARITY; p++) word[FR_FEC_N - 1 - p] ^= system[p][FR_FEC_PARITY];
  return 0;
}
