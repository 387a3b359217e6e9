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
 *   Key             Unit                Default    Meaning
 *   seed            -                   new()      Restarts the data and noise generators
 *   tx_random       0/1                 0          0 sends PRBS31, 1 sends seeded random bits
 *   tx_nrz          0/1                 0          NRZ levels (0 and 3) instead of PAM4
 *   tx_gray         0/1                 0          Gray map at the transmitter
 *   tx_precode      0/1                 0          1/(1+D) mod 4 precoding at the transmitter
 *   pulse[k]        LSB per level unit  6, 0, ...  Pulse response at whole-UI spacing, 32 taps
 *   pulse_main      tap index           0          Tap that a symbol's own sample sees
 *   snr_db          dB                  no noise   Signal power over noise power at the ADC input
 *   noise_rms       LSB                 no noise   Noise RMS at the ADC input, instead of snr_db
 *   sj_amp          UI peak             0          Sinusoidal jitter amplitude
 *   sj_freq         MHz                 0          Sinusoidal jitter frequency
 *   ppm             ppm                 0          Transmitter rate above the sampling rate
 *   delay           UI                  0          Start phase, added to the sampling instant
 *   phase_step      UI                  0          Phase added to the sampling instant from ...
 *   phase_step_word AFE word            0          ... this word on, counting fr_afe_step calls from 0
 *   afe_order[g]    slot                g          Interleave permutation pi of the AFE
 *   adc_gain[g]     ratio               1          Gain of sub-ADC g
 *   adc_offset[g]   LSB                 0          Offset of sub-ADC g
 *   adc_skew[g]     UI                  0          Sampling delay of sub-ADC g, late when positive
 *   adc_drift[g]    UI per 2^20 words   0          Growth of the delay of sub-ADC g with the word count
 *   afe_latency     clocks              2          pi_code to the first word sampled with it, 1..16
 *   quantize        0/1                 1          0 gives the double receiver unquantized samples
 *
 * The default of seed is the seed given to fr_model_new. The transmitted
 * value of decision index d is 2d - 3 level units, so a symbol's own sample
 * is pulse[pulse_main] * (2d - 3) LSB, and the default pulse puts the FFE
 * output at the nominal levels. SNR is Es * sum(pulse^2) / sigma^2, with Es
 * the mean square value (5 for PAM4, 9 for NRZ) and sigma the noise RMS in
 * LSB. Whichever of snr_db and noise_rms is set last applies. Sub-ADC g sees
 * gain * (signal + noise) + offset, rounded to the nearest code and clipped
 * to -32..31. A phase_step of 0 leaves the instant alone.
 * ------------------------------------------------------------------------- */

/* ----------------------------------------------------------------------------
 * Sampling instant and symbols
 *
 * Time slot s of AFE word w (s in time order, before the interleave) is
 * sampled at the receiver instant x = S*w + s + u/128 + delay (+ phase_step)
 * + e_g, where u is the AFE's unwrapped phase and g is the sub-ADC that
 * samples the slot (s = G*j + afe_order[g] for its sample j). The skew of
 * sub-ADC g is e_g = adc_skew[g] + adc_drift[g] * w / 2^20 + c_g / 1024 UI,
 * with c_g the skew code (-256..255) that the AFE applies to word w. The word
 * count w does not restart at fr_rx_reset. The AFE unwraps the codes it
 * applies by the slip rule of the block and restarts u at 0 when fr_rx_reset
 * is called, so a forward slip moves x back by one UI and a backward slip moves
 * it on by one. The transmitter time of the sample is
 * tau = x * (1 + ppm * 1e-6) + sj_amp * sin(2 pi sj_freq x / 53.125 GHz),
 * and the main cursor of transmitted symbol k lies at tau = k.
 *
 * The pulse between taps is a band-limited interpolation of the tap values.
 * Each tap is spread by sinc(t) * (1 - (t/8)^2)^2 over eight UI each side,
 * and at whole UI the sample equals the taps exactly.
 *
 * The transmitted symbol index that a slot samples is floor(tau + 0.5), the
 * symbol whose main cursor lies nearest. It stays meaningful while the
 * sampling phase is within half a UI of the main cursor, which holds at the
 * true phase of a usable channel. A code step of a sizeable part of a UI can
 * therefore move a slot to the next symbol without a slip, and so can the
 * phase rotation of a loop that has not yet found the frequency. The indices
 * report such moves as they happen.
 *
 * The sampling phase of a slot is tau - (S*w + s). The phase of a word is the
 * mean over its slots, which is its phase at the middle of the word.
 *
 * The true phase is the phase at which the mean detector output is zero with
 * the loop open. It is searched on random data (NRZ when the active set is
 * NRZ) through the fixed-point receiver with the active set of the register
 * model and this channel's pulse, interleave, sub-ADC gain and offset and
 * noise, without ppm, jitter or phase step. The noise stays in because it
 * dithers the ADC. Without it the mean output of a channel whose taps sit on
 * quarter LSBs jumps where the sampling meets whole UI, and the zero lands on
 * the jump (0 instead of about -0.009 UI on the lock target's channel).
 * Data and noise come from fixed seeds, so the search sees the same function
 * of the phase each time. A sweep of 33 phases over one UI at 8192 symbols finds the
 * falling zero crossings (a positive output is early sampling), the one with
 * the most open samples is kept, and 14 bisection steps at 65536 symbols
 * refine it. The result lies in [-0.5, 0.5), and it is NaN when no falling
 * crossing exists. fr_model_true_phase searches anew on each call, which
 * takes under a second at 128 symbols. The phase errors use the value of the
 * last call, and they make the first call themselves when none was made.
 * ------------------------------------------------------------------------- */

/* ----------------------------------------------------------------------------
 * Call order at rising edge t
 *
 * fr_afe_step runs once a clock between edges t-1 and t and builds the word
 * that edge t captures. Its code argument is the value pi_code had at edge
 * t-1, that is the value the block drove after edge t-2. With afe_latency L
 * the word of edge t is sampled with the code the block drove after edge t-L,
 * so the argument is used at once for L = 2. For L = 1 the caller passes
 * instead the value pi_code took after edge t-1, which the model uses at once.
 *
 * The skew codes follow the same rules. Before fr_afe_step the testbench
 * calls fr_afe_skew_code(m, g, c) for every sub-ADC g, with skew_code[g]
 * taken where the code argument was taken (its value at edge t-1, or for
 * L = 1 the value it took after edge t-1). Only the low 9 bits of c are read,
 * as two's complement. A code is held until it is set again.
 * As for pi_code, fr_rx_reset empties the queue and the next step takes 0
 * in place of the codes handed in, so the first max(1, L - 1) words after
 * the reset are sampled with c_g = 0. fr_afe_skew_applied(m, g) gives c_g and
 * fr_afe_instant(m, g) gives e_g in UI, both for the word built by the last
 * fr_afe_step. The residual skew of a sub-ADC is its e_g less the mean of e_g
 * over the groups.
 *
 * At edge t the testbench calls fr_rx_reset when rst_n was sampled low, and
 * otherwise fr_rx_apb (only when a transfer lands) followed by fr_rx_edge.
 * fr_rx_apb returns the expected pslverr and gives in rdata the expected
 * prdata, the register value before edge t. The getters then return the
 * outputs after edge t. rst_n is released through two edges, so pready is
 * low after the first edge with rst_n high and high after the second.
 *
 * A histogram read (HIST[b]) that is served holds pready low for one clock.
 * fr_rx_apb_wait, called at the edge that ends the first access clock of a
 * transfer and before fr_rx_apb or fr_rx_edge of that edge, returns 1 when
 * the transfer takes that wait state and 0 when it completes at this edge.
 * It returns 1 only for a read of HIST[b] while pready is high, RUN is 0 and
 * BUSY is 0. After a 1 the testbench expects pready low, calls fr_rx_edge
 * alone for this edge, and calls fr_rx_apb for the transfer at the next edge,
 * where it lands. Every other transfer, a refused histogram read included,
 * lands in its first access clock as before.
 *
 * fr_afe_symbol, fr_afe_phase_error and fr_afe_slot_phase_error describe the
 * word built by the last fr_afe_step. fr_rx_symbol(m, i) gives the
 * transmitted symbol carried by slot i of the rx word expected after the last
 * edge. That slot decides aligned sample S*n + i - 7, so its symbol is the one
 * that the AFE sampled for that aligned sample. It is -1 when the aligned
 * sample is one of the zero samples held after release, and for every slot
 * when fr_rx_valid is 0. fr_afe_lost counts the symbols skipped by backward
 * slips of the AFE since fr_model_new, one a slip.
 *
 * fr_rx_loop_trace(m, f) describes the loop update of the last edge, for
 * tests that check the loop guards word by word. The fields are 0 update
 * (the loop ran closed at this edge), 1 valid, 2 the word's NRZ bit, 3 open
 * (N_open >= OPEN_MIN), 4 integral held by KI_OPEN, 5 the word ended a
 * passage, 6 OPEN_RUN before the word, 7 the vote the passage's signs give
 * (-1, 0 or +1), 8 the vote applied and 9 held by a line-code switch (the
 * word then counts as not valid). Every field is 0 at an edge without a
 * closed-loop update.
 * ------------------------------------------------------------------------- */

#ifdef __cplusplus
extern "C" {
#endif

void     *fr_model_new(int symbols, int groups, int seed);
int       fr_model_load(void *m, const char *path);
int       fr_model_set(void *m, const char *key, double value);

void      fr_afe_step(void *m, int code);
int       fr_afe_sample(void *m, int group, int index);
long long fr_afe_symbol(void *m, int slot);
long long fr_afe_lost(void *m);
void      fr_afe_skew_code(void *m, int group, int code);
int       fr_afe_skew_applied(void *m, int group);
double    fr_afe_instant(void *m, int group);
double    fr_afe_phase_error(void *m);
double    fr_afe_slot_phase_error(void *m, int slot);
double    fr_model_true_phase(void *m);

void      fr_rx_reset(void *m);
int       fr_rx_apb(void *m, int write, int addr, int wdata, int strb, int *rdata);
void      fr_rx_edge(void *m);
int       fr_rx_valid(void *m);
int       fr_rx_data(void *m, int chunk);
long long fr_rx_symbol(void *m, int slot);
int       fr_rx_code(void *m);
int       fr_rx_pready(void *m);
int       fr_rx_apb_wait(void *m, int write, int addr);
int       fr_rx_loop_trace(void *m, int field);

#ifdef __cplusplus
}
#endif

#endif
