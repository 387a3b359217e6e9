.. ============================================================================
.. test_plan.rst
.. Features, corner cases and targets against their tests
.. ============================================================================

=====================
Finfoot-RX test plan
=====================

1 Verification environment
==========================

The block is verified at the top level against one transaction-level
reference model, the fixed-point C model in ``dv/model/``, which is written
from the interface specification and called over DPI. The testbench in
``dv/tb/`` drives ``fr_top`` with the model's AFE, plays APB transfers with
random idle cycles, random ``pprot``, random low address bits and random bus
contents between transfers, and compares ``rx_valid``, ``rx_data``,
``pi_code``, ``pready``, ``pslverr`` and ``prdata`` with the model at every
edge. Beside this comparison the testbench keeps checks of its own that are
written from the specification alone: the slip tracker and the symbol
accounting, which predict from ``pi_code`` which edges carry a valid word and
which transmitted symbol every slot holds, the counter windows, the
histogram bins and the register table. Where a test states an expected value
of its own, it is computed in the testbench from the formulas of the
specification, so that a reading shared by the model and the design is also
caught.

The hardest units have testbenches of their own in ``dv/unit/``, and two
properties are proved at 4 symbols in ``dv/formal/``. The C-only targets of
the model measure the figures of the requirements. Every top-level test runs
with assertions on and from random initial state
(``+verilator+rand+reset+2``).

The make targets below run the plan.

.. list-table:: Make targets of the plan
   :header-rows: 1
   :widths: 14 86

   * - Target
     - Contents
   * - ``make test``
     - Unit testbenches, model targets, the top-level tests of
       ``dv/tb/tests.mk`` at 16 symbols (``TB_TESTS_16``) and 128 symbols
       (``TB_TESTS_128``) in Verilator, and ``TB_TESTS_SIM`` in the simulator
   * - ``make formal``
     - ``dv/formal/dfe/dfe_resolver.sby`` and ``dv/formal/slip/slip.sby``
   * - ``make coverage``
     - Line and branch coverage of the RTL and the cover points of sections 3
       to 6, bound to the RTL from ``dv/cover/``

A test is named in the tables as ``name`` and runs on the seeds that
``dv/tb/tests.mk`` lists for it. The cover point column gives the name of the
SVA cover in ``dv/cover/`` where one is bound, and otherwise describes the
event that a cover must reach. The unit testbenches are named by their
folder (``unit/dfe``, ``unit/slip``, ``unit/mlse``, ``unit/adapt``,
``unit/hist``) and the model targets by their program (``fr_target_ser``).

2 Checks common to every top-level test
=======================================

The checks below run in every top-level test, so the tables of the later
sections do not repeat them.

.. list-table:: Common checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Bit-exact outputs
     - ``rx_valid`` and ``pi_code`` at every edge, ``rx_data`` of every valid
       word, and ``pready`` outside access phases, against the model
   * - APB responses
     - ``pslverr`` and ``prdata`` of every transfer and ``pready`` before
       every edge, against the model, and against the specification where the
       test gives a value of its own
   * - Valid edges
     - The slip stage rule of section 6.2 and the latencies of section 9
       predict every edge with ``rx_valid`` high
   * - Symbol accounting
     - Every slot of every valid word holds the transmitted symbol that the
       slip rule gives, and every symbol missing from the output is explained
       by a backward slip or, where the test allows it, by a move of the
       sampling instant
   * - Watchdog and word count
     - A test ends within its edge limit and compares at least its stated
       number of words and checks

3 Features
==========

3.1 Ingress
-----------

The rows below cover the trim, the interleave order, the alignment and the
slip stage of sections 4 and 6.2.

.. list-table:: Ingress
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Trim formula, rounding of exact halves, ``sat8`` on both sides, gain
       and AGC from 0 to 255, offsets from -128 to 127, ADC codes -32 and 31
     - ``tb_trim_extremes`` (expected bins from the formula), ``tb_apply``,
       ``tb_rst_n``, ``tb_random`` (wild settings), ``tb_random_reset``
     - Trimmed sample saturated high, saturated low, rounded from an exact
       half
   * - Interleave order, every group in every slot
     - ``tb_order_align`` (identity, reverse, rotation and random orders with
       distinct group values), ``tb_random`` (orders other than the AFE's),
       ``unit/slip``
     - Each value of each ``ORDER`` field in use
   * - Alignment, every ``ALIGN`` value, taken at release
     - ``tb_order_align`` (every value at 16 symbols, 16 values at 128),
       ``tb_dp_reset``, ``tb_rst_n``, ``unit/slip``
     - ``ALIGN`` of 0 and of ``SYMBOLS - 1`` at a release
   * - Forward slip, fill above 0 and at 0 (bubble), backward slip
     - ``tb_slip_static`` (manual ramps of two to four UI each way on
       constant samples, every output word, bin and slip counter from the
       aligned stream of the specification), ``tb_bubbles``, ``tb_manual_steps``, ``tb_wrap_full_scale``,
       ``tb_slip_after_dp_reset``, ``tb_slip_after_rst_n``,
       ``tb_mlse_bubbles``, ``unit/slip``, ``dv/formal/slip/slip.sby``
     - Forward slip with fill 0, forward slip with fill above 0, backward
       slip, slip on the first word after release suppressed
   * - Slip window, steps of exactly 64 codes, dither on 127/0
     - ``tb_step_half_ui``, ``tb_boundary_park``, ``tb_boundary_park_jitter``,
       ``tb_pi_code``
     - Unwrapped phase at -64 and at 191
   * - ``AFE_LATENCY`` from 1 to 8
     - ``tb_loop_latency_afe1`` and ``_afe8``, ``tb_wrap_full_scale_afeN``,
       ``tb_lock_plus_afeN``, ``tb_lock_minus_afeN``,
       ``tb_slip_after_dp_reset_afeN``, ``tb_slip_after_rst_n_afeN``
     - Slip applied at latency 1 and at latency 8

3.2 FFE
-------

The rows below cover section 6.3.

.. list-table:: FFE
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Every cursor 0 to 7, the main tap on ``a[S*n + i - 7]``
     - ``tb_ffe_cursor_shift`` (every cursor with expected words from the
       formula), ``tb_trim_extremes``, ``tb_apply_equalizer``, ``tb_apply``
     - Each cursor value in use
   * - Every shift 0 to 15, round half up
     - ``tb_ffe_cursor_shift`` (every shift), ``tb_ffe_saturation``
     - Each shift value in use, output rounded from an exact half
   * - Saturation to 127 and to -128, ``CNT_FFE_SAT``
     - ``tb_ffe_cursor_shift`` (exact count in every snapshot window, both
       sides required), ``tb_ffe_saturation``, ``tb_wrap_full_scale``,
       ``tb_mlse_full_scale``
     - Output saturated high, saturated low, a word with every output
       saturated
   * - History across words, zero history after release
     - ``tb_order_align``, ``tb_ffe_cursor_shift`` (words from aligned word 0
       on), ``tb_dp_reset``
     - First aligned word after release

3.3 DFE
-------

The rows below cover section 6.4.

.. list-table:: DFE
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Speculative decisions and the prefix resolver equal the serial
       recurrence, with the carried decision
     - ``dv/formal/dfe/dfe_resolver.sby``, ``unit/dfe``,
       ``tb_ffe_cursor_shift`` (serial recurrence in the testbench with any
       ``h1``), ``tb_loss_channel``, ``tb_lock_plus``
     - Each of the four carried decisions at slot 0
   * - Unordered thresholds, ``h1`` of -128 and 127, NRZ slicer on ``t1``
     - ``unit/dfe``, ``tb_ffe_cursor_shift``, ``tb_random``
     - Thresholds out of order in use, NRZ word
   * - ``z`` beyond 8 bits into the histogram as ``sat8(z)``
     - ``tb_ffe_cursor_shift``, ``tb_hist_random``
     - ``z`` above 127 and below -128

3.4 MLSE
--------

The rows below cover section 6.8.

.. list-table:: MLSE
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Branch metrics, modulo path metrics, sliding blocks with warm-up and
       look-ahead
     - ``unit/mlse``, ``tb_mlse_pam4``, ``tb_mlse_nrz`` and the other line
       codes, ``tb_mlse_apply``, ``fr_target_mlse``
     - Each block position of the word
   * - Ties to the lowest state, best final state ties
     - ``tb_mlse_ties`` (reference in the testbench), ``unit/mlse``
     - Tie in a compare, tie in the final state
   * - Spread bound of 12288 asserted at every step
     - ``tb_mlse_full_scale`` (``a`` at -128 and 127), ``unit/mlse``
     - Spread above 8192
   * - Per-observation ``a`` and line code across word boundaries
     - ``tb_mlse_apply``, ``tb_mode_switch``, ``unit/mlse``
     - Block whose warm-up reads a word of the other line code

3.5 Detector delay, select and decode
-------------------------------------

The rows below cover sections 6.5, 6.7 and 6.9.

.. list-table:: Detector delay, select and decode
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - 52 aligned words of delay in both detector modes, no bubble in the
       delay
     - ``tb_dp_reset`` (first valid word at release + 61), ``tb_mode_switch``,
       ``tb_mlse_bubbles``
     - Bubble while the delay is full
   * - Detector select by the word's own ``MODE.MLSE``
     - ``tb_mode_switch``, ``tb_mlse_apply``
     - Switch from DFE to MLSE and back on adjacent words
   * - Precode and Gray decode, PAM4 and NRZ, carried decision
     - ``tb_pam4``, ``tb_pam4_gray``, ``tb_pam4_precode``,
       ``tb_pam4_gray_precode``, ``tb_nrz``, ``tb_nrz_precode``, the
       ``tb_mlse_`` line codes, ``tb_ffe_cursor_shift`` and
       ``tb_order_align`` (decode in the testbench)
     - Each of the four mode combinations in PAM4 and two in NRZ
   * - Serial bit order of ``rx_data``, ``b1`` of 0 in NRZ
     - ``tb_rx_bit_order`` (the PRBS31 recurrence on ``rx_data`` in the order
       of section 6.5, every line code), ``tb_ffe_cursor_shift``
     - NRZ word on ``rx_data``

3.6 PRBS checker and counters
-----------------------------

The rows below cover section 7.

.. list-table:: PRBS checker and counters
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Seeding, lock from the next word, one word in PAM4 and two in NRZ at
       16 symbols
     - ``tb_prbs_reference`` (a serial checker in the testbench against every
       snapshot and ``STATUS`` read, every line code), ``tb_prbs_status``,
       ``tb_prbs_bad_words`` (seeding words per reseed), ``tb_mode_switch``
     - Lock reached in PAM4, lock reached after two NRZ words
   * - Reseed after ``BAD_WORDS`` bad words in a row, ``BAD_WORDS`` of 0 and
       255, ``WORD_ERRORS`` above the word
     - ``tb_prbs_bad_words`` (locked words against reseeds for 1, 2, 3, 4, 5,
       8 and 255), ``tb_prbs_reference`` (sporadic errors, ``BAD_WORDS`` 0 to
       4, ``WORD_ERRORS`` 1 to 8), ``tb_prbs``
     - Reseed counted, bad word followed by a good word
   * - ``RESEED`` command and ``STATUS.PRBS_LOCKED`` timing
     - ``tb_prbs_reference``, ``tb_prbs_status``, ``tb_prbs``
     - Reseed landing on the edge of a word
   * - Snapshot of every counter at one edge, clear, both in one write
     - ``tb_counters``, ``tb_ffe_cursor_shift``, ``tb_prbs_reference``,
       ``tb_drift_loss``, ``tb_prbs_bad_words``
     - Snapshot and clear in one write
   * - Counter saturation
     - None. Every counter needs at least 2^32 counts, which no simulation
       reaches
     - Not coverable
   * - Counts of the words in flight dropped by a datapath reset
     - ``tb_counters``, ``tb_dp_reset``, ``tb_random_reset``
     - Datapath reset with a word between ``r`` and ``r + 4``

3.7 Registers and APB
---------------------

The rows below cover sections 3, 6.1 and 8.

.. list-table:: Registers and APB
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Reset value of every register, every writable bit, reserved bits
     - ``tb_registers``, ``tb_rst_n``
     - Read of each mapped register
   * - Byte strobes, all 16 values on every register, with the merged value
       deciding a refusal
     - ``tb_reg_strobes`` (expected values from the register table),
       ``tb_registers``, ``tb_apply``
     - Write with each strobe value
   * - ``pslverr`` for unmapped addresses, read-only registers, ``ORDER``,
       ``ALIGN`` and ``AFE_LATENCY`` values, with no effect
     - ``tb_apb_errors``, ``tb_reg_strobes``
     - Each refusal cause
   * - Command bits under their strobe, reading 0
     - ``tb_apb_errors``, ``tb_reg_strobes``, ``tb_counters``
     - Command written with its strobe low
   * - ``paddr[1:0]`` and ``pprot`` ignored, random bus between transfers
     - Every top-level test
     - Transfer with ``paddr[1:0]`` not 0
   * - Shadow and ``APPLY`` on one word boundary, ``APPLY`` in reset,
       ``APPLY`` with ``DP_RESET``, written registers only
     - ``tb_apply_static`` (every word decoded with its own set, held samples
       with the trim and order of their own ADC word, back-to-back
       ``APPLY``), ``tb_apply``, ``tb_registers``, ``tb_reg_strobes`` (partial strobes
       then ``APPLY`` to the ``LIVE_`` registers), ``tb_mlse_apply``,
       ``tb_apply_equalizer``, ``tb_adapt_apply``
     - ``APPLY`` landing on the edge of a word, ``APPLY`` with ``DP_RESET``
   * - Histogram reads with one wait state, refusals while ``RUN`` or
       ``BUSY``
     - ``tb_apb_errors``, ``tb_hist_clear``, ``tb_hist_random``
     - Served histogram read, refused histogram read

3.8 Resets
----------

The rows below cover section 3.

.. list-table:: Resets
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - ``rst_n`` under traffic, ``pready`` low for two edges, a transfer held
       through the reset
     - ``tb_rst_n``, ``tb_random_reset``, ``tb_slip_after_rst_n``,
       ``tb_adapt_rst_n``
     - ``rst_n`` with a transfer in its access phase
   * - ``DP_RESET`` set and cleared, ``DP_IN_RESET`` at ``E+2`` and
       ``E+3``, state kept and cleared as section 3 lists
     - ``tb_dp_reset``, ``tb_counters``, ``tb_cdr_reset``,
       ``tb_slip_after_dp_reset``, ``tb_adapt_dp_reset``
     - Set and clear on adjacent transfers

3.9 Clock recovery
------------------

The rows below cover section 6.6. The tests use the model's clock recovery,
which is compared with the design at every edge through ``pi_code`` and the
live registers.

.. list-table:: Clock recovery
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Detector, loop filter, ``FREQ`` saturation, gains
     - ``tb_lock_plus``, ``tb_lock_minus``, ``tb_cdr_registers``,
       ``tb_random_cdr``, ``fr_target_lock``
     - ``FREQ`` at either limit
   * - Loop latency of 11 and 12 clocks
     - ``tb_loop_latency`` and its ``_afe1`` and ``_afe8`` variants
     - None
   * - Lock indicator, rotation vote, ``CLOSE_WORDS``
     - ``tb_close_words``, ``tb_cdr_registers``, ``tb_lock_plus``
     - Vote of +1, vote of -1, ``CDR_LOCKED`` rising
   * - Integral on open words (``KI_OPEN``), vote after ``VOTE_WORDS`` open
       words, bring-up with every value adapting
     - ``tb_adapt_lock_plus``, ``tb_adapt_lock_minus``, the four convergence
       tests at the reset values, ``fr_target_lock``, ``fr_target_adapt``
     - None
   * - Manual mode, takeover, takeover near the 127/0 boundary
     - ``tb_manual_steps``, ``tb_pi_code``, ``tb_random_cdr``
     - Takeover with the code within 2 of the boundary
   * - Datapath reset and ``rst_n`` while tracking
     - ``tb_cdr_reset``, ``tb_slip_after_dp_reset``, ``tb_slip_after_rst_n``
     - Datapath reset with the loop closed

3.10 Adaptation and eye histogram
---------------------------------

The rows below cover sections 6.10 and 6.11.

.. list-table:: Adaptation and eye histogram
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Sign-sign updates of every value, steps, saturation, midpoint
       thresholds, freeze of the cursor and of tap ``p-1``
     - ``unit/adapt``, ``tb_adapt_pam4``, ``tb_adapt_pam4_mlse``,
       ``tb_adapt_nrz``, ``tb_adapt_nrz_mlse``, ``tb_adapt_nrz_threshold``,
       ``tb_adapt_loop``, ``fr_target_adapt``
     - Each enable in use, an accumulator at its limit
   * - Enable and disable at every stage of an update, ``APPLY`` with
       adapted fields
     - ``tb_adapt_disable``, ``tb_adapt_apply``, ``unit/adapt``
     - Enable written at the edge of an update
   * - Bins, read-modify-write bypass, clear, ``BUSY``, freeze
     - ``unit/hist``, ``tb_hist_hazard``, ``tb_hist_clear``,
       ``tb_hist_random``, ``tb_hist_eye``, ``tb_trim_extremes``,
       ``tb_order_align``, ``tb_ffe_cursor_shift``
     - Back-to-back samples on one RAM word, clear with a sample in flight
   * - Bin saturation at 2^32 - 1
     - ``unit/hist`` (counts preloaded near the limit)
     - Bin saturated

3.11 Mode switches under traffic
--------------------------------

The rows below cover the run-time modes of section 6.1.

.. list-table:: Mode switches
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - PAM4 and NRZ, slicer and MLSE, Gray and precode switched mid-traffic
     - ``tb_mode_switch``, ``tb_apply_static`` (PAM4, NRZ, Gray and precode
       switches with expected words), ``tb_pam4`` and the other line codes,
       ``tb_random``, ``tb_mlse_apply``
     - Switch of each mode bit on a valid word

4 Corner cases of the requirements
==================================

The corner cases that the requirements name are covered as follows.

.. list-table:: Corner cases
   :header-rows: 1
   :widths: 30 40 30

   * - Corner case
     - Tests
     - Cover points
   * - Interpolator wraps in both directions during full-scale symbols
     - ``tb_wrap_full_scale`` and its ``_afe1`` and ``_afe8`` variants,
       ``tb_mlse_full_scale``
     - Forward slip and backward slip on a word with a saturated output
   * - Switching between PAM4 and NRZ, and between MLSE and DFE, mid-traffic
     - ``tb_mode_switch``, ``tb_mlse_apply``, ``tb_apply_static``
     - Switch of ``MODE.NRZ`` and of ``MODE.MLSE`` on a valid word
   * - FFE saturation
     - ``tb_ffe_saturation``, ``tb_ffe_cursor_shift``
     - Output saturated high and low
   * - Path-metric ties
     - ``tb_mlse_ties``, ``unit/mlse``
     - Tie in a compare
   * - Reset with adaptation mid-update
     - ``tb_adapt_dp_reset``, ``tb_adapt_rst_n``, ``unit/adapt``
     - Datapath reset with an update in flight
   * - No symbol lost or duplicated across wraps
     - Symbol accounting in every test, ``unit/slip``,
       ``dv/formal/slip/slip.sby``, ``tb_drift_loss``
     - None
   * - Path metrics never overflow
     - Spread assertion in every MLSE test, ``tb_mlse_full_scale``
     - Spread above 8192

5 Targets
=========

The targets of the requirements are measured by the tests below, each on 8
fixed seeds.

.. list-table:: Targets
   :header-rows: 1
   :widths: 40 30 30

   * - Target
     - Measured by
     - Make target
   * - Implementation loss at most 0.25 dB at SER 1e-4, slicer mode
     - ``fr_target_loss``, with ``tb_loss_channel`` holding the RTL
       bit-exact on its setting
     - ``make test``
   * - MLSE within 0.5 dB of an unbounded double Viterbi on 1 + 0.6D
     - ``fr_target_mlse``
     - ``make test``
   * - Lock within 1/16 UI by 3,000 clocks from a random phase at +-200 ppm,
       RMS error at most 1/32 UI
     - ``tb_lock_plus``, ``tb_lock_minus`` at 128 symbols,
       ``fr_target_lock``
     - ``make test``
   * - Double model AWGN SER against PAM4 theory
     - ``fr_target_ser``
     - ``make test``
   * - DFE resolver equals the serial recurrence, slip stage loses and
       duplicates nothing, at 4 symbols
     - ``dv/formal/dfe/dfe_resolver.sby``, ``dv/formal/slip/slip.sby``
     - ``make formal``

6 Limits of the plan
====================

The counters and the histogram bins saturate only after 2^32 counts, which
no top-level simulation reaches, so only the histogram unit testbench checks
a bin at its limit. The model is checked against the design by the top-level
tests and against its own reading of the specification by
``fr_target_selftest``. The tests of section 3.1 to 3.6 that compute their
own expected values (``tb_trim_extremes``, ``tb_order_align``,
``tb_ffe_cursor_shift``, ``tb_apply_static``, ``tb_slip_static``,
``tb_rx_bit_order``, ``tb_prbs_bad_words``, ``tb_prbs_reference`` and
``tb_reg_strobes``) give those two readings a third
one. ``CNT_PRBS_BITS_HI`` stays 0 in every test for the same reason as the
saturation, because its first count needs 2^32 checked bits.
