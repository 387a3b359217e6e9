/* ============================================================================
 * fr_target_skew_channel.c
 * Sub-ADC timing skew and skew codes of the channel
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "fr_core.h"
#include "fr_model.h"

#define PI        3.14159265358979323846
#define TOLERANCE 1e-9
#define GROUPS    8

static int passed;
static int failed;

#define CHECK(condition, ...)        \
  do {                               \
    if (condition) {                 \
      passed++;                      \
    } else {                         \
      failed++;                      \
      printf("FAIL " __VA_ARGS__);   \
      printf("\n");                  \
    }                                \
  } while (0)

static const double test_pulse[] = {0.5, 5.0, 2.5, 1.0};

/* ----------------------------------------------------------------------------
 * Expected signal
 * ------------------------------------------------------------------------- */
/* Windowed sinc evaluated on its own, away from the model's tables */
static double spread(double t) {
  double window;

  if (fabs(t) >= 8.0) return 0.0;
  window = 1.0 - (t / 8.0) * (t / 8.0);
  return (t == 0.0 ? 1.0 : sin(PI * t) / (PI * t)) * window * window;
}

/* Tap j of symbol k lies at transmitter time k + j - pulse_main */
static double expected_signal(const fr_channel *channel, double tau) {
  int64_t centre = (int64_t)floor(tau);
  double sum = 0.0;

  for (int64_t k = centre - FR_PULSE_TAPS - 9; k <= centre + FR_PULSE_TAPS + 9; k++) {
    double response = 0.0;
    for (int j = 0; j < FR_PULSE_TAPS; j++)
      if (channel->pulse[j] != 0.0) response += channel->pulse[j] * spread(tau - (double)(k + j - channel->pulse_main));
    if (response != 0.0) sum += (2.0 * fr_channel_tx_level(channel, k) - 3.0) * response;
  }
  return sum;
}

/* Largest error of the last word against the documented instant, with the
 * AFE's phase at u = 0 and no jitter */
static double word_error(const fr_channel *channel, int64_t word) {
  int per_group = channel->symbols / channel->groups;
  double rate = 1.0 + channel->ppm * 1e-6;
  double largest = 0.0;

  for (int g = 0; g < channel->groups; g++) {
    for (int j = 0; j < per_group; j++) {
      int64_t slot = word * channel->symbols + channel->groups * j + channel->afe_order[g];
      double tau = ((double)slot + channel->delay + fr_channel_instant(channel, g)) * rate;
      double expected = channel->adc_gain[g] * expected_signal(channel, tau) + channel->adc_offset[g];
      double error = fabs(channel->analog[g * per_group + j] - expected);
      if (error > largest) largest = error;
    }
  }
  return largest;
}

static void start(fr_channel *channel, int symbols) {
  fr_channel_init(channel, symbols, GROUPS, 21);
  for (int k = 0; k < (int)(sizeof test_pulse / sizeof test_pulse[0]); k++) channel->pulse[k] = test_pulse[k];
  channel->pulse_main = 1;
  channel->quantize = 0;
  channel->tx_random = 1;
}

/* ----------------------------------------------------------------------------
 * Keys
 * ------------------------------------------------------------------------- */
static void test_keys(void) {
  static fr_channel channel;

  fr_channel_init(&channel, 128, GROUPS, 1);
  CHECK(fr_scenario_set(&channel, "adc_skew[7]", 0.125) == 0 && channel.adc_skew[7] == 0.125, "adc_skew[7]");
  CHECK(fr_scenario_set(&channel, "adc_drift[0]", -0.5) == 0 && channel.adc_drift[0] == -0.5, "adc_drift[0]");
  CHECK(fr_scenario_set(&channel, "adc_skew[8]", 0.1) != 0, "adc_skew[8] refused at 8 groups");
  CHECK(fr_scenario_set(&channel, "adc_skew", 0.1) != 0, "adc_skew needs an index");
  CHECK(fr_channel_key(&channel, "adc_skew", -2, 0.0) == 0 && channel.adc_skew[7] == 0.0, "adc_skew defaults");
  CHECK(fr_channel_key(&channel, "adc_drift", -2, 0.0) == 0 && channel.adc_drift[0] == 0.0, "adc_drift defaults");
}

/* ----------------------------------------------------------------------------
 * Sampling instants
 * ------------------------------------------------------------------------- */
static void test_static_skew(int symbols, double ppm, double delay) {
  static const double skew[GROUPS] = {0.0, 0.3, -0.45, 1.25, 0.07, -0.5, 0.0009765625, -2.0};
  static fr_channel channel;
  double largest = 0.0;
  int instant_errors = 0;

  start(&channel, symbols);
  channel.ppm = ppm;
  channel.delay = delay;
  for (int g = 0; g < GROUPS; g++) channel.adc_skew[g] = skew[g];
  channel.adc_gain[5] = 0.9;
  channel.adc_offset[2] = 0.75;

  /* the pulse changes while every fraction stays */
  for (int64_t word = 0; word < 200; word++) {
    if (word == 100) channel.pulse[2] = -1.5;
    fr_channel_step(&channel, 0);
    for (int g = 0; g < GROUPS; g++) instant_errors += fr_channel_instant(&channel, g) != skew[g];
    if (word >= 4 && word_error(&channel, word) > largest) largest = word_error(&channel, word);
  }
  CHECK(instant_errors == 0, "%d symbols: %d instants differ from the static skew", symbols, instant_errors);
  CHECK(largest < TOLERANCE, "%d symbols, ppm %g, delay %g: static skew off by %g LSB", symbols, ppm, delay, largest);
}

/* A drift of about 1e-3 UI a word moves every sub-ADC to a new fraction in
 * each word. */
static void test_drift(void) {
  static fr_channel channel;
  double largest = 0.0;
  double instant_error = 0.0;

  start(&channel, 128);
  for (int g = 0; g < GROUPS; g++) {
    channel.adc_skew[g] = 0.01 * g;
    channel.adc_drift[g] = 1048.576 * (g - 3.5) / 4.0;
  }

  for (int64_t word = 0; word < 300; word++) {
    fr_channel_step(&channel, 0);
    for (int g = 0; g < GROUPS; g++) {
      double expected = channel.adc_skew[g] + channel.adc_drift[g] * (double)word / 1048576.0;
      if (fabs(fr_channel_instant(&channel, g) - expected) > instant_error)
        instant_error = fabs(fr_channel_instant(&channel, g) - expected);
    }
    if (word >= 4 && word_error(&channel, word) > largest) largest = word_error(&channel, word);
  }
  CHECK(instant_error < 1e-12, "drift instant off by %g UI", instant_error);
  CHECK(largest < TOLERANCE, "drifting skew off by %g LSB", largest);
}

/* ----------------------------------------------------------------------------
 * Skew codes
 * ------------------------------------------------------------------------- */
static int sign_extend9(int code) {
  code &= 511;
  return code >= 256 ? code - 512 : code;
}

/* The code handed in at step n reaches the word of step n + L - 2 for L >= 2
 * and the word of step n for L = 1, like the interpolator code of that step.
 * After a restart the first L - 1 words (one word at L = 1) apply 0. */
static void test_code_latency(int latency) {
  static fr_channel channel;
  enum { STEPS = 400, RESTART = 250 };
  int handed[STEPS][GROUPS];
  int depth = latency >= 2 ? latency - 2 : 0;
  int after_restart = -1;
  int code_errors = 0;
  int phase_errors = 0;
  int largest_error_word = -1;
  double largest = 0.0;
  uint32_t random = 0x1234567u + (uint32_t)latency;

  start(&channel, 16);
  channel.afe_latency = latency;
  for (int n = 0; n < STEPS; n++) {
    int pi = (n / 3) % 2 ? 6 : 0;
    int expected_pi;

    for (int g = 0; g < GROUPS; g++) {
      random = random * 1103515245u + 12345u;
      handed[n][g] = (int)((random >> 8) % 1024) - 512;
    }
    if (n == RESTART) {
      fr_channel_restart(&channel);
      after_restart = 0;
    }
    fr_channel_skew_code(&channel, handed[n]);
    fr_channel_step(&channel, pi);

    for (int g = 0; g < GROUPS; g++) {
      int source = n - depth;
      int expected = 0;
      if (source >= 0 && (after_restart < 0 || after_restart > depth)) expected = sign_extend9(handed[source][g]);
      if (fr_channel_skew_applied(&channel, g) != expected) code_errors++;
      if (fr_channel_instant(&channel, g) != expected / 1024.0) code_errors++;
    }

    /* the interpolator code of the same step lands on the same word */
    expected_pi = 0;
    if (n - depth >= 0 && (after_restart < 0 || after_restart > depth)) expected_pi = ((n - depth) / 3) % 2 ? 6 : 0;
    if (channel.unwrapped != expected_pi) phase_errors++;

    if (n >= 4) {
      double error = 0.0;
      int per_group = channel.symbols / channel.groups;
      for (int g = 0; g < GROUPS; g++)
        for (int j = 0; j < per_group; j++) {
          int64_t slot = (int64_t)n * channel.symbols + channel.groups * j + channel.afe_order[g];
          double tau = (double)slot + channel.unwrapped / 128.0 + fr_channel_instant(&channel, g);
          double difference = fabs(channel.analog[g * per_group + j] - expected_signal(&channel, tau));
          if (difference > error) error = difference;
        }
      if (error > largest) {
        largest = error;
        largest_error_word = n;
      }
    }
    if (after_restart >= 0) after_restart++;
  }
  CHECK(code_errors == 0, "latency %d: %d applied codes wrong", latency, code_errors);
  CHECK(phase_errors == 0, "latency %d: %d words with the interpolator code out of step", latency, phase_errors);
  CHECK(largest < TOLERANCE, "latency %d: samples off by %g LSB at word %d", latency, largest, largest_error_word);
}

static void test_code_range(void) {
  static fr_channel channel;
  static const int raw[GROUPS] = {511, 256, -257, 255, -256, 0, 512, -1};
  static const int expected[GROUPS] = {-1, -256, 255, 255, -256, 0, 0, -1};

  start(&channel, 16);
  fr_channel_skew_code(&channel, raw);
  fr_channel_step(&channel, 0);
  for (int g = 0; g < GROUPS; g++)
    CHECK(fr_channel_skew_applied(&channel, g) == expected[g], "code %d applied as %d", raw[g],
          fr_channel_skew_applied(&channel, g));
}

/* ----------------------------------------------------------------------------
 * Entry points of the testbench
 * ------------------------------------------------------------------------- */
static void test_dpi(void) {
  void *m = fr_model_new(128, GROUPS, 9);
  int bad = 0;

  CHECK(m != NULL, "model");
  if (!m) return;
  CHECK(fr_model_set(m, "adc_skew[2]", 0.25) == 0, "adc_skew[2] through the model");
  for (int g = 0; g < GROUPS; g++) fr_afe_skew_code(m, g, 10 * g - 40);
  fr_afe_skew_code(m, GROUPS, 100);
  fr_afe_skew_code(m, -1, 100);
  fr_afe_step(m, 0);
  for (int g = 0; g < GROUPS; g++) {
    double expected = (g == 2 ? 0.25 : 0.0) + (10 * g - 40) / 1024.0;
    if (fr_afe_skew_applied(m, g) != 10 * g - 40 || fr_afe_instant(m, g) != expected) bad++;
  }
  CHECK(bad == 0, "%d groups wrong through the model", bad);
  CHECK(fr_afe_skew_applied(m, GROUPS) == 0 && isnan(fr_afe_instant(m, -1)), "groups out of range");

  /* codes are held until set again */
  fr_afe_skew_code(m, 3, 7);
  fr_afe_step(m, 0);
  CHECK(fr_afe_skew_applied(m, 3) == 7 && fr_afe_skew_applied(m, 4) == 0, "held codes");
  free(m);
}

int main(void) {
  test_keys();
  test_static_skew(128, 0.0, 0.2);
  test_static_skew(128, 0.0, 0.0);
  test_static_skew(16, 0.0, 0.2);
  test_static_skew(128, 200.0, 0.2);
  test_static_skew(16, -200.0, 0.0);
  test_drift();
  for (int latency = 1; latency <= 6; latency++) test_code_latency(latency);
  test_code_range();
  test_dpi();
  printf("%s\n", failed ? "FAIL" : "PASS");
  printf("fr_target_skew_channel: %d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
