/* ============================================================================
 * fr_channel.c
 * Transmitter, ISI channel and time-interleaved ADC
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_core.h"

#define SYMBOL_RATE_HZ 53.125e9
#define SINC_HALF_SPAN 8
#define TX_HISTORY     64
#define PI             3.14159265358979323846

/* ----------------------------------------------------------------------------
 * Set-up
 * ------------------------------------------------------------------------- */
static void default_array(fr_channel *channel, const char *name) {
  if (!strcmp(name, "pulse")) {
    memset(channel->pulse, 0, sizeof channel->pulse);
    channel->pulse[0] = 6.0;
  }
  for (int g = 0; g < FR_MAX_GROUPS; g++) {
    if (!strcmp(name, "afe_order")) channel->afe_order[g] = g;
    if (!strcmp(name, "adc_gain")) channel->adc_gain[g] = 1.0;
    if (!strcmp(name, "adc_offset")) channel->adc_offset[g] = 0.0;
  }
}

void fr_channel_reseed(fr_channel *channel, uint32_t seed) {
  fr_random_seed(&channel->data_random, 0x5DA7A000ull ^ seed);
  fr_random_seed(&channel->noise_random, 0x0015E000ull ^ ((uint64_t)seed << 32) ^ seed);
  channel->prbs = (uint32_t)(fr_random_next(&channel->data_random) & 0x7FFFFFFFu);
  if (channel->prbs == 0) channel->prbs = 1;
}

void fr_channel_init(fr_channel *channel, int symbols, int groups, uint32_t seed) {
  memset(channel, 0, sizeof *channel);
  channel->symbols = symbols;
  channel->groups = groups;
  channel->afe_latency = 2;
  channel->quantize = 1;
  channel->noise_rms = -1.0;
  default_array(channel, "pulse");
  default_array(channel, "afe_order");
  default_array(channel, "adc_gain");
  default_array(channel, "adc_offset");
  channel->next_symbol = -TX_HISTORY;
  fr_channel_reseed(channel, seed);
}

/* ----------------------------------------------------------------------------
 * Keys
 * ------------------------------------------------------------------------- */
static int set_flag(int *field, double value) {
  if (value != 0.0 && value != 1.0) return -2;
  *field = (int)value;
  return 0;
}

int fr_channel_array_key(const char *name) {
  if (!strcmp(name, "pulse")) return FR_PULSE_TAPS;
  if (!strcmp(name, "afe_order")) return FR_MAX_GROUPS;
  if (!strcmp(name, "adc_gain")) return FR_MAX_GROUPS;
  if (!strcmp(name, "adc_offset")) return FR_MAX_GROUPS;
  return 0;
}

/* Returns 0 when set, -1 for an unknown key and -2 for a bad index or value.
 * An index of -2 puts an array back to its defaults. */
int fr_channel_key(fr_channel *channel, const char *name, int index, double value) {
  int length = fr_channel_array_key(name);

  /* arrays */
  if (length) {
    if (index == -2) {
      default_array(channel, name);
      return 0;
    }
    if (strcmp(name, "pulse")) length = channel->groups;
    if (index < 0 || index >= length) return -2;
    if (!strcmp(name, "pulse")) channel->pulse[index] = value;
    if (!strcmp(name, "adc_gain")) channel->adc_gain[index] = value;
    if (!strcmp(name, "adc_offset")) channel->adc_offset[index] = value;
    if (!strcmp(name, "afe_order")) {
      if (value != floor(value) || value < 0 || value >= channel->groups) return -2;
      channel->afe_order[index] = (int)value;
    }
    return 0;
  }
  if (index != -1) return -2;

  /* scalars */
  if (!strcmp(name, "seed")) {
    if (value != floor(value)) return -2;
    fr_channel_reseed(channel, (uint32_t)(int64_t)value);
    return 0;
  }
  if (!strcmp(name, "tx_random")) return set_flag(&channel->tx_random, value);
  if (!strcmp(name, "tx_nrz")) return set_flag(&channel->tx_nrz, value);
  if (!strcmp(name, "tx_gray")) return set_flag(&channel->tx_gray, value);
  if (!strcmp(name, "tx_precode")) return set_flag(&channel->tx_precode, value);
  if (!strcmp(name, "quantize")) return set_flag(&channel->quantize, value);
  if (!strcmp(name, "pulse_main")) {
    if (value != floor(value) || value < 0 || value >= FR_PULSE_TAPS) return -2;
    channel->pulse_main = (int)value;
    return 0;
  }
  if (!strcmp(name, "snr_db")) {
    channel->snr_db = value;
    channel->noise_rms = -1.0;
    channel->noise_on = 1;
    return 0;
  }
  if (!strcmp(name, "sj_amp")) {
    channel->sj_amp = value;
    return 0;
  }
  if (!strcmp(name, "sj_freq")) {
    channel->sj_freq = value;
    return 0;
  }
  if (!strcmp(name, "ppm")) {
    channel->ppm = value;
    return 0;
  }
  if (!strcmp(name, "delay")) {
    channel->delay = value;
    return 0;
  }
  if (!strcmp(name, "noise_rms")) {
    if (value < 0.0) return -2;
    channel->noise_rms = value;
    channel->noise_on = 1;
    return 0;
  }
  if (!strcmp(name, "phase_step")) {
    channel->phase_step = value;
    return 0;
  }
  if (!strcmp(name, "phase_step_word")) {
    if (value != floor(value) || value < 0) return -2;
    channel->phase_step_word = (int64_t)value;
    return 0;
  }
  if (!strcmp(name, "afe_latency")) {
    if (value != floor(value) || value < 1 || value > 16) return -2;
    channel->afe_latency = (int)value;
    return 0;
  }
  return -1;
}

/* ----------------------------------------------------------------------------
 * Transmitter
 * ------------------------------------------------------------------------- */
static int ring_index(int64_t symbol) {
  return (int)(symbol & (FR_TX_RING - 1));
}

static int next_bit(fr_channel *channel) {
  uint32_t bit;

  if (channel->tx_random) return (int)(fr_random_next(&channel->data_random) >> 63);

  bit = ((channel->prbs >> 30) ^ (channel->prbs >> 27)) & 1u;
  channel->prbs = ((channel->prbs << 1) | bit) & 0x7FFFFFFFu;
  return (int)bit;
}

static void transmit(fr_channel *channel) {
  int previous = channel->last_level;
  int b0 = next_bit(channel);
  int level;

  if (channel->tx_nrz) {
    int bit = channel->tx_precode ? (b0 ^ (previous >> 1)) : b0;
    level = 3 * bit;
  } else {
    int b1 = next_bit(channel);
    int value = channel->tx_gray ? ((b1 << 1) | (b1 ^ b0)) : ((b1 << 1) | b0);
    level = channel->tx_precode ? ((value - previous) & 3) : value;
  }

  channel->level[ring_index(channel->next_symbol)] = (int8_t)level;
  channel->last_level = level;
  channel->next_symbol++;
}

int fr_channel_tx_level(const fr_channel *channel, int64_t symbol) {
  return channel->level[ring_index(symbol)];
}

/* ----------------------------------------------------------------------------
 * Channel
 * ------------------------------------------------------------------------- */
double fr_channel_sigma(const fr_channel *channel) {
  double energy = channel->tx_nrz ? 9.0 : 5.0;
  double power = 0.0;

  if (!channel->noise_on) return 0.0;
  if (channel->noise_rms >= 0.0) return channel->noise_rms;
  for (int k = 0; k < FR_PULSE_TAPS; k++) power += channel->pulse[k] * channel->pulse[k];
  return sqrt(energy * power / pow(10.0, channel->snr_db / 10.0));
}

static double amplitude(const fr_channel *channel, int64_t symbol) {
  return 2.0 * fr_channel_tx_level(channel, symbol) - 3.0;
}

static double kernel(double x, double sin_pi_f, int parity) {
  double window;

  if (fabs(x) >= SINC_HALF_SPAN) return 0.0;
  window = 1.0 - (x / SINC_HALF_SPAN) * (x / SINC_HALF_SPAN);
  return (parity ? -sin_pi_f : sin_pi_f) / (PI * x) * window * window;
}

/* Received signal in LSB at transmitter time tau, with the main cursor of
 * symbol k at tau = k */
static double received(fr_channel *channel, double tau, int length) {
  int64_t whole = (int64_t)floor(tau);
  double fraction = tau - (double)whole;
  int first = -channel->pulse_main - SINC_HALF_SPAN;
  int last = length - 1 - channel->pulse_main + SINC_HALF_SPAN;
  double weight[2 * SINC_HALF_SPAN];
  double sin_pi_f;
  double sum = 0.0;

  while (channel->next_symbol <= whole - first + 1) transmit(channel);

  /* whole-UI sampling */
  if (fraction == 0.0) {
    for (int j = 0; j < length; j++)
      if (channel->pulse[j] != 0.0)
        sum += channel->pulse[j] * amplitude(channel, whole - (j - channel->pulse_main));
    return sum;
  }

  /* kernel at every tap offset it reaches */
  sin_pi_f = sin(PI * fraction);
  for (int offset = -SINC_HALF_SPAN; offset < SINC_HALF_SPAN; offset++)
    weight[offset + SINC_HALF_SPAN] = kernel(offset + fraction, sin_pi_f, offset & 1);

  /* band-limited interpolation between taps */
  for (int q = first; q <= last; q++) {
    double response = 0.0;
    for (int j = 0; j < length; j++) {
      int offset = q - (j - channel->pulse_main);
      if (channel->pulse[j] == 0.0 || offset < -SINC_HALF_SPAN || offset >= SINC_HALF_SPAN) continue;
      response += channel->pulse[j] * weight[offset + SINC_HALF_SPAN];
    }
    if (response != 0.0) sum += response * amplitude(channel, whole - q);
  }
  return sum;
}

/* ----------------------------------------------------------------------------
 * AFE
 * ------------------------------------------------------------------------- */
static void check_order(const fr_channel *channel) {
  int seen = 0;

  for (int g = 0; g < channel->groups; g++) seen |= 1 << channel->afe_order[g];
  if (seen != (1 << channel->groups) - 1) {
    fprintf(stderr, "fr_model: afe_order is not a permutation of the groups\n");
    abort();
  }
}

/* A step receives the code that the block drove after edge t-2, which is
 * the one that latency 2 applies, so it waits afe_latency - 2 more steps.
 * At latency 1 the caller must hand in the code driven after edge t-1
 * instead, because that code is not known one step earlier. */
static int afe_code(fr_channel *channel, int code) {
  int depth = channel->afe_latency - 2;
  int used;

  if (depth <= 0) return code;
  used = channel->code_queue[depth - 1];
  for (int i = depth - 1; i > 0; i--) channel->code_queue[i] = channel->code_queue[i - 1];
  channel->code_queue[0] = code;
  return used;
}

static void track_slip(fr_channel *channel, int code) {
  int step = (code - channel->last_code) & 127;

  if (step >= 64) step -= 128;
  channel->unwrapped += step;
  channel->last_code = code;

  if (channel->unwrapped >= 192) {
    channel->unwrapped -= 128;
    channel->forward_slips++;
  }
  if (channel->unwrapped < -64) {
    channel->unwrapped += 128;
    channel->backward_slips++;
  }
}

/* The code handed to the first step after rst_n may have been sampled before
 * pi_code fell, so that step takes 0 as the AFE's own register would. */
void fr_channel_restart(fr_channel *channel) {
  memset(channel->code_queue, 0, sizeof channel->code_queue);
  channel->last_code = 0;
  channel->unwrapped = 0;
  channel->restarted = 1;
}

void fr_channel_step(fr_channel *channel, int code) {
  int per_group = channel->symbols / channel->groups;
  double sigma = fr_channel_sigma(channel);
  double rate = 1.0 + channel->ppm * 1e-6;
  double omega = 2.0 * PI * channel->sj_freq * 1e6 / SYMBOL_RATE_HZ;
  double offset;
  int length = FR_PULSE_TAPS;

  check_order(channel);
  while (length > 1 && channel->pulse[length - 1] == 0.0) length--;
  if (channel->restarted) code = 0;
  channel->restarted = 0;
  track_slip(channel, afe_code(channel, code & 127));
  offset = channel->unwrapped / 128.0 + channel->delay;
  if (channel->word >= channel->phase_step_word) offset += channel->phase_step;

  for (int g = 0; g < channel->groups; g++) {
    for (int j = 0; j < per_group; j++) {
      int time_slot = channel->groups * j + channel->afe_order[g];
      int64_t slot = channel->word * channel->symbols + time_slot;
      double instant = (double)slot + offset;
      double tau = instant * rate;
      double x;
      int quantized;

      if (channel->sj_amp != 0.0) tau += channel->sj_amp * sin(omega * instant);
      x = received(channel, tau, length);
      if (sigma > 0.0) x += sigma * fr_random_gauss(&channel->noise_random);
      x = channel->adc_gain[g] * x + channel->adc_offset[g];

      if (x >= 30.5)
        quantized = 31;
      else if (x < -31.5)
        quantized = -32;
      else
        quantized = (int)floor(x + 0.5);
      channel->sample[g * per_group + j] = quantized;
      channel->analog[g * per_group + j] = channel->quantize ? (double)quantized : x;

      /* the symbol whose main cursor lies nearest the instant */
      channel->sample_symbol[g * per_group + j] = (int64_t)floor(tau + 0.5);
      channel->slot_symbol[time_slot] = (int64_t)floor(tau + 0.5);
      channel->slot_phase[time_slot] = tau - (double)slot;
    }
  }
  channel->word++;
}
