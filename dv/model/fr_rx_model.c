/* ============================================================================
 * fr_rx_model.c
 * Register file and latencies of the reference receiver
 * ============================================================================
 */
#include <string.h>

#include "fr_core.h"
#include "fr_regs.h"

#define MAX_32 0xFFFFFFFFull
#define MAX_48 0xFFFFFFFFFFFFull

/* ----------------------------------------------------------------------------
 * Stored bits of each register
 * ------------------------------------------------------------------------- */
#define CTRL_BITS       0x00000001u
#define MODE_BITS       (FR_MODE_NRZ | FR_MODE_GRAY | FR_MODE_PRECODE)
#define TRIM_BITS       0x0000FFFFu
#define FFE_CTRL_BITS   0x0000070Fu
#define THRESH_BITS     0x00FFFFFFu
#define PRBS_CTRL_BITS  0x00FF01FFu

static uint32_t order_bits(int groups) {
  uint32_t bits = 0;

  for (int g = 0; g < groups; g++) bits |= FR_ORDER_MASK << FR_ORDER_SHIFT(g);
  return bits;
}

/* ----------------------------------------------------------------------------
 * Reset
 * ------------------------------------------------------------------------- */
void fr_rxm_reset(fr_rx_model *rxm) {
  int symbols = rxm->symbols;
  int groups = rxm->groups;
  int64_t edge = rxm->edge;

  memset(rxm, 0, sizeof *rxm);
  rxm->symbols = symbols;
  rxm->groups = groups;
  rxm->edge = edge;

  rxm->dp_reset = 1;
  rxm->in_reset = 1;
  rxm->clear_edge = INT64_MIN / 2;
  fr_dp_regs_reset(&rxm->shadow, groups);
  rxm->active = rxm->shadow;
  for (int i = 0; i <= FR_APPLY_LATENCY; i++) rxm->active_history[i] = rxm->active;
  rxm->align = FR_ALIGN_RESET;
  rxm->manual_code = FR_CDR_MANUAL_RESET;
  rxm->prbs_ctrl = FR_PRBS_CTRL_RESET(rxm->symbols);

  fr_fix_rx_start(&rxm->rx, symbols, groups, 0);
  fr_prbs_seed(&rxm->prbs);
}

void fr_rxm_init(fr_rx_model *rxm, int symbols, int groups) {
  memset(rxm, 0, sizeof *rxm);
  rxm->symbols = symbols;
  rxm->groups = groups;
  fr_rxm_reset(rxm);
}

int fr_rxm_pready(const fr_rx_model *rxm) {
  return rxm->sync_edges >= FR_SYNC_EDGES;
}

/* ----------------------------------------------------------------------------
 * Register access
 * ------------------------------------------------------------------------- */
enum { ACCESS_NONE, ACCESS_RO, ACCESS_RW };

static uint32_t *shadow_field(fr_rx_model *rxm, uint32_t offset) {
  if (offset >= FR_TRIM(0) && offset < FR_TRIM(rxm->groups)) return &rxm->shadow.trim[(offset - FR_TRIM(0)) / 4];
  switch (offset) {
    case FR_MODE:       return &rxm->shadow.mode;
    case FR_ORDER:      return &rxm->shadow.order;
    case FR_AGC:        return &rxm->shadow.agc;
    case FR_FFE_TAP_LO: return &rxm->shadow.tap_lo;
    case FR_FFE_TAP_HI: return &rxm->shadow.tap_hi;
    case FR_FFE_CTRL:   return &rxm->shadow.ffe_ctrl;
    case FR_DFE:        return &rxm->shadow.dfe;
    case FR_THRESH:     return &rxm->shadow.thresh;
    default:            return NULL;
  }
}

static uint32_t stored_bits(const fr_rx_model *rxm, uint32_t offset) {
  if (offset >= FR_TRIM(0) && offset < FR_TRIM(rxm->groups)) return TRIM_BITS;
  switch (offset) {
    case FR_CTRL:       return CTRL_BITS;
    case FR_MODE:       return MODE_BITS;
    case FR_ALIGN:      return FR_ALIGN_MASK;
    case FR_ORDER:      return order_bits(rxm->groups);
    case FR_AGC:        return FR_AGC_MASK;
    case FR_FFE_TAP_LO: return 0xFFFFFFFFu;
    case FR_FFE_TAP_HI: return 0xFFFFFFFFu;
    case FR_FFE_CTRL:   return FFE_CTRL_BITS;
    case FR_DFE:        return FR_DFE_H1_MASK;
    case FR_THRESH:     return THRESH_BITS;
    case FR_CDR_MANUAL: return FR_CDR_MANUAL_CODE_MASK;
    case FR_PRBS_CTRL:  return PRBS_CTRL_BITS;
    default:            return 0;
  }
}

static int access_of(const fr_rx_model *rxm, uint32_t offset) {
  if (offset >= FR_TRIM(0) && offset < FR_TRIM(rxm->groups)) return ACCESS_RW;
  switch (offset) {
    case FR_ID:
    case FR_PARAM:
    case FR_STATUS:
    case FR_CNT_WORDS:
    case FR_CNT_FFE_SAT:
    case FR_CNT_PRBS_ERR:
    case FR_CNT_PRBS_BITS_LO:
    case FR_CNT_PRBS_BITS_HI:
    case FR_CNT_PRBS_RESEED:
      return ACCESS_RO;
    case FR_CTRL:
    case FR_MODE:
    case FR_ALIGN:
    case FR_ORDER:
    case FR_AGC:
    case FR_FFE_TAP_LO:
    case FR_FFE_TAP_HI:
    case FR_FFE_CTRL:
    case FR_DFE:
    case FR_THRESH:
    case FR_CDR_MANUAL:
    case FR_PRBS_CTRL:
    case FR_CNT_CTRL:
      return ACCESS_RW;
    default:
      return ACCESS_NONE;
  }
}

static uint32_t read_register(fr_rx_model *rxm, uint32_t offset) {
  uint32_t *shadow = shadow_field(rxm, offset);
  uint32_t blocks = (rxm->symbols >= 16) ? (uint32_t)rxm->symbols / 16 : 1;

  if (shadow) return *shadow & stored_bits(rxm, offset);
  switch (offset) {
    case FR_ID:               return FR_ID_VALUE;
    case FR_PARAM:            return (uint32_t)rxm->symbols << FR_PARAM_SYMBOLS_SHIFT |
                                     (uint32_t)rxm->groups << FR_PARAM_GROUPS_SHIFT |
                                     blocks << FR_PARAM_MLSE_BLOCKS_SHIFT |
                                     (uint32_t)FR_RX_LATENCY << FR_PARAM_RX_LATENCY_SHIFT;
    case FR_CTRL:             return rxm->dp_reset ? FR_CTRL_DP_RESET : 0;
    case FR_STATUS:           return (rxm->in_reset ? FR_STATUS_DP_IN_RESET : 0) |
                                     (rxm->status_locked ? FR_STATUS_PRBS_LOCKED : 0);
    case FR_ALIGN:            return rxm->align;
    case FR_CDR_MANUAL:       return rxm->manual_code;
    case FR_PRBS_CTRL:        return rxm->prbs_ctrl;
    case FR_CNT_WORDS:        return (uint32_t)rxm->snapshot.words;
    case FR_CNT_FFE_SAT:      return (uint32_t)rxm->snapshot.ffe_sat;
    case FR_CNT_PRBS_ERR:     return (uint32_t)rxm->snapshot.prbs_err;
    case FR_CNT_PRBS_BITS_LO: return (uint32_t)rxm->snapshot.prbs_bits;
    case FR_CNT_PRBS_BITS_HI: return (uint32_t)(rxm->snapshot.prbs_bits >> 32) & FR_CNT_PRBS_BITS_HI_MASK;
    case FR_CNT_PRBS_RESEED:  return (uint32_t)rxm->snapshot.prbs_reseed;
    default:                  return 0;
  }
}

static int is_permutation(uint32_t value, int groups) {
  int seen = 0;

  for (int g = 0; g < groups; g++) {
    int slot = (int)((value >> FR_ORDER_SHIFT(g)) & FR_ORDER_MASK);
    if (slot >= groups || (seen & (1 << slot))) return 0;
    seen |= 1 << slot;
  }
  return 1;
}

/* Returns the expected pslverr. A write is placed in the register file at
 * once and its datapath effects follow in fr_rxm_edge. */
int fr_rxm_apb(fr_rx_model *rxm, int write, uint32_t addr, uint32_t wdata, uint32_t strb,
               uint32_t *rdata) {
  uint32_t offset = addr & 0x1FFCu;
  uint32_t bytes = 0;
  uint32_t written;
  uint32_t merged;
  uint32_t *shadow;
  int access = access_of(rxm, offset);

  *rdata = 0;
  if (!fr_rxm_pready(rxm)) return 0;
  if (access == ACCESS_NONE) return 1;

  if (!write) {
    *rdata = read_register(rxm, offset);
    return 0;
  }
  if (access == ACCESS_RO) return 1;

  for (int b = 0; b < 4; b++)
    if (strb & (1u << b)) bytes |= 0xFFu << (8 * b);
  written = wdata & bytes;
  merged = (read_register(rxm, offset) & ~bytes) | written;
  merged &= stored_bits(rxm, offset);

  /* rejected values */
  if (offset == FR_ORDER && !is_permutation(merged, rxm->groups)) return 1;
  if (offset == FR_ALIGN && merged >= (uint32_t)rxm->symbols) return 1;

  /* shadow */
  shadow = shadow_field(rxm, offset);
  if (shadow) {
    *shadow = merged;
    return 0;
  }

  switch (offset) {
    case FR_CTRL:
      if (written & FR_CTRL_APPLY) rxm->active = rxm->shadow;
      if (merged && !rxm->dp_reset) rxm->dp_set = 1;
      if (!merged && rxm->dp_reset) rxm->dp_clear = 1;
      rxm->dp_reset = merged != 0;
      break;
    case FR_ALIGN:
      rxm->align = merged;
      break;
    case FR_CDR_MANUAL:
      rxm->manual_code = merged;
      break;
    case FR_PRBS_CTRL:
      rxm->prbs_ctrl = merged;
      if (written & FR_PRBS_CTRL_RESEED) rxm->reseed = 1;
      break;
    case FR_CNT_CTRL:
      if (written & FR_CNT_CTRL_SNAPSHOT) rxm->snapshot = rxm->live;
      if (written & FR_CNT_CTRL_CLEAR) rxm->clear = 1;
      break;
    default:
      break;
  }
  return 0;
}

/* ----------------------------------------------------------------------------
 * Counters
 * ------------------------------------------------------------------------- */
static uint64_t add_saturated(uint64_t count, uint64_t increment, uint64_t maximum) {
  return (count + increment > maximum) ? maximum : count + increment;
}

static void land_counts(fr_rx_model *rxm) {
  fr_count_entry *entry = &rxm->count_queue[rxm->count_head];
  fr_counters *live = &rxm->live;
  int landing = rxm->count_count > 0 && entry->edge == rxm->edge;

  if (rxm->clear) memset(live, 0, sizeof *live);
  if (!landing) return;

  live->words = add_saturated(live->words, entry->words, MAX_32);
  live->ffe_sat = add_saturated(live->ffe_sat, entry->ffe_sat, MAX_32);
  live->prbs_err = add_saturated(live->prbs_err, entry->prbs_err, MAX_32);
  live->prbs_bits = add_saturated(live->prbs_bits, entry->prbs_bits, MAX_48);
  live->prbs_reseed = add_saturated(live->prbs_reseed, entry->prbs_reseed, MAX_32);
  rxm->status_locked = entry->locked;

  rxm->count_head = (rxm->count_head + 1) % FR_QUEUE;
  rxm->count_count--;
}

/* ----------------------------------------------------------------------------
 * Output word and PRBS checker
 * ------------------------------------------------------------------------- */
static void deliver(fr_rx_model *rxm) {
  fr_out_word *word = &rxm->out_queue[rxm->out_head];
  fr_count_entry *entry;
  fr_prbs_result result;
  int word_errors = (int)((rxm->prbs_ctrl >> FR_PRBS_CTRL_WORD_ERRORS_SHIFT) & FR_PRBS_CTRL_WORD_ERRORS_MASK);
  int bad_words = (int)((rxm->prbs_ctrl >> FR_PRBS_CTRL_BAD_WORDS_SHIFT) & FR_PRBS_CTRL_BAD_WORDS_MASK);

  if (rxm->reseed) fr_prbs_seed(&rxm->prbs);

  rxm->rx_valid = rxm->out_count > 0 && word->edge == rxm->edge;
  if (!rxm->rx_valid) return;

  memcpy(rxm->rx_data, word->data, sizeof rxm->rx_data);
  fr_prbs_word(&rxm->prbs, word->data, rxm->symbols, word->nrz, word_errors, bad_words, &result);

  entry = &rxm->count_queue[(rxm->count_head + rxm->count_count) % FR_QUEUE];
  entry->edge = rxm->edge + FR_COUNT_LATENCY;
  entry->words = 1;
  entry->ffe_sat = (uint64_t)word->saturated;
  entry->prbs_err = (uint64_t)result.errors;
  entry->prbs_bits = (uint64_t)result.bits;
  entry->prbs_reseed = (uint64_t)result.reseed;
  entry->locked = rxm->prbs.locked;
  rxm->count_count++;

  rxm->out_head = (rxm->out_head + 1) % FR_QUEUE;
  rxm->out_count--;
}

/* ----------------------------------------------------------------------------
 * Accepted ADC word
 * ------------------------------------------------------------------------- */
static void accept(fr_rx_model *rxm, const int *adc) {
  /* edge + 1 and edge - 3 name the same one of the four history slots */
  const fr_dp_regs *regs = &rxm->active_history[(rxm->edge + 1) % (FR_APPLY_LATENCY + 1)];
  fr_out_word *word = &rxm->out_queue[(rxm->out_head + rxm->out_count) % FR_QUEUE];
  fr_fix_set set;
  fr_rx_out out;

  fr_fix_set_decode(&set, regs, rxm->groups);
  fr_fix_rx_word(&rxm->rx, &set, adc, &out);

  memset(word->data, 0, sizeof word->data);
  for (int i = 0; i < rxm->symbols; i++) word->data[i >> 4] |= (uint32_t)out.symbol_bits[i] << (2 * (i & 15));
  word->edge = rxm->edge + FR_RX_LATENCY;
  word->nrz = set.nrz;
  word->saturated = out.saturated;
  rxm->out_count++;
}

/* ----------------------------------------------------------------------------
 * Rising edge
 * ------------------------------------------------------------------------- */
static void end_edge(fr_rx_model *rxm) {
  rxm->active_history[rxm->edge % (FR_APPLY_LATENCY + 1)] = rxm->active;
  rxm->manual_before = rxm->manual_code;
  rxm->reseed = 0;
  rxm->clear = 0;
  rxm->dp_set = 0;
  rxm->dp_clear = 0;
  rxm->edge++;
}

void fr_rxm_edge(fr_rx_model *rxm, const int *adc) {
  int was_in_reset = rxm->in_reset;

  /* reset synchronizer */
  if (rxm->sync_edges < FR_SYNC_EDGES) {
    rxm->sync_edges++;
    end_edge(rxm);
    return;
  }

  land_counts(rxm);

  /* datapath reset drops every word and count in flight */
  if (rxm->dp_set) {
    rxm->out_count = 0;
    rxm->count_count = 0;
    rxm->rx_valid = 0;
    rxm->status_locked = 0;
    fr_prbs_seed(&rxm->prbs);
  } else {
    deliver(rxm);
  }

  if (!was_in_reset && !rxm->dp_reset) {
    rxm->pi_code = (int)rxm->manual_before;
    accept(rxm, adc);
  }

  /* release */
  if (rxm->dp_clear) rxm->clear_edge = rxm->edge;
  rxm->in_reset = rxm->dp_reset || (rxm->edge - rxm->clear_edge < FR_RELEASE_LATENCY - 1);
  if (was_in_reset && !rxm->in_reset) {
    fr_fix_rx_start(&rxm->rx, rxm->symbols, rxm->groups, (int)rxm->align);
    fr_prbs_seed(&rxm->prbs);
  }

  end_edge(rxm);
}
