/* ============================================================================
 * fr_fec_tx.c
 * Transmit side: pairs, errors, lanes, skew and valid gaps
 * ============================================================================
 */
#include <stdlib.h>
#include <string.h>

#include "fr_fec_block.h"

/* ----------------------------------------------------------------------------
 * Items
 * ------------------------------------------------------------------------- */
static const char *const item_name[ITEM_KINDS] = {
    "symbols", "burst_units", "burst_bits", "corrupt", "marker_bits",
    "plant",   "slip",        "stall",      "syndrome", "label",
};

int tx_item_kind(const char *name) {
  for (int k = 0; k < ITEM_KINDS; k++) {
    if (!strcmp(name, item_name[k])) return k;
  }
  return -1;
}

/* ----------------------------------------------------------------------------
 * Pair contents
 * ------------------------------------------------------------------------- */
static int is_marker_pair(const fec_model_t *m, long n, long *instance) {
  const fec_scenario_t *s = &m->scenario;
  if (n < s->marker_phase || (n - s->marker_phase) % s->am_period) return 0;
  *instance = (n - s->marker_phase) / s->am_period;
  return 1;
}

/* Lane bit b of logical lane l, as symbol and bit of codeword A or B */
static void lane_bit_place(int lanes, int lane, long b, int *codeword, int *symbol, int *bit) {
  long unit = b / FEC_UNIT_BITS;
  int within = (int)(b % FEC_UNIT_BITS);
  *symbol = (int)(unit * lanes + lane);
  *codeword = within / FEC_SYMBOL_BITS;
  *bit = within % FEC_SYMBOL_BITS;
}

static void lane_bit_write(gf_t (*symbols)[FEC_N], int lanes, int lane, long b, int value) {
  int codeword, symbol, bit;
  lane_bit_place(lanes, lane, b, &codeword, &symbol, &bit);
  if (value) symbols[codeword][symbol] |= (gf_t)(1u << bit);
  else symbols[codeword][symbol] &= (gf_t)~(1u << bit);
}

static void lane_bit_flip(gf_t (*symbols)[FEC_N], int lanes, int lane, long b) {
  int codeword, symbol, bit;
  lane_bit_place(lanes, lane, b, &codeword, &symbol, &bit);
  symbols[codeword][symbol] ^= (gf_t)(1u << bit);
}

static void write_marker(gf_t (*symbols)[FEC_N], int lanes, int lane, long first_bit,
                         fec_marker_t marker) {
  for (int i = 0; i < FEC_MARKER_BITS; i++) {
    int value = i < 64 ? (int)((marker.low >> i) & 1) : (int)((marker.high >> (i - 64)) & 1);
    lane_bit_write(symbols, lanes, lane, first_bit + i, value);
  }
}

static int marker_label(const fec_model_t *m, int lane, long n) {
  const fec_scenario_t *s = &m->scenario;
  int label = lane;
  for (int i = 0; i < s->items; i++) {
    const fec_item_t *item = &s->item[i];
    if (item->kind == ITEM_LABEL && item->a == lane && n < item->c) label = (int)item->b;
  }
  return label;
}

/* Distinct random positions, none of them below the given first symbol */
static void random_symbol_errors(fec_random_t *r, gf_t *word, int count, int first) {
  int used[FEC_N];
  memset(used, 0, sizeof used);
  if (count > FEC_N - first) count = FEC_N - first;
  for (int placed = 0; placed < count;) {
    int position = random_range(r, first, FEC_N - 1);
    if (used[position]) continue;
    used[position] = 1;
    word[position] ^= (gf_t)(1 + random_below(r, FEC_FIELD_ORDER));
    placed++;
  }
}

/* A burst over lane bits [first, first + length) with every symbol it
 * touches in error, its first and last bit included */
static void burst_bits(fec_random_t *r, gf_t (*symbols)[FEC_N], int lanes, int lane, long first,
                       long length) {
  long end = first + length;
  for (long b = first; b < end;) {
    long symbol_end = (b / FEC_SYMBOL_BITS + 1) * FEC_SYMBOL_BITS;
    if (symbol_end > end) symbol_end = end;
    int span = (int)(symbol_end - b);
    unsigned pattern = (unsigned)random_below(r, 1 << span);
    if (b == first) pattern |= 1u;
    if (symbol_end == end) pattern |= 1u << (span - 1);
    if (!pattern) pattern = 1u << random_below(r, span);
    for (int i = 0; i < span; i++) {
      if ((pattern >> i) & 1) lane_bit_flip(symbols, lanes, lane, b + i);
    }
    b = symbol_end;
  }
}

/* The syndromes of the design review's first case, S_0 = 1 and
 * S_j = alpha^(100 (j - 1)), on the 30 parity positions */
static void syndrome_pattern(gf_t *word) {
  gf_t syndrome[FEC_PARITY];
  gf_t error[FEC_N];
  int positions[FEC_PARITY];

  syndrome[0] = 1;
  for (int j = 1; j < FEC_PARITY; j++) syndrome[j] = gf_pow_alpha(100 * (j - 1));
  for (int k = 0; k < FEC_PARITY; k++) positions[k] = FEC_K + k;
  if (rs_error_for_syndromes(syndrome, positions, error)) return;
  for (int i = 0; i < FEC_N; i++) word[i] ^= error[i];
}

static void build_pair(fec_model_t *m, long n, fec_tx_pair_t *pair) {
  const fec_scenario_t *s = &m->scenario;
  fec_random_t r = {m->seed * 0x2545F4914F6CDD1DULL ^ mix64((uint64_t)n + 1)};
  gf_t message[2][FEC_N];
  int lanes = m->lanes;
  int protected_symbols = 0;

  memset(pair, 0, sizeof *pair);
  pair->index = n;
  for (int c = 0; c < 2; c++) {
    for (int i = 0; i < FEC_K; i++) message[c][i] = (gf_t)random_below(&r, 1 << FEC_SYMBOL_BITS);
  }

  // Markers and planted sync fields
  pair->marker = is_marker_pair(m, n, &pair->instance);
  if (pair->marker) {
    unsigned count = (unsigned)((s->count0 + pair->instance) & 15);
    for (int l = 0; l < lanes; l++) {
      write_marker(message, lanes, l, 0, marker_bits((unsigned)marker_label(m, l, n), count));
    }
    protected_symbols = FEC_MARKER_UNITS * lanes;
  }
  for (int i = 0; i < s->items; i++) {
    const fec_item_t *item = &s->item[i];
    if (item->kind != ITEM_PLANT || item->a != n) continue;
    fec_marker_t plant = marker_bits((unsigned)(item->d & 0xFF), (unsigned)((item->d >> 8) & 15));
    if (item->d < 0) {
      plant = marker_bits(1, 0);
      plant.low &= ~(0xFFULL << 48);
    }
    write_marker(message, lanes, (int)item->b, item->c * FEC_UNIT_BITS, plant);
  }

  // Encoding
  for (int c = 0; c < 2; c++) {
    rs_encode(message[c], pair->sent[c]);
    memcpy(pair->received[c], pair->sent[c], sizeof pair->received[c]);
  }

  // Random symbol errors
  if (s->errors_max > 0 && n >= s->errors_from && n <= s->errors_to) {
    for (int c = 0; c < 2; c++) {
      random_symbol_errors(&r, pair->received[c], random_range(&r, s->errors_min, s->errors_max),
                           protected_symbols);
    }
  }

  // Listed errors
  for (int i = 0; i < s->items; i++) {
    const fec_item_t *item = &s->item[i];
    switch (item->kind) {
      case ITEM_SYMBOLS:
        if (item->a != n) break;
        for (int c = 0; c < 2; c++) {
          if (item->b == c || item->b == 2) {
            random_symbol_errors(&r, pair->received[c], (int)item->c, protected_symbols);
          }
        }
        break;
      case ITEM_BURST_UNITS:
        if (item->a != n) break;
        for (long u = item->c; u < item->c + item->d; u++) {
          long k = u * lanes + item->b;
          if (k >= FEC_N) break;
          for (int c = 0; c < 2; c++) {
            pair->received[c][k] ^= (gf_t)(1 + random_below(&r, FEC_FIELD_ORDER));
          }
        }
        break;
      case ITEM_BURST_BITS:
        if (item->a == n) burst_bits(&r, pair->received, lanes, (int)item->b, item->c, item->d);
        break;
      case ITEM_CORRUPT:
        if (n < item->b || n > item->c) break;
        for (int k = (int)item->a; k < FEC_N; k += lanes) {
          for (int c = 0; c < 2; c++) {
            pair->received[c][k] = (gf_t)random_below(&r, 1 << FEC_SYMBOL_BITS);
          }
        }
        break;
      case ITEM_MARKER_BITS:
        if (item->a != n || !pair->marker) break;
        {
          int flipped[FEC_MARKER_BITS] = {0};
          int count = item->c > FEC_MARKER_BITS ? FEC_MARKER_BITS : (int)item->c;
          for (int placed = 0; placed < count;) {
            int b = random_below(&r, FEC_MARKER_BITS);
            if (flipped[b]) continue;
            flipped[b] = 1;
            lane_bit_flip(pair->received, lanes, (int)item->b, b);
            placed++;
          }
        }
        break;
      case ITEM_SYNDROME:
        if (item->a != n) break;
        for (int c = 0; c < 2; c++) {
          if (item->b == c || item->b == 2) syndrome_pattern(pair->received[c]);
        }
        break;
      default:
        break;
    }
  }
  for (int c = 0; c < 2; c++) pair->errors[c] = rs_distance(pair->sent[c], pair->received[c]);
}

const fec_tx_pair_t *tx_pair(fec_model_t *m, long n) {
  fec_tx_pair_t *slot = &m->cache[n % TX_CACHE];
  if (slot->index != n) build_pair(m, n, slot);
  return slot;
}

/* ----------------------------------------------------------------------------
 * Physical streams
 * ------------------------------------------------------------------------- */
static void stream_put(fec_stream_t *stream, unsigned value, int bits) {
  uint64_t rest = value;
  while (bits > 0) {
    long position = stream->produced % STREAM_BITS;
    int n = bits;
    if (position + n > STREAM_BITS) n = (int)(STREAM_BITS - position);
    bits_put(stream->buffer, position, rest, n);
    rest >>= n;
    stream->produced += n;
    bits -= n;
  }
}

static void stream_mark(fec_stream_t *stream, long pair, int planted) {
  fec_mark_t *mark = &stream->mark[stream->marks_head % MARKS];
  mark->position = stream->produced;
  mark->pair = pair;
  mark->planted = planted;
  stream->marks_head++;
  if (stream->marks_head - stream->marks_tail > MARKS) stream->marks_tail = stream->marks_head - MARKS;
}

static void stream_append_pair(fec_model_t *m, int p) {
  fec_stream_t *stream = &m->stream[p];
  const fec_scenario_t *s = &m->scenario;
  long n = stream->next_pair++;
  const fec_tx_pair_t *pair = tx_pair(m, n);
  int source = s->perm[p];
  int lane_units = m->lane_pair_bits / FEC_UNIT_BITS;

  for (int u = 0; u < lane_units; u++) {
    int k = u * m->lanes + source;
    unsigned unit = pair->received[0][k] | ((unsigned)pair->received[1][k] << FEC_SYMBOL_BITS);
    int skip = 0;

    for (int i = 0; i < s->items; i++) {
      const fec_item_t *item = &s->item[i];
      if (item->kind != ITEM_SLIP || item->a != p || item->b != n || item->c != u) continue;
      if (item->d < 0) {
        skip = (int)-item->d;
      } else {
        for (int b = 0; b < item->d; b++) stream_put(stream, (unsigned)(random_next(&m->idle_random) & 1), 1);
      }
    }
    if (u == 0 && pair->marker) stream_mark(stream, n, 0);
    for (int i = 0; i < s->items; i++) {
      const fec_item_t *item = &s->item[i];
      if (item->kind == ITEM_PLANT && item->a == n && item->b == source && item->c == u) {
        stream_mark(stream, n, 1);
      }
    }
    stream_put(stream, unit >> skip, FEC_UNIT_BITS - skip);
  }
}

static void stream_fill(fec_model_t *m, int p, long bits_ahead) {
  fec_stream_t *stream = &m->stream[p];
  while (stream->produced - stream->consumed < bits_ahead) {
    if (stream->prefix_left > 0) {
      int bits = stream->prefix_left > 32 ? 32 : (int)stream->prefix_left;
      stream_put(stream, (unsigned)random_next(&m->idle_random), bits);
      stream->prefix_left -= bits;
    } else {
      stream_append_pair(m, p);
    }
  }
}

/* Words are consumed whole from position 0, so a word starts on a limb and
 * never wraps inside one */
static void stream_word(fec_stream_t *stream, uint64_t *word) {
  long first = (stream->consumed % STREAM_BITS) / 64;
  memcpy(word, &stream->buffer[first], FEC_WORD_LIMBS * sizeof *word);
}

static int stream_marked(const fec_stream_t *stream, long first, long last) {
  for (long i = stream->marks_tail; i < stream->marks_head; i++) {
    long position = stream->mark[i % MARKS].position;
    if (position >= first && position < last) return 1;
  }
  return 0;
}

long tx_mark_pair(fec_model_t *m, int lane, long position, int *planted) {
  const fec_stream_t *stream = &m->stream[lane];
  for (long i = stream->marks_head - 1; i >= stream->marks_tail; i--) {
    const fec_mark_t *mark = &stream->mark[i % MARKS];
    if (mark->position == position) {
      *planted = mark->planted;
      return mark->pair;
    }
  }
  *planted = 0;
  return -1;
}

/* ----------------------------------------------------------------------------
 * Valid schedule
 * ------------------------------------------------------------------------- */
static int stalled(const fec_model_t *m, int p, long edge) {
  const fec_scenario_t *s = &m->scenario;
  long relative = edge - m->start_edge;
  for (int i = 0; i < s->items; i++) {
    const fec_item_t *item = &s->item[i];
    if (item->kind == ITEM_STALL && item->a == p && relative >= item->b &&
        relative < item->b + item->c) {
      return 1;
    }
  }
  return 0;
}

static int lane_valid_at(fec_model_t *m, int p, long edge) {
  fec_stream_t *stream = &m->stream[p];
  int period = m->scenario.gap_period[p];

  if (!m->lanes_started || edge < m->start_edge) return 0;
  if (period > 0 && edge >= stream->next_gap) {
    int jitter = period / 8;
    stream->next_gap = edge + period + random_range(&m->idle_random, -jitter, jitter);
    return 0;
  }
  return !stalled(m, p, edge);
}

/* ----------------------------------------------------------------------------
 * Steps
 * ------------------------------------------------------------------------- */
void tx_init(fec_model_t *m) {
  for (int p = 0; p < m->lanes; p++) {
    fec_stream_t *stream = &m->stream[p];
    memset(stream, 0, sizeof *stream);
    stream->prefix_left = m->scenario.skew_bits[p];
  }
  for (int i = 0; i < TX_CACHE; i++) m->cache[i].index = -1;
}

/* Lane words for the next edge. A word is marked when a marker or a planted
 * sync field starts in it. */
void tx_step(fec_model_t *m) {
  long edge = m->edge + 1;

  for (int p = 0; p < m->lanes; p++) {
    fec_stream_t *stream = &m->stream[p];
    if (lane_valid_at(m, p, edge)) {
      stream_fill(m, p, 4 * FEC_WORD_BITS);
      stream_word(stream, m->next_data[p]);
      m->next_valid[p] = 1;
      stream->consumed += FEC_WORD_BITS;
      stream->words++;
    } else {
      for (int limb = 0; limb < FEC_WORD_LIMBS; limb++) {
        m->next_data[p][limb] = random_next(&m->idle_random);
      }
      m->next_valid[p] = 0;
    }
  }
}

int tx_next_marked(fec_model_t *m, int p) {
  const fec_stream_t *stream = &m->stream[p];
  return m->next_valid[p] &&
         stream_marked(stream, stream->consumed - FEC_WORD_BITS, stream->consumed);
}

long tx_next_position(const fec_model_t *m, int p) {
  return m->stream[p].consumed - FEC_WORD_BITS;
}

/* No marker or planted sync field starts in the next words of any lane, the
 * word already driven included */
int tx_quiet(fec_model_t *m, int edges) {
  for (int p = 0; p < m->lanes; p++) {
    fec_stream_t *stream = &m->stream[p];
    long first = stream->consumed - FEC_WORD_BITS;
    long last = stream->consumed + (long)edges * FEC_WORD_BITS;
    stream_fill(m, p, last - stream->consumed + 2 * FEC_WORD_BITS);
    if (stream_marked(stream, first, last)) return 0;
  }
  return 1;
}
