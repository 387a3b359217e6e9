/* ============================================================================
 * fr_model.h
 * Reference model functions imported by the testbench
 * ============================================================================
 */
#ifndef FR_MODEL_H
#define FR_MODEL_H

/* ----------------------------------------------------------------------------
 * Scenario keys
 *
 * A scenario file holds lines "key = value", with "#" starting a comment.
 * Keys marked [g] take one value per sub-ADC group and keys marked [k] one
 * value per pulse tap. Such a key is given either as a list ("adc_gain =
 * 1.0, 0.98, 1.01") or one element at a time ("adc_gain[2] = 0.98"), and
 * fr_model_set takes only the indexed form. A list replaces the whole array
 * and leaves the elements it does not name at their defaults. An unknown key,
 * an index out of range or a value that does not parse is an error.
 *
 *   Key           Unit                Default    Meaning
 *   seed          -                   new()      Restarts the data and noise generators
 *   tx_random     0/1                 0          0 sends PRBS31, 1 sends seeded random bits
 *   tx_nrz        0/1                 0          NRZ levels (0 and 3) instead of PAM4
 *   tx_gray       0/1                 0          Gray map at the transmitter
 *   tx_precode    0/1                 0          1/(1+D) mod 4 precoding at the transmitter
 *   pulse[k]      LSB per level unit  6, 0, ...  Pulse response at whole-UI spacing, 32 taps
 *   pulse_main    tap index           0          Tap that a symbol's own sample sees
 *   snr_db        dB                  no noise   Signal power over noise power at the ADC input
 *   sj_amp        UI peak             0          Sinusoidal jitter amplitude
 *   sj_freq       MHz                 0          Sinusoidal jitter frequency
 *   ppm           ppm                 0          Transmitter rate above the sampling rate
 *   delay         UI                  0          Fixed channel delay added to the sampling phase
 *   afe_order[g]  slot                g          Interleave permutation pi of the AFE
 *   adc_gain[g]   ratio               1          Gain of sub-ADC g
 *   adc_offset[g] LSB                 0          Offset of sub-ADC g
 *   afe_latency   clocks              2          pi_code to the first word sampled with it, 1..16
 *   quantize      0/1                 1          0 gives the double receiver unquantized samples
 *
 * The default of seed is the seed given to fr_model_new. The transmitted
 * value of decision index d is 2d - 3 level units, so a symbol's own sample
 * is pulse[pulse_main] * (2d - 3) LSB, and the default pulse puts the FFE
 * output at the nominal levels. SNR is Es * sum(pulse^2) / sigma^2, with Es
 * the mean square value (5 for PAM4, 9 for NRZ) and sigma the noise RMS in
 * LSB. The pulse is interpolated between taps with a windowed sinc of eight
 * UI each side. Sub-ADC g sees gain * (signal + noise) + offset, rounded to
 * the nearest code and clipped to -32..31.
 * ------------------------------------------------------------------------- */

/* ----------------------------------------------------------------------------
 * Call order at rising edge t
 *
 * fr_afe_step runs once a clock between edges t-1 and t and builds the word
 * that edge t captures. Its code argument is the value pi_code had at edge
 * t-1, that is the value the block drove after edge t-2.
 *
 * At edge t the testbench calls fr_rx_reset when rst_n was sampled low, and
 * otherwise fr_rx_apb (only when a transfer lands) followed by fr_rx_edge.
 * fr_rx_apb returns the expected pslverr and gives in rdata the expected
 * prdata, the register value before edge t. The getters then return the
 * outputs after edge t. rst_n is released through two edges, so pready is
 * low after the first edge with rst_n high and high after the second.
 * ------------------------------------------------------------------------- */

#ifdef __cplusplus
extern "C" {
#endif

void *fr_model_new(int symbols, int groups, int seed);
int   fr_model_load(void *m, const char *path);
int   fr_model_set(void *m, const char *key, double value);

void  fr_afe_step(void *m, int code);
int   fr_afe_sample(void *m, int group, int index);

void  fr_rx_reset(void *m);
int   fr_rx_apb(void *m, int write, int addr, int wdata, int strb, int *rdata);
void  fr_rx_edge(void *m);
int   fr_rx_valid(void *m);
int   fr_rx_data(void *m, int chunk);
int   fr_rx_code(void *m);
int   fr_rx_pready(void *m);

#ifdef __cplusplus
}
#endif

#endif
