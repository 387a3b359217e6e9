/* ============================================================================
 * fr_fec_ref.h
 * RS(544,514) reference encoder and decoder
 * ============================================================================
 */
#ifndef FR_FEC_REF_H
#define FR_FEC_REF_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Code
 * ------------------------------------------------------------------------- */
#define FR_FEC_SYMBOL_BITS 10
#define FR_FEC_FIELD_SIZE  1024
#define FR_FEC_ORDER       1023
#define FR_FEC_POLYNOMIAL  0x409
#define FR_FEC_N           544
#define FR_FEC_K           514
#define FR_FEC_PARITY      30
#define FR_FEC_T           15

typedef uint16_t fr_gf;

/* ----------------------------------------------------------------------------
 * Decoder result
 * ------------------------------------------------------------------------- */
/* lambda is the textbook locator with lambda[0] = 1. error[i] is the value
 * XORed into symbol i to reach the codeword, all zero when the word is not
 * correctable. */
typedef struct {
  int   nonzero;
  int   length;
  int   degree;
  fr_gf lambda[FR_FEC_PARITY + 1];
  int   roots;
  int   correctable;
  int   symbols;
  fr_gf error[FR_FEC_N];
} fr_fec_result;

/* ----------------------------------------------------------------------------
 * Field
 * ------------------------------------------------------------------------- */
void  fr_fec_gf_init(void);
fr_gf fr_fec_gf_mul(fr_gf a, fr_gf b);
fr_gf fr_fec_gf_inverse(fr_gf a);
fr_gf fr_fec_gf_alpha(int n);

/* ----------------------------------------------------------------------------
 * Code
 * ------------------------------------------------------------------------- */
/* Symbol i of a word is the coefficient of x^(543 - i) */
void fr_fec_encode(const fr_gf message[FR_FEC_K], fr_gf codeword[FR_FEC_N]);
void fr_fec_syndromes(const fr_gf word[FR_FEC_N], fr_gf syndrome[FR_FEC_PARITY]);

/* Returns 0, or -1 when a correction fails its own syndrome check */
int fr_fec_decode(const fr_gf syndrome[FR_FEC_PARITY], fr_fec_result *result);

/* Writes base plus an error pattern on the 30 parity symbols whose syndromes
 * are the given ones. base must be a codeword. Returns 0, or -1 when the
 * system could not be solved. */
int fr_fec_word_for_syndromes(const fr_gf syndrome[FR_FEC_PARITY], const fr_gf base[FR_FEC_N],
                              fr_gf word[FR_FEC_N]);

#endif
