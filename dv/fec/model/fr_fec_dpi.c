/* ============================================================================
 * fr_fec_dpi.c
 * DPI-C entry points of the FEC model
 * ============================================================================
 */
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_fec_block.h"
#include "fr_fec_model.h"

/* ----------------------------------------------------------------------------
 * Instance and scenario
 * ------------------------------------------------------------------------- */
void *fec_model_new(int lanes, int skew_words, int decode_latency, int seed) {
  fec_model_t *m;

  if (lanes != 1 && lanes != 2 && lanes != 4) {
    fprintf(stderr, "fec_model: unsupported size of %d lanes\n", lanes);
    return NULL;
  }
  gf_init();
  m = (fec_model_t *)calloc(1, sizeof *m);
  if (!m) return NULL;
  m->queue = (fec_pair_t *)calloc(PAIR_QUEUE, sizeof *m->queue);
  if (!m->queue) {
    free(m);
    return NULL;
  }

  m->lanes = lanes;
  m->skew_words = skew_words;
  m->units = FEC_SLICE_UNITS * lanes;
  m->pair_words = FEC_N / m->units;
  m->lane_pair_bits = FEC_PAIR_BITS / lanes;
  m->am_period_min = (2 * skew_words * FEC_WORD_BITS) / m->lane_pair_bits + 1;
  m->decode_latency = decode_latency;
  m->count_width = 32;
  m->bits_width = 48;
  m->seed = mix64((uint64_t)seed * 0x9E3779B97F4A7C15ULL + 0x51ED);
  m->idle_random.state = m->seed ^ 0xA5A5A5A5ULL;

  m->scenario.am_period = 19;
  m->scenario.marker_phase = 3;
  m->scenario.count0 = (int)(m->seed & 15);
  m->scenario.errors_to = 1L << 40;
  for (int p = 0; p < lanes; p++) m->scenario.perm[p] = p;

  m->guard_first = -1;
  m->guard_last = -1;
  m->loss_event_edge = -1000000;
  m->last_restart_edge = -1000000;
  tx_init(m);
  block_init(m);
  return m;
}

void fec_model_free(void *model) {
  fec_model_t *m = (fec_model_t *)model;
  if (!m) return;
  free(m->queue);
  free(m);
}

int fec_model_set(void *model, const char *key, int index, int value) {
  fec_model_t *m = (fec_model_t *)model;
  fec_scenario_t *s = &m->scenario;
  int lane = index >= 0 && index < m->lanes;

  if (!strcmp(key, "am_period") && value > 0) s->am_period = value;
  else if (!strcmp(key, "marker_phase") && value >= 0) s->marker_phase = value;
  else if (!strcmp(key, "count0")) s->count0 = value & 15;
  else if (!strcmp(key, "perm") && lane && value >= 0 && value < m->lanes) s->perm[index] = value;
  else if (!strcmp(key, "skew_bits") && lane && value >= 0) s->skew_bits[index] = value;
  else if (!strcmp(key, "gap_period") && lane && value >= 0) s->gap_period[index] = value;
  else if (!strcmp(key, "gap_phase") && lane && value >= 0) s->gap_phase[index] = value;
  else if (!strcmp(key, "errors_min")) s->errors_min = value;
  else if (!strcmp(key, "errors_max")) s->errors_max = value;
  else if (!strcmp(key, "errors_from")) s->errors_from = value;
  else if (!strcmp(key, "errors_to")) s->errors_to = value;
  else if (!strcmp(key, "count_width") && value > 0 && value <= 32) m->count_width = value;
  else if (!strcmp(key, "bits_width") && value > 0 && value <= 48) m->bits_width = value;
  else {
    model_note(m, 1, "unknown scenario key %s[%d] = %d", key, index, value);
    return -1;
  }
  return 0;
}

int fec_model_add(void *model, const char *kind, int a, int b, int c, int d) {
  fec_model_t *m = (fec_model_t *)model;
  int k = tx_item_kind(kind);
  fec_item_t *item;

  if (k < 0 || m->scenario.items == MAX_ITEMS) {
    model_note(m, 1, "scenario item %s refused", kind);
    return -1;
  }
  item = &m->scenario.item[m->scenario.items++];
  item->kind = k;
  item->a = a;
  item->b = b;
  item->c = c;
  item->d = d;
  return 0;
}

/* Lane words start at the edge after next, with the scenario as it stands */
void fec_model_start_lanes(void *model) {
  fec_model_t *m = (fec_model_t *)model;

  tx_init(m);
  m->lanes_started = 1;
  m->start_edge = m->edge + 2;
  for (int p = 0; p < m->lanes; p++) {
    m->stream[p].next_gap = m->start_edge + m->scenario.gap_phase[p];
    if (!m->scenario.gap_period[p]) m->stream[p].next_gap = 1L << 60;
  }
}

/* ----------------------------------------------------------------------------
 * Edges
 * ------------------------------------------------------------------------- */
int fec_model_lane_valid(void *model, int lane) {
  fec_model_t *m = (fec_model_t *)model;
  return lane >= 0 && lane < m->lanes ? m->next_valid[lane] : 0;
}

int fec_model_lane_data(void *model, int lane, int chunk) {
  fec_model_t *m = (fec_model_t *)model;
  if (lane < 0 || lane >= m->lanes || chunk < 0 || chunk >= FEC_WORD_BITS / 32) return 0;
  return (int)(uint32_t)(m->next_data[lane][chunk / 2] >> (32 * (chunk % 2)));
}

int fec_model_apb(void *model, int write, int addr, int wdata, int strb, int prdata, int pslverr) {
  return block_apb((fec_model_t *)model, write, (unsigned)addr, (uint32_t)wdata, (unsigned)strb,
                   (uint32_t)prdata, pslverr);
}

void fec_model_edge(void *model, int rst_n) {
  block_edge((fec_model_t *)model, rst_n);
}

int fec_model_pready(void *model) {
  return block_pready((fec_model_t *)model);
}

int fec_model_quiet(void *model, int edges) {
  if (edges > 160) edges = 160;
  return tx_quiet((fec_model_t *)model, edges);
}

/* ----------------------------------------------------------------------------
 * Findings and queries
 * ------------------------------------------------------------------------- */
int fec_model_failures(void *model) {
  return ((fec_model_t *)model)->failures;
}

const char *fec_model_message(void *model) {
  static char text[MESSAGE_SIZE];
  fec_model_t *m = (fec_model_t *)model;

  if (!m->message_count) return "";
  memcpy(text, m->message[m->message_head], MESSAGE_SIZE);
  m->message_head = (m->message_head + 1) % MESSAGES;
  m->message_count--;
  return text;
}

int fec_model_get(void *model, const char *key, int index) {
  fec_model_t *m = (fec_model_t *)model;
  int lane = index >= 0 && index < m->lanes ? index : 0;

  if (!strcmp(key, "edge")) return (int)m->edge;
  if (!strcmp(key, "aligned")) return m->align_state == ALIGN_ALIGNED;
  if (!strcmp(key, "alignments")) return m->alignment;
  if (!strcmp(key, "aligned_edge")) return (int)m->aligned_edge;
  if (!strcmp(key, "skew_errors")) return (int)m->skew_errors;
  if (!strcmp(key, "align_losses")) return (int)m->align_losses;
  if (!strcmp(key, "align_state")) return m->align_state;
  if (!strcmp(key, "attempts")) return (int)m->attempts;
  if (!strcmp(key, "attempt_drops")) return (int)m->attempt_drops;
  if (!strcmp(key, "attempt_start")) return (int)m->attempt_start;
  if (!strcmp(key, "drop_clock")) return (int)m->drop_clock;
  if (!strcmp(key, "next_check")) {
    const fec_lane_t *l = &m->lane[lane];
    if (l->state == LOCK_SEARCH) return -1;
    return (int)(m->edge + l->expected / FEC_WORD_BITS + 1 - (l->accepted - 1));
  }
  if (!strcmp(key, "state")) return m->lane[lane].state;
  if (!strcmp(key, "lane_number")) return m->lane[lane].lane_number;
  if (!strcmp(key, "skew")) return m->skew[lane];
  if (!strcmp(key, "aligned_pair")) return (int)m->aligned_pair[lane];
  if (!strcmp(key, "pairs_made")) return (int)m->pairs_made;
  if (!strcmp(key, "pairs_checked")) return (int)m->pairs_checked;
  if (!strcmp(key, "undecidable")) return m->undecidable;
  if (!strcmp(key, "tx_base")) return (int)m->tx_base;
  if (!strcmp(key, "period_words")) return (int)((long)m->taken.am_period * m->lane_pair_bits / FEC_WORD_BITS);
  if (!strcmp(key, "lane_pair_bits")) return m->lane_pair_bits;
  if (!strcmp(key, "am_period_min")) return m->am_period_min;
  if (!strcmp(key, "lane_words")) return (int)m->stream[lane].words;
  if (!strcmp(key, "start_edge")) return (int)m->start_edge;
  if (!strcmp(key, "marked_edge")) return (int)m->lane[lane].marked_edge;
  if (!strcmp(key, "held")) {
    if (!m->reading) return 0;
    return (int)(m->lane[lane].accepted - m->read_base[lane] - m->reads);
  }
  if (!strcmp(key, "offsets")) {
    int seen = 0;
    for (int i = 0; i < 8; i++) seen += __builtin_popcount(m->lane[lane].offsets_seen[i]);
    return seen;
  }
  if (!strcmp(key, "offset_seen")) {
    int lanes = 0;
    if (index < 0 || index >= FEC_WORD_BITS) return 0;
    for (int p = 0; p < m->lanes; p++) {
      if ((m->lane[p].offsets_seen[index / 32] >> (index % 32)) & 1) lanes |= 1 << p;
    }
    return lanes;
  }
  if (!strcmp(key, "tx_errors")) {
    const fec_tx_pair_t *pair = tx_pair(m, index);
    return pair->errors[0] | pair->errors[1] << 16;
  }
  model_note(m, 1, "unknown query %s", key);
  return -1;
}

/* ----------------------------------------------------------------------------
 * Expected pairs
 * ------------------------------------------------------------------------- */
static fec_pair_t *pair_at(fec_model_t *m, int index) {
  if (index < 0 || index >= m->queue_size) return NULL;
  return &m->queue[(m->queue_head + index) % PAIR_QUEUE];
}

int fec_model_pairs(void *model) {
  return ((fec_model_t *)model)->queue_size;
}

int fec_model_pair_info(void *model, int index, const char *field) {
  fec_model_t *m = (fec_model_t *)model;
  const fec_pair_t *pair = pair_at(m, index);

  if (!pair) return -1;
  if (!strcmp(field, "id")) return (int)pair->id;
  if (!strcmp(field, "status")) return pair->status;
  if (!strcmp(field, "group")) return pair->group;
  if (!strcmp(field, "marker")) return pair->marker;
  if (!strcmp(field, "edge")) return (int)pair->complete_edge;
  if (!strcmp(field, "index")) return (int)pair->index;
  if (!strcmp(field, "alignment")) return pair->alignment;
  if (!strcmp(field, "tx")) return (int)pair->tx_index;
  if (!strcmp(field, "correctable")) return pair->result[0].correctable | pair->result[1].correctable << 1;
  if (!strcmp(field, "nonzero")) return pair->result[0].nonzero | pair->result[1].nonzero << 1;
  if (!strcmp(field, "symbols_a")) return pair->result[0].symbols;
  if (!strcmp(field, "symbols_b")) return pair->result[1].symbols;
  model_note(m, 1, "unknown pair field %s", field);
  return -1;
}

/* Bits [32 chunk + 31 : 32 chunk] of decoder word w of the pair, corrected
 * where mode bit 0 (CORRECT) is set and the codeword is correctable */
int fec_model_pair_chunk(void *model, int index, int word, int mode, int chunk) {
  fec_model_t *m = (fec_model_t *)model;
  const fec_pair_t *pair = pair_at(m, index);
  uint32_t value = 0;

  if (!pair || word < 0 || word >= m->pair_words) return 0;
  for (int i = 0; i < 32; i++) {
    int bit = 32 * chunk + i;
    int unit = bit / FEC_UNIT_BITS;
    int within = bit % FEC_UNIT_BITS;
    int codeword = within / FEC_SYMBOL_BITS;
    int k = word * m->units + unit;
    const gf_t *symbols;
    if (unit >= m->units) break;
    symbols = (mode & 1) && pair->result[codeword].correctable ? pair->result[codeword].corrected
                                                              : pair->received[codeword];
    value |= (uint32_t)((symbols[k] >> (within % FEC_SYMBOL_BITS)) & 1) << i;
  }
  return (int)value;
}

int fec_model_mode(void *model, int first_edge) {
  return block_mode((fec_model_t *)model, first_edge);
}

void fec_model_accept(void *model, int index, int first_edge) {
  fec_model_t *m = (fec_model_t *)model;
  if (!pair_at(m, index)) return;
  block_accept(m, index, first_edge);
}

void fec_model_drop(void *model) {
  block_release((fec_model_t *)model);
}

void fec_model_discard(void *model, int index) {
  fec_model_t *m = (fec_model_t *)model;
  if (!pair_at(m, index)) return;
  m->queue_head = (m->queue_head + index + 1) % PAIR_QUEUE;
  m->queue_size -= index + 1;
}
