# Finfoot-RX

Finfoot-RX is the receive DSP of one 106.25 Gb/s PAM4 lane (53.125 GBd). It
takes 128 six-bit samples a clock from a time-interleaved ADC at 415.04 MHz,
trims and orders them, aligns them to words, equalizes them with an 8-tap FFE
and a 1-tap speculative DFE, and hands 128 decoded symbols a clock to the FEC.
A baud-rate clock recovery loop steers the AFE's phase interpolator, and a slip
stage absorbs the symbol gained or lost when the code wraps. The block is written in SystemVerilog for ASAP7 and is checked symbol for
symbol against a fixed-point C model.

```
                 +---------------------------------------------------------------+
 adc_sample ---->| INGRESS --> FFE --> DFE ----------------> DECODE --+---------->|--> rx_valid, rx_data
 8 x 16 x 6 bit  | trim, order  8 taps  4 speculative maps   Gray, 1+D |          |    2 x 128 bit
                 | alignment,   cursor  log-depth prefix               v          |
                 | slip stage     ^     carried decision         PRBS31 checker   |
                 |    ^           |       | z, d, e                   |           |
                 |    | slips     |       v                           v           |
 pi_code <-------| CDR: slip tracker <-- Mueller-Muller,           counters       |
 7 bit           |      loop filter, rotation vote, lock, gear, manual mode       |
 apb_req/rsp <-->| REGS: shadow, CTRL.APPLY, one configuration struct ------------>|
                 +---------------------------------------------------------------+
```

## Features

The features below are built and tested in this release.

| Unit | Function |
|---|---|
| Ingress | Per-sub-ADC offset and gain trim with a global AGC gain from side-register constants, programmable interleave order, word alignment by barrel rotation |
| FFE | 128 parallel 8-tap filters, 8-bit signed taps, programmable cursor (0 to 7) and output shift, round half up, explicit 8-bit saturation with a count |
| DFE | Four speculative decisions a symbol, two-stage Sklansky prefix of 4-to-4 maps with the carried decision of the previous word, PAM4 and NRZ |
| Decode | 1/(1+D) mod 4 precoding decode (mod 2 in NRZ) and Gray decode, each selectable |
| Monitor | PRBS31 checker with self-seeding and reseed on bad words, saturating counters with an atomic snapshot |
| Registers | APB4 with zero wait states, shadowed datapath settings moved by `CTRL.APPLY` onto one word boundary, datapath reset |
| Ingress slip stage | A forward slip drops the duplicated sample and valid for one clock when the buffer runs short, a backward slip is counted |
| Clock recovery | Mueller-Muller detector on the DFE-compensated samples, second-order loop whose phase register is `pi_code`, rotation vote for pull-in, lock indicator, acquisition gear, manual mode with takeover, slip tracker with the two-UI window |

The MLSE, the adaptation and the eye histogram are not built yet (see known
issues). The ports, registers,
formats and latencies are specified in `doc/interface.rst`, and the review of
the architecture is kept in `doc/design_review.rst`.

## Build and test

The test command, which CI runs through `.ci/run`, is:

```
make lint test elab
```

| Target | What it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on the 128- and 16-symbol builds, with the waivers in `rtl/fr_lint.vlt` |
| `test` | DFE and slip stage unit testbenches, C-only model targets, the top-level testbench at 16 and 128 symbols in Verilator and a set in the simulator |
| `elab` | Synthesis reads both builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `formal` | The DFE resolver and slip stage proofs at 4 symbols (outside CI) |
| `synth` | Synthesis of the 128-symbol build at the ASAP7 slow corner with a per-unit report (outside CI) |

The RTL is listed in `rtl/fr_top_128.f` and `rtl/fr_top_16.f`. The C model and
the testbench are in `dv/`, the register header for software is
`include/fr_regs.h`, and the constraints are in `syn/`. The commands and
versions of the synthesis, simulation, layout and equivalence tools are in
`tools/`.

## Measured results

Each figure below names the make target that measured it.

| Result | Figure | Target |
|---|---|---|
| Top-level tests bit-exact against the fixed-point model at every edge, with symbol accounting | 89 runs at 16 symbols, 41 at 128 and 7 in the simulator, all passing | `make test` |
| Lock target in the RTL at 128 symbols, 8 seeds at +200 and at -200 ppm from a random phase | Within 1/16 UI from clock 554 to 738, largest error after clock 3,000 of 0.022 UI, RMS error 0.0078 to 0.0079 UI over clocks 4,000 to 12,000 (targets 3,000 clocks, 1/16 UI and 1/32 UI) | `make test` (`tb_lock_plus`, `tb_lock_minus`) |
| Lock target in the fixed-point model, 8 seeds at +-200 ppm, 20,000 clocks | 32 of 32 runs pass at 128 and 16 symbols | `make test` (`fr_target_lock`) |
| Loop latency from the code register through the AFE and back | 11 clocks to the newest samples of a word, 12 to the samples held in the alignment buffer | `make test` (`tb_loop_latency`) |
| Symbols lost at +200 ppm, 128 symbols, 9,000 clocks after lock | 230 backward slips, each one symbol never sampled and one PRBS reseed, 114,537 PRBS errors in 2,245,120 bits | `make test` (`tb_drift_loss`) |
| Implementation loss against the double model at SER 1e-4, slicer mode, fixed ISI channel, 8 seeds | 0.111 to 0.160 dB (target at most 0.25 dB) | `make test` (`fr_target_loss`) |
| Double model AWGN SER against PAM4 theory, 5 SNRs from 12 to 20 dB, 8 seeds | 40 of 40 points within 4 binomial sigma | `make test` (`fr_target_ser`) |
| DFE resolver equals the serial recurrence at 4 symbols | Proved by k-induction (depth 4) for three splits of the prefix levels | `make formal` |
| Slip stage neither loses nor duplicates a sample at 4 symbols | Proved by k-induction (depth 8), with a cover task that reaches drops, gaps, bubbles and a second release | `make formal` |
| Synthesis at 128 symbols, ASAP7 RVT slow corner, 2409 ps | 322,878 cells, worst register-endpoint slack 16 ps (`fr_ffe`), layout estimate 7 ps | `make synth` |

Per-unit synthesis figures are in `doc/implementation.rst`.

## Known issues

The list below holds every function not yet built, every failing test, every
missed target and every known weakness, one line each.

| Item | Kind | Reason |
|---|---|---|
| No symbol lost across interpolator wraps | Missed requirement | At +200 ppm the line carries 128.0256 symbols a clock against the 128 that the AFE samples and the FEC port takes, so every backward slip loses one symbol (230 in 9,000 clocks in `tb_drift_loss`) and costs a PRBS reseed. No stage can recover the symbol within the stated clock and ports |
| Symbols during acquisition | Weakness | Before lock the sampling phase rotates past half a UI without a slip, so symbols are skipped or repeated (17 and 10 in `tb_drift_loss` at 128 symbols). At 16 symbols the slower pull-in can also cross the slip window for some channel delays (loop simulation) |
| Vote noise margin | Weakness | In the loop simulation the loop locks up to a slicer SER of about 1e-2 at 128 symbols and 3e-3 at 16, and fails above that |
| 16-symbol lock margin | Weakness | In the loop simulation one seed with 0.5 UI of jitter at 200 kHz and -200 ppm held 1/16 UI only from clock 3,143 (the lock target is stated at 128 symbols) |
| Acquisition gear | Weakness | It made acquisition slower in the loop simulation, so `CDR_ACQ.CLOCKS` resets to 0 (off) |
| `AFE_LATENCY` of 1 | Not tested | The testbench's AFE model takes latencies of 2 to 16 |
| FFE timing margin | Weakness | `make synth` leaves `fr_ffe` 16 ps, and its slack moved between -15 and +34 ps from run to run as other units changed |
| Slip proof | Weakness | The proof covers the alignment submodule, and the slip flags of `fr_ingress` are checked in simulation |
| MLSE and the detector select | Not built | `MODE.MLSE` is reserved and reads 0 |
| Sign-sign LMS adaptation | Not built | The AGC gain, taps, `h1` and thresholds come from the registers |
| Per-level eye histogram | Not built | Its address range answers `PSLVERR` |
| `coverage`, `mutants` and `pnr` targets | Not built | They follow once every unit runs at the top level. `make pnr` is planned at 16 symbols from the same configuration and constraints as `make synth` |
| Unit checks of ingress trim, FFE, decoder, PRBS checker, clock recovery and registers | Weakness | These units are checked by the top-level tests against the model. Only the DFE resolver and the slip stage have testbenches of their own in the project |
| DFE proof | Weakness | The proof covers `fr_dfe_resolver` alone, and the rest of `fr_dfe` is checked in simulation |
| Model self-test | Weakness | `fr_target_selftest` checks the model against its own reading of the specification. The model is checked against the RTL by the top-level tests |
| Jitter, ppm and fractional-phase sampling in the channel model | Weakness | Used only lightly in this release (the ISI scenario carries 0.02 UI of sinusoidal jitter) |
