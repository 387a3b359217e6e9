/* ============================================================================
 * fr_adapt.c
 * Sign-sign adaptation of the active set
 * ============================================================================
 */
#include "fr_core.h"
#include "fr_regs.h"

#define FRACTION_BITS 8
#define SIGNED_MAX    32767
#define SIGNED_MIN    (-32768)
#define UNSIGNED_MAX  65535

static int sign_of(int value) {
  return (value > 0) - (value < 0);
}

static int limit(int value, int low, int high) {
  return value < low ? low : value > high ? high : value;
}

static int increment(uint32_t step, int shift) {
  int field = (int)((step >> shift) & FR_ADAPT_STEP_MASK);

  return 1 << (FRACTION_BITS - (field < FRACTION_BITS ? field : FRACTION_BITS));
}

static int byte_of(uint32_t word, int shift) {
  return fr_sign_extend(word >> shift, 8);
}

static void set_byte(uint32_t *word, int shift, int value) {
  *word = (*word & ~(0xFFu << shift)) | (((uint32_t)value & 0xFFu) << shift);
}

/* ----------------------------------------------------------------------------
 * Live values in the active set
 * ------------------------------------------------------------------------- */
static uint32_t *tap_word(fr_dp_regs *active, int k) {
  return (k < 4) ? &active->tap_lo : &active->tap_hi;
}

static int live_tap(const fr_dp_regs *active, int k) {
  return byte_of((k < 4) ? active->tap_lo : active->tap_hi, (int)FR_FFE_TAP_SHIFT(k));
}

static int live_level(const fr_dp_regs *active, int j) {
  return byte_of(active->level, (int)FR_LEVEL_SHIFT(j));
}

static int live_of(int acc) {
  return acc >> FRACTION_BITS;
}

/* ----------------------------------------------------------------------------
 * Sample of one aligned word
 * ------------------------------------------------------------------------- */
void fr_adapt_take(fr_adapt_sample *sample, const fr_fix_set *set, const fr_rx_out *out, int slot) {
  int decision = out->decision[slot];
  int previous = (slot > 0) ? out->decision[slot - 1] : out->carried;
  int mlse_error = out->y[slot] - (int)fr_round((int64_t)set->a * fr_level(previous), 7) - fr_level(decision);

  sample->error_sign = sign_of(out->error[slot]);
  for (int k = 0; k < FR_FFE_TAPS; k++) sample->input_sign[k] = sign_of(out->input[7 + slot + set->cursor - k]);
  sample->previous_sign = sign_of(2 * previous - 3);
  sample->mlse_sign = sign_of(mlse_error);
  sample->decision = decision;
  sample->z = out->z[slot];
  sample->cursor = set->cursor;
  sample->nrz = set->nrz;
}

/* ----------------------------------------------------------------------------
 * Accumulators
 * ------------------------------------------------------------------------- */
void fr_adapt_load(fr_adapt_acc *acc, const fr_dp_regs *active) {
  fr_adapt_follow(acc, active, 0);
}

/* A disabled value keeps its accumulator at the live value with a zero
 * fraction, so an enable starts from whatever APPLY last put there. */
void fr_adapt_follow(fr_adapt_acc *acc, const fr_dp_regs *active, uint32_t ctrl) {
  for (int k = 0; k < FR_FFE_TAPS; k++)
    if (!(ctrl & FR_ADAPT_CTRL_TAP_EN(k))) acc->tap[k] = live_tap(active, k) << FRACTION_BITS;
  if (!(ctrl & FR_ADAPT_CTRL_H1_EN)) acc->h1 = byte_of(active->dfe, 0) << FRACTION_BITS;
  if (!(ctrl & FR_ADAPT_CTRL_A_EN)) acc->a = byte_of(active->mlse, 0) << FRACTION_BITS;
  if (!(ctrl & FR_ADAPT_CTRL_LEVEL_EN))
    for (int j = 0; j < FR_LEVELS; j++) acc->level[j] = live_level(active, j) << FRACTION_BITS;
  if (!(ctrl & FR_ADAPT_CTRL_AGC_EN)) acc->agc = (int)(active->agc & FR_AGC_MASK) << FRACTION_BITS;
}

/* One update, with ADAPT_CTRL, ADAPT_STEP and CDR_CTRL.LOOP as they stood
 * before the landing edge */
void fr_adapt_land(fr_adapt_acc *acc, fr_dp_regs *active, const fr_adapt_sample *sample, uint32_t ctrl,
                   uint32_t step, int loop) {
  int tap_inc = increment(step, FR_ADAPT_STEP_TAP_SHIFT);
  int h1_inc = increment(step, FR_ADAPT_STEP_H1_SHIFT);
  int a_inc = increment(step, FR_ADAPT_STEP_A_SHIFT);
  int level_inc = increment(step, FR_ADAPT_STEP_LEVEL_SHIFT);
  int agc_inc = increment(step, FR_ADAPT_STEP_AGC_SHIFT);
  int d = sample->decision;

  /* FFE taps */
  for (int k = 0; k < FR_FFE_TAPS; k++) {
    if (!(ctrl & FR_ADAPT_CTRL_TAP_EN(k)) || k == sample->cursor) continue;
    if (loop && k == sample->cursor - 1) continue;
    acc->tap[k] = limit(acc->tap[k] - tap_inc * sample->error_sign * sample->input_sign[k], SIGNED_MIN, SIGNED_MAX);
    set_byte(tap_word(active, k), (int)FR_FFE_TAP_SHIFT(k), live_of(acc->tap[k]));
  }

  /* DFE tap and MLSE coefficient */
  if (ctrl & FR_ADAPT_CTRL_H1_EN) {
    acc->h1 = limit(acc->h1 + h1_inc * sample->error_sign * sample->previous_sign, SIGNED_MIN, SIGNED_MAX);
    set_byte(&active->dfe, 0, live_of(acc->h1));
  }
  if (ctrl & FR_ADAPT_CTRL_A_EN) {
    acc->a = limit(acc->a + a_inc * sample->mlse_sign * sample->previous_sign, SIGNED_MIN, SIGNED_MAX);
    set_byte(&active->mlse, 0, live_of(acc->a));
  }

  /* levels and the thresholds between them */
  if (ctrl & FR_ADAPT_CTRL_LEVEL_EN) {
    int level[FR_LEVELS];
    acc->level[d] = limit(acc->level[d] + level_inc * sign_of(sample->z - live_of(acc->level[d])), SIGNED_MIN,
                          SIGNED_MAX);
    for (int j = 0; j < FR_LEVELS; j++) {
      level[j] = live_of(acc->level[j]);
      set_byte(&active->level, (int)FR_LEVEL_SHIFT(j), level[j]);
    }
    set_byte(&active->thresh, (int)FR_THRESH_SHIFT(0), (level[0] + level[1]) >> 1);
    set_byte(&active->thresh, (int)FR_THRESH_SHIFT(1), sample->nrz ? (level[0] + level[3]) >> 1 : (level[1] + level[2]) >> 1);
    set_byte(&active->thresh, (int)FR_THRESH_SHIFT(2), (level[2] + level[3]) >> 1);
  }

  /* AGC on the outer levels */
  if ((ctrl & FR_ADAPT_CTRL_AGC_EN) && (d == 0 || d == 3)) {
    acc->agc = limit(acc->agc - agc_inc * sample->error_sign * (d == 3 ? 1 : -1), 0, UNSIGNED_MAX);
    active->agc = (uint32_t)live_of(acc->agc);
  }
}
