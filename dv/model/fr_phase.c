/* ============================================================================
 * fr_phase.c
 * Open-loop search for the detector's zero phase
 * ============================================================================
 */
#include <math.h>

#include "fr_core.h"

#define PROBE_SEED     0x7E1Fu
#define SWEEP_SYMBOLS  8192
#define SEARCH_SYMBOLS 65536
#define WARM_WORDS     2
#define SWEEP_POINTS   32
#define SEARCH_STEPS   14

typedef struct {
  double detector;
  double open;
} probe_result;

/* Mean detector output and open count per symbol at a fixed sampling phase.
 * The data and the noise are the same at every phase, so the search sees a
 * fixed function of the phase. The channel's own noise is kept because it
 * dithers the ADC, without which the mean output of a channel with taps on
 * quarter LSBs jumps at whole-UI sampling. */
static void probe(const fr_channel *channel, const fr_fix_set *set, double phase, int symbols,
                  probe_result *result) {
  fr_channel copy;
  fr_fix_rx rx;
  fr_rx_out out;
  int words = WARM_WORDS + symbols / channel->symbols;
  double detector = 0.0;
  double open = 0.0;

  fr_channel_init(&copy, channel->symbols, channel->groups, PROBE_SEED);
  for (int k = 0; k < FR_PULSE_TAPS; k++) copy.pulse[k] = channel->pulse[k];
  for (int g = 0; g < FR_MAX_GROUPS; g++) {
    copy.afe_order[g] = channel->afe_order[g];
    copy.adc_gain[g] = channel->adc_gain[g];
    copy.adc_offset[g] = channel->adc_offset[g];
  }
  copy.pulse_main = channel->pulse_main;
  copy.noise_on = channel->noise_on;
  copy.snr_db = channel->snr_db;
  copy.noise_rms = channel->noise_rms;
  copy.tx_random = 1;
  copy.tx_nrz = set->nrz;
  copy.delay = phase;

  fr_fix_rx_start(&rx, channel->symbols, channel->groups, 0);
  for (int word = 0; word < words; word++) {
    fr_channel_step(&copy, 0);
    fr_fix_rx_word(&rx, set, copy.sample, &out);
    if (word < WARM_WORDS) continue;
    detector += out.detector;
    open += out.open;
  }
  result->detector = detector / ((double)(words - WARM_WORDS) * channel->symbols);
  result->open = open / ((double)(words - WARM_WORDS) * channel->symbols);
}

/* The stable zero is a falling crossing, because a positive output means
 * early sampling. Of several, the one with the widest open eye is taken.
 * Returns NAN when there is none. */
double fr_true_phase(const fr_channel *channel, const fr_dp_regs *active) {
  probe_result sweep[SWEEP_POINTS + 1];
  probe_result middle;
  fr_fix_set set;
  double best_open = -1.0;
  double low;
  double high;
  double phase;
  int best = -1;

  fr_fix_set_decode(&set, active, channel->groups);

  /* coarse sweep over one UI */
  for (int k = 0; k <= SWEEP_POINTS; k++)
    probe(channel, &set, -0.5 + (double)k / SWEEP_POINTS, SWEEP_SYMBOLS, &sweep[k]);
  for (int k = 0; k < SWEEP_POINTS; k++) {
    double open = sweep[k].open + sweep[k + 1].open;
    if (sweep[k].detector > 0.0 && sweep[k + 1].detector <= 0.0 && open > best_open) {
      best = k;
      best_open = open;
    }
  }
  if (best < 0) return NAN;

  /* bisection on the sign */
  low = -0.5 + (double)best / SWEEP_POINTS;
  high = low + 1.0 / SWEEP_POINTS;
  for (int step = 0; step < SEARCH_STEPS; step++) {
    double mid = 0.5 * (low + high);
    probe(channel, &set, mid, SEARCH_SYMBOLS, &middle);
    if (middle.detector > 0.0)
      low = mid;
    else
      high = mid;
  }

  phase = 0.5 * (low + high);
  return phase - floor(phase + 0.5);
}
