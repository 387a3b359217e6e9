# Finfoot-RX

Finfoot-RX is the receive DSP of one 106.25 Gb/s PAM4 lane (53.125 GBd). It
takes 128 six-bit samples a clock from a time-interleaved ADC at 415.04 MHz,
trims and orders them, aligns them to words, equalizes them with an 8-tap FFE,
decides them with a 1-tap speculative DFE or a 4-state sliding-block MLSE, and
hands 128 decoded symbols a clock to the FEC.
A baud-rate clock recovery loop steers the AFE's phase interpolator, and a slip
stage absorbs the symbol gained or lost when the code wraps. The block is written in SystemVerilog for ASAP7 and is checked symbol for
symbol against a fixed-point C model.
The repository also holds the FEC decoder that sits behind four such lanes
(section FEC decoder below) and the timing-skew calibration engine of the
time-interleaved ADC (section Calibration engine below).

## Releases

The releases of the repository are given in the following table.

| Release | Contents |
|---|---|
| 1.0 | The receiver: ingress with the slip stage, FFE, DFE, MLSE, clock recovery, adaptation, decode, monitor, eye histogram and registers, bit-exact against the fixed-point model, with its targets measured, 100% line and branch coverage, proofs, 32 mutants and the 16-symbol layout |
| 2.0 | Adds the FEC decoder: marker lock, deskew with the alignment controller, gearbox, RS(544,514) decoding of two interleaved codewords, correction and statistics, with its C model, top-level, unit and system tests, coverage, proofs, alignment protocol models, 30 mutants, and the two-lane layout with its equivalence and netlist tests. The receiver gained the loop's hold across a line-code switch (`SWITCH_HOLD`) and a retimed frequency sum, and keeps its size |

```
                 +--------------------------------------------------------------------+
 adc_sample ---->| INGRESS --> FFE ---+--> DFE ----------> DELAY ---+--> DECODE --+---->|--> rx_valid, rx_data
 8 x 16 x 6 bit  | trim, order 8 taps |    4 speculative   52 words |    Gray,    |     |    2 x 128 bit
                 | alignment,  cursor |    maps, prefix             |    1/(1+D)  v     |
                 | slip stage         +--> MLSE 1+aD ---------------+ select  PRBS31    |
                 |    ^                    8 sliding blocks                 checker,   |
                 |    | slips         z, d, e from the DFE                  counters   |
                 |    |                    |                                           |
 pi_code <-------| CDR: slip tracker <-- Mueller-Muller, loop filter, rotation vote,   |
 7 bit           |      lock indicator, manual mode                                   |
 apb_req/rsp <-->| REGS: shadow, CTRL.APPLY, one configuration struct ---------------->|
                 +--------------------------------------------------------------------+
```

## Features

The features below are built and tested in this release.

| Unit | Function |
|---|---|
| Ingress | Per-sub-ADC offset and gain trim with a global AGC gain from side-register constants, programmable interleave order, word alignment by barrel rotation |
| FFE | 128 parallel 8-tap filters, 8-bit signed taps, programmable cursor (0 to 7) and output shift, round half up, explicit 8-bit saturation with a count |
| DFE | Four speculative decisions a symbol, two-stage Sklansky prefix of 4-to-4 maps with the carried decision of the previous word, PAM4 and NRZ |
| MLSE | 4-state Viterbi on the residual channel 1 + aD with programmable `a`, eight sliding blocks of 16 symbols with 16 symbols of warm-up and 12 of look-ahead, one add-compare-select step a stage, 16-bit modulo path metrics with the spread bound asserted at every step, ties to the lowest state, two states in NRZ |
| Detector delay and select | The DFE decisions delayed by the MLSE's 52 valid words in a RAM ring behind the RAM wrapper (five 128 x 64 register-file macros at 128 symbols, flops at 16), so the word's own `MODE.MLSE` switches detectors on a word boundary with no symbol lost or repeated |
| Decode | 1/(1+D) mod 4 precoding decode (mod 2 in NRZ) and Gray decode, each selectable |
| Monitor | PRBS31 checker with self-seeding and reseed on bad words, saturating counters with an atomic snapshot |
| Registers | APB4 with zero wait states except histogram reads, shadowed datapath settings moved by `CTRL.APPLY` onto one word boundary (adapted fields excepted), datapath reset |
| Ingress slip stage | A forward slip drops the duplicated sample and valid for one clock when the buffer runs short, a backward slip is counted |
| Clock recovery | Mueller-Muller detector on the DFE-compensated samples, second-order loop whose phase register is `pi_code`, rotation vote for pull-in, an integral held on closed words (`KI_OPEN`) and a vote only after a run of open words (`VOTE_WORDS`), both on by default (on PAM4 only at 128 symbols, `PAM4_ONLY`), lock indicator, manual mode with takeover, slip tracker with the two-UI window, and a 23-update hold of the loop across a line-code switch |
| Adaptation | Sign-sign LMS on the seven non-cursor FFE taps (the first pre-cursor tap frozen while the loop is closed), `h1`, `a`, four level estimates that set the thresholds as midpoints, and the AGC gain, from one decimated sample a word at a rotating slot, 16-bit accumulators with programmable steps, the whole set landing at one edge, live values readable |
| Eye histogram | 1,024 bins of 32 bits by decision and compensated sample, one sample a word, read-modify-write over three stages with a bypass against every write in flight, four 128 x 64 1R1W register-file macros behind the RAM wrapper, freeze, clear by an address walk, reads with one wait state |

Every run-time mode (PAM4 or NRZ, slicer or MLSE, Gray, precoding) and every
numeric setting moves from a shadow with `CTRL.APPLY` and travels with its
word. The ports, registers,
formats and latencies are specified in `doc/interface.rst`, and the review of
the architecture is kept in `doc/design_review.rst`.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab coverage formal mutants
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the 128- and 16-symbol builds, with the waivers in `rtl/fr_lint.vlt`, on the FEC decoder's 4- and 2-lane builds (`fec-lint`, waivers in `rtl/fr_fec_lint.vlt`), and on the calibration engine's 128- and 16-symbol builds (`cal-lint`, waivers in `rtl/fr_cal_lint.vlt`) |
| `test` | DFE, slip stage, MLSE, adaptation, histogram and counters unit testbenches, C-only model targets, the top-level testbench at 16 symbols in Verilator and at 128 symbols in the simulator (as are the 128-symbol adaptation and histogram benches), a set of top-level and unit testbench runs in the simulator, after the FEC decoder's steps (`fec-test`, section FEC decoder below) and the calibration engine's (`cal-test`, section Calibration engine below) |
| `elab` | Synthesis reads both builds of each block and refuses latches, combinational loops, undriven and multiply driven nets (`fec-elab` for the FEC decoder, `cal-elab` for the calibration engine) |
| `coverage` | Line and branch coverage of every RTL file and the cover points bound from `dv/cover/`, merged over the Verilator runs of `make test` of the 16-symbol top level and the unit testbenches (the 128-symbol top level runs without coverage). It fails below 90% of lines or branches in any file, and on a cover point with no hit. The FEC decoder's (`fec-coverage`) and the calibration engine's (`cal-coverage`, `dv/cal/cover/`) are measured the same way over their own runs |
| `formal` | Every proof in `dv/formal/`: DFE resolver, slip stage and ingress slip flags at 4 symbols, histogram counts, detector delay, one MLSE add-compare-select step and the ranges of its branch terms, the monitor counters at their shipped widths, and the DFE threshold lead at 4 symbols, after the FEC decoder's proofs (`fec-formal`), and the calibration engine's proofs at 8 symbols (`cal-formal`, `dv/cal/formal/`) |
| `mutants` | 32 planted one-line RTL faults on copies of `rtl/`, 30 shared among the units by size and 2 kept from the first draw, each against its quickest test or an equivalence proof (`doc/mutants.rst`), after the FEC decoder's 30 (`fec-mutants`, `doc/fec_mutants.rst`) |
| `synth` | Synthesis of the 128-symbol build at the ASAP7 slow corner with a per-unit report, or of the 16-symbol build with `SYNTH_SIZE=16` (outside CI) |
| `pnr` | The receiver's 16-symbol build, the FEC decoder's two-lane build and the calibration engine's 128-symbol build, each whole, through synthesis and the OpenROAD flow scripts from `syn/config.mk` and the same SDC, at the WC and BC corners, the check of the flow's reports (slack at every endpoint, from the inputs, to the outputs and through the datapath reset's clear arcs, and no timed path from `rst_n`), the equivalence of the synthesized and routed netlists to the RTL, and two tests of each synthesized netlist in the simulator (outside CI) |

The receiver's RTL is listed in `rtl/fr_top_128.f` and `rtl/fr_top_16.f`, and
the FEC decoder's in `rtl/fr_fec_top_4.f` and `rtl/fr_fec_top_2.f`, and the
calibration engine's in `rtl/fr_cal_top_128.f` and `rtl/fr_cal_top_16.f`. The C model and
the testbench are in `dv/`, the register header for software is
`include/fr_regs.h`, and the constraints are in `syn/`. The commands and
versions of the synthesis, simulation, layout and equivalence tools are in
`tools/`.

## Measured results

Each figure below names the make target that measured it.

| Result | Figure | Target |
|---|---|---|
| Top-level tests bit-exact against the fixed-point model at every edge, with symbol accounting | 292 runs at 16 symbols, 96 at 128 and 14 in the simulator, all passing | `make test` |
| Unit testbenches (DFE, slip stage, MLSE against the model's sliding-block Viterbi, adaptation, histogram and counters against references in their testbenches) | 21 runs in Verilator and 6 in the simulator (DFE, slip stage at 16 and 4 symbols, MLSE, adaptation and histogram at 16), all passing | `make test` |
| Adaptation with the loop closed, every value adapting, 20,000 clocks at +200 ppm | Largest phase error 0.039 UI and RMS 0.011 UI at 128 symbols, 0.023 UI and 0.0065 UI at 16, mean phase moved by less than 0.002 UI (targets 1/16 UI and 1/32 UI) | `make test` (`tb_adapt_loop`) |
| Adaptation from a mistuned set in the model, PAM4 and NRZ, slicer and MLSE | Every value within tolerance of its least-squares ideal and zero PRBS errors after convergence in all five cases, and in the noise-free case every level's histogram counts inside its own threshold interval | `make test` (`fr_target_adapt`) |
| Eye histogram of a noise-free slicer-mode run, read over APB | Every count inside its level's live threshold interval | `make test` (`tb_hist_eye`) |
| Lock target in the RTL at 128 symbols, 8 seeds at +200 and at -200 ppm from a random phase | Within 1/16 UI from clock 665 to 1,302, largest error after clock 3,000 of 0.020 to 0.022 UI, RMS error 0.0078 to 0.0079 UI over clocks 4,000 to 12,000 (targets 3,000 clocks, 1/16 UI and 1/32 UI) | `make test` (`tb_lock_plus`, `tb_lock_minus`) |
| Lock at AFE latencies of 1 and 8, 128 symbols, one seed each way | Within 1/16 UI from clock 722 to 1,195, largest error 0.020 to 0.021 UI, RMS 0.0078 to 0.0079 UI | `make test` (`tb_lock_plus_afe1`, `tb_lock_minus_afe8` and the other two) |
| MLSE target, 8 seeds, 1 + 0.6D, SER 1e-4, fixed-point sliding-block MLSE against an unbounded double Viterbi | Loss -0.064 to 0.050 dB (target at most 0.5 dB) | `make test` (`fr_target_mlse`) |
| Path-metric ties at the top level against a reference written in the testbench | 101,025 ties in 674,547 comparisons, 0 mismatches | `make test` (`tb_mlse_ties`) |
| Mode switches under traffic (line code, detector, Gray, precoding) | Every switch bit-exact, detector switches without a PRBS error, relock within the bound of the specification (longest 6 words) | `make test` (`tb_mode_switch`) |
| Lock target in the fixed-point model, 8 seeds at +-200 ppm, 20,000 clocks | 32 of 32 runs pass at 128 and 16 symbols (latest lock at clock 950 at 128 and 1,119 at 16, RMS at most 0.0078 UI) | `make test` (`fr_target_lock`) |
| Bring-up with the loop, the vote and every adapted value at their reset values, from a mistuned set and a random phase at +-200 ppm | 16 of 16 runs at 16 symbols lock and converge with no cycle slip after the first lock (largest error after lock 0.0079 to 0.0142 UI, RMS 0.0027 to 0.0037 UI), and the four convergence tests pass at the reset values with no slip at 16 and 128 symbols | `make test` (`tb_adapt_lock_plus`, `tb_adapt_lock_minus`, `tb_adapt_pam4` and the other three) |
| The same bring-up in the model at 128 symbols, 4 modes, 8 seeds and 3 start phases at 0 ppm, and 4 modes and 8 seeds at +-200 ppm | 0 of 96 starts slip and 0 of 64 runs fail to hold lock | Loop simulation in the model, outside `make` |
| Clock recovery against a reference written in the testbench from the specification: lock at +-200 ppm in PAM4 and NRZ, the guards at their reset and other values, a closed eye, manual mode and takeover, datapath resets, `FREQ` saturation and the five rules of the vote and the datapath reset | 64 runs at 16 symbols and 1 at 128, all passing, with `pi_code` compared at every edge and every loop register read compared | `make test` (`tb_cdr_spec_*`) |
| Line-code switches between PAM4 and NRZ under the running loop, twelve switches 150 to 400 clocks apart, `PAM4_ONLY` at its reset value (`tb_cdr_line_code`) and cleared once locked (`tb_cdr_line_code_toggle`) | 16 of 16 runs at 128 symbols pass, bit-exact against the model, with every update of a switch inside its 23-edge hold: lock read at clock 925 to 975, largest error after it 0.024 to 0.029 UI, RMS 0.0078 to 0.0079 UI, no sampler move. 10 of 10 runs at 16 symbols pass (largest error 0.023 to 0.033 UI, RMS 0.0038 to 0.0043 UI) | `make test` (`tb_cdr_line_code`, `tb_cdr_line_code_toggle`) |
| `FREQ` saturation | Both limits (-2^19 and 2^19-1) reached and held in the RTL, bit-exact against the model | `make test` (`tb_freq_saturation`) |
| Path-metric spread driven by the derivation of the bound (largest `a`, full-scale samples, one change of `a`) | Largest spread 8,395 against the bound of 12,288. One step can add at most 9,600, and only to a set already that far apart | `make test` (`tb_mlse_spread`) |
| Loop latency from the code register through the AFE and back | 11 clocks to the newest samples of a word, 12 to the samples held in the alignment buffer | `make test` (`tb_loop_latency`) |
| Symbols lost at +200 ppm, 128 symbols, 9,000 clocks after lock | 231 backward slips, each one symbol never sampled, 230 PRBS reseeds, 114,535 PRBS errors in 2,246,912 bits | `make test` (`tb_drift_loss`) |
| Implementation loss against the double model at SER 1e-4, slicer mode, fixed ISI channel, 8 seeds | 0.111 to 0.160 dB (target at most 0.25 dB) | `make test` (`fr_target_loss`) |
| Double model AWGN SER against PAM4 theory, 5 SNRs from 12 to 20 dB, 8 seeds | 40 of 40 points within 4 binomial sigma | `make test` (`fr_target_ser`) |
| DFE resolver equals the serial recurrence at 4 symbols | Proved by k-induction (depth 4) for three splits of the prefix levels | `make formal` |
| Slip stage neither loses nor duplicates a sample at 4 symbols | Proved by k-induction (depth 8), with a cover task that reaches drops, gaps, bubbles and a second release | `make formal` |
| Slip flags of the whole ingress (valid, drop, forward and backward slip) at 4 symbols | Proved by k-induction (depth 6), with a cover task that reaches a second drop and a drop after a second release | `make formal` |
| Histogram counts every sample exactly once through every hazard pattern and clear, with saturation | Proved by k-induction at 2 RAM words (depth 8), at 4 words (depth 4) and with 2-bit counts (depth 12), with a cover task that reaches saturation and every hazard pattern | `make formal` |
| Detector delay neither loses nor duplicates a word and delivers it 52 valid words later | Proved by k-induction (depth 3) at its real depth, at the 16-symbol width on flops and the 128-symbol width on the macro model | `make formal` |
| One MLSE add-compare-select step keeps the path metrics inside the 12,288 spread bound, selects the true survivors and orders the metrics as their true values | Proved at full width in 19 tasks, each a complete check of the one step with its inputs free, with a cover task and nine planted faults caught | `make formal` |
| MLSE branch terms lie in the ranges that the step proof assumes, for every `a` and sample | Proved (depth 1, the terms are combinational), with a cover task that reaches both ends of the product term and the top of the square term | `make formal` |
| Monitor counters at the shipped widths (32 and 48 bits) count exactly up to the top count, saturate and hold, restart on a clear and snapshot atomically | Proved by k-induction (depth 2) with the increments of the 128- and 16-symbol builds, with a cover task on 4- and 5-bit counters that reaches saturation, a saturated snapshot and a clear from saturation | `make formal` |
| DFE thresholds and post-cursor terms of every word come from the settings of that word | Proved by k-induction (depth 3) on the FFE and DFE at 4 symbols with the settings, valid words and datapath reset free, with a cover task | `make formal` |
| Line and branch coverage, merged over the Verilator runs of the 16-symbol top level and the unit testbenches | 1,721 of 1,721 lines and 515 of 515 branches (100.0%) in every RTL file after the exclusions of `dv/cover/exclusions` (assertion code and constant functions, each with its reason), and 178 of 178 cover points hit | `make coverage` |
| Mutation test, 32 planted one-line RTL faults (30 shared among the units by size, 15 control and 15 datapath, and 2 control faults kept from the first draw) | 29 killed by their tests, 1 proved equivalent and 2 waived as reset values that no decision reads | `make mutants` |
| Synthesis at 128 symbols with every unit, ASAP7 RVT slow corner, 2409 ps | 1,153,870 cells (816,290 in the MLSE) and 9 register-file macros (4 for the histogram, 5 for the detector delay), worst register-endpoint slack 122 ps (`fr_cdr`), layout estimate 47 ps | `make synth` |
| Synthesis at 16 symbols, same corner and clock | 178,910 cells and 4 macros, worst register-endpoint slack 213 ps (`fr_ingress`), layout estimate 36 ps | `make synth SYNTH_SIZE=16` (the synthesis step of `make pnr`) |
| Layout of the 16-symbol build, whole, ASAP7, WC and BC corners, 2409 ps, largest and smallest delays on every port, clear arcs followed | 201,568 cells (4 macros), 28,857 um2 of cells in a 53,842 um2 core (53.6%), every net routed, 0 router DRC violations, worst setup slack 142.8 ps at WC and 820.8 ps at BC, worst hold slack 48.0 ps at WC and 22.6 ps at BC (from the inputs and to the outputs 133.5 ps and 45.9 ps), through the datapath reset's clear arcs setup 251.8 ps and 1,071.1 ps and hold 213.9 ps and 98.8 ps, no timed path from `rst_n`, flow 6.5 min on four cores | `make pnr` (`pnr-layout`) |
| Equivalence of the synthesized and the routed 16-symbol netlists to the RTL | Both proved equal (exit 0) from reset, 154 s and 140 s | `make pnr` (`pnr-equiv`) |
| Synthesized 16-symbol netlist in the simulator from unknown state | `tb_lock_minus:1` (a locked slicer-mode run with traffic) passes bit-exact against the model with the kit's cell models and no delays, and `tb_reset` sees `rx_valid`, `pi_code`, `pready` and `pslverr` known at every edge from reset and reads every readable register and all 1,024 histogram bins (1,078 reads) with no unknown bit | `make pnr` (`pnr-netlist`) |
| The receiver's share of a CI run on a clean clone, two cores (`taskset -c 0,1`, 2 jobs, empty HOME), read from the phases of the whole two-core run (section FEC decoder, measured results) | 45 min 48 s (target 60 minutes): lint 3 min 0 s, test 36 min 59 s, elaboration and coverage 8 s, proofs 1 min 45 s, mutants 3 min 56 s | `.ci/run` |

Per-unit synthesis figures are in `doc/implementation.rst`.

## Known issues

The list below holds every function not yet built, every failing test, every
missed target and every known weakness, one line each.

| Item | Kind | Reason |
|---|---|---|
| No symbol lost across interpolator wraps | Missed requirement | The stated rates and ports conflict. At +200 ppm the line carries 128.0256 symbols a clock against the 128 that the AFE samples and the FEC port takes, so every backward slip loses one symbol (231 in 9,000 clocks in `tb_drift_loss`) and costs a PRBS reseed. No stage can recover the symbol within the stated clock and ports |
| Symbols during acquisition | Weakness | Before lock the sampling phase rotates past half a UI without a slip, so symbols are skipped or repeated (16 and 10 in `tb_drift_loss` at 128 symbols). At 16 symbols the slower pull-in can also cross the slip window for some channel delays (loop simulation) |
| Bring-up from a mistuned set at 128 symbols | Weakness | The guards (`KI_OPEN`, `VOTE_WORDS` 8 on PAM4) remove the phase rotation in every start of the tests and of the model sweep, but a wider model sweep of 64 further starts found one PAM4 MLSE start (seed 10, start phase 0.7, 0 ppm) with 2 backward slips, from long passages that vote while the eye is still mistuned. No `VOTE_WORDS` value from 6 to 12 removes it |
| Vote noise margin | Weakness | In the loop simulation of the model (`dv/model/fr_target_noise.c`, run by hand outside `make`), with every loop setting at its reset value, 8 seeds at +-200 ppm, the lock target is met on every seed up to a slicer SER of 1.2e-2 at 128 symbols (1 of 8 at 1.7e-2, none above) and 8.1e-3 at 16 symbols (7 of 8 at 1.3e-2, 5 of 8 at 2.4e-2, 1 of 8 at 3.2e-2) |
| NRZ acquisition with `PAM4_ONLY` cleared at 128 symbols | Weakness | In the loop simulation 0 of 8 seeds lock in NRZ within 3,000 clocks at +-200 ppm with `PAM4_ONLY` cleared from the start, because NRZ passages last 4 to 6 words against `VOTE_WORDS` of 8. With a lower `VOTE_WORDS` the phase stalls about 0.3 UI off. `tb_cdr_line_code_toggle` therefore locks with the bit set and clears it before the first switch |
| 16-symbol lock margin | Weakness | In the loop simulation one seed with 0.5 UI of jitter at 200 kHz and -200 ppm held 1/16 UI only from clock 3,143 (the lock target is stated at 128 symbols) |
| Timing margin at 128 symbols | Weakness | Every unit keeps at least 122 ps at its register endpoints in `make synth` (`fr_cdr`), and the synthesis tool's layout estimate leaves 47 ps on the whole 128-symbol build, which is synthesized and timed but not laid out |
| MLSE spread bound | Weakness | The 12,288 bound of the specification cannot be reached by a real sample stream. `tb_mlse_spread` reaches 8,395, the largest for one change of `a` on constant full-scale samples, and a local search over the period-8 patterns that the AFE path can deliver found nothing larger |
| MLSE proof | Weakness | The proofs cover one step of `fr_mlse_acs` and the ranges of the branch terms for every `a` and sample. How `fr_mlse` and `fr_mlse_block` form each step's inputs is checked in simulation by `a_step_bound`, `a_step_sources`, `a_step_squares` and `a_step_start`. A k-induction proof of the step inputs at 16 symbols did not finish within 5 minutes, and the block's decisions are not compared with a reference Viterbi |
| MLSE warm-up rules | Weakness | Faults planted in the model's rules for observations before the first word and for the first predecessor set were not caught, because the 16-step warm-up hides them |
| Slips after resets | Weakness | `tb_slip_after_dp_reset` and `tb_slip_after_rst_n` take the unwrapped phase above 127 and across 192 by manual code steps, not by a slow transmitter under the loop |
| Histogram counter saturation | Not reached at the top level | 2^32 samples are out of reach in simulation. Saturation is proved by `make formal` at 2 and 4 RAM words, and the histogram unit testbench preloads counts near the limit through the macro model |
| Histogram proof size | Weakness | The proof holds at most 4 RAM words behind the flop mapping. The product's 128 words and the macro bank logic are checked in simulation only |
| Histogram macro model | Weakness | The register-file macro's simulation model is written from its Liberty pins. Old data on a read-write collision and an unknown output while `ren_in` is low are assumptions, and the Liberty file holds one typical characterization only. The detector delay relies on neither, because it reads every clock out of reset and never reads the row it writes |
| Adaptation convergence tolerances | Weakness | Convergence at the top level is checked within tolerances set from the channel's construction (taps 3, `h1` and `a` 5, AGC 5, levels 4), and the bit-exact comparison with the model carries the rest |
| Clock recovery checks | Weakness | The clock recovery is checked against the model and, in the `tb_cdr_spec_` tests, against a reference written in the testbench from the specification, at every edge through `pi_code` and at every read of the loop registers. The reference runs with the adaptation disabled and without line-code switches, so the loop with adapting values or a switched line code is checked against the model only |
| `BAD_WORDS` written during a run of bad words | Weakness | The outcome is not specified, and the tests change it only together with a reseed |
| DFE proof | Weakness | The proofs cover `fr_dfe_resolver` and the thresholds of each word. The compensated samples, errors and slicing of `fr_dfe` are checked in simulation |
| Model self-test | Weakness | `fr_target_selftest` checks the model against its own reading of the specification. The model is checked against the RTL by the top-level tests |
| Jitter, ppm and fractional-phase sampling in the channel model | Weakness | Used only lightly (the ISI scenario carries 0.02 UI of sinusoidal jitter) |
| Coverage at 128 symbols | Weakness | The 128-symbol top level runs without coverage, because coverage made its runs about 2.7 times slower. The 128-symbol unit testbenches add no line or branch to the 16-symbol builds, so the MLSE and slip stage benches at 128 carry only the cover points of MLSE blocks 1 to 7 (final-state ties and slips at their edges), and the adaptation and histogram benches at 128 carry no coverage |
| Package functions in coverage | Weakness | Verilator places no coverage points in package functions, so `fr_pkg.sv` and `fr_regs_pkg.sv` are exercised but not measured |
| Mutant 3 | Waived | It changes only the reset value of the MLSE sample line, which reaches only the starting metrics of block 0 in the first word after reset. That block's first step runs at the reset value of `a`, 0, so every state takes the same predecessor and no decision changes. Not proved equivalent, because a proof of `fr_mlse` at its smallest size is out of reach (the fault reaches every metric register of a block) |
| Mutant 32 | Waived | It changes only the reset value of the MLSE line code that the first word reads at the first warm-up step of block 0, where every state starts with the same metric and `a` is 0, so no metric or decision changes. Not proved equivalent, for the reason given for mutant 3 |
| Equivalence settings | Weakness | The equivalence check runs with its control rule off because of the datapath reset synchronizer, so glitches on clocks and clears are not checked. It starts from reset and takes the reference's unknown value for a read past the last row of the detector ring at 16 symbols as any value, which reset makes unreachable. A fault planted in a copy of the netlist ended as no proof after 43 minutes rather than as a counterexample |

## FEC decoder

The FEC decoder, `fr_fec_top`, is the second block of this repository. It sits
behind four receiver lanes, finds the alignment marker of every lane, removes
the skew between them, restores the lane order and decodes two interleaved
RS(544,514) codewords over GF(2^10) for every codeword pair. It runs on the
receiver's clock with its own APB4 port. Its ports, registers, line format and
rules are specified in `doc/fec_interface.rst`, and its register header is
`include/fr_fec_regs.h`.

```
                  +-------------------------------------------------------------------+
 lane_valid, ---->| LOCK x4: sync search at 256 offsets, confirm, track, slip ---> tags |
 lane_data        |    |                                                      |        |
 4 x 256 bit      |    v                                                      v        |
                  | DESKEW: 4 FIFOs 128 x 256, alignment controller (marker counts),   |
                  |         window shift by bit offset, lane reorder                   |
                  |    |                                                               |
                  |    v                                                               |
                  | GEARBOX: 17-unit slices, pair and marker framing, discard          |
                  |    |  68 units a clock                                             |
                  |    +--> SYNDROME A, B --> KEY EQUATION A, B (riBM, 2 engines)      |
                  |    |                          --> CHIEN A, B (root count, Forney)   |
                  |    v                                      |                        |
                  | CORRECT: data delay 64 x 1360, XOR, flags <-+ -------------------->|--> fec_valid, fec_data,
                  | REGS: settings, status, counters, histogram, snapshot              |    fec_start, fec_marker,
 apb_req/rsp <--->|                                                                    |    fec_uncorrectable
                  +-------------------------------------------------------------------+
```

### Features

The features below are built and tested in this release.

| Unit | Function |
|---|---|
| Marker lock | One a lane: exact 40-bit sync search at all 256 bit offsets of a word, whole-marker checks with `MARKER.TOLERANCE` over a 375-bit window of two words, `CONFIRM` and `LOSS` counts, slips of 1 to 4 bits found at once, tags with the FIFO address, offset and marker count |
| Deskew | Four 128 x 256 FIFOs behind the RAM wrapper, the alignment controller with marker counts and `SKEW_WORDS` (96), ends of alignment on unlock, FIFO overflow, a run of uncorrectable pairs or `RESTART`, the window shift by bit offset and the lane reorder by lane number |
| Gearbox | 256-bit aligned lane words to 17-unit slices, pair and marker-pair framing, the discard of a pair being gathered |
| Syndrome | 30 syndromes by Horner's rule over 68 symbols a clock, one unit a codeword |
| Key equation | Reformulated inversionless Berlekamp-Massey, two iterations a clock, two engines taken in turn at four lanes |
| Chien and Forney | Root count over the 544 positions with the correctable rule of section 6.1 of the specification, and error values from riBM's evaluator with the X^30 factor folded into the Chien constants, 68 positions a clock |
| Correction | 64 x 1360 data delay, correction under `CTRL.CORRECT`, the uncorrectable flags under `CTRL.INDICATE` on every word of a pair, the discard of a pair being gathered |
| Registers and statistics | APB4 with zero wait states, settings taken at `RESTART` and reset release, lane status, saturating counters with an atomic snapshot, and a histogram of codewords by the number of symbols corrected |

### Measured results

Each figure below names the make target that measured it.

| Result | Figure | Target |
|---|---|---|
| Top-level tests against the C model (transmit side, encoder, independent decoder, alignment, counters), 39 tests at 4 lanes (24 on 8 seeds, 15 on 2), 19 at 2 lanes and the saturation test on a narrowed 2-lane build | All 250 runs and the model's self-test pass | `make test` (`fec-test-top`) |
| Random errors of 0 to 15 symbols a codeword | Every codeword corrected | `make test` (`fec_random_errors`) |
| 16 to 40 symbol errors | Every decoded codeword re-encoded and checked against the distance rule, flagged uncorrectable otherwise | `make test` (`fec_many_errors`, and `count_high` of the decoder unit testbench) |
| Single-lane bursts | Every burst of 15 units (291 bits) corrected, one of 16 units (292 bits) flagged | `make test` (`fec_burst`) |
| Latency from the lane word that completes a pair's last read window to its last output word, lanes valid every clock | 47 clocks at 4 lanes and 63 at 2, constant in every run (the decoder's share is `DECODE_LATENCY`, 36 and 52) | `make test` (`fec_latency`) |
| Decoder core at full rate, a decoder word every clock, 10 tests on 8 seeds at 4 lanes and 2 at 2 lanes | 101 runs pass: syndromes, register length and degree of lambda, the decision and every error value against the injected ones, every output word, every stated latency | `make test` (`fec-test-unit`) |
| Four receivers at 16 symbols a clock, each locked on its own channel (-200 to -20 ppm, noise, a random start phase, skew and lane order), carrying the model's encoded lane streams into the decoder at 4 lanes | Every output word equal to the pair sent and to the model's decoding of the pair received, counters and lane status as expected, 41 pairs checked a run. The same run also passes with every register of the five blocks started unknown | `make test` (`fec_system`) |
| The same chain with, once aligned, markers corrupted within `MARKER.TOLERANCE` (3 bits) and beyond it (4 bits, once and twice in a row), single-lane bursts of 300 to 320 bits, and a `RESTART` while a pair is presented | No mismatch counted within the tolerance and one for each marker beyond it, no lock or alignment lost, bursts of 15 + 15 symbols corrected and of 16 symbols flagged as the model decodes them, the pair being presented at the `RESTART` left in full and alignment found again within six marker periods | `make test` (`fec_system_events`) |
| The same chain with 0 to 15 random symbol errors in every codeword, 16 to 23 more in some, and one lane 1,312 to 1,376 symbols ahead | 74 codewords restored and 8 flagged uncorrectable beyond 15 symbols, none miscorrected, every counter and the histogram equal to the model, a skew of 88 clocks read | `make test` (`fec_system_errors`) |
| One lane at +200 ppm, which loses a symbol at every backward slip (receiver known issue) | The lane never locks and the decoder stays unaligned for four marker periods with no output, every lost symbol accounted for and `CNT_SLIP_BWD` equal to the slips | `make test` (`fec_system_fast`) |
| Alignment protocol findings at the top level (last lane to lock leads, stale tags at a restart, a tag meeting the next marker, the FIFO bound and its overflow, attempts dropped by a restart or an unlock, the alignment delay) | 8 tests, 22 runs at 4 and 2 lanes, pass against the model: one skew error and the next marker aligned, no stale alignment, an overflow at 31 one-word gaps and none at 30, each drop at its clock, `ALIGNED` read 6 to 7 edges after the last marker check | `make test` (`fec_late_leader` and the other seven) |
| Requests that meet (section 8.3 of the specification) at exact edges in the unit benches | RESTART one clock before, with and after the first and last tag, an unlock, the end of an uncorrectable run and the write that overflows a FIFO; counts one edge before, at and after a snapshot with and without a clear; status reads against changes; all pass | `make test` (`fec-unit-deskew`, `fec-test-regs`) |
| Tags at the 30-clock limit of section 5.2 of the specification, skews spread to `SKEW_WORDS`, in the deskew unit bench | Aligned at the last tag with every word once and in order from its marker, the leading FIFO holding 127 words from its tag. One clock over the limit it holds 128 and the leading lane is read 128 words past its marker, as section 5.5 predicts | `make test` (`fec-unit-deskew`) |
| Lane event count latency (section 9 of the specification), a snapshot one edge before, at and one edge after the count of a bad marker, a lock loss and a slip, at 4 and 2 lanes | Every count lands exactly 6 edges after the lane word that completes the marker's window, and the counter reads of `fec_counters` queued back to back pass on 8 seeds | `make test` (`fec_count_edge`, `fec_counters`) |
| A lane 16 marker periods behind, within `SKEW_WORDS`, at `AM_PERIOD_MIN` (section 10 of the specification) | Aligned on markers 16 instances apart, every pair flagged in both codewords, alignment ended by the uncorrectable run, and kept with the run turned off, at 4 and 2 lanes | `make test` (`fec_skew_16_periods`) |
| Ends of alignment by a bit slip or an unlock at every word of the pair being gathered, with whole pairs inside | The pair being gathered discarded, whole pairs presented in full, one alignment loss each and alignment found again at every word position, at 4 and 2 lanes | `make test` (`fec_align_loss_words`) |
| Design review case F1 (lambda of degree 1 below a register length of 2) | Uncorrectable, data passed as received | `make test` (`short_locator`, `fec_syndrome_degree`) |
| Unit testbenches of the marker lock, gearbox, deskew, registers and core | All pass at 4 and 2 lanes, and one run of each in the simulator | `make test` (`fec-test-lock`, `fec-test-gearbox`, `fec-unit-deskew`, `fec-test-regs`, `fec-test-smoke`) |
| Deskew delivers every lane word once and in order | Proved by k-induction (depth 4) at 2 lanes, 8-bit words, FIFO 8, with a cover task | `make formal` (`fec-formal-deskew`) |
| Gearbox delivers every unit once and in order | Proved by k-induction (depth 2) at 2 lanes, with a cover task | `make formal` (`fec-formal-gearbox`) |
| Key equation engines in turn: no syndrome set lost, each key exactly `KES_LATENCY` later and in order | Proved by k-induction (depth 17, run at 28 and 24) at 4 and 2 lanes, with cover tasks | `make formal` (`fec-formal-kes`) |
| Alignment protocol models (messages, and the read pipeline cycle by cycle) | Both pass with liveness and every cover: 1,105,408 and 412,408 states, 14 planted faults caught | `make fec-model` (outside CI) |
| FEC line and branch coverage, merged over the Verilator runs of `make fec-test` (the two-lane top level and every FEC unit testbench at both lane counts) | 1,080 of 1,080 lines and 350 of 350 branches (100.0%) in every `rtl/fr_fec_*.sv` file after the exclusions of `dv/fec/cover/exclusions`, and 6 of 6 cover points hit | `make coverage` (`fec-coverage`) |
| FEC mutation test, 30 planted one-line faults drawn once with `shuf` across the units by size, 15 control and 15 datapath | 24 killed by their tests, 4 proved equivalent and 2 waived as pipeline values that are overwritten before they are read, in 85 s on two cores (with the FEC decoder's share below) | `make mutants` (`fec-mutants`) |
| The FEC decoder's share of the whole two-core run below, read from its phases | 18 min 1 s (target 35 minutes): lint 20 s, test 15 min 26 s (251 top-level runs with 574 s of run time), elaboration and coverage 10 s, proofs 40 s, mutants 85 s | `.ci/run` |
| The whole CI on a clean clone, two cores (`taskset -c 0,1`, 2 jobs, empty HOME and compiler cache, every other process kept on the other six cores) | 63 min 57 s. The run took 58 min 35 s up to the mutant step, where the FEC mutants failed on the deskew bench in the simulator (a time precision that the bench had not set, mended since). The mutant step of both blocks was then run again alone on the same two cores and passed in 5 min 22 s. The run was of an earlier commit than the present one, which differs from it in the deskew bench's build level and precision, the shared equivalence script and documents | `.ci/run`, `make -k mutants` |
| The whole CI on a clean clone, eight idle cores (8 jobs, empty HOME and compiler cache), commit bd9a65b | Passed in 22 min 3 s (aim 30 minutes): lint 3 min, FEC tests 6 min 10 s, receiver tests 11 min 10 s, elaboration, coverage and proofs 1 min 30 s, mutants 2 min 14 s. Receiver 435 runs, FEC top level 251, decoder unit 101, the other FEC benches 34, coverage 100% of lines and branches of both blocks with every cover point hit, every proof, mutants 29 killed, 1 proved, 2 waived and 24 killed, 4 proved, 2 waived | `.ci/run` |
| Synthesis at 4 lanes, ASAP7 RVT slow corner, 2409 ps | 583,176 cells and 38 register-file macros, worst register-endpoint slack 129 ps (`fr_fec_chien`), layout estimate of the whole design 52 ps (-13 ps at the ports of repeated units, section 5 of `doc/implementation.rst`) | `make fec-synth` (outside CI) |
| Synthesis at 2 lanes, same corner and clock | 309,312 cells and 19 register-file macros, worst register-endpoint slack 232 ps (`fr_fec_chien`), layout estimate -11 ps | `make pnr` (`fec-pnr-synth`) |
| Layout of the two-lane build, whole, ASAP7, WC and BC corners, 2409 ps, largest and smallest delays on every port, clear arcs followed, from the receiver's config and SDC | 367,294 cells (19 macros), 52,235 um2 of cells in a 95,641 um2 core (54.6%), every net routed, 0 router DRC violations, worst setup slack 288.8 ps at WC and 920.6 ps at BC, worst hold slack 44.8 ps at WC and 15.1 ps at BC (from the inputs 130.3 ps and 43.5 ps, to the outputs 132.9 ps and 43.5 ps), through the datapath reset's clear arcs setup 497.4 ps and 1,186.0 ps and hold 209.7 ps and 97.3 ps, no timed path from `rst_n`, flow 23.5 min on four cores of a shared machine | `make pnr` (`fec-pnr-layout`) |
| Equivalence of the synthesized and the routed two-lane netlists to the RTL | Both proved equal (exit 0) from reset, 261 s and 222 s | `make pnr` (`fec-pnr-equiv`) |
| Synthesized two-lane netlist in the simulator from unknown state | `fec_random_errors:1` (91 pairs with up to 15 symbol errors a codeword, alignment and counters) passes bit-exact against the model with the kit's cell models and no delays, and `tb_reset` sees `fec_valid`, `fec_start`, `fec_marker`, `fec_uncorrectable`, `pready` and `pslverr` known at every edge from reset and reads all 39 registers twice with no unknown bit | `make pnr` (`fec-pnr-netlist`) |
| The whole of `make pnr` (three blocks: synthesis, layout, checks, equivalence and netlist tests) | Every step passed on one commit with four cores (`JOBS=4`, `PNR_CORES=4`) beside a CI run: the receiver's steps in one `make pnr`, which then stopped on a full disk in the FEC decoder's layout, and the FEC decoder's and the engine's steps in `make fec-pnr cal-pnr` | `make pnr` |

### Known issues

| Item | Kind | Reason |
|---|---|---|
| FEC four-lane top-level coverage | Weakness | The four-lane top level runs without coverage, because coverage doubled its run time. A merge of the data of all its runs added no line, branch or cover hit beyond the two-lane top level and the four-lane unit benches |
| FEC mutants 1 and 12 | Waived | Both change a pipeline value (a mark kept at a return to search, one count word after reset) that every path to an output overwrites before it is read, by argument. Not proved by a tool |
| FEC mutant tests | Weakness | The FEC mutants run their tests in the simulator in four states, not in Verilator from a random start state, and `sim/deskew4:1` is not itself a run of `make fec-test` |
| FEC proofs of mutants | Weakness | A failing lock-step proof can end as an error of the proof tool instead of a failure with a trace. It is never counted as a pass. The proofs of mutants 2 and 13 are k-induction at depth 4 (13 with invariants added to its harness), so a fault that first shows more than 4 steps after reset ends as an undecided proof, also never a pass, rather than as a trace. The proofs assume that two unreset flops of one copy with the same input start equal |
| Tags at the latency limit | Weakness | Tags at the 30-clock limit and one clock over it are driven only in the deskew unit bench, because the lock's tag latency at the top level is fixed. Over the limit the specification fixes only the attempt, so the bench checks that and reports the words, and it turns the deskew's own assertions off for that case because `a_start_fill_nonzero` fires there |
| Lane events against a restart | Not tested | A `RESTART` drops the count of a bad marker, lock loss or slip that would land more than three edges after it, and a datapath reset one that would land more than one edge after it (section 7 of the specification). The model counts these events, and no test meets one at an exact edge. `fec_count_edge` runs with lanes at full rate only |
| Skew error and alignment loss count edges | Weakness | The model accepts each count of `CNT_SKEW_ERR` and `CNT_ALIGN_LOSS` anywhere within 28 edges of its cause, so the top-level tests do not check the two-edge latency of section 9 of the specification |
| End of alignment after a lane event | Weakness | `fec_align_loss_words` requires one fixed delay from a lane's bad marker to the end of alignment (6 edges seen at every end), which the specification bounds only by the tag latency limit |
| Overflow edge in the model | Weakness | The model counts each FIFO as the deskew does (section 5.4 of the specification), but it ends the alignment within its guard window of the overflow, not at the exact edge. The exact edge is checked in the deskew unit bench. Its status query of held words still reports the count before that change, and is used only to place valid gaps |
| System test coverage of the line | Weakness | The system test injects random symbol errors, single-lane bursts and corrupted markers within and beyond `MARKER.TOLERANCE` (seed 2 only), but no line slips, no run of bad markers up to `MARKER.LOSS` and no bad, good, bad sequence. Its skew reaches 88 of the 96 clocks, and a positive ppm small enough to align between slips is not run |
| Lock latency | Weakness | The deskew relies on tags within 30 clocks of their window (the lock gives 4). At the top level `fec_lock_latency` checks only its consequence, `ALIGNED` within 31 edges of the last lane's marker check |
| Alignment proofs | Weakness | The deskew and gearbox proofs run at 2 lanes and small widths, and the deskew proof reaches into the RTL by hierarchical names |
| FEC layout size | Weakness | The four-lane build (583,176 cells) is synthesized and timed but not laid out. The two-lane build is laid out whole, and its hold slack at the fast corner is 15.1 ps, at the write data of a deskew FIFO macro |
| FEC gearbox timing at four lanes | Weakness | The gearbox's control fan-out from the deskew's `out_valid` is sensitive to unrelated changes of the netlist. In `make fec-synth` at four lanes one equivalent form of the datapath reset's hold in the top level left it at -164 ps, and the present form gives 238 ps. The four-lane build is not laid out |
| FEC build folders | Weakness | `FEC_SYSTEM_BUILD` and `FEC_UNIT_DIR` do not follow `BUILD`, so a second build folder given by `BUILD` still shares the system and decoder unit builds under `build/fec` |
| FEC netlist tests | Weakness | The synthesized two-lane netlist runs one top-level test on one seed (`fec_random_errors:1`) and the reset test. The routed netlist is checked by equivalence only. The equivalence check runs with its control rule off, because of the datapath reset synchronizer, and a data bit stuck deep in the pipeline, planted in a copy of the netlist, gave no answer within 16 minutes (a missed answer fails the target) |

## Calibration engine

The timing-skew calibration engine, `fr_cal_top`, is the third block of this
repository. It sits beside one receiver on the same ADC sample bus, estimates
how far each of the eight sub-ADCs samples early or late against its
neighbours in time from sign agreements of time neighbours, and steers a 9-bit
delay trim of each sub-ADC in the AFE (1/1024 UI a step) until the sampling
instants are evenly spaced. It never touches the receiver's datapath, leaves
the mean phase to the receiver's clock recovery, and has its own APB4 port.
Its ports, registers, cycle and rules are specified in
`doc/cal_interface.rst`, and its register header is `include/fr_cal_regs.h`.
Software writes `ORDER` and sets `CTRL.ENABLE`, and every other setting works
at its reset value.

```
                 +-------------------------------------------------------------------+
 adc_sample ---->| SIGN: threshold a sub-ADC (median by sign-sign steps, 1/64 LSB),  |
 8 x 16 x 6 bit  |       sign bits, time order by ORDER, carried last sign           |
                 |    |  128 sign bits a clock in time order                         |
                 |    v                                                              |
                 | CORRELATE: XNOR of time neighbours, popcount by time position,    |
                 |            block accumulators C(0..7)                             |
                 |    |                                                              |
                 |    v                                                              |
                 | UPDATE: idle, settle, gather, decide. D(k) = C(k) - C(k-1), guard |
                 |         window, dead band, step by mode, common-mode hold -q,     |---> skew_code
                 |         rails, codes (kept by a datapath reset)                   |     8 x 9 bit
 apb_req/rsp <-->| REGS: settings, codes, thresholds, status, counters, snapshot of  |
                 |       the last block's C and D                                    |
                 +-------------------------------------------------------------------+
```

### Features

The features below are built and tested at the top level in this release.

| Unit | Function |
|---|---|
| Sign | One threshold a sub-ADC in 1/64 LSB that tracks the median of its samples by one sign-sign step a clock and never equals a sample value, the sign bits placed in time order by the block's `ORDER`, the last sign of each word carried to the next |
| Correlate | The agreements of all 128 time neighbours of a clock, the pair across the word boundary included, counted by time position into eight block accumulators at full rate, from blocks of 1 to 2^15 clocks |
| Update | The cycle of settle, gather and decide, acquisition and tracking modes with their own block length, step and dead band, the guard window on every `C(k)`, the common-mode hold by the rounded mean of the codes limited to the step, the rails at -256 and 255 with their count, `ENABLE`, `FREEZE` and code writes, a decide pipeline of four stages |
| Registers | APB4 with zero wait states, settings held from each block start, live codes and thresholds, status, five saturating counters and the last block's `C` and `D` behind one snapshot command, datapath reset that keeps the codes |

### Build and test

`make lint`, `make test`, `make elab`, `make coverage` and `make formal` take
the engine with the other two blocks (`cal-lint`, `cal-test`, `cal-elab`,
`cal-coverage`, `cal-formal`), and `make mutants` does not yet. The engine's
test plan, with its cover points, is `doc/cal_test_plan.rst`. Its RTL is listed in
`rtl/fr_cal_top_128.f` and `rtl/fr_cal_top_16.f`, its reference model and
testbenches are in `dv/cal/`, and `make cal-synth` synthesizes the 128-symbol
build (outside CI). `make cal-converge` runs the drift part of the convergence
target and `make cal-loop` the loop simulation, both outside CI. `make pnr`
lays the engine out whole at 128 symbols (`cal-pnr`).

### Measured results

Each figure below names the make target that measured it. The model targets
run at 128 symbols on 8 fixed seeds with every engine setting at its reset
value, skews drawn uniformly in 0.1 UI a sub-ADC, the sub-ADC gain and offset
mismatch on, on the receiver's loss channel at the noise of its SER 1e-4 point
(21.14 dB) with the sampling phase at the receiver's lock point. Section 9 of
`doc/cal_interface.rst` gives that channel, its noise, the mismatch and the
lock point in full.

| Result | Figure | Target |
|---|---|---|
| Top-level tests, `skew_code` against the model at every edge and every APB response at every access, from random initial state with assertions on | 21 tests, 48 runs at 128 symbols and 88 at 16 in Verilator and 2 in the simulator, all passing, among them `cal_bitexact` on 8 seeds over 2^16 clocks at 128 symbols (524,736 code checks a run) | `make test` (`cal-test`) |
| Unit testbenches of the sign and correlate units, the update unit and the register file, against references in their testbenches | 24 runs in Verilator at 16 and 8 symbols and 3 in the simulator, all passing | `make test` (`cal-test`) |
| Model self-test against cases worked from the specification | 40,703 checks, all passing | `make test` (`fr_cal_selftest`) |
| Convergence, skews drawn in 0.1 UI | Every residual within 1/128 UI from clock 165,522 at the latest (target 2^20), worst residual after it 4.80/1024 UI, RMS over the next 2^18 clocks at most 2.24/1024 UI (target 4/1024) | `make test` (`fr_cal_target_converge:random`) |
| Convergence of the skew set of seven sub-ADCs at +0.1 UI and one at -0.1 UI | Within 1/128 UI from clock 263,970 at the latest, worst residual after it 5.03/1024 UI, RMS at most 1.84/1024 UI | `make test` (`fr_cal_target_converge:c2`) |
| Drift of 1/128 UI over 2^20 clocks on every sub-ADC after convergence, each sub-ADC's sign drawn | Every residual within 5.76/1024 UI through the drift (target 8/1024) | `make cal-converge` (outside CI) |
| Convergence in the loop simulation, the receiver's fixed-point model with its clock recovery closed beside the engine, at +200, -200 and 0 ppm | 24 of 24 runs within 1/128 UI from clock 247,562 at the latest, worst residual after it 5.20/1024 UI, RMS at most 2.41/1024 UI. Run with the present reset values in two halves of four seeds by the target's program, not by one call of the make target | `make cal-loop` (outside CI) |
| Loss of the fixed-point receiver in slicer mode with the calibrated codes against no skew | -0.047 to +0.036 dB (target at most 0.1 dB). Uncalibrated: +0.98 to +8.58 dB, and one seed never reaches SER 1e-4 up to 32 dB | `make test` (`fr_cal_target_loss`) |
| Detector on the loss, lock and MLSE channels, at the lock phase and 1/8 UI either side | Live line agreeing 0.60 to 0.73, noise alone and a period-4 line 0.50 with every block skipped, gain 0.42 to 0.49 a pair and UI, the common shift the only null vector and every other eigenvalue with a positive real part (section 9 of the specification) | `make test` (`fr_cal_target_detector`) |
| Coexistence: a 16-symbol receiver and the engine on one AFE at -100 ppm, skews of 0.05 UI, acquisition blocks of 2^9 clocks | Both seeds bit-exact against both models, the receiver within 1/16 UI at every clock after its first lock (largest 0.040 UI), no slip, 43 and 45 updates after lock, the residual RMS from 0.050 to 0.012 UI | `make test` (`system/cal_system`) |
| The engine's share of CI on two cores, a clean clone with an empty HOME and compiler cache (`taskset -c 6,7 make -k cal-lint cal-test cal-elab cal-coverage cal-formal JOBS=2`, while the whole CI of an earlier commit ran on the other six cores), commit a46fb0c | Passed in 10 min 29 s (target 15 minutes): 172 runs, the coverage report and 6 proof tasks | `.ci/run` (`cal-lint`, `cal-test`, `cal-elab`, `cal-coverage`, `cal-formal`) |
| The whole CI on a clean clone, six cores (`taskset -c 0-5`, 6 jobs, empty HOME and compiler cache), commit 019121c, while other builds and model runs used the same cores | Passed in 63 min 48 s: receiver 436 runs, FEC top level 251, decoder unit 101, the other FEC benches 34, the engine 160 runs, coverage 100% of the receiver's and the FEC decoder's lines and branches, every proof, mutants 29 killed, 1 proved, 2 waived and 24 killed, 4 proved, 2 waived. The commit came before the engine's coverage, proofs and 12 more top-level runs joined CI, which the engine's two-core run above covers | `.ci/run` |
| Line and branch coverage, merged over the Verilator runs of `cal-test` at both sizes and of the unit testbenches | 435 of 435 lines and 117 of 118 branches (the one miss the saturation of a 32-bit counter, in `fr_cal_regs.sv`), every file at or above 98.1%, after the exclusions of `dv/cal/cover/exclusions`, and 26 of 26 cover points hit | `make coverage` (`cal-coverage`) |
| Every agreement bit of a taken word counted once in its block and none of another word, the pair across the word boundary included, at 8 symbols in 4 groups | Proved by k-induction (depth 6), with a cover task | `make formal` (`cal-formal`, `count`) |
| Every new code within -256 to 255 without wrapping | Proved by k-induction (depth 1), with a cover task | `make formal` (`cal-formal`, `code`) |
| With the engine enabled, not frozen and the guard met, an update within `SETTLE + 2^BLOCK_LOG2 + 8` edges of the start or of the last update | Proved by k-induction (depth 2) with the settings free over their widths, with a cover task that reaches the bound | `make formal` (`cal-formal`, `progress`) |
| The code sum within `GROUPS/2` after every update from a start inside it (C3) | Undecided: no solver finished within 300 s, so the proof runs outside CI and fails. Checked in simulation by the assertion `a_sum_bound` | `make cal-formal-sum` (outside CI) |
| Synthesis at 128 symbols, ASAP7 RVT slow corner, 2409 ps | 12,675 cells, worst register-endpoint slack 179 ps (`fr_cal_regs`), layout estimate 107 ps | `make cal-synth` (outside CI, the synthesis step of `make pnr`) |
| Layout of the 128-symbol build, whole, ASAP7, WC and BC corners, 2409 ps, largest and smallest delays on every port, clear arcs followed, from the shared config and SDC | 18,103 cells (no macro), 2,633 um2 of cells in a 4,252 um2 core (61.9%), every net routed, 0 router DRC violations, worst setup slack 378.7 ps at WC and 1,014.9 ps at BC, worst hold slack 36.2 ps at WC and 21.0 ps at BC (from the inputs the same, to the outputs 138.3 ps and 44.4 ps), through the datapath reset's clear arcs setup 378.7 ps and 1,346.8 ps and hold 213.0 ps and 101.9 ps, no timed path from `rst_n`, flow 0.5 min on four cores | `make pnr` (`cal-pnr-layout`) |
| Equivalence of the synthesized and the routed netlists to the RTL | Both proved equal (exit 0) from reset, 8 s and 6 s | `make pnr` (`cal-pnr-equiv`) |
| Synthesized netlist in the simulator from unknown state | `cal_bitexact:1` (65,588 edges, the codes against the model at every edge) and `cal_random:1` (3,023 register transfers against the model) pass with the kit's cell models and no delays, and `tb_reset` sees `skew_code`, `pready` and `pslverr` known at every edge from reset and reads all 47 registers twice with no unknown bit | `make pnr` (`cal-pnr-netlist`) |

### Known issues

| Item | Kind | Reason |
|---|---|---|
| Engine mutants | Not built | `make mutants` does not take the engine yet, and no mutant of it has been drawn or run |
| Code sum proof | Undecided | The proof of the sum bound (C3) ends undecided at its 300 s limit with every solver tried, so it runs outside CI in `make cal-formal-sum` and fails there. The bound is checked in simulation by `a_sum_bound` |
| Proved properties in simulation | Weakness | Three properties of the proof harnesses (`a_block_counts`, `a_codes_limited_exact`, `a_update_comes`) are written as concurrent assertions in the harnesses only and are not yet run in any testbench |
| Counter saturation in coverage | Weakness | No measured run reaches the saturation of a 32-bit monitor counter through its add, so that branch of `fr_cal_regs.sv` is missed. The register unit testbench takes the counters to the limit by forcing them |
| Bias from interpolator code steps | Weakness | At 200 ppm the loop simulation finds the two sub-ADCs beside the word boundary within 1/1024 UI of a run at 0 ppm, below the resolution of 8 seeds, against about 0.7/1024 UI expected (section 9 of the specification). It was measured with the tracking block at 2^12 clocks, before its reset value became 2^14 |
| Channels with strong ISI at one UI | Weakness | On the receiver's ISI scenario channel (`dv/tests/cases/tb_isi.scn`) neighbours agree 0.52 to 0.61 of the time at some positions below the reset `GUARD.LOW` of 0.5625, so every block is skipped and the codes hold |
| Short blocks at 16 symbols | Weakness | A block of 64 pairs a position on the loss channel falls below the reset `GUARD.LOW` about one time in three, so the functional top-level tests at 16 symbols open the guard window. The guard tests run at the reset window with 1,024 pairs |
| Threshold upper limit | Not testable | A threshold rises only while a sample lies above it, so it never passes 1,984 and the limit of 2,047 of section 5.1 of the specification is never reached. The RTL holds no logic for it and asserts that it is never needed |
| Unit testbenches | Weakness | Each unit testbench was written with its unit from the same reading of the specification. The top-level tests and the system test check the engine against the model, which was written from the specification alone |
| System test coverage | Weakness | The system test runs the engine in acquisition mode at -100 ppm only. Tracking, `FREEZE`, code writes, resets under traffic, drift, mismatch and a positive ppm are run against the model alone in the top-level tests |
| True phase with skew | Weakness | The receiver model's true-phase search copies the channel without its skews and codes, so the receiver's tests and the system test measure phase against the mean instant without them. The system test takes its residuals from the channel's own instants |
