# Finfoot-RX

Finfoot-RX is the receive DSP of one 106.25 Gb/s PAM4 lane (53.125 GBd). It
takes 128 six-bit samples a clock from a time-interleaved ADC at 415.04 MHz,
trims and orders them, aligns them to words, equalizes them with an 8-tap FFE
and a 1-tap speculative DFE, and hands 128 decoded symbols a clock to the FEC.
The block is written in SystemVerilog for ASAP7 and is checked symbol for
symbol against a fixed-point C model.

```
                 +---------------------------------------------------------------+
 adc_sample ---->| INGRESS --> FFE --> DFE ----------------> DECODE --+---------->|--> rx_valid, rx_data
 8 x 16 x 6 bit  | trim, order  8 taps  4 speculative maps   Gray, 1+D |          |    2 x 128 bit
                 | alignment    cursor  log-depth prefix               v          |
                 |                      carried decision         PRBS31 checker   |
                 |                                                    |           |
 pi_code <-------| CDR (phase register, manual code)                  v           |
 7 bit           |                                                 counters       |
 apb_req/rsp <-->| REGS: shadow, CTRL.APPLY, one configuration struct ------------>|
                 +---------------------------------------------------------------+
```

## Features

The features below are built and tested in this release.

| Unit | Function |
|---|---|
| Ingress | Per-sub-ADC offset and gain trim with a global AGC gain as one multiply-add stage, programmable interleave order, word alignment by barrel rotation |
| FFE | 128 parallel 8-tap filters, 8-bit signed taps, programmable cursor (0 to 7) and output shift, round half up, explicit 8-bit saturation with a count |
| DFE | Four speculative decisions a symbol, two-stage Sklansky prefix of 4-to-4 maps with the carried decision of the previous word, PAM4 and NRZ |
| Decode | 1/(1+D) mod 4 precoding decode (mod 2 in NRZ) and Gray decode, each selectable |
| Monitor | PRBS31 checker with self-seeding and reseed on bad words, saturating counters with an atomic snapshot |
| Registers | APB4 with zero wait states, shadowed datapath settings moved by `CTRL.APPLY` onto one word boundary, datapath reset |
| Phase code | `pi_code` from a register loaded with the manual code |

The closed-loop clock recovery, the slip stage, the MLSE, the adaptation and
the eye histogram are not built yet (see known issues). The ports, registers,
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
| `test` | DFE unit testbench, C-only model targets, the top-level testbench at 16 and 128 symbols in Verilator and a set in the simulator |
| `elab` | Synthesis reads both builds and refuses latches, combinational loops, undriven and multiply driven nets |
| `formal` | The DFE resolver proof at 4 symbols (outside CI) |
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
| Top-level tests bit-exact against the fixed-point model at every edge | 52 runs at 16 symbols, 19 at 128 and 4 in the simulator, all passing | `make test` |
| Implementation loss against the double model at SER 1e-4, slicer mode, fixed ISI channel, 8 seeds | 0.111 to 0.160 dB (target at most 0.25 dB) | `make test` (`fr_target_loss`) |
| Double model AWGN SER against PAM4 theory, 5 SNRs from 12 to 20 dB, 8 seeds | 40 of 40 points within 4 binomial sigma | `make test` (`fr_target_ser`) |
| DFE resolver equals the serial recurrence at 4 symbols | Proved by k-induction (depth 4) for three splits of the prefix levels | `make formal` |
| Synthesis at 128 symbols, ASAP7 RVT slow corner, 2409 ps | 272,199 cells, worst slack 17 ps | `make synth` |

Per-unit synthesis figures are in `doc/implementation.rst`.

## Known issues

The list below holds every function not yet built, every failing test, every
missed target and every known weakness, one line each.

| Item | Kind | Reason |
|---|---|---|
| Closed-loop clock recovery, slip tracker and slip stage | Not built | `pi_code` follows `CDR_MANUAL.CODE`, and tests keep code changes inside the slip window |
| MLSE and the detector select | Not built | `MODE.MLSE` is reserved and reads 0 |
| Sign-sign LMS adaptation | Not built | The AGC gain, taps, `h1` and thresholds come from the registers |
| Per-level eye histogram | Not built | Its address range answers `PSLVERR` |
| `coverage`, `mutants` and `pnr` targets | Not built | They follow once every unit runs at the top level |
| Unit checks of ingress, FFE, decoder, PRBS checker and registers | Weakness | These units are checked by the top-level tests against the model. Only the DFE has a testbench of its own in the project |
| DFE proof | Weakness | The proof covers `fr_dfe_resolver` alone, and the rest of `fr_dfe` is checked in simulation |
| Model self-test | Weakness | `fr_target_selftest` checks the model against its own reading of the specification. The model is checked against the RTL by the top-level tests |
| Jitter, ppm and fractional-phase sampling in the channel model | Weakness | Used only lightly in this release (the ISI scenario carries 0.02 UI of sinusoidal jitter) |
