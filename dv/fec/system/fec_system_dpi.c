/* ============================================================================
 * fec_system_dpi.c
 * Lane sources, receive tracking and pair checks
 * ============================================================================
 */
#include <math.h>
#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_core.h"
#include "fr_fec_block.h"
#include "fr_fec_core.h"
#include "fr_fec_model.h"

/* ----------------------------------------------------------------------------
 * Sizes
 * ------------------------------------------------------------------------- */
#define LANES           4
#define LANE_WORD_BITS  FEC_WORD_BITS
#define LANE_PAIR_BITS  (FEC_PAIR_BITS / LANES)
#define LANE_UNITS      (LANE_PAIR_BITS / FEC_UNIT_BITS)
#define UNITS           (FEC_SLICE_UNITS * LANES)
#define PAIR_WORDS      (FEC_N / UNITS)
#define OUTPUT_CHUNKS   ((UNITS * FEC_UNIT_BITS + 31) / 32)
#define SKEW_WORDS      96

/* A received window is placed in the sent stream by an exact match of this
 * many bits, and a lane word with this many bit errors has lost its place */
#define PLACE_BITS      128
#define LOST_BITS       48
#define PLACE_TRIES     64

#define NOTES           256
#define NOTE_SIZE       400

/* Expected counters, in the order of fr_system_expected */
enum {
  TOTAL_PAIRS,
  TOTAL_CORRECTED,
  TOTAL_UNCORRECTABLE,
  TOTAL_SYMBOLS,
  TOTAL_BITS,
  TOTAL_LANE_SYMBOLS,
  TOTAL_HIST = TOTAL_LANE_SYMBOLS + LANES,
  TOTALS = TOTAL_HIST + FEC_HIST_BINS
};

/* ----------------------------------------------------------------------------
 * State
 * ------------------------------------------------------------------------- */
typedef struct {
  uint64_t *limb;
  long bits;
  long limbs;
} bit_string;

typedef struct {
  long *bit;
  long count;
  long next;
} skip_list;

typedef struct {
  /* FEC model, run in reset so that only its transmit side works */
  void *fec;
  int am_period;
  int marker_phase;
  int perm[LANES];
  long skew_bits[LANES];
  bit_string sent[LANES];
  long pulls;

  /* Channels fed from the sent streams */
  fr_model *receiver[LANES];
  int gray[LANES];
  int precode[LANES];
  int level[LANES];
  long fed[LANES];
  int64_t fed_until[LANES];

  /* Symbols that the AFE never sampled, as line bit positions */
  int64_t symbol_base[LANES];
  int based[LANES];
  int64_t last_symbol[LANES];
  int sampled[LANES];
  int64_t backward_seen[LANES];
  skip_list skips[LANES];
  long skip_mismatches[LANES];
  long skipped_tracked[LANES];

  /* Receive side: packed lane words, their edges and their place */
  bit_string received[LANES];
  long *word_edge[LANES];
  long word_edges[LANES];
  uint32_t word_chunk[LANES][LANE_WORD_BITS / 32];
  int tracking[LANES];
  int placed[LANES];
  int tries[LANES];
  long offset[LANES];
  long placed_from[LANES];
  long places[LANES];
  long losses[LANES];
  long compared_bits[LANES];
  long bit_errors[LANES];
  long symbol_errors[LANES];

  /* Output side */
  uint32_t chunk[OUTPUT_CHUNKS + 1];
  int in_pair;
  int word;
  long pair;
  long next_pair;
  long first_pair;
  int pair_flags;
  int expected_flags;
  int received_known;
  int pair_decode_units;
  int pair_sent_units;
  gf_t sent_pair[2][FEC_N];
  gf_t decoded_pair[2][FEC_N];
  fec_decode_t result[2];
  int distance[2];
  int restore[2];
  int counting;
  long restart_edge;
  long restart_window;
  int realign;
  long held_pair;
  int held_complete;
  long drained;
  long pairs_checked;
  long pairs_failed;
  long pairs_unknown;
  long pairs_corrected;
  long codewords_within;
  long codewords_beyond;
  long codewords_miscorrected;
  long totals[TOTALS];
  long marked[TOTALS];

  char message[NOTES][NOTE_SIZE];
  int message_head;
  int message_count;
  long failures;
} fr_system;

/* ----------------------------------------------------------------------------
 * Findings
 * ------------------------------------------------------------------------- */
static void note(fr_system *s, int failure, const char *format, ...)
    __attribute__((format(printf, 3, 4)));

static void note(fr_system *s, int failure, const char *format, ...) {
  va_list args;
  char *text;

  if (failure) s->failures++;
  if (s->message_count == NOTES) return;
  text = s->message[(s->message_head + s->message_count) % NOTES];
  va_start(args, format);
  vsnprintf(text, NOTE_SIZE, format, args);
  va_end(args);
  s->message_count++;
}

/* ----------------------------------------------------------------------------
 * Bit strings, bit 0 first in time
 * ------------------------------------------------------------------------- */
static void string_push(bit_string *string, uint64_t value, int count) {
  for (int i = 0; i < count; i++) {
    long position = string->bits;
    if (position / 64 + 2 > string->limbs) {
      long grown = string->limbs ? 2 * string->limbs : 4096;
      string->limb = (uint64_t *)realloc(string->limb, grown * sizeof *string->limb);
      if (!string->limb) abort();
      memset(string->limb + string->limbs, 0, (grown - string->limbs) * sizeof *string->limb);
      string->limbs = grown;
    }
    bit_put(string->limb, position, (int)((value >> i) & 1));
    string->bits++;
  }
}

static int string_bit(const bit_string *string, long i) {
  return bit_get(string->limb, i);
}

static uint64_t string_bits(const bit_string *string, long i, int count) {
  return bits_get(string->limb, i, count);
}

/* ----------------------------------------------------------------------------
 * Instance and scenario
 * ------------------------------------------------------------------------- */
void *fr_system_new(int seed, int decode_latency) {
  fr_system *s = (fr_system *)calloc(1, sizeof *s);

  if (!s) return NULL;
  gf_init();
  s->fec = fec_model_new(LANES, SKEW_WORDS, decode_latency, seed);
  if (!s->fec) {
    free(s);
    return NULL;
  }
  s->am_period = 19;
  s->marker_phase = 3;
  for (int p = 0; p < LANES; p++) s->perm[p] = p;
  s->next_pair = -1;
  s->first_pair = -1;
  s->held_pair = -1;
  fec_model_set(s->fec, "am_period", -1, s->am_period);
  fec_model_set(s->fec, "marker_phase", -1, s->marker_phase);
  return s;
}

/* Keys of the FEC model's scenario, kept here as well where the checks need
 * them */
int fr_system_set(void *handle, const char *key, int index, int value) {
  fr_system *s = (fr_system *)handle;
  int lane = index >= 0 && index < LANES;

  if (fec_model_set(s->fec, key, index, value)) return -1;
  if (!strcmp(key, "am_period")) s->am_period = value;
  if (!strcmp(key, "marker_phase")) s->marker_phase = value;
  if (!strcmp(key, "perm") && lane) s->perm[index] = value;
  if (!strcmp(key, "skew_bits") && lane) s->skew_bits[index] = value;
  return 0;
}

/* Items of the FEC model's scenario, such as symbol errors on one pair */
int fr_system_add(void *handle, const char *kind, int a, int b, int c, int d) {
  fr_system *s = (fr_system *)handle;

  return fec_model_add(s->fec, kind, a, b, c, d);
}

/* Channel p of a receiver model transmits physical lane p, mapped as the
 * transmitter of the receiver specification */
int fr_system_attach(void *handle, int lane, void *receiver, int gray, int precode) {
  fr_system *s = (fr_system *)handle;

  if (lane < 0 || lane >= LANES || !receiver) return -1;
  s->receiver[lane] = (fr_model *)receiver;
  s->gray[lane] = gray;
  s->precode[lane] = precode;
  return 0;
}

int fr_system_start(void *handle) {
  fr_system *s = (fr_system *)handle;
  int seen = 0;

  for (int p = 0; p < LANES; p++) {
    seen |= 1 << s->perm[p];
    if (!s->receiver[p]) return -1;
  }
  if (seen != (1 << LANES) - 1) return -1;
  fec_model_start_lanes(s->fec);
  return 0;
}

/* ----------------------------------------------------------------------------
 * Transmit side
 * ------------------------------------------------------------------------- */
/* One word of every physical lane from the FEC model. The model is kept in
 * reset, where each edge still advances its lane streams. */
static void pull_words(fr_system *s) {
  int valid = 0;

  for (int tries = 0; tries < 8 && !valid; tries++) {
    fec_model_edge(s->fec, 0);
    valid = 1;
    for (int p = 0; p < LANES; p++) valid &= fec_model_lane_valid(s->fec, p) != 0;
  }
  if (!valid) {
    note(s, 1, "the FEC model gave no lane words");
    abort();
  }
  for (int p = 0; p < LANES; p++) {
    for (int chunk = 0; chunk < LANE_WORD_BITS / 32; chunk++) {
      string_push(&s->sent[p], (uint32_t)fec_model_lane_data(s->fec, p, chunk), 32);
    }
  }
  s->pulls++;
}

/* Tops up the transmitted levels of channel p beyond every symbol that its
 * next AFE word can reach. The channel would otherwise send PRBS31 symbols of
 * its own, which the check at the next call catches. */
int fr_system_feed(void *handle, int lane) {
  fr_system *s = (fr_system *)handle;
  fr_channel *channel = &s->receiver[lane]->channel;
  double rate = 1.0 + channel->ppm * 1e-6;
  double reach;
  int64_t needed;
  int fresh = 0;

  if (s->fed_until[lane] && channel->next_symbol != s->fed_until[lane]) {
    note(s, 1, "lane %d: the channel sent %lld symbols of its own", lane,
         (long long)(channel->next_symbol - s->fed_until[lane]));
    fresh = 1;
  }

  reach = ((double)(channel->word + 1) * channel->symbols + 2.0 + fabs(channel->delay) +
           fabs(channel->phase_step)) * rate + fabs(channel->sj_amp);
  needed = (int64_t)ceil(reach) + channel->pulse_main + 16;
  if (!s->based[lane]) {
    s->symbol_base[lane] = channel->next_symbol;
    s->based[lane] = 1;
  }

  while (channel->next_symbol < needed) {
    long bit = 2 * s->fed[lane];
    int b0;
    int b1;
    int value;
    int level;

    while (s->sent[lane].bits < bit + 2) pull_words(s);
    b0 = string_bit(&s->sent[lane], bit);
    b1 = string_bit(&s->sent[lane], bit + 1);
    value = s->gray[lane] ? ((b1 << 1) | (b1 ^ b0)) : ((b1 << 1) | b0);
    level = s->precode[lane] ? ((value - s->level[lane]) & 3) : value;
    channel->level[channel->next_symbol & (FR_TX_RING - 1)] = (int8_t)level;
    channel->last_level = level;
    channel->next_symbol++;
    s->level[lane] = level;
    s->fed[lane]++;
  }
  s->fed_until[lane] = channel->next_symbol;
  return fresh;
}

/* Symbols of the word that the AFE has just sampled, slot by slot in time.
 * A backward slip moves the instant on by one UI, so the channel symbol in
 * between is never sampled and the receiver can never deliver it. Every such
 * symbol is listed, and every step must skip exactly as many symbols as it
 * made backward slips. */
static void skip_push(skip_list *list, long bit) {
  if (list->count % 1024 == 0) {
    list->bit = (long *)realloc(list->bit, (list->count + 1024) * sizeof *list->bit);
    if (!list->bit) abort();
  }
  list->bit[list->count++] = bit;
}

void fr_system_sampled(void *handle, int lane) {
  fr_system *s = (fr_system *)handle;
  fr_channel *channel;
  int64_t backward;
  long skipped = 0;

  if (lane < 0 || lane >= LANES || !s->based[lane]) return;
  channel = &s->receiver[lane]->channel;
  backward = channel->backward_slips - s->backward_seen[lane];
  s->backward_seen[lane] = channel->backward_slips;

  for (int slot = 0; slot < channel->symbols; slot++) {
    int64_t symbol = channel->slot_symbol[slot];
    if (s->sampled[lane]) {
      for (int64_t missed = s->last_symbol[lane] + 1; missed < symbol; missed++) {
        skip_push(&s->skips[lane], 2 * (long)(missed - s->symbol_base[lane]));
        skipped++;
      }
    }
    s->last_symbol[lane] = symbol;
    s->sampled[lane] = 1;
  }
  if (s->tracking[lane] && skipped != backward) {
    s->skip_mismatches[lane]++;
    note(s, 1, "lane %d: AFE word %lld skipped %ld symbols with %lld backward slips", lane,
         (long long)channel->word - 1, skipped, (long long)backward);
  }
}

/* ----------------------------------------------------------------------------
 * Receive side
 * ------------------------------------------------------------------------- */
void fr_system_lane_chunk(void *handle, int lane, int chunk, int value) {
  fr_system *s = (fr_system *)handle;

  if (lane < 0 || lane >= LANES || chunk < 0 || chunk >= LANE_WORD_BITS / 32) return;
  s->word_chunk[lane][chunk] = (uint32_t)value;
}

void fr_system_track(void *handle, int lane) {
  fr_system *s = (fr_system *)handle;

  if (lane >= 0 && lane < LANES) s->tracking[lane] = 1;
}

/* Every even position of the sent stream where the window starting at
 * received bit r matches exactly. The place is taken only when it is
 * unique. */
static void place(fr_system *s, int p, long r) {
  const bit_string *sent = &s->sent[p];
  uint64_t low = string_bits(&s->received[p], r, 64);
  uint64_t high = string_bits(&s->received[p], r + 64, 64);
  long found = -1;
  int matches = 0;

  for (long x = 0; x + PLACE_BITS <= sent->bits; x += 2) {
    if (string_bits(sent, x, 64) != low || string_bits(sent, x + 64, 64) != high) continue;
    found = x;
    matches++;
  }
  s->tries[p]++;
  if (matches == 1) {
    skip_list *skips = &s->skips[p];
    while (skips->next < skips->count && skips->bit[skips->next] < found) skips->next++;
    s->placed[p] = 1;
    s->offset[p] = found - r;
    s->placed_from[p] = r;
    s->places[p]++;
    s->tries[p] = 0;
    note(s, 0, "lane %d: received bit %ld is sent bit %ld", p, r, found);
  } else if (s->tries[p] == PLACE_TRIES) {
    note(s, 1, "lane %d: %d received words match no single place in the sent stream", p,
         PLACE_TRIES);
  }
}

/* The received stream is the sent stream without the symbols that the AFE
 * never sampled, so the offset grows by one symbol at each of them */
static void compare_word(fr_system *s, int p, long r) {
  skip_list *skips = &s->skips[p];
  long x = r + s->offset[p];
  int bits = 0;
  int symbols = 0;

  for (int i = 0; i < LANE_WORD_BITS; i += 2) {
    uint64_t got;
    uint64_t want;

    while (skips->next < skips->count && skips->bit[skips->next] <= x + i) {
      if (skips->bit[skips->next] == x + i) {
        s->offset[p] += 2;
        s->skipped_tracked[p]++;
        x += 2;
      }
      skips->next++;
    }
    if (x < 0 || x + i + 2 > s->sent[p].bits) {
      note(s, 1, "lane %d: received bit %ld lies outside the sent stream", p, r + i);
      s->placed[p] = 0;
      return;
    }
    got = string_bits(&s->received[p], r + i, 2);
    want = string_bits(&s->sent[p], x + i, 2);
    bits += __builtin_popcountll(got ^ want);
    symbols += got != want;
  }
  if (bits >= LOST_BITS) {
    note(s, 1, "lane %d: the received word at bit %ld differs in %d bits, so the receiver lost "
               "or repeated symbols", p, r, bits);
    s->placed[p] = 0;
    s->losses[p]++;
    return;
  }
  s->compared_bits[p] += LANE_WORD_BITS;
  s->bit_errors[p] += bits;
  s->symbol_errors[p] += symbols;
}

void fr_system_lane_word(void *handle, int lane, int edge) {
  fr_system *s = (fr_system *)handle;
  long r;

  if (lane < 0 || lane >= LANES) return;
  r = s->received[lane].bits;
  for (int chunk = 0; chunk < LANE_WORD_BITS / 32; chunk++) {
    string_push(&s->received[lane], s->word_chunk[lane][chunk], 32);
  }
  if (s->word_edges[lane] % 4096 == 0) {
    s->word_edge[lane] = (long *)realloc(s->word_edge[lane],
                                         (s->word_edges[lane] + 4096) * sizeof(long));
    if (!s->word_edge[lane]) abort();
  }
  s->word_edge[lane][s->word_edges[lane]++] = edge;

  if (!s->tracking[lane]) return;
  if (!s->placed[lane]) place(s, lane, r);
  if (s->placed[lane]) compare_word(s, lane, r);
}

/* ----------------------------------------------------------------------------
 * Pairs
 * ------------------------------------------------------------------------- */
static int is_marker_pair(const fr_system *s, long n) {
  return n >= s->marker_phase && (n - s->marker_phase) % s->am_period == 0;
}

static int pair_sent(const fr_system *s, long n) {
  if (n < 0) return 0;
  for (int p = 0; p < LANES; p++) {
    if (s->skew_bits[p] + (n + 1) * LANE_PAIR_BITS > s->sent[p].bits) return 0;
  }
  return 1;
}

/* Pair n from the lane streams, sent or as received through the place of
 * each lane. Unit u of a logical lane is pair unit 4u + lane, A first. */
static int gather_pair(const fr_system *s, long n, int received, gf_t pair[2][FEC_N]) {
  for (int p = 0; p < LANES; p++) {
    const bit_string *string = received ? &s->received[p] : &s->sent[p];
    long base = s->skew_bits[p] + n * LANE_PAIR_BITS - (received ? s->offset[p] : 0);

    if (received && (!s->placed[p] || s->skipped_tracked[p])) return 0;
    if (base < 0 || base + LANE_PAIR_BITS > string->bits) return 0;
    for (int u = 0; u < LANE_UNITS; u++) {
      uint64_t unit = string_bits(string, base + (long)u * FEC_UNIT_BITS, FEC_UNIT_BITS);
      int k = u * LANES + s->perm[p];
      pair[0][k] = (gf_t)(unit & 0x3FF);
      pair[1][k] = (gf_t)(unit >> FEC_SYMBOL_BITS);
    }
  }
  return 1;
}

static int output_unit(const fr_system *s, int u, int codeword) {
  int bit = u * FEC_UNIT_BITS + codeword * FEC_SYMBOL_BITS;
  uint64_t pair = s->chunk[bit / 32] | (uint64_t)s->chunk[bit / 32 + 1] << 32;

  return (int)((pair >> (bit % 32)) & 0x3FF);
}

/* Pair n as the FEC model encoded it, before any injected error */
static const fec_tx_pair_t *encoded_pair(const fr_system *s, long n) {
  return tx_pair((fec_model_t *)s->fec, n);
}

/* Units of decoder word 0 of pair n that differ from the output word. A
 * symbol may leave as encoded, when its codeword was corrected, or as sent
 * or received, when it was not. */
static int word0_distance(const fr_system *s, long n) {
  gf_t line[2][FEC_N];
  gf_t received[2][FEC_N];
  const fec_tx_pair_t *encoded;
  int known;
  int distance = 0;

  if (!gather_pair(s, n, 0, line)) return UNITS;
  known = gather_pair(s, n, 1, received);
  encoded = encoded_pair(s, n);
  for (int u = 0; u < UNITS; u++) {
    for (int c = 0; c < 2; c++) {
      gf_t seen = (gf_t)output_unit(s, u, c);
      if (seen != encoded->sent[c][u] && seen != line[c][u] && !(known && seen == received[c][u])) {
        distance++;
        break;
      }
    }
  }
  return distance;
}

/* A pair that does not follow the one before it is found by its first
 * decoder word among the pairs sent so far, marker pairs only when it
 * carries fec_marker */
static long identify(fr_system *s, long edge, int marker) {
  long best = -1;
  int best_distance = UNITS + 1;

  if (s->next_pair >= 0 && word0_distance(s, s->next_pair) == 0) return s->next_pair;
  for (long n = marker ? s->marker_phase : 0; pair_sent(s, n); n += marker ? s->am_period : 1) {
    int distance = word0_distance(s, n);
    if (distance < best_distance) {
      best = n;
      best_distance = distance;
    }
    if (distance == 0) break;
  }
  if (best_distance != 0) {
    note(s, 1, "edge %ld: the pair matches no %spair sent, the nearest (pair %ld) differs in %d of "
               "the %d units of its first word", edge, marker ? "marker " : "", best,
         best_distance, UNITS);
  }
  return best;
}

static void take_counts(fr_system *s) {
  s->totals[TOTAL_PAIRS]++;
  for (int c = 0; c < 2; c++) {
    const fec_decode_t *result = &s->result[c];
    if (!result->correctable) {
      s->totals[TOTAL_UNCORRECTABLE]++;
      s->totals[TOTAL_HIST + FEC_HIST_BINS - 1]++;
      continue;
    }
    s->totals[TOTAL_CORRECTED] += result->symbols > 0;
    s->totals[TOTAL_HIST + result->symbols]++;
    s->totals[TOTAL_SYMBOLS] += result->symbols;
    s->totals[TOTAL_BITS] += result->bits;
    for (int k = 0; k < FEC_N; k++) {
      s->totals[TOTAL_LANE_SYMBOLS + k % LANES] += result->error[k] != 0;
    }
  }
}

/* The first word of a pair: which pair was sent, what the decoder must make
 * of it as received, and its flags */
static void begin_pair(fr_system *s, long edge, int marker) {
  gf_t line[2][FEC_N];
  gf_t received[2][FEC_N];
  char why[200];

  if (s->in_pair) {
    note(s, 1, "edge %ld: pair %ld ended after %d of its %d words", edge, s->pair, s->word,
         PAIR_WORDS);
  }
  s->in_pair = 1;
  s->word = 0;
  s->pair_decode_units = 0;
  s->pair_sent_units = 0;

  /* Pairs left in the decoder by a RESTART still follow the last one, and
   * the first pair of the next alignment is a marker pair */
  if (s->realign && edge > s->restart_edge + s->restart_window) {
    s->realign = 0;
    s->next_pair = -1;
    if (!marker) note(s, 1, "edge %ld: the first pair after RESTART has fec_marker low", edge);
  }
  if (s->realign) s->drained++;
  s->pair = identify(s, edge, marker);
  if (s->next_pair >= 0 && s->pair != s->next_pair) {
    note(s, 1, "edge %ld: pair %ld follows pair %ld", edge, s->pair, s->next_pair - 1);
  }
  if (s->pair >= 0 && is_marker_pair(s, s->pair) != marker) {
    note(s, 1, "edge %ld: pair %ld has fec_marker %d", edge, s->pair, marker);
  }
  if (s->first_pair < 0 && !s->realign) s->first_pair = s->pair;
  s->next_pair = s->pair >= 0 ? s->pair + 1 : -1;

  /* The lane streams carry the model's pair with its injected errors, and
   * the pair as encoded is what correction must restore */
  if (s->pair < 0 || !gather_pair(s, s->pair, 0, line)) {
    note(s, 1, "edge %ld: pair %ld was never sent", edge, s->pair);
    memset(line, 0, sizeof line);
    memset(s->sent_pair, 0, sizeof s->sent_pair);
  } else {
    const fec_tx_pair_t *encoded = encoded_pair(s, s->pair);
    memcpy(s->sent_pair, encoded->sent, sizeof s->sent_pair);
    for (int c = 0; c < 2; c++) {
      if (memcmp(line[c], encoded->received[c], sizeof line[c])) {
        note(s, 1, "pair %ld: codeword %c on the lanes differs from the model's, so the lane "
                   "streams were read wrongly", s->pair, "AB"[c]);
      }
    }
  }
  for (int c = 0; c < 2; c++) {
    if (!rs_is_codeword(s->sent_pair[c])) {
      note(s, 1, "pair %ld: encoded codeword %c is no codeword", s->pair, "AB"[c]);
    }
  }

  s->received_known = s->pair >= 0 && gather_pair(s, s->pair, 1, received);
  s->expected_flags = 0;
  for (int c = 0; c < 2; c++) {
    s->restore[c] = 1;
    if (s->received_known) {
      s->distance[c] = rs_distance(received[c], s->sent_pair[c]);
      s->restore[c] = s->distance[c] <= FEC_T;
      rs_decode(received[c], &s->result[c]);
      if (rs_check(received[c], &s->result[c], s->sent_pair[c], why, sizeof why)) {
        note(s, 1, "pair %ld codeword %c: the model's decoder fails its own check: %s", s->pair,
             "AB"[c], why);
      }
    } else {
      memset(&s->result[c], 0, sizeof s->result[c]);
      memcpy(s->result[c].corrected, s->sent_pair[c], sizeof s->result[c].corrected);
      s->result[c].correctable = 1;
    }
    memcpy(s->decoded_pair[c], s->result[c].corrected, sizeof s->decoded_pair[c]);
    if (!s->result[c].correctable) s->expected_flags |= 1 << c;
  }
  if (!s->received_known && s->counting) s->pairs_unknown++;
}

void fr_system_output_chunk(void *handle, int chunk, int value) {
  fr_system *s = (fr_system *)handle;

  if (chunk >= 0 && chunk < OUTPUT_CHUNKS) s->chunk[chunk] = (uint32_t)value;
}

/* One output word. Returns the failures that it adds. */
int fr_system_output_word(void *handle, int edge, int start, int marker, int flags) {
  fr_system *s = (fr_system *)handle;
  long before = s->failures;
  int first_decode = -1;
  int first_sent = -1;
  int decode_units = 0;
  int sent_units = 0;

  if (start) {
    begin_pair(s, edge, marker);
    s->pair_flags = flags;
    if (flags != s->expected_flags) {
      note(s, 1, "edge %d: pair %ld has fec_uncorrectable %d, the model's decoder gives %d",
           edge, s->pair, flags, s->expected_flags);
    }
  } else if (!s->in_pair) {
    note(s, 1, "edge %d: output word without fec_start", edge);
    return (int)(s->failures - before);
  } else {
    if (marker) note(s, 1, "edge %d: fec_marker without fec_start", edge);
    if (flags != s->pair_flags) {
      note(s, 1, "edge %d: pair %ld word %d has fec_uncorrectable %d after %d on its first word",
           edge, s->pair, s->word, flags, s->pair_flags);
    }
  }

  for (int u = 0; u < UNITS; u++) {
    int k = s->word * UNITS + u;
    int a = output_unit(s, u, 0);
    int b = output_unit(s, u, 1);
    if (a != s->decoded_pair[0][k] || b != s->decoded_pair[1][k]) {
      if (first_decode < 0) first_decode = k;
      decode_units++;
    }
    if ((s->restore[0] && a != s->sent_pair[0][k]) || (s->restore[1] && b != s->sent_pair[1][k])) {
      if (first_sent < 0) first_sent = k;
      sent_units++;
    }
  }
  if (decode_units) {
    int k = first_decode;
    note(s, 1, "edge %d: pair %ld word %d differs from the model's decoder in %d units, the first "
               "unit %d expected A 0x%03x B 0x%03x, seen A 0x%03x B 0x%03x", edge, s->pair, s->word,
         decode_units, k, s->decoded_pair[0][k], s->decoded_pair[1][k],
         output_unit(s, k - s->word * UNITS, 0), output_unit(s, k - s->word * UNITS, 1));
  }
  if (sent_units && !decode_units) {
    note(s, 1, "edge %d: pair %ld word %d differs from the pair sent in %d units from unit %d, as "
               "the model decodes the pair received",
         edge, s->pair, s->word, sent_units, first_sent);
  } else if (sent_units) {
    note(s, 1, "edge %d: pair %ld word %d differs from the pair sent in %d units", edge, s->pair,
         s->word, sent_units);
  }
  s->pair_decode_units += decode_units;
  s->pair_sent_units += sent_units;

  s->word++;
  if (s->word == PAIR_WORDS) {
    s->in_pair = 0;
    s->pairs_checked++;
    if (s->pair == s->held_pair) s->held_complete = 1;
    if (s->pair_decode_units || s->pair_sent_units || s->failures != before) s->pairs_failed++;
    if (s->received_known && (s->result[0].symbols || s->result[1].symbols)) s->pairs_corrected++;
    if (s->counting) take_counts(s);
    for (int c = 0; c < 2 && s->counting && s->received_known; c++) {
      if (s->restore[c]) {
        s->codewords_within++;
      } else {
        s->codewords_beyond++;
        s->codewords_miscorrected += s->result[c].correctable;
      }
    }
  }
  return (int)(s->failures - before);
}

/* The counters restart from zero with a CLEAR about to land, at a time when
 * no pair is completing */
void fr_system_clear(void *handle) {
  fr_system *s = (fr_system *)handle;

  memset(s->totals, 0, sizeof s->totals);
  s->counting = 1;
  s->pairs_checked = 0;
  s->pairs_failed = 0;
  s->pairs_corrected = 0;
  s->codewords_within = 0;
  s->codewords_beyond = 0;
  s->codewords_miscorrected = 0;
}

/* A RESTART lands at this edge. Pairs may leave the decoder for the given
 * number of clocks, and any later pair belongs to the next alignment, whose
 * first pair sets the skew. */
void fr_system_restart(void *handle, int edge, int window) {
  fr_system *s = (fr_system *)handle;

  s->restart_edge = edge;
  s->restart_window = window;
  s->realign = 1;
  s->first_pair = -1;
  s->held_pair = s->in_pair ? s->pair : -1;
  s->held_complete = 0;
  s->drained = 0;
}

/* The expected counters as they stand, for a snapshot about to be taken */
void fr_system_mark(void *handle) {
  fr_system *s = (fr_system *)handle;

  memcpy(s->marked, s->totals, sizeof s->marked);
}

/* ----------------------------------------------------------------------------
 * Skew of the first alignment
 * ------------------------------------------------------------------------- */
/* The marker of the first pair presented starts in lane word W of physical
 * lane p, and its check is made when word W + 1 is accepted. The skew is
 * the distance of that edge from the earliest lane's. */
static long marker_check_edge(const fr_system *s, int p, long n) {
  long r = s->skew_bits[p] + n * LANE_PAIR_BITS - s->offset[p];
  long word;

  if (r < 0) return -1;
  word = r / LANE_WORD_BITS + 1;
  if (word >= s->word_edges[p]) return -1;
  return s->word_edge[p][word];
}

static long check_edge(const fr_system *s, int p) {
  if (s->first_pair < 0 || !s->placed[p]) return -1;
  return marker_check_edge(s, p, s->first_pair);
}

static int expected_skew(const fr_system *s, int lane) {
  long earliest = -1;

  for (int p = 0; p < LANES; p++) {
    long edge = check_edge(s, p);
    if (edge < 0) return -1;
    if (earliest < 0 || edge < earliest) earliest = edge;
  }
  return (int)(check_edge(s, lane) - earliest);
}

/* ----------------------------------------------------------------------------
 * Markers and bursts as received
 * ------------------------------------------------------------------------- */
/* Bits in which the marker of pair n, as physical lane p delivered it,
 * differs from the marker as encoded, or -1 where the received bits are not
 * known */
int fr_system_marker_distance(void *handle, int lane, int pair) {
  fr_system *s = (fr_system *)handle;
  const fec_tx_pair_t *encoded;
  long r;
  int distance = 0;

  if (lane < 0 || lane >= LANES || !is_marker_pair(s, pair)) return -1;
  if (!s->placed[lane] || s->skipped_tracked[lane]) return -1;
  r = s->skew_bits[lane] + pair * LANE_PAIR_BITS - s->offset[lane];
  if (r < s->placed_from[lane] || r + FEC_MARKER_BITS > s->received[lane].bits) return -1;
  encoded = encoded_pair(s, pair);
  for (int i = 0; i < FEC_MARKER_BITS; i++) {
    int k = (i / FEC_UNIT_BITS) * LANES + s->perm[lane];
    int within = i % FEC_UNIT_BITS;
    int sent = (encoded->sent[within / FEC_SYMBOL_BITS][k] >> (within % FEC_SYMBOL_BITS)) & 1;
    distance += sent != string_bit(&s->received[lane], r + i);
  }
  return distance;
}

/* Markers of physical lane p beyond the tolerance whose counts land in
 * [first_edge, last_edge), the count of a marker landing the given latency
 * after the edge that accepts the second word of its window. Every marker
 * in that span is taken as checked, so the span must see the lane in
 * confirm or locked. Returns -1 when such a marker is not known. */
int fr_system_bad_markers(void *handle, int lane, int first_edge, int last_edge, int tolerance,
                          int latency) {
  fr_system *s = (fr_system *)handle;
  int bad = 0;

  if (lane < 0 || lane >= LANES || !s->placed[lane]) return -1;
  for (long n = s->marker_phase;; n += s->am_period) {
    long r = s->skew_bits[lane] + n * LANE_PAIR_BITS - s->offset[lane];
    long edge;
    int distance;

    if (r < 0) continue;
    edge = marker_check_edge(s, lane, n);
    if (edge < 0 || edge + latency >= last_edge) break;
    if (edge + latency < first_edge) continue;
    distance = fr_system_marker_distance(handle, lane, (int)n);
    if (distance < 0) {
      note(s, 1, "lane %d: the marker of pair %ld, counted at edge %ld, was not received in a "
                 "known place", lane, n, edge + latency);
      return -1;
    }
    bad += distance > tolerance;
  }
  return bad;
}

/* With received 1, the symbols that the model's decoder corrects in codeword
 * c of pair n as received, -1 when it is uncorrectable and -2 when the pair
 * was not received in a known place. With received 0, the symbol errors of
 * the model's pair on the lanes. */
int fr_system_outcome(void *handle, int pair, int codeword, int received) {
  fr_system *s = (fr_system *)handle;
  gf_t word[2][FEC_N];
  fec_decode_t result;

  if (pair < 0 || codeword < 0 || codeword > 1 || !pair_sent(s, pair)) return -2;
  if (!received) return encoded_pair(s, pair)->errors[codeword];
  if (!gather_pair(s, pair, 1, word)) return -2;
  rs_decode(word[codeword], &result);
  return result.correctable ? result.symbols : -1;
}

/* ----------------------------------------------------------------------------
 * Queries
 * ------------------------------------------------------------------------- */
long long fr_system_get(void *handle, const char *key, int index) {
  fr_system *s = (fr_system *)handle;
  int lane = index >= 0 && index < LANES ? index : 0;

  if (!strcmp(key, "failures")) return s->failures;
  if (!strcmp(key, "pairs_checked")) return s->pairs_checked;
  if (!strcmp(key, "pairs_failed")) return s->pairs_failed;
  if (!strcmp(key, "pairs_unknown")) return s->pairs_unknown;
  if (!strcmp(key, "pairs_corrected")) return s->pairs_corrected;
  if (!strcmp(key, "codewords_within")) return s->codewords_within;
  if (!strcmp(key, "codewords_beyond")) return s->codewords_beyond;
  if (!strcmp(key, "codewords_miscorrected")) return s->codewords_miscorrected;
  if (!strcmp(key, "skipped_tracked")) return s->skipped_tracked[lane];
  if (!strcmp(key, "skip_mismatches")) return s->skip_mismatches[lane];
  if (!strcmp(key, "backward_slips")) return s->receiver[lane]->channel.backward_slips;
  if (!strcmp(key, "first_pair")) return s->first_pair;
  if (!strcmp(key, "in_pair")) return s->in_pair;
  if (!strcmp(key, "pair")) return s->pair;
  if (!strcmp(key, "held_pair")) return s->held_pair;
  if (!strcmp(key, "held_complete")) return s->held_complete;
  if (!strcmp(key, "drained")) return s->drained;
  if (!strcmp(key, "pairs_built")) {
    const fec_model_t *model = (const fec_model_t *)s->fec;
    long built = 0;
    for (int p = 0; p < LANES; p++) {
      if (model->stream[p].next_pair > built) built = model->stream[p].next_pair;
    }
    return built;
  }
  if (!strcmp(key, "skew")) return expected_skew(s, lane);
  if (!strcmp(key, "placed")) return s->placed[lane];
  if (!strcmp(key, "places")) return s->places[lane];
  if (!strcmp(key, "losses")) return s->losses[lane];
  if (!strcmp(key, "compared_bits")) return s->compared_bits[lane];
  if (!strcmp(key, "bit_errors")) return s->bit_errors[lane];
  if (!strcmp(key, "symbol_errors")) return s->symbol_errors[lane];
  if (!strcmp(key, "sent_bits")) return s->sent[lane].bits;
  if (!strcmp(key, "received_bits")) return s->received[lane].bits;
  if (!strcmp(key, "expected") && index >= 0 && index < TOTALS) return s->marked[index];
  note(s, 1, "unknown query %s[%d]", key, index);
  return -1;
}

const char *fr_system_message(void *handle) {
  static char text[NOTE_SIZE];
  fr_system *s = (fr_system *)handle;

  if (!s->message_count) return "";
  memcpy(text, s->message[s->message_head], NOTE_SIZE);
  s->message_head = (s->message_head + 1) % NOTES;
  s->message_count--;
  return text;
}
