/* ============================================================================
 * fr_receiver.c
 * Fixed-point and double receivers and the PRBS31 checker
 * ============================================================================
 */
#include <string.h>

#include "fr_core.h"
#include "fr_regs.h"

/* ----------------------------------------------------------------------------
 * Settings
 * ------------------------------------------------------------------------- */
void fr_dp_regs_reset(fr_dp_regs *regs, int groups) {
  memset(regs, 0, sizeof *regs);
  regs->mode = FR_MODE_RESET;
  for (int g = 0; g < groups; g++) regs->order |= (uint32_t)g << FR_ORDER_SHIFT(g);
  regs->agc = FR_AGC_RESET;
  for (int g = 0; g < groups; g++) regs->trim[g] = FR_TRIM_RESET;
  regs->tap_lo = FR_FFE_TAP_LO_RESET;
  regs->tap_hi = FR_FFE_TAP_HI_RESET;
  regs->ffe_ctrl = FR_FFE_CTRL_RESET;
  regs->dfe = FR_DFE_RESET;
  regs->thresh = FR_THRESH_RESET;
  regs->mlse = FR_MLSE_RESET;
  regs->level = FR_LEVEL_RESET;
}

/* Copy the registers written since the last APPLY, except the fields that
 * the adaptation owns while their enable is set. The thresholds belong to
 * the level adaptation. */
static uint32_t keep_enabled(uint32_t active, uint32_t shadow, uint32_t enabled_bytes) {
  return (active & enabled_bytes) | (shadow & ~enabled_bytes);
}

void fr_dp_regs_apply(fr_dp_regs *active, const fr_dp_regs *shadow, uint32_t written, uint32_t adapt_ctrl,
                      int groups) {
  uint32_t tap_bytes[2] = {0, 0};
  int level_on = (adapt_ctrl & FR_ADAPT_CTRL_LEVEL_EN) != 0;

  for (int k = 0; k < FR_FFE_TAPS; k++)
    if (adapt_ctrl & FR_ADAPT_CTRL_TAP_EN(k)) tap_bytes[k / 4] |= 0xFFu << FR_FFE_TAP_SHIFT(k);

  if (written & FR_WRITTEN_MODE) active->mode = shadow->mode;
  if (written & FR_WRITTEN_ORDER) active->order = shadow->order;
  for (int g = 0; g < groups; g++)
    if (written & FR_WRITTEN_TRIM(g)) active->trim[g] = shadow->trim[g];
  if (written & FR_WRITTEN_FFE_CTRL) active->ffe_ctrl = shadow->ffe_ctrl;

  if (written & FR_WRITTEN_TAP_LO) active->tap_lo = keep_enabled(active->tap_lo, shadow->tap_lo, tap_bytes[0]);
  if (written & FR_WRITTEN_TAP_HI) active->tap_hi = keep_enabled(active->tap_hi, shadow->tap_hi, tap_bytes[1]);
  if ((written & FR_WRITTEN_DFE) && !(adapt_ctrl & FR_ADAPT_CTRL_H1_EN)) active->dfe = shadow->dfe;
  if ((written & FR_WRITTEN_MLSE) && !(adapt_ctrl & FR_ADAPT_CTRL_A_EN)) active->mlse = shadow->mlse;
  if ((written & FR_WRITTEN_THRESH) && !level_on) active->thresh = shadow->thresh;
  if ((written & FR_WRITTEN_LEVEL) && !level_on) active->level = shadow->level;
  if ((written & FR_WRITTEN_AGC) && !(adapt_ctrl & FR_ADAPT_CTRL_AGC_EN)) active->agc = shadow->agc;
}

void fr_fix_set_decode(fr_fix_set *set, const fr_dp_regs *regs, int groups) {
  memset(set, 0, sizeof *set);
  set->nrz = (regs->mode & FR_MODE_NRZ) != 0;
  set->mlse = (regs->mode & FR_MODE_MLSE) != 0;
  set->gray = (regs->mode & FR_MODE_GRAY) != 0;
  set->precode = (regs->mode & FR_MODE_PRECODE) != 0;
  set->agc = (int)(regs->agc & FR_AGC_MASK);

  for (int g = 0; g < groups; g++) {
    set->order[g] = (int)((regs->order >> FR_ORDER_SHIFT(g)) & FR_ORDER_MASK);
    set->trim_offset[g] = fr_sign_extend(regs->trim[g] >> FR_TRIM_OFFSET_SHIFT, 8);
    set->trim_gain[g] = (int)((regs->trim[g] >> FR_TRIM_GAIN_SHIFT) & 0xFFu);
  }

  for (int k = 0; k < FR_FFE_TAPS; k++) {
    uint32_t word = (k < 4) ? regs->tap_lo : regs->tap_hi;
    set->tap[k] = fr_sign_extend(word >> FR_FFE_TAP_SHIFT(k), 8);
  }
  set->shift = (int)((regs->ffe_ctrl >> FR_FFE_CTRL_SHIFT_SHIFT) & FR_FFE_CTRL_SHIFT_MASK);
  set->cursor = (int)((regs->ffe_ctrl >> FR_FFE_CTRL_CURSOR_SHIFT) & FR_FFE_CTRL_CURSOR_MASK);
  set->h1 = fr_sign_extend(regs->dfe & FR_DFE_H1_MASK, 8);
  for (int j = 0; j < 3; j++) set->thresh[j] = fr_sign_extend(regs->thresh >> FR_THRESH_SHIFT(j), 8);
  set->a = fr_sign_extend(regs->mlse & FR_MLSE_A_MASK, 8);
}

void fr_dbl_set_from_fix(fr_dbl_set *dbl, const fr_fix_set *fix) {
  memset(dbl, 0, sizeof *dbl);
  dbl->nrz = fix->nrz;
  dbl->gray = fix->gray;
  dbl->precode = fix->precode;
  dbl->agc = fix->agc / 128.0;
  for (int g = 0; g < FR_MAX_GROUPS; g++) {
    dbl->order[g] = fix->order[g];
    dbl->trim_gain[g] = fix->trim_gain[g] / 128.0;
    dbl->trim_offset[g] = fix->trim_offset[g];
  }
  for (int k = 0; k < FR_FFE_TAPS; k++) dbl->tap[k] = fix->tap[k] / (double)(1 << fix->shift);
  dbl->cursor = fix->cursor;
  dbl->h1 = fix->h1 / 128.0;
  for (int j = 0; j < 3; j++) dbl->thresh[j] = fix->thresh[j];
}

/* ----------------------------------------------------------------------------
 * Decode
 * ------------------------------------------------------------------------- */
int fr_decode(int decision, int previous, int nrz, int gray, int precode) {
  int value;

  if (nrz) {
    int bit = decision >> 1;
    return precode ? (bit ^ (previous >> 1)) : bit;
  }

  value = precode ? ((decision + previous) & 3) : decision;
  if (gray) value = (value & 2) | (((value >> 1) ^ value) & 1);
  return value;
}

/* ----------------------------------------------------------------------------
 * Fixed-point receiver
 * ------------------------------------------------------------------------- */
#define OPEN_LIMIT 12

void fr_fix_rx_start(fr_fix_rx *rx, int symbols, int groups, int align) {
  memset(rx, 0, sizeof *rx);
  rx->symbols = symbols;
  rx->groups = groups;
  rx->fill = align;
  for (int i = 0; i < FR_MAX_SYMBOLS; i++) rx->held_symbol[i] = -1;
  for (int i = 0; i < FR_FFE_HISTORY; i++) rx->history_symbol[i] = -1;
}

static int mm_weight(int decision) {
  return 2 * decision - 3;
}

static void equalize(fr_fix_rx *rx, const fr_fix_set *set, const int *word, const int64_t *word_symbol,
                     fr_rx_out *out) {
  int symbols = rx->symbols;
  int extended[FR_FFE_HISTORY + FR_MAX_SYMBOLS];
  int64_t extended_symbol[FR_FFE_HISTORY + FR_MAX_SYMBOLS];
  int y[FR_MAX_SYMBOLS];
  int compensation[4];
  int previous;
  int previous_z;

  /* FFE */
  memcpy(extended, rx->history, sizeof rx->history);
  memcpy(extended + FR_FFE_HISTORY, word, sizeof(int) * symbols);
  memcpy(extended_symbol, rx->history_symbol, sizeof rx->history_symbol);
  memcpy(extended_symbol + FR_FFE_HISTORY, word_symbol, sizeof(int64_t) * symbols);
  out->saturated = 0;
  for (int i = 0; i < symbols; i++) {
    int64_t acc = 0;
    int saturated;
    for (int k = 0; k < FR_FFE_TAPS; k++) acc += (int64_t)set->tap[k] * extended[7 + i + set->cursor - k];
    y[i] = fr_sat8(fr_round(acc, set->shift), &saturated);
    out->y[i] = y[i];
    out->saturated += saturated;
    out->symbol[i] = extended_symbol[7 + i];
  }
  memcpy(out->input, extended, sizeof(int) * (FR_FFE_HISTORY + symbols));
  memcpy(rx->history, extended + symbols, sizeof rx->history);
  memcpy(rx->history_symbol, extended_symbol + symbols, sizeof rx->history_symbol);

  /* DFE */
  for (int s = 0; s < 4; s++) compensation[s] = (int)fr_round((int64_t)set->h1 * fr_level(s), 7);
  previous = rx->last_decision;
  out->carried = previous;
  for (int i = 0; i < symbols; i++) {
    int c = compensation[previous];
    int d;
    if (set->nrz)
      d = 3 * (y[i] >= set->thresh[1] + c);
    else
      d = (y[i] >= set->thresh[0] + c) + (y[i] >= set->thresh[1] + c) + (y[i] >= set->thresh[2] + c);
    out->decision[i] = d;
    out->z[i] = y[i] - c;
    out->error[i] = out->z[i] - fr_level(d);
    out->symbol_bits[i] = fr_decode(d, previous, set->nrz, set->gray, set->precode);
    previous = d;
  }

  /* Mueller-Muller detector */
  previous = rx->last_decision;
  previous_z = rx->last_z;
  out->detector = 0;
  out->open = 0;
  for (int i = 0; i < symbols; i++) {
    out->detector += out->z[i] * mm_weight(previous) - previous_z * mm_weight(out->decision[i]);
    out->open += out->error[i] > -OPEN_LIMIT && out->error[i] < OPEN_LIMIT;
    previous = out->decision[i];
    previous_z = out->z[i];
  }
  rx->last_decision = previous;
  rx->last_z = previous_z;
}

/* Returns 1 when an aligned word leaves. A forward slip drops slot 0 of the
 * ordered word, which repeats the last slot of the previous ADC word. */
int fr_fix_rx_slip_word(fr_fix_rx *rx, const fr_fix_set *set, const int *adc, const int64_t *adc_symbol,
                        int slip, fr_rx_out *out) {
  int symbols = rx->symbols;
  int per_group = symbols / rx->groups;
  int first = (slip == FR_SLIP_FORWARD) ? 1 : 0;
  int ordered[FR_MAX_SYMBOLS];
  int64_t ordered_symbol[FR_MAX_SYMBOLS];
  int combined[2 * FR_MAX_SYMBOLS];
  int64_t combined_symbol[2 * FR_MAX_SYMBOLS];
  int total;

  /* trim and order */
  for (int g = 0; g < rx->groups; g++) {
    int64_t gain = (int64_t)set->trim_gain[g] * set->agc;
    for (int j = 0; j < per_group; j++) {
      int64_t product = (int64_t)(4 * adc[g * per_group + j] - set->trim_offset[g]) * gain;
      int slot = rx->groups * j + set->order[g];
      ordered[slot] = fr_sat8(fr_round(product, 14), NULL);
      ordered_symbol[slot] = adc_symbol ? adc_symbol[g * per_group + j] : -1;
    }
  }

  /* slip stage and alignment */
  total = rx->fill + symbols - first;
  memcpy(combined, rx->held, sizeof(int) * rx->fill);
  memcpy(combined + rx->fill, ordered + first, sizeof(int) * (symbols - first));
  memcpy(combined_symbol, rx->held_symbol, sizeof(int64_t) * rx->fill);
  memcpy(combined_symbol + rx->fill, ordered_symbol + first, sizeof(int64_t) * (symbols - first));
  if (total < symbols) {
    memcpy(rx->held, combined, sizeof(int) * total);
    memcpy(rx->held_symbol, combined_symbol, sizeof(int64_t) * total);
    rx->fill = total;
    return 0;
  }
  rx->fill = total - symbols;
  memcpy(rx->held, combined + symbols, sizeof(int) * rx->fill);
  memcpy(rx->held_symbol, combined_symbol + symbols, sizeof(int64_t) * rx->fill);

  equalize(rx, set, combined, combined_symbol, out);
  return 1;
}

void fr_fix_rx_word(fr_fix_rx *rx, const fr_fix_set *set, const int *adc, fr_rx_out *out) {
  fr_fix_rx_slip_word(rx, set, adc, NULL, FR_SLIP_NONE, out);
}

/* ----------------------------------------------------------------------------
 * Double receiver
 * ------------------------------------------------------------------------- */
void fr_dbl_rx_start(fr_dbl_rx *rx, int symbols, int groups, int align) {
  memset(rx, 0, sizeof *rx);
  rx->symbols = symbols;
  rx->groups = groups;
  rx->align = align;
}

void fr_dbl_rx_word(fr_dbl_rx *rx, const fr_dbl_set *set, const double *adc, fr_rx_out *out) {
  int symbols = rx->symbols;
  int per_group = symbols / rx->groups;
  double ordered[FR_MAX_SYMBOLS];
  double combined[2 * FR_MAX_SYMBOLS];
  double extended[FR_FFE_HISTORY + FR_MAX_SYMBOLS];
  double y[FR_MAX_SYMBOLS];
  double compensation[4];
  int previous;

  /* trim and order */
  for (int g = 0; g < rx->groups; g++) {
    double gain = set->trim_gain[g] * set->agc;
    for (int j = 0; j < per_group; j++)
      ordered[rx->groups * j + set->order[g]] = (4.0 * adc[g * per_group + j] - set->trim_offset[g]) * gain;
  }

  /* alignment */
  memcpy(combined, rx->held, sizeof(double) * rx->align);
  memcpy(combined + rx->align, ordered, sizeof(double) * symbols);
  memcpy(rx->held, combined + symbols, sizeof(double) * rx->align);

  /* FFE */
  memcpy(extended, rx->history, sizeof rx->history);
  memcpy(extended + FR_FFE_HISTORY, combined, sizeof(double) * symbols);
  out->saturated = 0;
  for (int i = 0; i < symbols; i++) {
    double acc = 0.0;
    for (int k = 0; k < FR_FFE_TAPS; k++) acc += set->tap[k] * extended[7 + i + set->cursor - k];
    y[i] = acc;
    out->y_double[i] = acc;
  }
  memcpy(rx->history, extended + symbols, sizeof rx->history);

  /* DFE */
  for (int s = 0; s < 4; s++) compensation[s] = set->h1 * fr_level(s);
  previous = rx->last_decision;
  for (int i = 0; i < symbols; i++) {
    double c = compensation[previous];
    int d;
    if (set->nrz)
      d = 3 * (y[i] >= set->thresh[1] + c);
    else
      d = (y[i] >= set->thresh[0] + c) + (y[i] >= set->thresh[1] + c) + (y[i] >= set->thresh[2] + c);
    out->decision[i] = d;
    out->symbol_bits[i] = fr_decode(d, previous, set->nrz, set->gray, set->precode);
    previous = d;
  }
  rx->last_decision = previous;
}

/* ----------------------------------------------------------------------------
 * PRBS31 checker
 * ------------------------------------------------------------------------- */
#define PRBS_MASK 0x7FFFFFFFu

void fr_prbs_seed(fr_prbs *prbs) {
  prbs->locked = 0;
  prbs->taken = 0;
  prbs->bad_run = 0;
}

static int word_bit(const uint32_t *data, int nrz, int k) {
  int position = nrz ? 2 * k : k;
  return (int)((data[position >> 5] >> (position & 31)) & 1u);
}

void fr_prbs_word(fr_prbs *prbs, const uint32_t *data, int symbols, int nrz, int word_errors,
                  int bad_words, fr_prbs_result *result) {
  int count = nrz ? symbols : 2 * symbols;

  memset(result, 0, sizeof *result);

  /* seeding */
  if (!prbs->locked) {
    for (int k = 0; k < count; k++) prbs->history = ((prbs->history << 1) | (uint32_t)word_bit(data, nrz, k)) & PRBS_MASK;
    prbs->taken += count;
    if (prbs->taken >= 31) prbs->locked = 1;
    return;
  }

  /* locked */
  for (int k = 0; k < count; k++) {
    uint32_t predicted = ((prbs->history >> 30) ^ (prbs->history >> 27)) & 1u;
    result->errors += (int)predicted != word_bit(data, nrz, k);
    prbs->history = ((prbs->history << 1) | predicted) & PRBS_MASK;
  }
  result->bits = count;

  prbs->bad_run = (result->errors >= word_errors) ? prbs->bad_run + 1 : 0;
  if (bad_words != 0 && prbs->bad_run >= bad_words) {
    result->reseed = 1;
    fr_prbs_seed(prbs);
  }
}
