/* ============================================================================
 * fr_target_ser.c
 * Double receiver AWGN symbol error rate against PAM4 theory
 * ============================================================================
 */
#include <math.h>
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "fr_core.h"

#define SYMBOLS        128
#define GROUPS         8
#define SEEDS          8
#define POINT_SYMBOLS  2000000
#define SKIP_WORDS     2
#define SIGMAS         4.0

static const double snr_points[] = {12.0, 14.0, 16.0, 18.0, 20.0};
#define POINTS ((int)(sizeof snr_points / sizeof snr_points[0]))

/* With SNR = 5 h^2 / sigma^2 each inner level errs with 2 Q(h / sigma) and
 * each outer one with Q(h / sigma), so SER = 1.5 Q = 0.75 erfc(sqrt(SNR / 10)) */
static double theory(double snr_db) {
  return 0.75 * erfc(sqrt(pow(10.0, snr_db / 10.0) / 10.0));
}

int main(int argc, char **argv) {
  const char *path = (argc > 1) ? argv[1] : "dv/tests/cases/target_ser.scn";
  static fr_channel base;
  static fr_channel channel;
  fr_fix_set unity;
  fr_dbl_set dbl;
  fr_dp_regs regs;
  clock_t start = clock();
  int words = POINT_SYMBOLS / SYMBOLS + SKIP_WORDS;
  int passed = 0;
  int failed = 0;

  fr_channel_init(&base, SYMBOLS, GROUPS, 0);
  if (fr_scenario_load(&base, path)) {
    printf("FAIL cannot load %s\n", path);
    return 1;
  }

  /* reset settings are the unity equalizer */
  fr_dp_regs_reset(&regs, GROUPS);
  fr_fix_set_decode(&unity, &regs, GROUPS);
  fr_dbl_set_from_fix(&dbl, &unity);

  printf("Channel %s, %d symbols a point, %s input\n", path, POINT_SYMBOLS, base.quantize ? "quantized" : "unquantized");
  printf("SNR is 5 h^2 / sigma^2, theory 0.75 erfc(sqrt(SNR / 10)), tolerance %.0f binomial sigma\n\n", SIGMAS);
  printf("  seed  SNR dB   expected  measured  sigma  deviation  result\n");

  for (int seed = 1; seed <= SEEDS; seed++) {
    int seed_ok = 1;

    for (int p = 0; p < POINTS; p++) {
      fr_dbl_rx rx;
      fr_rx_out out;
      long errors = 0;
      long checked = 0;
      double expected;
      double sigma;
      int ok;

      channel = base;
      fr_channel_reseed(&channel, (uint32_t)(1000 * seed + p));
      fr_channel_key(&channel, "snr_db", -1, snr_points[p]);
      fr_dbl_rx_start(&rx, SYMBOLS, GROUPS, 0);

      for (int word = 0; word < words; word++) {
        fr_channel_step(&channel, 0);
        fr_dbl_rx_word(&rx, &dbl, channel.analog, &out);
        if (word < SKIP_WORDS) continue;
        for (int i = 0; i < SYMBOLS; i++) {
          errors += out.decision[i] != fr_channel_tx_level(&channel, (int64_t)word * SYMBOLS + i - 7);
          checked++;
        }
      }

      expected = theory(snr_points[p]) * checked;
      sigma = sqrt(expected * (1.0 - theory(snr_points[p])));
      ok = fabs(errors - expected) <= SIGMAS * sigma;
      seed_ok &= ok;
      passed += ok;
      failed += !ok;
      printf("  %4d  %6.1f  %9.1f  %8ld  %5.1f  %9.2f  %s\n", seed, snr_points[p], expected, errors, sigma,
             (errors - expected) / sigma, ok ? "PASS" : "FAIL");
    }
    printf("  %4d  %s\n", seed, seed_ok ? "PASS" : "FAIL");
  }

  printf("\nRun time %.1f s\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  printf("%s\n", failed == 0 ? "PASS" : "FAIL");
  printf("fr_target_ser: %d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
