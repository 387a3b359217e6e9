/* ============================================================================
 * fr_fec_model.c
 * Lane lock, alignment, gearbox, decoding, registers and counters
 * ============================================================================
 */
#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_fec_block.h"

/* ----------------------------------------------------------------------------
 * Register map
 * ------------------------------------------------------------------------- */
#define REG_CTRL             0x000
#define REG_AM_PERIOD        0x004
#define REG_MARKER           0x008
#define REG_ALIGN            0x00C
#define REG_STATUS           0x010
#define REG_CNT_CTRL         0x014
#define REG_LANE_STATUS      0x020
#define REG_CNT_PAIRS        0x100
#define REG_CNT_BITS_LO      0x110
#define REG_CNT_BITS_HI      0x114
#define REG_CNT_LANE_SYMBOLS 0x120
#define REG_CNT_MISMATCH     0x140
#define REG_CNT_LOCK_LOSS    0x160
#define REG_HIST             0x180

#define COUNT_LATENCY        2
#define LANE_COUNT_LATENCY   6
#define ALIGN_COUNT_SPAN     (4 + LANE_GUARD)
#define MODE_LEAD            2

/* ----------------------------------------------------------------------------
 * Findings
 * ------------------------------------------------------------------------- */
void model_note(fec_model_t *m, int failure, const char *format, ...) {
  va_list args;
  int slot;

  if (failure) m->failures++;
  if (m->message_count == MESSAGES) return;
  slot = (m->message_head + m->message_count) % MESSAGES;
  va_start(args, format);
  vsnprintf(m->message[slot], MESSAGE_SIZE, format, args);
  va_end(args);
  m->message_count++;
}

static void undecidable(fec_model_t *m, const char *what) {
  m->undecidable++;
  model_note(m, 1, "edge %ld: undecidable run, %s", m->edge, what);
}

/* ----------------------------------------------------------------------------
 * Counters
 * ------------------------------------------------------------------------- */
static uint64_t counter_max(const fec_model_t *m, int counter) {
  int width = counter == CNT_BITS ? m->bits_width : m->count_width;
  return width >= 64 ? ~0ULL : (1ULL << width) - 1;
}

static uint64_t saturate(const fec_model_t *m, int counter, uint64_t value) {
  uint64_t limit = counter_max(m, counter);
  return value > limit ? limit : value;
}

static void count(fec_model_t *m, int counter, uint64_t amount, long first, long last, int maybe) {
  fec_event_t *event;

  if (!amount) return;
  if (m->events == MAX_EVENTS) {
    model_note(m, 1, "edge %ld: counter event list full", m->edge);
    return;
  }
  event = &m->event[m->events++];
  event->counter = counter;
  event->amount = amount;
  event->first = first;
  event->last = last;
  event->maybe = maybe;
}

/* Counts that have landed for certain, or perhaps, before this edge */
static void fold_counts(fec_model_t *m) {
  int kept = 0;
  for (int i = 0; i < m->events; i++) {
    fec_event_t *event = &m->event[i];
    if (event->last < m->edge) {
      fec_range_t *live = &m->live[event->counter];
      if (!event->maybe) live->low = saturate(m, event->counter, live->low + event->amount);
      live->high = saturate(m, event->counter, live->high + event->amount);
    } else {
      m->event[kept++] = *event;
    }
  }
  m->events = kept;
}

static void take_snapshot(fec_model_t *m) {
  for (int c = 0; c < COUNTERS; c++) m->snapshot[c] = m->live[c];
  for (int i = 0; i < m->events; i++) {
    const fec_event_t *event = &m->event[i];
    if (event->first < m->edge) {
      fec_range_t *snapshot = &m->snapshot[event->counter];
      snapshot->high = saturate(m, event->counter, snapshot->high + event->amount);
    }
  }
}

static void clear_counts(fec_model_t *m) {
  memset(m->live, 0, sizeof m->live);
  for (int i = 0; i < m->events; i++) {
    if (m->event[i].first < m->edge) m->event[i].maybe = 1;
  }
}

/* Lane events are counted at the edge at which the word that completes
 * the marker's window is accepted, and land exactly LANE_COUNT_LATENCY
 * edges later */
static void lane_event(fec_model_t *m, int counter) {
  long land = m->edge + LANE_COUNT_LATENCY;
  count(m, counter, 1, land, land, 0);
}

/* The specification gives no latency for the skew error and alignment loss
 * counts, so they may land anywhere in a span from their cause */
static void align_event(fec_model_t *m, int counter, int maybe) {
  count(m, counter, 1, m->edge, m->edge + ALIGN_COUNT_SPAN, maybe);
}

/* ----------------------------------------------------------------------------
 * Register history
 * ------------------------------------------------------------------------- */
static void history_reset(fec_history_t *history, long edge, uint32_t value, uint32_t unknown) {
  history->head = 0;
  history->size = 1;
  history->edge[0] = edge;
  history->value[0] = value;
  history->unknown[0] = unknown;
}

static void history_push(fec_history_t *history, long edge, uint32_t value, uint32_t unknown) {
  int last = (history->head + history->size - 1) % HISTORY_STEPS;
  if (history->size && history->value[last] == value && history->unknown[last] == unknown) return;
  if (history->size == HISTORY_STEPS) {
    history->head = (history->head + 1) % HISTORY_STEPS;
    history->size--;
  }
  last = (history->head + history->size) % HISTORY_STEPS;
  history->edge[last] = edge;
  history->value[last] = value;
  history->unknown[last] = unknown;
  history->size++;
}

/* Whether the value is one that the register held at some edge in
 * [first, last], with unknown bits left out */
static int history_allows(const fec_history_t *history, long first, long last, uint32_t value) {
  for (int i = 0; i < history->size; i++) {
    int slot = (history->head + i) % HISTORY_STEPS;
    long from = history->edge[slot];
    long until = i + 1 < history->size ? history->edge[(slot + 1) % HISTORY_STEPS] - 1 : last;
    if (until < first || from > last) continue;
    if (((value ^ history->value[slot]) & ~history->unknown[slot]) == 0) return 1;
  }
  return 0;
}

static uint32_t history_now(const fec_history_t *history) {
  return history->value[(history->head + history->size - 1) % HISTORY_STEPS];
}

/* ----------------------------------------------------------------------------
 * Lane words
 * ------------------------------------------------------------------------- */
static const fec_word_t *lane_word(const fec_lane_t *lane, long index) {
  return &lane->word[index % FEC_HISTORY];
}

static void window(const fec_lane_t *lane, long first, uint64_t *limbs) {
  memcpy(limbs, lane_word(lane, first)->bits, sizeof(uint64_t) * FEC_WORD_LIMBS);
  memcpy(limbs + FEC_WORD_LIMBS, lane_word(lane, first + 1)->bits, sizeof(uint64_t) * FEC_WORD_LIMBS);
  limbs[2 * FEC_WORD_LIMBS] = 0;
}

static long period_bits(const fec_model_t *m) {
  return (long)m->taken.am_period * m->lane_pair_bits;
}

/* ----------------------------------------------------------------------------
 * Resume guards
 * ------------------------------------------------------------------------- */
/* Every lane returns to search at some edge in [first, last] that the
 * specification leaves free. A marker that starts in a word accepted inside
 * the window could be found or missed, so the run cannot be decided. */
static void guard_resume(fec_model_t *m, long first, long last) {
  for (int p = 0; p < m->lanes; p++) {
    const fec_lane_t *lane = &m->lane[p];
    long oldest = lane->accepted > FEC_HISTORY ? lane->accepted - FEC_HISTORY : 0;
    for (long w = lane->accepted - 1; w >= oldest; w--) {
      const fec_word_t *word = lane_word(lane, w);
      if (word->edge < first) break;
      if (word->edge <= last && word->marked) {
        undecidable(m, "a marker falls inside the guard of a return to search");
        return;
      }
    }
  }
  if (first > m->guard_last) m->guard_first = first;
  if (last > m->guard_last) m->guard_last = last;
}

static void lanes_to_search(fec_model_t *m) {
  for (int p = 0; p < m->lanes; p++) {
    fec_lane_t *lane = &m->lane[p];
    lane->state = LOCK_SEARCH;
    lane->resume_next = 1;
    lane->tag_valid = 0;
  }
}

/* ----------------------------------------------------------------------------
 * End of alignment
 * ------------------------------------------------------------------------- */
/* Pairs that complete in [optional_first, optional_last] may or may not have
 * left the gearbox when the end acts, so they are optional */
static void end_alignment(fec_model_t *m, int count_loss, long optional_first, long optional_last,
                          long resume_first, long resume_last) {
  int group;

  if (m->align_state != ALIGN_ALIGNED) return;
  m->align_state = ALIGN_WAIT;
  m->last_wait_tag_edge = -1000000;
  if (count_loss) {
    int maybe = m->edge - m->last_restart_edge <= LANE_GUARD;
    align_event(m, CNT_ALIGN_LOSS, maybe);
    m->loss_event_edge = m->edge;
    m->align_losses++;
  }

  group = ++m->groups;
  for (int i = 0; i < m->queue_size; i++) {
    fec_pair_t *pair = &m->queue[(m->queue_head + i) % PAIR_QUEUE];
    if (pair->complete_edge >= optional_first && pair->status == PAIR_REQUIRED) {
      pair->status = PAIR_OPTIONAL;
      pair->group = group;
    }
  }
  m->speculate_until = optional_last;
  m->speculate_group = group;
  lanes_to_search(m);
  guard_resume(m, resume_first, resume_last);
}

/* ----------------------------------------------------------------------------
 * Marker lock
 * ------------------------------------------------------------------------- */
static int search_word(const fec_model_t *m, const uint64_t *limbs, int *lane_number, int *count) {
  for (int offset = 0; offset < FEC_WORD_BITS; offset++) {
    uint64_t x = bits_get(limbs, offset, 64);
    if ((x & ((1ULL << FEC_SYNC_BITS) - 1)) != FEC_SYNC) continue;
    unsigned number = (unsigned)((x >> 40) & 0xFF);
    unsigned complement = (unsigned)((x >> 48) & 0xFF);
    unsigned value = (unsigned)((x >> 56) & 0xF);
    unsigned value_complement = (unsigned)((x >> 60) & 0xF);
    if (number >= (unsigned)m->lanes || complement != (~number & 0xFF) ||
        value_complement != (~value & 0xF)) {
      continue;
    }
    *lane_number = (int)number;
    *count = (int)value;
    return offset;
  }
  return -1;
}

static int sync_at(const uint64_t *limbs, int offset) {
  return (bits_get(limbs, offset, 64) & ((1ULL << FEC_SYNC_BITS) - 1)) == FEC_SYNC;
}

/* Slip positions before the window's first bit cannot be seen in the 375
 * bits of the check, so only those inside it are tried */
static int slip_seen(const uint64_t *limbs, int offset) {
  for (int k = 1; k <= FEC_SLIP_BITS; k++) {
    if (sync_at(limbs, offset + k)) return 1;
    if (offset - k >= 0 && sync_at(limbs, offset - k)) return 1;
  }
  return 0;
}

static void lose_lock(fec_model_t *m, int p, long next_search) {
  fec_lane_t *lane = &m->lane[p];
  lane->state = LOCK_SEARCH;
  lane->search_from = next_search;
  lane_event(m, CNT_LOCK_LOSS + p);
  if (m->align_state == ALIGN_ALIGNED) {
    end_alignment(m, 1, m->edge - LANE_GUARD, m->edge + LANE_GUARD, m->edge, m->edge + LANE_GUARD);
  }
}

static void check_marker(fec_model_t *m, int p, long w) {
  fec_lane_t *lane = &m->lane[p];
  uint64_t limbs[2 * FEC_WORD_LIMBS + 1];
  long first = lane->expected / FEC_WORD_BITS;
  int offset = (int)(lane->expected % FEC_WORD_BITS);
  fec_marker_t marker = marker_bits((unsigned)lane->lane_number, (unsigned)lane->count);
  uint64_t low, high;
  int distance, good;

  window(lane, first, limbs);
  low = bits_get(limbs, offset, 64);
  high = bits_get(limbs, offset + 64, FEC_MARKER_BITS - 64);
  distance = __builtin_popcountll(low ^ marker.low) + __builtin_popcountll(high ^ marker.high);
  good = distance <= m->taken.tolerance;

  if (good) lane->offsets_seen[offset / 32] |= 1u << (offset % 32);
  if (lane->state == LOCK_CONFIRM) {
    if (good) {
      if (++lane->good >= m->taken.confirm) {
        lane->state = LOCK_LOCKED;
        lane->bad = 0;
      }
    } else {
      lane_event(m, CNT_MISMATCH + p);
      lane->state = LOCK_SEARCH;
      lane->search_from = w;
      return;
    }
  } else if (good) {
    lane->bad = 0;
    lane->tag_valid = 1;
    lane->tag_word = first;
    lane->tag_offset = offset;
    lane->tag_count = lane->count;
  } else {
    lane_event(m, CNT_MISMATCH + p);
    if (slip_seen(limbs, offset) || ++lane->bad >= m->taken.loss) {
      lose_lock(m, p, w);
      return;
    }
  }
  lane->expected += period_bits(m);
  lane->count = (lane->count + 1) & 15;
}

static void lock_step(fec_model_t *m, int p, long w) {
  fec_lane_t *lane = &m->lane[p];

  if (lane->state == LOCK_SEARCH) {
    uint64_t limbs[2 * FEC_WORD_LIMBS + 1];
    int number, value, offset;
    if (w - 1 < lane->search_from || w < 1) return;
    window(lane, w - 1, limbs);
    offset = search_word(m, limbs, &number, &value);
    if (offset < 0) return;
    lane->state = LOCK_CONFIRM;
    lane->lane_number = number;
    lane->good = 0;
    lane->bad = 0;
    lane->expected = (w - 1) * FEC_WORD_BITS + offset + period_bits(m);
    lane->count = (value + 1) & 15;
  } else if (w == lane->expected / FEC_WORD_BITS + 1) {
    check_marker(m, p, w);
  }
}

/* ----------------------------------------------------------------------------
 * Alignment controller
 * ------------------------------------------------------------------------- */
static int lanes_complete(const fec_model_t *m, int *all_locked) {
  unsigned seen = 0;
  int distinct = 1;

  *all_locked = 1;
  for (int p = 0; p < m->lanes; p++) {
    const fec_lane_t *lane = &m->lane[p];
    if (lane->state != LOCK_LOCKED) {
      *all_locked = 0;
      continue;
    }
    if (seen & (1u << lane->lane_number)) distinct = 0;
    seen |= 1u << lane->lane_number;
  }
  return *all_locked && distinct;
}

static void skew_error(fec_model_t *m) {
  align_event(m, CNT_SKEW_ERR, 0);
  m->skew_errors++;
  m->align_state = ALIGN_IDLE;
  m->last_fail_edge = m->edge;
}

static void succeed(fec_model_t *m) {
  long tx = -2;

  m->align_state = ALIGN_ALIGNED;
  m->alignment++;
  m->aligned_edge = m->edge;
  m->skew_known = 1;
  for (int p = 0; p < m->lanes; p++) {
    const fec_lane_t *lane = &m->lane[p];
    int planted;
    long position, n;
    m->skew[p] = (int)(m->attempt_tag_edge[p] - m->attempt_start);
    m->read_base[p] = lane->tag_word;
    m->read_offset[p] = lane->tag_offset;
    m->read_logical[p] = lane->lane_number;
    position = lane_word(lane, lane->tag_word)->stream_position + lane->tag_offset;
    n = tx_mark_pair(m, p, position, &planted);
    if (planted) n = -1;
    m->aligned_pair[p] = n;
    if (tx == -2) tx = n;
    else if (tx != n) tx = -1;
  }
  m->tx_base = tx < 0 ? -1 : tx;
  m->reading = 1;
  m->reads = 0;
  m->reads_before[0] = 0;
  m->gathered = 0;
  m->pair_index = 0;
  m->run_length = 0;
  m->read_slack = LANE_GUARD;
  m->speculate_until = -1;
}

/* An attempt fails at its clock SKEW_WORDS, after that clock's tags, when a
 * lane has given none */
static void attempt_timeout(fec_model_t *m) {
  if (m->align_state == ALIGN_ATTEMPT && m->edge >= m->attempt_start + m->skew_words) {
    skew_error(m);
  }
}

/* A lane that leaves lock drops the attempt. The block may see the state
 * change up to the tag limit later than its tags, so an unlock that close to
 * the end of the window could also end as a skew error. */
static void attempt_left(fec_model_t *m) {
  long tag_limit = FEC_FIFO_DEPTH - m->skew_words - 2;
  m->attempt_drops++;
  m->drop_clock = m->edge - m->attempt_start;
  if (m->edge + tag_limit >= m->attempt_start + m->skew_words) {
    undecidable(m, "a lane left lock near the end of an attempt");
  }
}

static void align_step(fec_model_t *m) {
  int all_locked, complete;
  unsigned tagged = 0;

  complete = lanes_complete(m, &all_locked);
  for (int p = 0; p < m->lanes; p++) {
    if (m->lane[p].tag_valid) tagged |= 1u << p;
  }
  for (int p = 0; p < m->lanes; p++) m->lane[p].tag_valid = 0;

  if (m->align_state == ALIGN_ALIGNED) return;
  if (!complete) {
    if (m->align_state == ALIGN_ATTEMPT) attempt_left(m);
    m->align_state = ALIGN_WAIT;
    if (tagged) m->last_wait_tag_edge = m->edge;
    return;
  }
  if (m->align_state == ALIGN_WAIT) {
    m->align_state = ALIGN_IDLE;
    m->complete_edge = m->edge;
    if (m->edge - m->last_wait_tag_edge <= LANE_GUARD) {
      undecidable(m, "a tag arrived inside the guard of the lane map completing");
    }
  }
  if (!tagged) {
    attempt_timeout(m);
    return;
  }
  if (m->align_state == ALIGN_IDLE) {
    if (m->edge - m->complete_edge <= LANE_GUARD) {
      undecidable(m, "a tag arrived inside the guard of the lane map completing");
    }
    m->align_state = ALIGN_ATTEMPT;
    m->attempts++;
    m->attempt_start = m->edge;
    m->attempt_lanes = 0;
    m->attempt_count = -1;
  }
  for (int p = 0; p < m->lanes; p++) {
    const fec_lane_t *lane = &m->lane[p];
    if (!(tagged & (1u << p))) continue;
    if (m->attempt_count < 0) m->attempt_count = lane->tag_count;
    if (lane->tag_count != m->attempt_count || (m->attempt_lanes & (1u << p))) {
      if (m->edge == m->attempt_start) undecidable(m, "first tags of different counts");
      skew_error(m);
      return;
    }
    m->attempt_lanes |= 1u << p;
    m->attempt_tag_edge[p] = m->edge;
  }
  if (m->attempt_lanes == (1u << m->lanes) - 1) {
    succeed(m);
    return;
  }
  attempt_timeout(m);
}

/* ----------------------------------------------------------------------------
 * Pairs
 * ------------------------------------------------------------------------- */
static fec_pair_t *queue_at(fec_model_t *m, int i) {
  return &m->queue[(m->queue_head + i) % PAIR_QUEUE];
}

static void complete_pair(fec_model_t *m, int speculative) {
  fec_pair_t *pair;
  const fec_tx_pair_t *sent = NULL;
  char why[160];

  if (m->queue_size == PAIR_QUEUE) {
    model_note(m, 1, "edge %ld: expected pair queue full, the block presents nothing", m->edge);
    return;
  }
  pair = queue_at(m, m->queue_size++);
  memset(pair->lane_symbols, 0, sizeof pair->lane_symbols);
  pair->id = m->next_pair_id++;
  pair->complete_edge = m->edge;
  pair->alignment = m->alignment;
  pair->index = m->pair_index++;
  pair->marker = pair->index % m->taken.am_period == 0;
  pair->status = speculative ? PAIR_OPTIONAL : PAIR_REQUIRED;
  pair->group = speculative ? m->speculate_group : 0;
  pair->tx_index = m->tx_base >= 0 ? m->tx_base + pair->index : -1;

  for (int k = 0; k < FEC_N; k++) {
    int lane = k % m->lanes;
    uint64_t unit = bits_get(m->gather[lane], (long)(k / m->lanes) * FEC_UNIT_BITS, FEC_UNIT_BITS);
    pair->received[0][k] = (gf_t)(unit & 0x3FF);
    pair->received[1][k] = (gf_t)(unit >> FEC_SYMBOL_BITS);
  }
  if (pair->tx_index >= 0) sent = tx_pair(m, pair->tx_index);
  for (int c = 0; c < 2; c++) {
    rs_decode(pair->received[c], &pair->result[c]);
    if (rs_check(pair->received[c], &pair->result[c], sent ? sent->sent[c] : NULL, why, sizeof why)) {
      model_note(m, 1, "edge %ld: pair %ld codeword %c fails the model's own check: %s", m->edge,
                 pair->id, "AB"[c], why);
    }
    if (!pair->result[c].correctable) continue;
    for (int k = 0; k < FEC_N; k++) {
      if (pair->result[c].error[k]) pair->lane_symbols[k % m->lanes]++;
    }
  }
  m->pairs_made++;
  m->pairs_checked += sent != NULL;

  if (speculative) return;
  if (!pair->result[0].correctable && !pair->result[1].correctable) m->run_length++;
  else m->run_length = 0;
  if (m->taken.run && m->run_length >= m->taken.run) {
    long decision = m->decode_latency - m->pair_words + RUN_GUARD;
    end_alignment(m, 1, m->edge + 1, m->edge + decision, m->edge + 1,
                  m->edge + m->decode_latency + LANE_GUARD);
  }
}

static void read_step(fec_model_t *m) {
  int lane_bits = m->lane_pair_bits;

  if (!m->reading) return;
  if (m->align_state != ALIGN_ALIGNED && m->edge > m->speculate_until) {
    m->reading = 0;
    m->gathered = 0;
    return;
  }
  /* The block may start reading up to the guard later than the model, and
   * it makes up one clock of that at every clock at which the model has to
   * wait for a word */
  for (int p = 0; p < m->lanes; p++) {
    if (m->lane[p].accepted <= m->read_base[p] + m->reads + 1) {
      if (m->read_slack > 0) m->read_slack--;
      return;
    }
  }
  for (int p = 0; p < m->lanes; p++) {
    uint64_t limbs[2 * FEC_WORD_LIMBS + 1];
    uint64_t *gather = m->gather[m->read_logical[p]];
    window(&m->lane[p], m->read_base[p] + m->reads, limbs);
    for (int i = 0; i < FEC_WORD_BITS; i += 64) {
      bits_put(gather, m->gathered + i, bits_get(limbs, m->read_offset[p] + i, 64), 64);
    }
  }
  m->gathered += FEC_WORD_BITS;
  m->reads++;
  if (m->gathered < lane_bits) return;

  complete_pair(m, m->align_state != ALIGN_ALIGNED);
  for (int l = 0; l < m->lanes; l++) {
    for (int i = 0; i < m->gathered - lane_bits; i += 64) {
      int n = m->gathered - lane_bits - i < 64 ? m->gathered - lane_bits - i : 64;
      bits_put(m->gather[l], i, bits_get(m->gather[l], lane_bits + i, n), n);
    }
  }
  m->gathered -= lane_bits;
}

/* ----------------------------------------------------------------------------
 * Lane side
 * ------------------------------------------------------------------------- */
static void lane_accept(fec_model_t *m, int p, const uint64_t *bits, long stream_position,
                        int marked) {
  fec_lane_t *lane = &m->lane[p];
  long w = lane->accepted++;
  fec_word_t *word = &lane->word[w % FEC_HISTORY];

  memcpy(word->bits, bits, sizeof word->bits);
  word->edge = m->edge;
  word->stream_position = stream_position;
  word->marked = marked;
  if (marked) lane->marked_edge = m->edge;
  if (marked && m->edge >= m->guard_first && m->edge <= m->guard_last) {
    undecidable(m, "a marker falls inside the guard of a return to search");
  }
  if (lane->resume_next) {
    lane->resume_next = 0;
    lane->search_from = w;
  }

  if (m->reading && m->align_state == ALIGN_ALIGNED) {
    long held = w - (m->read_base[p] + m->reads_before[1] + 1);
    if (held >= FEC_FIFO_DEPTH) {
      for (int q = 0; q < m->lanes; q++) m->lane[q].near_overflow = 0;
      end_alignment(m, 1, m->edge - 2 * LANE_GUARD, m->edge + LANE_GUARD, m->edge - LANE_GUARD,
                    m->edge + LANE_GUARD);
    } else if (held >= FEC_FIFO_DEPTH - m->read_slack) {
      lane->near_overflow = 1;
    }
  }
  lock_step(m, p, w);
}

/* ----------------------------------------------------------------------------
 * Status
 * ------------------------------------------------------------------------- */
static uint32_t status_value(const fec_model_t *m) {
  int all_locked;
  int complete = lanes_complete(m, &all_locked);
  return (uint32_t)((m->align_state == ALIGN_ALIGNED) | (all_locked << 1) | (complete << 2));
}

static uint32_t lane_status_value(const fec_model_t *m, int p, uint32_t *unknown) {
  const fec_lane_t *lane = &m->lane[p];
  uint32_t number = lane->state == LOCK_SEARCH ? 0 : (uint32_t)lane->lane_number;
  *unknown = m->skew_known ? 0 : 0x7Fu << 16;
  return (uint32_t)lane->state | number << 8 | (uint32_t)(m->skew[p] & 0x7F) << 16;
}

/* The block reads later than the model by up to its read slack, so a FIFO
 * that peaks inside the slack below overflow may or may not overflow there.
 * The FIFO is measured as the next write would find it. */
static void overflow_guard(fec_model_t *m) {
  for (int p = 0; p < m->lanes; p++) {
    fec_lane_t *lane = &m->lane[p];
    long held;
    if (!lane->near_overflow) continue;
    if (!m->reading || m->align_state != ALIGN_ALIGNED) {
      lane->near_overflow = 0;
      continue;
    }
    held = lane->accepted - (m->read_base[p] + m->reads_before[0] + 1);
    if (held < FEC_FIFO_DEPTH - m->read_slack) {
      lane->near_overflow = 0;
      undecidable(m, "a lane FIFO peaks inside the guard of overflow");
    }
  }
}

static void status_update(fec_model_t *m) {
  history_push(&m->status, m->edge, status_value(m), 0);
  for (int p = 0; p < m->lanes; p++) {
    uint32_t unknown;
    uint32_t value = lane_status_value(m, p, &unknown);
    history_push(&m->lane_status[p], m->edge, value, unknown);
  }
}

/* ----------------------------------------------------------------------------
 * Resets
 * ------------------------------------------------------------------------- */
static void drop_pending(fec_model_t *m) {
  int group = ++m->groups;
  for (int i = 0; i < m->queue_size; i++) {
    fec_pair_t *pair = queue_at(m, i);
    pair->status = PAIR_OPTIONAL;
    pair->group = group;
  }
}

static void datapath_clear(fec_model_t *m) {
  for (int p = 0; p < m->lanes; p++) {
    fec_lane_t *lane = &m->lane[p];
    lane->state = LOCK_SEARCH;
    lane->resume_next = 1;
    lane->tag_valid = 0;
  }
  m->align_state = ALIGN_WAIT;
  m->last_wait_tag_edge = -1000000;
  m->reading = 0;
  m->gathered = 0;
  m->run_length = 0;
  m->speculate_until = -1;
  drop_pending(m);
}

static void take_settings(fec_model_t *m) {
  m->taken.am_period = m->am_period;
  m->taken.tolerance = m->tolerance;
  m->taken.confirm = m->confirm;
  m->taken.loss = m->loss;
  m->taken.run = m->run;
}

static void push_mode(fec_model_t *m) {
  int value = m->correct | m->indicate << 1;
  if (m->modes && m->mode_value[(m->modes - 1) % MODE_STEPS] == value) return;
  m->mode_edge[m->modes % MODE_STEPS] = m->edge;
  m->mode_value[m->modes % MODE_STEPS] = value;
  m->modes++;
}

void block_init(fec_model_t *m) {
  m->correct = 1;
  m->indicate = 1;
  m->dp_reset = 0;
  m->am_period = 1024;
  m->tolerance = 3;
  m->confirm = 2;
  m->loss = 3;
  m->run = 8;
  m->write_pending = 0;
  take_settings(m);
  push_mode(m);

  memset(m->live, 0, sizeof m->live);
  memset(m->snapshot, 0, sizeof m->snapshot);
  m->events = 0;
  memset(m->skew, 0, sizeof m->skew);
  m->skew_known = 1;
  datapath_clear(m);
  history_reset(&m->status, m->edge, status_value(m), 0);
  for (int p = 0; p < m->lanes; p++) {
    uint32_t unknown;
    uint32_t value = lane_status_value(m, p, &unknown);
    history_reset(&m->lane_status[p], m->edge, value, unknown);
  }
}

/* ----------------------------------------------------------------------------
 * Register writes
 * ------------------------------------------------------------------------- */
static uint32_t strobe_mask(unsigned strb) {
  uint32_t mask = 0;
  for (int b = 0; b < 4; b++) {
    if (strb & (1u << b)) mask |= 0xFFu << (8 * b);
  }
  return mask;
}

static uint32_t merge(uint32_t old, uint32_t data, unsigned strb) {
  uint32_t mask = strobe_mask(strb);
  return (old & ~mask) | (data & mask);
}

static uint32_t ctrl_value(const fec_model_t *m) {
  return (uint32_t)(m->dp_reset | m->correct << 2 | m->indicate << 3);
}

static uint32_t marker_value(const fec_model_t *m) {
  return (uint32_t)(m->tolerance | m->confirm << 8 | m->loss << 16);
}

static void restart(fec_model_t *m) {
  m->last_restart_edge = m->edge;
  if (m->edge - m->loss_event_edge <= LANE_GUARD) {
    for (int i = 0; i < m->events; i++) {
      if (m->event[i].counter == CNT_ALIGN_LOSS && m->event[i].first == m->loss_event_edge) {
        m->event[i].maybe = 1;
      }
    }
  }
  take_settings(m);
  if (m->align_state == ALIGN_ATTEMPT) {
    m->attempt_drops++;
    m->drop_clock = m->edge - m->attempt_start;
  }

  /* The block's own tags may still be on their way, in which case it never
   * aligned and keeps the skews of the alignment before */
  if (m->align_state == ALIGN_ALIGNED && m->edge - m->aligned_edge <= LANE_GUARD) m->skew_known = 0;
  if (m->align_state == ALIGN_ALIGNED) {
    end_alignment(m, 0, m->edge - LANE_GUARD, m->edge + RESTART_GUARD, m->edge,
                  m->edge + RESTART_GUARD);
  } else {
    if (m->speculate_until > m->edge + RESTART_GUARD) m->speculate_until = m->edge + RESTART_GUARD;
    m->align_state = ALIGN_WAIT;
    m->last_wait_tag_edge = -1000000;
    lanes_to_search(m);
    guard_resume(m, m->edge, m->edge + RESTART_GUARD);
  }
}

static void dp_reset_enter(fec_model_t *m) {
  m->dp_reset_edge = m->edge;
  for (int i = 0; i < m->events; i++) {
    if (m->event[i].counter < CNT_ALIGN_LOSS || (m->event[i].counter >= CNT_LANE_SYMBOLS &&
                                                 m->event[i].counter < CNT_MISMATCH) ||
        m->event[i].counter >= CNT_HIST) {
      if (m->event[i].first >= m->edge - 1) m->event[i].maybe = 1;
    }
  }
  m->skew_known = 0;
  datapath_clear(m);
}

static void apply_write(fec_model_t *m) {
  unsigned address = m->write_address;
  uint32_t data = m->write_data;
  unsigned strb = m->write_strb;
  int command = (strb & 1) != 0;

  m->write_pending = 0;
  switch (address) {
    case REG_CTRL: {
      uint32_t value = merge(ctrl_value(m), data, strb);
      int dp_reset = (int)(value & 1);
      m->correct = (int)((value >> 2) & 1);
      m->indicate = (int)((value >> 3) & 1);
      push_mode(m);
      if (dp_reset && !m->dp_reset) {
        m->dp_reset = 1;
        dp_reset_enter(m);
      } else if (!dp_reset && m->dp_reset) {
        m->dp_reset = 0;
        take_settings(m);
        m->lane_release_edge = m->edge + 1;
        guard_resume(m, m->edge, m->edge + RESTART_GUARD);
      }
      if (command && (data & 2) && !m->dp_reset) restart(m);
      break;
    }
    case REG_AM_PERIOD:
      m->am_period = (int)(merge((uint32_t)m->am_period, data, strb) & 0xFFF);
      break;
    case REG_MARKER: {
      uint32_t value = merge(marker_value(m), data, strb);
      m->tolerance = (int)(value & 0xF);
      m->confirm = (int)((value >> 8) & 0xF);
      m->loss = (int)((value >> 16) & 0xF);
      break;
    }
    case REG_ALIGN:
      m->run = (int)(merge((uint32_t)m->run, data, strb) & 0xFF);
      break;
    case REG_CNT_CTRL:
      if (command && (data & 1)) take_snapshot(m);
      if (command && (data & 2)) clear_counts(m);
      break;
    default:
      break;
  }
}

/* ----------------------------------------------------------------------------
 * Register reads and errors
 * ------------------------------------------------------------------------- */
static int counter_register(const fec_model_t *m, unsigned address, int *counter, int *part) {
  *part = 0;
  if (address >= REG_CNT_PAIRS && address < REG_CNT_LANE_SYMBOLS) {
    static const int order[] = {CNT_PAIRS, CNT_CW_CORRECTED, CNT_CW_UNCORRECTABLE, CNT_SYMBOLS,
                                CNT_BITS,  CNT_BITS,         CNT_ALIGN_LOSS,       CNT_SKEW_ERR};
    int index = (int)(address - REG_CNT_PAIRS) / 4;
    *counter = order[index];
    if (address == REG_CNT_BITS_LO) *part = 1;
    if (address == REG_CNT_BITS_HI) *part = 2;
    return 1;
  }
  if (address >= REG_CNT_LANE_SYMBOLS && address < REG_CNT_LANE_SYMBOLS + 4 * (unsigned)m->lanes) {
    *counter = CNT_LANE_SYMBOLS + (int)(address - REG_CNT_LANE_SYMBOLS) / 4;
    return 1;
  }
  if (address >= REG_CNT_MISMATCH && address < REG_CNT_MISMATCH + 4 * (unsigned)m->lanes) {
    *counter = CNT_MISMATCH + (int)(address - REG_CNT_MISMATCH) / 4;
    return 1;
  }
  if (address >= REG_CNT_LOCK_LOSS && address < REG_CNT_LOCK_LOSS + 4 * (unsigned)m->lanes) {
    *counter = CNT_LOCK_LOSS + (int)(address - REG_CNT_LOCK_LOSS) / 4;
    return 1;
  }
  if (address >= REG_HIST && address < REG_HIST + 4 * FEC_HIST_BINS) {
    *counter = CNT_HIST + (int)(address - REG_HIST) / 4;
    return 1;
  }
  return 0;
}

static const char *counter_name(int counter) {
  static char name[32];
  static const char *const names[] = {"CNT_PAIRS",  "CNT_CW_CORRECTED", "CNT_CW_UNCORRECTABLE",
                                      "CNT_SYMBOLS", "CNT_BITS",         "CNT_ALIGN_LOSS",
                                      "CNT_SKEW_ERR"};
  if (counter < CNT_LANE_SYMBOLS) return names[counter];
  if (counter < CNT_MISMATCH) snprintf(name, sizeof name, "CNT_LANE_SYMBOLS[%d]", counter - CNT_LANE_SYMBOLS);
  else if (counter < CNT_LOCK_LOSS) snprintf(name, sizeof name, "CNT_MISMATCH[%d]", counter - CNT_MISMATCH);
  else if (counter < CNT_HIST) snprintf(name, sizeof name, "CNT_LOCK_LOSS[%d]", counter - CNT_LOCK_LOSS);
  else snprintf(name, sizeof name, "HIST[%d]", counter - CNT_HIST);
  return name;
}

static int counter_allows(const fec_range_t *range, int part, uint32_t value) {
  uint64_t low = range->low, high = range->high;
  if (part == 1) {
    if (high - low >= (1ULL << 32)) return 1;
    return (uint32_t)(value - (uint32_t)low) <= (uint32_t)(high - low);
  }
  if (part == 2) return value >= (low >> 32) && value <= (high >> 32);
  return value >= low && value <= high;
}

/* A transfer that lands at the next edge. Returns 0 when the observed answer
 * is one the specification allows. */
int block_apb(fec_model_t *m, int write, unsigned address, uint32_t wdata, unsigned strb,
              uint32_t prdata, int pslverr) {
  long edge = m->edge + 1;
  unsigned offset = address & 0x1FFC;
  int mapped = 0, read_only = 0, refused = 0;
  int counter, part;
  uint32_t expected = 0;
  int lane = -1;

  if (offset <= REG_CNT_CTRL || (offset >= REG_LANE_STATUS &&
                                 offset < REG_LANE_STATUS + 4 * (unsigned)m->lanes)) {
    mapped = 1;
    read_only = offset == REG_STATUS || offset >= REG_LANE_STATUS;
    if (offset >= REG_LANE_STATUS) lane = (int)(offset - REG_LANE_STATUS) / 4;
  }
  if (counter_register(m, offset, &counter, &part)) {
    mapped = 1;
    read_only = 1;
  } else {
    counter = -1;
  }

  if (!mapped) {
    refused = 1;
  } else if (write) {
    if (read_only) refused = 1;
    if (offset == REG_AM_PERIOD &&
        (int)(merge((uint32_t)m->am_period, wdata, strb) & 0xFFF) < m->am_period_min) {
      refused = 1;
    }
    if (offset == REG_MARKER) {
      uint32_t value = merge(marker_value(m), wdata, strb);
      if (!((value >> 8) & 0xF) || !((value >> 16) & 0xF)) refused = 1;
    }
    if (!refused) {
      m->write_pending = 1;
      m->write_address = offset;
      m->write_data = wdata;
      m->write_strb = strb;
    }
  }

  if (pslverr != refused) {
    model_note(m, 1, "edge %ld: %s 0x%03X: pslverr %d, expected %d", edge, write ? "write" : "read",
               address, pslverr, refused);
    return 1;
  }
  if (write || !mapped) {
    if (prdata) {
      model_note(m, 1, "edge %ld: %s 0x%03X: prdata 0x%08X, expected 0", edge,
                 write ? "write" : "read", address, prdata);
      return 1;
    }
    return 0;
  }

  if (counter >= 0) {
    if (!counter_allows(&m->snapshot[counter], part, prdata)) {
      model_note(m, 1, "edge %ld: %s%s reads %u, the model allows %llu to %llu", edge,
                 counter_name(counter), part == 1 ? "_LO" : part == 2 ? "_HI" : "", prdata,
                 (unsigned long long)m->snapshot[counter].low,
                 (unsigned long long)m->snapshot[counter].high);
      return 1;
    }
    return 0;
  }
  switch (offset) {
    case REG_CTRL: expected = ctrl_value(m); break;
    case REG_AM_PERIOD: expected = (uint32_t)m->am_period; break;
    case REG_MARKER: expected = marker_value(m); break;
    case REG_ALIGN: expected = (uint32_t)m->run; break;
    case REG_CNT_CTRL: expected = 0; break;
    case REG_STATUS:
      if (!history_allows(&m->status, edge - 1 - LANE_GUARD, edge - 1, prdata)) {
        model_note(m, 1, "edge %ld: STATUS reads 0x%X, the model has 0x%X", edge, prdata,
                   history_now(&m->status));
        return 1;
      }
      return 0;
    default:
      if (!history_allows(&m->lane_status[lane], edge - 1 - LANE_GUARD, edge - 1, prdata)) {
        model_note(m, 1, "edge %ld: LANE_STATUS[%d] reads 0x%06X, the model has 0x%06X", edge, lane,
                   prdata, history_now(&m->lane_status[lane]));
        return 1;
      }
      return 0;
  }
  if (prdata != expected) {
    model_note(m, 1, "edge %ld: read 0x%03X gives 0x%08X, expected 0x%08X", edge, address, prdata,
               expected);
    return 1;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Edge
 * ------------------------------------------------------------------------- */
int block_pready(const fec_model_t *m) {
  return m->rst_n && m->release_edges >= 2;
}

void block_edge(fec_model_t *m, int rst_n) {
  int lanes_active;

  m->edge++;
  if (!rst_n) {
    if (m->rst_n) {
      m->rst_n = 0;
      block_init(m);
    }
    m->release_edges = 0;
    m->write_pending = 0;
    tx_step(m);
    return;
  }
  if (!m->rst_n) {
    m->rst_n = 1;
    m->lane_release_edge = m->edge + 2;
    take_settings(m);
    guard_resume(m, m->edge, m->edge + RESTART_GUARD);
  }
  if (m->release_edges < 1000) m->release_edges++;

  fold_counts(m);
  if (m->write_pending) apply_write(m);

  /* The block takes a word from its FIFO two edges after the model reads the
   * window that ends with it, and it keeps the word taken last for the next
   * window, so its read pointer is one word past the model's of two edges
   * before */
  m->reads_before[1] = m->reads_before[0];
  m->reads_before[0] = m->reads;

  lanes_active = !m->dp_reset && m->edge >= m->lane_release_edge;
  for (int p = 0; p < m->lanes; p++) {
    if (!m->next_valid[p]) continue;
    int marked = tx_next_marked(m, p);
    if (lanes_active) lane_accept(m, p, m->next_data[p], tx_next_position(m, p), marked);
    else if (marked && m->edge >= m->guard_first && m->edge <= m->guard_last) {
      undecidable(m, "a marker falls inside the guard of a return to search");
    }
  }
  if (lanes_active) {
    align_step(m);
    read_step(m);
    overflow_guard(m);
  }
  status_update(m);
  tx_step(m);
}

/* ----------------------------------------------------------------------------
 * Output side
 * ------------------------------------------------------------------------- */
/* CTRL.CORRECT in bit 0 and INDICATE in bit 1, as they apply to a pair whose
 * first word is presented at the given edge */
int block_mode(const fec_model_t *m, long first_edge) {
  int first = m->modes > MODE_STEPS ? m->modes - MODE_STEPS : 0;
  for (int i = m->modes - 1; i >= first; i--) {
    if (m->mode_edge[i % MODE_STEPS] <= first_edge - MODE_LEAD) return m->mode_value[i % MODE_STEPS];
  }
  return m->mode_value[first % MODE_STEPS];
}

/* The pair at queue index i was presented from the given edge, and the pairs
 * before it were left out. Its counts land COUNT_LATENCY edges after its last
 * word. */
void block_accept(fec_model_t *m, int index, long first_edge) {
  const fec_pair_t *pair = queue_at(m, index);
  long land = first_edge + m->pair_words - 1 + COUNT_LATENCY;
  int maybe = m->dp_reset_edge > 0 && land >= m->dp_reset_edge - 1 &&
              first_edge <= m->dp_reset_edge + DP_RESET_GUARD;

  count(m, CNT_PAIRS, 1, land, land, maybe);
  for (int c = 0; c < 2; c++) {
    const fec_decode_t *result = &pair->result[c];
    if (!result->correctable) {
      count(m, CNT_CW_UNCORRECTABLE, 1, land, land, maybe);
      count(m, CNT_HIST + FEC_HIST_BINS - 1, 1, land, land, maybe);
      continue;
    }
    if (result->symbols) count(m, CNT_CW_CORRECTED, 1, land, land, maybe);
    count(m, CNT_HIST + result->symbols, 1, land, land, maybe);
    count(m, CNT_SYMBOLS, (uint64_t)result->symbols, land, land, maybe);
    count(m, CNT_BITS, (uint64_t)result->bits, land, land, maybe);
  }
  for (int l = 0; l < m->lanes; l++) {
    count(m, CNT_LANE_SYMBOLS + l, (uint64_t)pair->lane_symbols[l], land, land, maybe);
  }
  m->queue_head = (m->queue_head + index + 1) % PAIR_QUEUE;
  m->queue_size -= index + 1;
}

/* Pairs left behind at the end of a run, when it stops */
void block_release(fec_model_t *m) {
  m->queue_head = (m->queue_head + m->queue_size) % PAIR_QUEUE;
  m->queue_size = 0;
}
