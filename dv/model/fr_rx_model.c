/* ============================================================================
 * fr_rx_model.c
 * Register file and latencies of the reference receiver
 * ============================================================================
 */
#include <string.h>

#include "fr_core.h"
#include "fr_mlse.h"
#include "fr_regs.h"

#define MAX_32 0xFFFFFFFFull
#define MAX_48 0xFFFFFFFFFFFFull

/* ----------------------------------------------------------------------------
 * Stored bits of each register
 * ------------------------------------------------------------------------- */
#define CTRL_BITS       0x00000001u
#define MODE_BITS       (FR_MODE_NRZ | FR_MODE_MLSE | FR_MODE_GRAY | FR_MODE_PRECODE)
#define TRIM_BITS       0x0000FFFFu
#define FFE_CTRL_BITS   0x0000070Fu
#define THRESH_BITS     0x00FFFFFFu
#define ADAPT_CTRL_BITS 0x00000FFFu
#define ADAPT_STEP_BITS 0x000FFFFFu
#define PRBS_CTRL_BITS  0x00FF01FFu
#define CDR_CTRL_BITS   (FR_CDR_CTRL_LOOP |                                         \
                         FR_CDR_CTRL_GAIN_MASK << FR_CDR_CTRL_KP_SHIFT |            \
                         FR_CDR_CTRL_GAIN_MASK << FR_CDR_CTRL_KI_SHIFT)
#define CDR_FD_BITS     (FR_CDR_FD_FD_STEP_MASK << FR_CDR_FD_FD_STEP_SHIFT |        \
                         FR_CDR_FD_OPEN_MIN_MASK << FR_CDR_FD_OPEN_MIN_SHIFT |      \
                         FR_CDR_FD_CLOSE_WORDS_MASK << FR_CDR_FD_CLOSE_WORDS_SHIFT | \
                         FR_CDR_FD_KI_OPEN | FR_CDR_FD_PAM4_ONLY)
#define CDR_LOCK_BITS   (FR_CDR_LOCK_LOCK_WORDS_MASK |                              \
                         FR_CDR_LOCK_VOTE_WORDS_MASK << FR_CDR_LOCK_VOTE_WORDS_SHIFT)

/* ----------------------------------------------------------------------------
 * Loop number formats
 * ------------------------------------------------------------------------- */
#define PHASE_MASK   0xFFFFu
#define FREQ_MAX     ((1 << 19) - 1)
#define FREQ_MIN     (-(1 << 19))
#define CODE_SHIFT   FR_CDR_PHASE_FRAC_BITS
#define FREQ_TO_PHASE 7

/* ----------------------------------------------------------------------------
 * Histogram window
 * ------------------------------------------------------------------------- */
#define HIST_FIRST   FR_HIST(0)
#define HIST_LAST    FR_HIST(FR_HIST_BINS - 1)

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
  rxm->prbs_ctrl = FR_PRBS_CTRL_RESET(rxm->symbols);

  rxm->cdr.manual = FR_CDR_MANUAL_RESET;
  rxm->cdr.ctrl = FR_CDR_CTRL_RESET(rxm->symbols);
  rxm->cdr.fd = FR_CDR_FD_RESET(rxm->symbols);
  rxm->cdr.lock = FR_CDR_LOCK_RESET(rxm->symbols);
  rxm->cdr.afe_latency = FR_AFE_LATENCY_RESET;
  rxm->cdr_before = rxm->cdr;
  for (int i = 0; i < FR_QUEUE; i++) rxm->slip_edge[i] = -1;

  rxm->adapt_ctrl = FR_ADAPT_CTRL_RESET;
  rxm->adapt_step = FR_ADAPT_STEP_RESET;
  rxm->adapt_ctrl_before = rxm->adapt_ctrl;
  rxm->adapt_step_before = rxm->adapt_step;
  rxm->hist_run = FR_HIST_CTRL_RESET & FR_HIST_CTRL_RUN;
  rxm->hist_run_before = rxm->hist_run;
  fr_adapt_load(&rxm->acc, &rxm->active);
  for (int i = 0; i < FR_QUEUE; i++) rxm->adapt_edge[i] = -1;
  fr_hist_reset(&rxm->hist);

  fr_fix_rx_start(&rxm->rx, symbols, groups, 0);
  fr_prbs_seed(&rxm->prbs);
  for (int i = 0; i < FR_MAX_SYMBOLS; i++) rxm->rx_symbol[i] = -1;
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
    case FR_MLSE:       return &rxm->shadow.mlse;
    case FR_LEVEL:      return &rxm->shadow.level;
    default:            return NULL;
  }
}

static uint32_t written_flag(const fr_rx_model *rxm, uint32_t offset) {
  if (offset >= FR_TRIM(0) && offset < FR_TRIM(rxm->groups)) return FR_WRITTEN_TRIM((offset - FR_TRIM(0)) / 4);
  switch (offset) {
    case FR_MODE:       return FR_WRITTEN_MODE;
    case FR_ORDER:      return FR_WRITTEN_ORDER;
    case FR_AGC:        return FR_WRITTEN_AGC;
    case FR_FFE_TAP_LO: return FR_WRITTEN_TAP_LO;
    case FR_FFE_TAP_HI: return FR_WRITTEN_TAP_HI;
    case FR_FFE_CTRL:   return FR_WRITTEN_FFE_CTRL;
    case FR_DFE:        return FR_WRITTEN_DFE;
    case FR_THRESH:     return FR_WRITTEN_THRESH;
    case FR_MLSE:       return FR_WRITTEN_MLSE;
    case FR_LEVEL:      return FR_WRITTEN_LEVEL;
    default:            return 0;
  }
}

static uint32_t *cdr_field(fr_rx_model *rxm, uint32_t offset) {
  switch (offset) {
    case FR_CDR_MANUAL:  return &rxm->cdr.manual;
    case FR_CDR_CTRL:    return &rxm->cdr.ctrl;
    case FR_CDR_FD:      return &rxm->cdr.fd;
    case FR_CDR_LOCK:    return &rxm->cdr.lock;
    case FR_AFE_LATENCY: return &rxm->cdr.afe_latency;
    default:             return NULL;
  }
}

static uint32_t stored_bits(const fr_rx_model *rxm, uint32_t offset) {
  if (offset >= FR_TRIM(0) && offset < FR_TRIM(rxm->groups)) return TRIM_BITS;
  switch (offset) {
    case FR_CTRL:        return CTRL_BITS;
    case FR_MODE:        return MODE_BITS;
    case FR_ALIGN:       return FR_ALIGN_MASK;
    case FR_ORDER:       return order_bits(rxm->groups);
    case FR_AGC:         return FR_AGC_MASK;
    case FR_FFE_TAP_LO:  return 0xFFFFFFFFu;
    case FR_FFE_TAP_HI:  return 0xFFFFFFFFu;
    case FR_FFE_CTRL:    return FFE_CTRL_BITS;
    case FR_DFE:         return FR_DFE_H1_MASK;
    case FR_THRESH:      return THRESH_BITS;
    case FR_MLSE:        return FR_MLSE_A_MASK;
    case FR_LEVEL:       return 0xFFFFFFFFu;
    case FR_ADAPT_CTRL:  return ADAPT_CTRL_BITS;
    case FR_ADAPT_STEP:  return ADAPT_STEP_BITS;
    case FR_HIST_CTRL:   return FR_HIST_CTRL_RUN;
    case FR_CDR_MANUAL:  return FR_CDR_MANUAL_CODE_MASK;
    case FR_CDR_CTRL:    return CDR_CTRL_BITS;
    case FR_CDR_FD:      return CDR_FD_BITS;
    case FR_CDR_LOCK:    return CDR_LOCK_BITS;
    case FR_AFE_LATENCY: return FR_AFE_LATENCY_MASK;
    case FR_PRBS_CTRL:   return PRBS_CTRL_BITS;
    default:             return 0;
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
    case FR_CNT_SLIP_FWD:
    case FR_CNT_SLIP_BWD:
    case FR_CNT_DROPPED:
    case FR_CDR_PHASE:
    case FR_CDR_FREQ:
    case FR_DETECT:
    case FR_LIVE_TAP_LO:
    case FR_LIVE_TAP_HI:
    case FR_LIVE_DFE:
    case FR_LIVE_MLSE:
    case FR_LIVE_THRESH:
    case FR_LIVE_LEVEL:
    case FR_LIVE_AGC:
    case FR_HIST_STATUS:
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
    case FR_MLSE:
    case FR_LEVEL:
    case FR_ADAPT_CTRL:
    case FR_ADAPT_STEP:
    case FR_HIST_CTRL:
    case FR_CDR_MANUAL:
    case FR_CDR_CTRL:
    case FR_CDR_FD:
    case FR_CDR_LOCK:
    case FR_AFE_LATENCY:
    case FR_PRBS_CTRL:
    case FR_CNT_CTRL:
      return ACCESS_RW;
    default:
      return ACCESS_NONE;
  }
}

/* CDR_LOCKED compares with LOCK_WORDS as it stands now */
static int cdr_locked(const fr_rx_model *rxm) {
  uint32_t lock_words = rxm->cdr.lock & FR_CDR_LOCK_LOCK_WORDS_MASK;

  return rxm->loop.inside && (uint32_t)rxm->loop.open_run >= lock_words;
}

static uint32_t read_register(fr_rx_model *rxm, uint32_t offset) {
  uint32_t *shadow = shadow_field(rxm, offset);
  uint32_t *cdr = cdr_field(rxm, offset);
  uint32_t blocks = (rxm->symbols >= 16) ? (uint32_t)rxm->symbols / 16 : 1;

  if (shadow) return *shadow & stored_bits(rxm, offset);
  if (cdr) return *cdr;
  switch (offset) {
    case FR_ID:               return FR_ID_VALUE;
    case FR_PARAM:            return (uint32_t)rxm->symbols << FR_PARAM_SYMBOLS_SHIFT |
                                     (uint32_t)rxm->groups << FR_PARAM_GROUPS_SHIFT |
                                     blocks << FR_PARAM_MLSE_BLOCKS_SHIFT |
                                     (uint32_t)FR_RX_LATENCY << FR_PARAM_RX_LATENCY_SHIFT;
    case FR_CTRL:             return rxm->dp_reset ? FR_CTRL_DP_RESET : 0;
    case FR_STATUS:           return (rxm->in_reset ? FR_STATUS_DP_IN_RESET : 0) |
                                     (rxm->status_locked ? FR_STATUS_PRBS_LOCKED : 0) |
                                     (cdr_locked(rxm) ? FR_STATUS_CDR_LOCKED : 0);
    case FR_ALIGN:            return rxm->align;
    case FR_PRBS_CTRL:        return rxm->prbs_ctrl;
    case FR_CDR_PHASE:        return rxm->loop.phase;
    case FR_CDR_FREQ:         return (uint32_t)rxm->loop.freq;
    case FR_DETECT:           return FR_DETECT_WORDS & FR_DETECT_WORDS_MASK;
    case FR_CNT_WORDS:        return (uint32_t)rxm->snapshot.words;
    case FR_CNT_FFE_SAT:      return (uint32_t)rxm->snapshot.ffe_sat;
    case FR_CNT_PRBS_ERR:     return (uint32_t)rxm->snapshot.prbs_err;
    case FR_CNT_PRBS_BITS_LO: return (uint32_t)rxm->snapshot.prbs_bits;
    case FR_CNT_PRBS_BITS_HI: return (uint32_t)(rxm->snapshot.prbs_bits >> 32) & FR_CNT_PRBS_BITS_HI_MASK;
    case FR_CNT_PRBS_RESEED:  return (uint32_t)rxm->snapshot.prbs_reseed;
    case FR_CNT_SLIP_FWD:     return (uint32_t)rxm->snapshot.slip_forward;
    case FR_CNT_SLIP_BWD:     return (uint32_t)rxm->snapshot.slip_backward;
    case FR_CNT_DROPPED:      return (uint32_t)rxm->snapshot.dropped;
    case FR_ADAPT_CTRL:       return rxm->adapt_ctrl;
    case FR_ADAPT_STEP:       return rxm->adapt_step;
    case FR_LIVE_TAP_LO:      return rxm->active.tap_lo;
    case FR_LIVE_TAP_HI:      return rxm->active.tap_hi;
    case FR_LIVE_DFE:         return rxm->active.dfe & FR_DFE_H1_MASK;
    case FR_LIVE_MLSE:        return rxm->active.mlse & FR_MLSE_A_MASK;
    case FR_LIVE_THRESH:      return rxm->active.thresh & THRESH_BITS;
    case FR_LIVE_LEVEL:       return rxm->active.level;
    case FR_LIVE_AGC:         return rxm->active.agc & FR_AGC_MASK;
    case FR_HIST_CTRL:        return rxm->hist_run;
    case FR_HIST_STATUS:      return fr_hist_busy(&rxm->hist) ? FR_HIST_STATUS_BUSY : 0;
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

static int is_hist(uint32_t offset) {
  return offset >= HIST_FIRST && offset <= HIST_LAST;
}

static int hist_served(const fr_rx_model *rxm) {
  return !rxm->hist_run && !fr_hist_busy(&rxm->hist);
}

/* A histogram read that is served takes one wait state. The decision is
 * made in the first access clock, on the state before the edge that ends
 * it, and nothing can change that state before the read lands one edge
 * later. */
int fr_rxm_apb_wait(const fr_rx_model *rxm, int write, uint32_t addr) {
  uint32_t offset = addr & 0x1FFCu;

  return fr_rxm_pready(rxm) && !write && is_hist(offset) && hist_served(rxm);
}

/* Returns the expected pslverr. A write is placed in the register file at
 * once and its datapath effects follow in fr_rxm_edge. */
int fr_rxm_apb(fr_rx_model *rxm, int write, uint32_t addr, uint32_t wdata, uint32_t strb,
               uint32_t *rdata) {
  uint32_t offset = addr & 0x1FFCu;
  uint32_t bytes = 0;
  uint32_t written;
  uint32_t merged;
  uint32_t *field;
  int access = access_of(rxm, offset);

  *rdata = 0;
  if (!fr_rxm_pready(rxm)) return 0;
  if (is_hist(offset)) {
    if (write || !hist_served(rxm)) return 1;
    *rdata = rxm->hist.bin[(offset - HIST_FIRST) / 4];
    return 0;
  }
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
  if (offset == FR_AFE_LATENCY && (merged < FR_AFE_LATENCY_MIN || merged > FR_AFE_LATENCY_MAX)) return 1;

  /* shadow and clock recovery */
  field = shadow_field(rxm, offset);
  if (field && bytes) rxm->written |= written_flag(rxm, offset);
  if (!field) field = cdr_field(rxm, offset);
  if (field) {
    *field = merged;
    return 0;
  }

  switch (offset) {
    case FR_CTRL:
      if (written & FR_CTRL_APPLY) {
        fr_dp_regs_apply(&rxm->active, &rxm->shadow, rxm->written, rxm->adapt_ctrl, rxm->groups);
        rxm->written = 0;
      }
      if (merged && !rxm->dp_reset) rxm->dp_set = 1;
      if (!merged && rxm->dp_reset) rxm->dp_clear = 1;
      rxm->dp_reset = merged != 0;
      break;
    case FR_ALIGN:
      rxm->align = merged;
      break;
    case FR_PRBS_CTRL:
      rxm->prbs_ctrl = merged;
      if (written & FR_PRBS_CTRL_RESEED) rxm->reseed = 1;
      break;
    case FR_CNT_CTRL:
      if (written & FR_CNT_CTRL_SNAPSHOT) rxm->snapshot = rxm->live;
      if (written & FR_CNT_CTRL_CLEAR) rxm->clear = 1;
      break;
    case FR_ADAPT_CTRL:
      rxm->adapt_ctrl = merged;
      break;
    case FR_ADAPT_STEP:
      rxm->adapt_step = merged;
      break;
    case FR_HIST_CTRL:
      rxm->hist_run = merged;
      if (written & FR_HIST_CTRL_CLEAR) rxm->hist_clear = 1;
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
  live->slip_forward = add_saturated(live->slip_forward, entry->slip_forward, MAX_32);
  live->slip_backward = add_saturated(live->slip_backward, entry->slip_backward, MAX_32);
  live->dropped = add_saturated(live->dropped, entry->dropped, MAX_32);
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

  rxm->rx_valid = 0;
  for (int i = 0; i < rxm->symbols; i++) rxm->rx_symbol[i] = -1;
  if (rxm->out_count == 0 || word->edge != rxm->edge) return;

  memset(&result, 0, sizeof result);
  if (word->valid) {
    rxm->rx_valid = 1;
    memcpy(rxm->rx_data, word->data, sizeof rxm->rx_data);
    memcpy(rxm->rx_symbol, word->symbol, sizeof rxm->rx_symbol);
    fr_prbs_word(&rxm->prbs, word->data, rxm->symbols, word->nrz, word_errors, bad_words, &result);
  }

  /* a dropped word still lands its slip counts, and the checker state with them */
  entry = &rxm->count_queue[(rxm->count_head + rxm->count_count) % FR_QUEUE];
  entry->edge = rxm->edge + FR_COUNT_LATENCY;
  entry->words = (uint64_t)word->valid;
  entry->ffe_sat = word->valid ? (uint64_t)word->saturated : 0;
  entry->prbs_err = (uint64_t)result.errors;
  entry->prbs_bits = (uint64_t)result.bits;
  entry->prbs_reseed = (uint64_t)result.reseed;
  entry->slip_forward = word->slip == FR_SLIP_FORWARD;
  entry->slip_backward = word->slip == FR_SLIP_BACKWARD;
  entry->dropped = word->dropped;
  entry->locked = rxm->prbs.locked;
  rxm->count_count++;

  rxm->out_head = (rxm->out_head + 1) % FR_QUEUE;
  rxm->out_count--;
}

/* ----------------------------------------------------------------------------
 * Accepted ADC word
 * ------------------------------------------------------------------------- */
static int take_slip(fr_rx_model *rxm) {
  int index = (int)(rxm->edge % FR_QUEUE);
  int kind = FR_SLIP_NONE;

  if (rxm->slip_edge[index] == rxm->edge) kind = rxm->slip_kind[index];
  rxm->slip_edge[index] = -1;
  return kind;
}

/* Aligned word j enters the delay, and word j - DETECT_WORDS leaves it */
static void store_aligned(fr_rx_model *rxm, const fr_fix_set *set, const fr_rx_out *out) {
  fr_aligned_word *entry = &rxm->aligned[rxm->aligned_count % FR_DETECT_RING];

  entry->set = *set;
  memcpy(entry->y, out->y, sizeof entry->y);
  memcpy(entry->decision, out->decision, sizeof entry->decision);
  memcpy(entry->symbol, out->symbol, sizeof entry->symbol);
  entry->saturated = out->saturated;
  rxm->aligned_count++;
}

/* Observation m of the FFE stream. Those before the first aligned word are
 * y = 0, a = 0 and PAM4. */
static fr_mlse_obs observation(const fr_rx_model *rxm, int64_t m) {
  fr_mlse_obs obs = {0, 0, 0};
  int64_t index = m / rxm->symbols;
  const fr_aligned_word *entry;

  if (m < 0) return obs;
  entry = &rxm->aligned[index % FR_DETECT_RING];
  obs.y = entry->y[m % rxm->symbols];
  obs.a = entry->set.a;
  obs.nrz = entry->set.nrz;
  return obs;
}

/* Blocks of 16 from the start of the word, each reading its warm-up and
 * look-ahead from the neighbouring words. A word of fewer than 16 symbols
 * takes the first decisions of one block. */
static void detect(fr_rx_model *rxm, int64_t index, int *decision) {
  int64_t first = index * rxm->symbols;

  for (int start = 0; start < rxm->symbols; start += FR_MLSE_BLOCK) {
    int64_t m0 = first + start;
    fr_mlse_obs obs[FR_MLSE_STEPS];
    int block[FR_MLSE_BLOCK];
    int spread;

    for (int step = 0; step < FR_MLSE_STEPS; step++) obs[step] = observation(rxm, m0 - FR_MLSE_WARMUP + step);
    spread = fr_mlse_block(obs, observation(rxm, m0 - FR_MLSE_WARMUP - 1).nrz, block);
    if (spread > rxm->mlse_spread) rxm->mlse_spread = spread;
    for (int i = 0; i < FR_MLSE_BLOCK && start + i < rxm->symbols; i++) decision[start + i] = block[i];
  }
}

/* The word's own MODE.MLSE selects its detector */
static void emit(fr_rx_model *rxm, fr_out_word *word, int64_t index) {
  const fr_aligned_word *entry = &rxm->aligned[index % FR_DETECT_RING];
  const fr_fix_set *set = &entry->set;
  int previous = rxm->last_output;
  int mlse[FR_MAX_SYMBOLS];

  if (set->mlse) detect(rxm, index, mlse);
  memset(word->data, 0, sizeof word->data);
  for (int i = 0; i < rxm->symbols; i++) {
    int decision = set->mlse ? mlse[i] : entry->decision[i];
    int bits = fr_decode(decision, previous, set->nrz, set->gray, set->precode);
    word->data[i >> 4] |= (uint32_t)bits << (2 * (i & 15));
    previous = decision;
  }
  rxm->last_output = previous;
  memcpy(word->symbol, entry->symbol, sizeof word->symbol);
  word->nrz = set->nrz;
  word->saturated = entry->saturated;
  word->valid = 1;
}

/* Slot j mod S of aligned word j feeds the adaptation and the histogram */
static void sample_word(fr_rx_model *rxm, const fr_fix_set *set, const fr_rx_out *out) {
  int slot = (int)(rxm->aligned_count % rxm->symbols);
  int64_t landing = rxm->edge + FR_ADAPT_LATENCY;

  fr_adapt_take(&rxm->adapt_queue[landing % FR_QUEUE], set, out, slot);
  rxm->adapt_edge[landing % FR_QUEUE] = landing;
  fr_hist_offer(&rxm->hist, rxm->edge + FR_HIST_ENTRY, fr_hist_bin_of(out->decision[slot], out->z[slot]));
}

static void accept(fr_rx_model *rxm, const int *adc, const int64_t *adc_symbol) {
  /* edge + 1 and edge - 3 name the same one of the four history slots */
  const fr_dp_regs *regs = &rxm->active_history[(rxm->edge + 1) % (FR_APPLY_LATENCY + 1)];
  fr_out_word *word = &rxm->out_queue[(rxm->out_head + rxm->out_count) % FR_QUEUE];
  fr_loop_entry *loop = &rxm->loop_queue[(rxm->loop_head + rxm->loop_count) % FR_QUEUE];
  int slip = take_slip(rxm);
  int aligned;
  fr_fix_set set;
  fr_rx_out out;

  /* The first word after a release has no accepted word before it */
  if (rxm->first_word) slip = FR_SLIP_NONE;
  rxm->first_word = 0;

  fr_fix_set_decode(&set, regs, rxm->groups);
  aligned = fr_fix_rx_slip_word(&rxm->rx, &set, adc, adc_symbol, slip, &out);
  word->valid = 0;
  word->dropped = !aligned;
  word->slip = slip;
  word->edge = rxm->edge + FR_RX_LATENCY;
  rxm->out_count++;

  loop->edge = rxm->edge + FR_LOOP_LATENCY;
  loop->valid = aligned;
  loop->detector = aligned ? out.detector : 0;
  loop->open = aligned ? out.open : 0;
  loop->nrz = set.nrz;
  rxm->loop_count++;
  if (!aligned) return;

  sample_word(rxm, &set, &out);
  store_aligned(rxm, &set, &out);
  if (rxm->aligned_count > FR_DETECT_DELAY) emit(rxm, word, rxm->aligned_count - 1 - FR_DETECT_DELAY);
}

/* ----------------------------------------------------------------------------
 * Clock recovery
 * ------------------------------------------------------------------------- */
static void clear_tracking(fr_loop_state *loop) {
  loop->inside = 0;
  loop->entry_neg = 0;
  loop->exit_neg = 0;
  loop->open_run = 0;
  loop->closed_run = 0;
  loop->locked = 0;
}

static int field_of(uint32_t value, int shift, uint32_t mask) {
  return (int)((value >> shift) & mask);
}

/* Returns the loop registers as they act on one word. With PAM4_ONLY an NRZ
 * word integrates and votes unguarded. */
fr_cdr_regs fr_loop_guard(const fr_cdr_regs *regs, uint32_t mode) {
  fr_cdr_regs guarded = *regs;

  if ((regs->fd & FR_CDR_FD_PAM4_ONLY) && (mode & FR_MODE_NRZ)) {
    guarded.fd &= ~FR_CDR_FD_KI_OPEN;
    guarded.lock &= ~(FR_CDR_LOCK_VOTE_WORDS_MASK << FR_CDR_LOCK_VOTE_WORDS_SHIFT);
  }
  return guarded;
}

/* Returns the vote of one valid word reaching the loop. A passage votes only
 * when its open run reached VOTE_WORDS and stayed below LOCK_WORDS. */
int fr_loop_vote(fr_loop_state *loop, int detector, int open_count, int open_min, int lock_words,
                 int close_words, int vote_words) {
  int open = open_count >= open_min;
  int neg = detector < 0;
  int fired;

  if (!loop->inside) {
    if (open) {
      loop->inside = 1;
      loop->entry_neg = neg;
      loop->open_run = 1;
      loop->closed_run = 0;
    }
    return 0;
  }

  if (open) {
    loop->closed_run = 0;
    loop->open_run = (loop->open_run + 1 < lock_words) ? loop->open_run + 1 : lock_words;
    return 0;
  }

  if (loop->closed_run == 0) loop->exit_neg = neg;
  loop->closed_run++;
  if (loop->closed_run < (close_words > 0 ? close_words : 1)) return 0;

  fired = 0;
  if (loop->open_run >= vote_words && loop->open_run < lock_words) {
    if (loop->entry_neg && !loop->exit_neg) fired = 1;
    if (!loop->entry_neg && loop->exit_neg) fired = -1;
  }
  loop->inside = 0;
  loop->open_run = 0;
  loop->closed_run = 0;
  return fired;
}

/* One update at an edge with the datapath out of reset */
void fr_loop_step(fr_loop_state *loop, const fr_cdr_regs *regs, const fr_loop_entry *word) {
  int lock_words = field_of(regs->lock, 0, FR_CDR_LOCK_LOCK_WORDS_MASK);
  int open_min = field_of(regs->fd, FR_CDR_FD_OPEN_MIN_SHIFT, FR_CDR_FD_OPEN_MIN_MASK);
  int close_words = field_of(regs->fd, FR_CDR_FD_CLOSE_WORDS_SHIFT, FR_CDR_FD_CLOSE_WORDS_MASK);
  int vote_words = field_of(regs->lock, FR_CDR_LOCK_VOTE_WORDS_SHIFT, FR_CDR_LOCK_VOTE_WORDS_MASK);
  int fd_step = field_of(regs->fd, FR_CDR_FD_FD_STEP_SHIFT, FR_CDR_FD_FD_STEP_MASK);
  int kp = field_of(regs->ctrl, FR_CDR_CTRL_KP_SHIFT, FR_CDR_CTRL_GAIN_MASK);
  int ki = field_of(regs->ctrl, FR_CDR_CTRL_KI_SHIFT, FR_CDR_CTRL_GAIN_MASK);
  int detector = word->valid ? word->detector : 0;
  int integral;
  int64_t freq_sum;
  int64_t phase_sum;
  int fired = 0;

  loop->held = 0;
  loop->vote = 0;
  if (!(regs->ctrl & FR_CDR_CTRL_LOOP)) {
    loop->phase = (uint32_t)field_of(regs->manual, 0, FR_CDR_MANUAL_CODE_MASK) << CODE_SHIFT;
    loop->freq = 0;
    clear_tracking(loop);
    return;
  }

  if (word->valid) fired = fr_loop_vote(loop, word->detector, word->open, open_min, lock_words, close_words, vote_words);

  /* With KI_OPEN a closed word leaves the integral alone */
  loop->held = word->valid && (regs->fd & FR_CDR_FD_KI_OPEN) && word->open < open_min;
  loop->vote = fired;
  integral = (word->valid && !loop->held) ? (detector >> ki) : 0;

  /* both updates use FREQ from before the edge */
  phase_sum = (int64_t)loop->phase + (word->valid ? (detector >> kp) : 0) + (loop->freq >> FREQ_TO_PHASE);
  freq_sum = (int64_t)loop->freq + integral + (int64_t)fired * fd_step;
  loop->phase = (uint32_t)(phase_sum & PHASE_MASK);
  loop->freq = (int32_t)(freq_sum > FREQ_MAX ? FREQ_MAX : freq_sum < FREQ_MIN ? FREQ_MIN : freq_sum);
  loop->locked = loop->inside && loop->open_run >= lock_words;
}

/* The detector output of the word captured nine edges ago reaches the loop
 * and is judged by the guards of its own line code. While a line-code switch
 * holds the loop, the word acts as a bubble. */
static void update_loop(fr_rx_model *rxm) {
  fr_loop_entry *head = &rxm->loop_queue[rxm->loop_head];
  fr_loop_entry word = {0, 0, 0, 0, 0};
  fr_loop_state before = rxm->loop;
  fr_loop_trace *trace = &rxm->loop_trace;
  int switching = rxm->switch_hold > 0;
  fr_cdr_regs regs;
  int exit_neg;

  if (rxm->loop_count > 0 && head->edge == rxm->edge) {
    word = *head;
    rxm->loop_head = (rxm->loop_head + 1) % FR_QUEUE;
    rxm->loop_count--;
  }
  if (switching) {
    word.valid = 0;
    word.detector = 0;
    word.open = 0;
  }
  regs = fr_loop_guard(&rxm->cdr_before, word.nrz ? FR_MODE_NRZ : 0);
  fr_loop_step(&rxm->loop, &regs, &word);

  /* trace */
  if (!(regs.ctrl & FR_CDR_CTRL_LOOP)) return;
  exit_neg = rxm->loop.exit_neg;
  trace->update = 1;
  trace->valid = word.valid;
  trace->nrz = word.nrz;
  trace->open = word.open >= field_of(regs.fd, FR_CDR_FD_OPEN_MIN_SHIFT, FR_CDR_FD_OPEN_MIN_MASK);
  trace->held = rxm->loop.held;
  trace->ended = before.inside && !rxm->loop.inside;
  trace->run = before.open_run;
  trace->sign = (before.entry_neg && !exit_neg) ? 1 : (!before.entry_neg && exit_neg) ? -1 : 0;
  trace->vote = rxm->loop.vote;
  trace->switching = switching;
}

/* An APPLY that changes MODE.NRZ and lands at edge E holds the loop at the
 * edges E + 1 to E + FR_SWITCH_HOLD, with the datapath in reset or not. The
 * words of those updates were captured up to 11 edges either side of the
 * first word of the new line code. */
static void begin_switch(fr_rx_model *rxm) {
  const fr_dp_regs *before = &rxm->active_history[(rxm->edge + FR_APPLY_LATENCY) % (FR_APPLY_LATENCY + 1)];
  int nrz = (before->mode & FR_MODE_NRZ) != 0;

  if (nrz == rxm->switch_nrz) return;
  rxm->switch_nrz = nrz;
  rxm->switch_hold = FR_SWITCH_HOLD;
}

/* A slip raised at this edge applies to the ADC word captured AFE_LATENCY
 * edges later, the first one sampled with the new code. */
static void track_slip(fr_rx_model *rxm) {
  int step = (rxm->pi_code - rxm->last_code) & 127;
  int kind = FR_SLIP_NONE;
  int64_t target;

  if (step >= 64) step -= 128;
  rxm->unwrapped += step;
  rxm->last_code = rxm->pi_code;
  if (rxm->unwrapped >= 192) {
    rxm->unwrapped -= 128;
    kind = FR_SLIP_FORWARD;
  }
  if (rxm->unwrapped < -64) {
    rxm->unwrapped += 128;
    kind = FR_SLIP_BACKWARD;
  }
  if (kind == FR_SLIP_NONE) return;

  target = rxm->edge + (int64_t)rxm->cdr_before.afe_latency;
  rxm->slip_edge[target % FR_QUEUE] = target;
  rxm->slip_kind[target % FR_QUEUE] = kind;
}

/* ----------------------------------------------------------------------------
 * Adaptation
 * ------------------------------------------------------------------------- */
/* A datapath reset loses every update that would land at or after its own
 * edge. Disabled values follow the active set after any APPLY of this edge. */
static void adapt(fr_rx_model *rxm) {
  int index = (int)(rxm->edge % FR_QUEUE);
  int loop = (rxm->cdr_before.ctrl & FR_CDR_CTRL_LOOP) != 0;

  if (rxm->dp_set)
    for (int i = 0; i < FR_QUEUE; i++) rxm->adapt_edge[i] = -1;
  if (rxm->adapt_edge[index] == rxm->edge) {
    fr_adapt_land(&rxm->acc, &rxm->active, &rxm->adapt_queue[index], rxm->adapt_ctrl_before,
                  rxm->adapt_step_before, loop);
    rxm->adapt_edge[index] = -1;
  }
  fr_adapt_follow(&rxm->acc, &rxm->active, rxm->adapt_ctrl_before);
}

/* ----------------------------------------------------------------------------
 * Rising edge
 * ------------------------------------------------------------------------- */
static void end_edge(fr_rx_model *rxm) {
  rxm->active_history[rxm->edge % (FR_APPLY_LATENCY + 1)] = rxm->active;
  rxm->cdr_before = rxm->cdr;
  rxm->adapt_ctrl_before = rxm->adapt_ctrl;
  rxm->adapt_step_before = rxm->adapt_step;
  rxm->hist_run_before = rxm->hist_run;
  rxm->reseed = 0;
  rxm->clear = 0;
  rxm->hist_clear = 0;
  rxm->dp_set = 0;
  rxm->dp_clear = 0;
  rxm->edge++;
}

void fr_rxm_edge(fr_rx_model *rxm, const int *adc, const int64_t *adc_symbol) {
  int was_in_reset = rxm->in_reset;

  memset(&rxm->loop_trace, 0, sizeof rxm->loop_trace);

  /* reset synchronizer */
  if (rxm->sync_edges < FR_SYNC_EDGES) {
    rxm->sync_edges++;
    end_edge(rxm);
    return;
  }

  land_counts(rxm);
  begin_switch(rxm);
  adapt(rxm);
  fr_hist_edge(&rxm->hist, rxm->edge, (int)(rxm->hist_run_before & FR_HIST_CTRL_RUN), rxm->hist_clear,
               rxm->dp_set);

  /* The loop still updates at the edge where a datapath reset lands, because
   * the reset acts just after that edge. */
  if (!was_in_reset && rxm->dp_set) {
    update_loop(rxm);
    rxm->pi_code = (int)(rxm->loop.phase >> CODE_SHIFT);
  }

  /* datapath reset drops every word and count in flight */
  if (rxm->dp_set) {
    rxm->out_count = 0;
    rxm->count_count = 0;
    rxm->loop_count = 0;
    rxm->rx_valid = 0;
    for (int i = 0; i < rxm->symbols; i++) rxm->rx_symbol[i] = -1;
    rxm->status_locked = 0;
    fr_prbs_seed(&rxm->prbs);
    rxm->loop.freq = 0;
    clear_tracking(&rxm->loop);
  } else {
    deliver(rxm);
  }

  if (!was_in_reset && !rxm->dp_reset) {
    update_loop(rxm);
    rxm->pi_code = (int)(rxm->loop.phase >> CODE_SHIFT);
    accept(rxm, adc, adc_symbol);
  }
  track_slip(rxm);
  if (rxm->switch_hold > 0) rxm->switch_hold--;

  /* release */
  if (rxm->dp_clear) rxm->clear_edge = rxm->edge;
  rxm->in_reset = rxm->dp_reset || (rxm->edge - rxm->clear_edge < FR_RELEASE_LATENCY - 1);
  if (was_in_reset && !rxm->in_reset) {
    rxm->first_word = 1;
    rxm->aligned_count = 0;
    rxm->last_output = 0;
    fr_fix_rx_start(&rxm->rx, rxm->symbols, rxm->groups, (int)rxm->align);
    fr_prbs_seed(&rxm->prbs);
  }

  end_edge(rxm);
}
