/* ============================================================================
 * fr_fec_core.h
 * FEC model types shared by the model's own files
 * ============================================================================
 */
#ifndef FR_FEC_CORE_H
#define FR_FEC_CORE_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Code and line format
 * ------------------------------------------------------------------------- */
#define FEC_MAX_LANES     4
#define FEC_N             544
#define FEC_K             514
#define FEC_PARITY        30
#define FEC_T             15
#define FEC_SYMBOL_BITS   10
#define FEC_UNIT_BITS     20
#define FEC_PAIR_BITS     (FEC_N * FEC_UNIT_BITS)
#define FEC_FIELD_ORDER   1023
#define FEC_POLYNOMIAL    0x409

#define FEC_WORD_BITS     256
#define FEC_WORD_LIMBS    (FEC_WORD_BITS / 64)
#define FEC_MARKER_UNITS  6
#define FEC_MARKER_BITS   120
#define FEC_SYNC_BITS     40
#define FEC_SYNC          0xF252E6B438ULL
#define FEC_SLIP_BITS     4
#define FEC_FIFO_DEPTH    128
#define FEC_HIST_BINS     17
#define FEC_SLICE_UNITS   17

/* Lane words kept for the lock window, the FIFO reads and the guards */
#define FEC_HISTORY       4096

typedef uint16_t gf_t;

/* ----------------------------------------------------------------------------
 * GF(2^10)
 * ------------------------------------------------------------------------- */
void gf_init(void);
gf_t gf_mul(gf_t a, gf_t b);
gf_t gf_div(gf_t a, gf_t b);
gf_t gf_inv(gf_t a);
gf_t gf_pow_alpha(int n);
int gf_log(gf_t a);

/* ----------------------------------------------------------------------------
 * RS(544,514)
 * ------------------------------------------------------------------------- */
typedef struct {
  int nonzero;           /* some syndrome is nonzero */
  int correctable;       /* a codeword lies within 15 */
  int symbols;           /* symbols corrected */
  int bits;              /* bits set in the error values */
  gf_t corrected[FEC_N]; /* the codeword found, or the word as received */
  gf_t error[FEC_N];     /* error values, zero where none */
} fec_decode_t;

void rs_encode(const gf_t *message, gf_t *codeword);
void rs_syndromes(const gf_t *word, gf_t *syndrome);
void rs_decode(const gf_t *received, fec_decode_t *result);
int rs_is_codeword(const gf_t *word);
int rs_distance(const gf_t *a, const gf_t *b);
int rs_check(const gf_t *received, const fec_decode_t *result, const gf_t *sent, char *why,
             int why_size);
int rs_error_for_syndromes(const gf_t *syndrome, const int *positions, gf_t *error);

/* ----------------------------------------------------------------------------
 * Marker
 * ------------------------------------------------------------------------- */
typedef struct {
  uint64_t low;  /* bits [63:0] */
  uint64_t high; /* bits [119:64] in [55:0] */
} fec_marker_t;

fec_marker_t marker_bits(unsigned lane, unsigned count);

/* ----------------------------------------------------------------------------
 * Bit strings, bit 0 first in time
 * ------------------------------------------------------------------------- */
static inline int bit_get(const uint64_t *v, long i) {
  return (int)((v[i >> 6] >> (i & 63)) & 1u);
}

static inline void bit_put(uint64_t *v, long i, int b) {
  uint64_t m = 1ULL << (i & 63);
  if (b) v[i >> 6] |= m;
  else v[i >> 6] &= ~m;
}

/* Up to 64 bits from position i; v must hold one limb past the last bit */
static inline uint64_t bits_get(const uint64_t *v, long i, int n) {
  long limb = i >> 6;
  int shift = (int)(i & 63);
  uint64_t x = v[limb] >> shift;
  if (shift) x |= v[limb + 1] << (64 - shift);
  return n >= 64 ? x : x & ((1ULL << n) - 1);
}

/* The n low bits of x to position i, n at most 64; v must hold one limb past
 * the last bit when the field crosses a limb */
static inline void bits_put(uint64_t *v, long i, uint64_t x, int n) {
  long limb = i >> 6;
  int shift = (int)(i & 63);
  uint64_t mask = n >= 64 ? ~0ULL : (1ULL << n) - 1;
  x &= mask;
  v[limb] = (v[limb] & ~(mask << shift)) | (x << shift);
  if (shift + n > 64) {
    int spill = 64 - shift;
    v[limb + 1] = (v[limb + 1] & ~(mask >> spill)) | (x >> spill);
  }
}

/* ----------------------------------------------------------------------------
 * Random numbers, splitmix64
 * ------------------------------------------------------------------------- */
static inline uint64_t mix64(uint64_t z) {
  z += 0x9E3779B97F4A7C15ULL;
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ULL;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBULL;
  return z ^ (z >> 31);
}

typedef struct {
  uint64_t state;
} fec_random_t;

static inline uint64_t random_next(fec_random_t *r) {
  r->state += 0x9E3779B97F4A7C15ULL;
  return mix64(r->state);
}

static inline int random_below(fec_random_t *r, int n) {
  return n <= 1 ? 0 : (int)(random_next(r) % (uint64_t)n);
}

static inline int random_range(fec_random_t *r, int lo, int hi) {
  return lo + random_below(r, hi - lo + 1);
}

#endif
