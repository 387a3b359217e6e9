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
#define WINDOW_SYMBOLS (2 * FR_MAX_SYMBOLS + FR_RESPONSE_TAPS)
#define PI             3.14159265358979323846

#if FR_RESPONSE_TAPS != FR_PULSE_TAPS + 2 * SINC_HALF_SPAN
#error "FR_RESPONSE_TAPS must cover the pulse and both kernel spans"
#endif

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
    if (!strcmp(name, "adc_skew")) channel->adc_skew[g] = 0.0;
    if (!strcmp(name, "adc_drift")) channel->adc_drift[g] = 0.0;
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
  default_array(channel, "adc_skew");
  default_array(channel, "adc_drift");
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
  if (!strcmp(name, "adc_skew")) return FR_MAX_GROUPS;
  if (!strcmp(name, "adc_drift")) return FR_MAX_GROUPS;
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
    if (!strcmp(name, "adc_skew")) channel->adc_skew[index] = value;
    if (!strcmp(name, "adc_drift")) channel->adc_drift[index] = value;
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

/* Truncation, moved down by one where it rounded a negative value up, equals
 * floor() wherever the result fits in 64 bits. It stands in for the library
 * call on every sample, because x86-64 cannot inline floor() without SSE4.1. */
static int64_t floor_int(double value) {
  int64_t whole = (int64_t)value;

  return (double)whole > value ? whole - 1 : whole;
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

/* Tap j spreads over table entries j to j + 15, and each entry gathers its
 * taps in ascending order, as a sum over the taps would. */
static void form_response(const fr_channel *channel, double fraction, int length, fr_response *table) {
  double weight[2 * SINC_HALF_SPAN];
  double sin_pi_f = sin(PI * fraction);

  /* kernel at every tap offset it reaches */
  for (int offset = -SINC_HALF_SPAN; offset < SINC_HALF_SPAN; offset++)
    weight[offset + SINC_HALF_SPAN] = kernel(offset + fraction, sin_pi_f, offset & 1);

  /* pulse taps spread by the kernel */
  for (int k = 0; k < length + 2 * SINC_HALF_SPAN; k++) table->response[k] = 0.0;
  for (int j = 0; j < length; j++) {
    if (channel->pulse[j] == 0.0) continue;
    for (int k = 0; k < 2 * SINC_HALF_SPAN; k++) table->response[j + k] += channel->pulse[j] * weight[k];
  }
  table->fraction = fraction;
  table->formed = 1;
}

/* Received signal in LSB at transmitter time whole + fraction, with the main
 * cursor of symbol k at k */
static double received(const fr_channel *channel, int64_t whole, double fraction, int length, fr_response *table) {
  int first = -channel->pulse_main - SINC_HALF_SPAN;
  int last = length - 1 - channel->pulse_main + SINC_HALF_SPAN;
  double sum = 0.0;

  /* whole-UI sampling */
  if (fraction == 0.0) {
    for (int j = 0; j < length; j++)
      if (channel->pulse[j] != 0.0)
        sum += channel->pulse[j] * amplitude(channel, whole - (j - channel->pulse_main));
    return sum;
  }

  /* band-limited interpolation between taps */
  if (!table->formed || table->fraction != fraction) form_response(channel, fraction, length, table);
  for (int q = first; q <= last; q++) {
    double response = table->response[q - first];
    if (response != 0.0) sum += response * amplitude(channel, whole - q);
  }
  return sum;
}

/* Transmitted amplitudes over the symbols that one word reaches */
typedef struct {
  int     usable;
  int64_t lowest;
  double  amplitude[WINDOW_SYMBOLS];
} tx_window;

static void fill_window(fr_channel *channel, const int64_t *whole, int count, int length, tx_window *window) {
  int64_t lowest = whole[0];
  int64_t highest = whole[0];

  for (int i = 1; i < count; i++) {
    if (whole[i] < lowest) lowest = whole[i];
    if (whole[i] > highest) highest = whole[i];
  }
  lowest -= length - 1 - channel->pulse_main + SINC_HALF_SPAN;
  highest += channel->pulse_main + SINC_HALF_SPAN;

  /* The whole word is sent before its first sample is formed. Stop rather
   * than read a symbol that the ring would overwrite on the way. */
  if (highest - lowest + 2 > FR_TX_RING) {
    fprintf(stderr, "fr_model: the instants of one word span more than the transmitter history\n");
    abort();
  }
  while (channel->next_symbol <= highest + 1) transmit(channel);

  window->lowest = lowest;
  window->usable = highest - lowest < WINDOW_SYMBOLS;
  if (!window->usable) return;
  for (int64_t k = lowest; k <= highest; k++) window->amplitude[k - lowest] = amplitude(channel, k);
}

/* Four samples run at a time, so that the adds of one sum overlap those of
 * the others. Each sum adds its taps in the order of received(), which keeps
 * every sample bit for bit. */
static void dot_products(const fr_response *table, const tx_window *window, const int64_t *whole, int count,
                         int first, int last, double *signal) {
  const double *amplitude = window->amplitude;
  int j = 0;

  for (; j + 4 <= count; j += 4) {
    int64_t at0 = whole[j] - window->lowest;
    int64_t at1 = whole[j + 1] - window->lowest;
    int64_t at2 = whole[j + 2] - window->lowest;
    int64_t at3 = whole[j + 3] - window->lowest;
    double sum0 = 0.0;
    double sum1 = 0.0;
    double sum2 = 0.0;
    double sum3 = 0.0;

    for (int q = first; q <= last; q++) {
      double response = table->response[q - first];
      if (response == 0.0) continue;
      sum0 += response * amplitude[at0 - q];
      sum1 += response * amplitude[at1 - q];
      sum2 += response * amplitude[at2 - q];
      sum3 += response * amplitude[at3 - q];
    }
    signal[j] = sum0;
    signal[j + 1] = sum1;
    signal[j + 2] = sum2;
    signal[j + 3] = sum3;
  }

  for (; j < count; j++) {
    int64_t at = whole[j] - window->lowest;
    double sum = 0.0;

    for (int q = first; q <= last; q++) {
      double response = table->response[q - first];
      if (response != 0.0) sum += response * amplitude[at - q];
    }
    signal[j] = sum;
  }
}

/* Signal at every instant of one sub-ADC in a word. When all of them lie at
 * one fraction in every bit, which holds without ppm or jitter, they share
 * the sub-ADC's table, which is formed again only when that fraction or the
 * pulse changes. */
static void received_group(fr_channel *channel, const int64_t *whole, const double *fraction, int count, int length,
                           const tx_window *window, fr_response *table, double *signal) {
  int first = -channel->pulse_main - SINC_HALF_SPAN;
  int last = length - 1 - channel->pulse_main + SINC_HALF_SPAN;
  int shared = window->usable && fraction[0] != 0.0;
  fr_response single;

  for (int j = 1; j < count; j++) shared &= fraction[j] == fraction[0];

  /* one sample at a time */
  if (!shared) {
    single.formed = 0;
    for (int j = 0; j < count; j++) signal[j] = received(channel, whole[j], fraction[j], length, &single);
    return;
  }

  /* shared table */
  if (!table->formed || table->fraction != fraction[0]) form_response(channel, fraction[0], length, table);
  dot_products(table, window, whole, count, first, last, signal);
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

/* skew codes, queued as pi_code */
static void afe_skew(fr_channel *channel, const int *codes) {
  int depth = channel->afe_latency - 2;

  if (depth <= 0) {
    memcpy(channel->skew_applied, codes, sizeof channel->skew_applied);
    return;
  }
  memcpy(channel->skew_applied, channel->skew_queue[depth - 1], sizeof channel->skew_applied);
  for (int i = depth - 1; i > 0; i--)
    memcpy(channel->skew_queue[i], channel->skew_queue[i - 1], sizeof channel->skew_queue[i]);
  memcpy(channel->skew_queue[0], codes, sizeof channel->skew_queue[0]);
}

/* Only the low 9 bits of a code are read, so the raw bus value and its
 * signed value give the same trim. */
void fr_channel_skew_code(fr_channel *channel, const int *codes) {
  for (int g = 0; g < channel->groups; g++) channel->skew_pending[g] = ((codes[g] & 511) ^ 256) - 256;
}

int fr_channel_skew_applied(const fr_channel *channel, int group) {
  return channel->skew_applied[group];
}

double fr_channel_instant(const fr_channel *channel, int group) {
  return channel->skew_instant[group];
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
  memset(channel->skew_queue, 0, sizeof channel->skew_queue);
  channel->last_code = 0;
  channel->unwrapped = 0;
  channel->restarted = 1;
}

void fr_channel_step(fr_channel *channel, int code) {
  int per_group = channel->symbols / channel->groups;
  double sigma = fr_channel_sigma(channel);
  double rate = 1.0 + channel->ppm * 1e-6;
  double omega = 2.0 * PI * channel->sj_freq * 1e6 / SYMBOL_RATE_HZ;
  double drift = (double)channel->word / 1048576.0;
  double offset;
  double tau[FR_MAX_SYMBOLS];
  int64_t whole[FR_MAX_SYMBOLS];
  double fraction[FR_MAX_SYMBOLS];
  double signal[FR_MAX_SYMBOLS];
  tx_window window;
  int zero[FR_MAX_GROUPS] = {0};
  int length = FR_PULSE_TAPS;

  check_order(channel);
  while (length > 1 && channel->pulse[length - 1] == 0.0) length--;
  if (channel->restarted) code = 0;
  track_slip(channel, afe_code(channel, code & 127));
  afe_skew(channel, channel->restarted ? zero : channel->skew_pending);
  channel->restarted = 0;
  offset = channel->unwrapped / 128.0 + channel->delay;
  if (channel->word >= channel->phase_step_word) offset += channel->phase_step;

  /* tables formed from another pulse */
  if (memcmp(channel->table_pulse, channel->pulse, sizeof channel->pulse) ||
      channel->table_main != channel->pulse_main) {
    for (int g = 0; g < FR_MAX_GROUPS; g++) channel->table[g].formed = 0;
    memcpy(channel->table_pulse, channel->pulse, sizeof channel->pulse);
    channel->table_main = channel->pulse_main;
  }

  /* sampling instants, [group][sample] */
  for (int g = 0; g < channel->groups; g++) {
    double skew = channel->adc_skew[g] + channel->adc_drift[g] * drift + channel->skew_applied[g] / 1024.0;

    channel->skew_instant[g] = skew;
    for (int j = 0; j < per_group; j++) {
      int i = g * per_group + j;
      int64_t slot = channel->word * channel->symbols + channel->groups * j + channel->afe_order[g];
      double instant = (double)slot + (offset + skew);

      tau[i] = instant * rate;
      if (channel->sj_amp != 0.0) tau[i] += channel->sj_amp * sin(omega * instant);
      whole[i] = floor_int(tau[i]);
      fraction[i] = tau[i] - (double)whole[i];
    }
  }

  /* signal at the instants */
  fill_window(channel, whole, channel->symbols, length, &window);
  for (int g = 0; g < channel->groups; g++) {
    int i = g * per_group;
    received_group(channel, &whole[i], &fraction[i], per_group, length, &window, &channel->table[g], &signal[i]);
  }

  /* noise, mismatch and quantizer */
  for (int g = 0; g < channel->groups; g++) {
    for (int j = 0; j < per_group; j++) {
      int i = g * per_group + j;
      int time_slot = channel->groups * j + channel->afe_order[g];
      int64_t slot = channel->word * channel->symbols + time_slot;
      double x = signal[i];
      int quantized;

      if (sigma > 0.0) x += sigma * fr_random_gauss(&channel->noise_random);
      x = channel->adc_gain[g] * x + channel->adc_offset[g];

      if (x >= 30.5)
        quantized = 31;
      else if (x < -31.5)
        quantized = -32;
      else
        quantized = (int)floor_int(x + 0.5);
      channel->sample[i] = quantized;
      channel->analog[i] = channel->quantize ? (double)quantized : x;

      /* the symbol whose main cursor lies nearest the instant */
      channel->sample_symbol[i] = floor_int(tau[i] + 0.5);
      channel->slot_symbol[time_slot] = channel->sample_symbol[i];
      channel->slot_phase[time_slot] = tau[i] - (double)slot;
    }
  }
  channel->word++;
}
