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

The hardest units have testbenches of their own in ``dv/unit/``, and five
properties are proved at small sizes in ``dv/formal/``. The C-only targets of
the model measure the figures of the requirements. Every top-level test runs
with assertions on and from random initial state
(``+verilator+rand+reset+2``). Planted faults in a copy of the RTL measure
whether the tests catch real faults.

The make targets below run the plan.

.. list-table:: Make targets of the plan
   :header-rows: 1
   :widths: 14 86

   * - Target
     - Contents
   * - ``make test``
     - Unit testbenches, model targets, the top-level tests of
       ``dv/tb/tests.mk`` at 16 symbols (``TB_TESTS_16``) in Verilator and at
       128 symbols (``TB_TESTS_128``) in the simulator, the 128-symbol
       adaptation and histogram unit testbenches in the simulator, then
       ``TB_TESTS_SIM`` and the DFE, slip stage (16 and 4 symbols), MLSE,
       adaptation and histogram unit testbenches at 16 symbols in the
       simulator, with the FEC decoder's steps (section 10.1) run first
   * - ``make formal``
     - Every task of every ``dv/formal/*/*.sby`` file (section 6)
   * - ``make coverage``
     - Line and branch coverage of the RTL and the hit count of every cover
       point of sections 3 and 4, from the runs of ``make test`` (section 7)
   * - ``make mutants``
     - The 30 planted one-line faults of ``dv/mutants/mutants.tsv``, each
       against its quickest test (section 8)

A test is named in the tables as ``name`` and runs on the seeds that
``dv/tb/tests.mk`` lists for it. The cover point column gives the SVA covers
of ``dv/cover/`` that show the row's events, and says None where no cover
shows them. A name ending in ``B``, ``T``, ``IJ``, ``S`` or ``STAGE`` stands
for the family of covers that ``dv/cover/README.rst`` lists. The unit
testbenches are named by their folder (``unit/dfe``, ``unit/slip``,
``unit/mlse``, ``unit/adapt``, ``unit/hist``, ``unit/counters``), the proofs
by their ``.sby`` file and the model targets by their program
(``fr_target_ser``). The slip stage unit testbench runs at 4, 16 and 128
symbols, the MLSE, adaptation and histogram unit testbenches at 16 and 128,
and the DFE and counters unit testbenches at 16.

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
     - None
   * - Interleave order, every group in every slot
     - ``tb_order_align`` (identity, reverse, rotation and random orders with
       distinct group values), ``tb_random`` (orders other than the AFE's),
       ``unit/slip``
     - None
   * - Alignment, every ``ALIGN`` value, taken at release
     - ``tb_order_align`` (every value at 16 symbols, 16 values at 128),
       ``tb_dp_reset``, ``tb_rst_n``, ``unit/slip``,
       ``dv/formal/ingress/ingress.sby``
     - None
   * - Forward slip, fill above 0 and at 0 (bubble), backward slip
     - ``tb_slip_static`` (manual ramps of two to four UI each way on
       constant samples, every output word, bin and slip counter from the
       aligned stream of the specification), ``tb_bubbles``,
       ``tb_manual_steps``, ``tb_wrap_full_scale``,
       ``tb_slip_after_dp_reset``, ``tb_slip_after_rst_n``,
       ``tb_mlse_bubbles``, ``unit/slip``, ``dv/formal/slip/slip.sby``,
       ``dv/formal/ingress/ingress.sby``
     - ``c_slip_drop``, ``c_slip_backward_word_edge``,
       ``c_slip_forward_full_scale``, ``c_slip_backward_full_scale``,
       ``c_slip_block_0`` to ``c_slip_block_7``
   * - Slip window, steps of exactly 64 codes, dither on 127/0
     - ``tb_step_half_ui``, ``tb_boundary_park``, ``tb_boundary_park_jitter``,
       ``tb_pi_code``
     - None
   * - ``AFE_LATENCY`` from 1 to 8
     - ``tb_loop_latency_afe1`` and ``_afe8``, ``tb_wrap_full_scale_afeN``,
       ``tb_lock_plus_afeN``, ``tb_lock_minus_afeN``,
       ``tb_slip_after_dp_reset_afeN``, ``tb_slip_after_rst_n_afeN``
     - None

Blocks 1 to 7 of ``c_slip_block_B`` exist only at 128 symbols, where the word
holds eight MLSE blocks, so ``unit/slip`` at that size is the merged build
that reaches them.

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
     - None
   * - Every shift 0 to 15, round half up
     - ``tb_ffe_cursor_shift`` (every shift), ``tb_ffe_saturation``
     - None
   * - Saturation to 127 and to -128, ``CNT_FFE_SAT``
     - ``tb_ffe_cursor_shift`` (exact count in every snapshot window, both
       sides required), ``tb_ffe_saturation``, ``tb_wrap_full_scale``,
       ``tb_mlse_full_scale``, ``tb_mlse_spread``
     - ``c_ffe_saturate_high``, ``c_ffe_saturate_low``,
       ``c_ffe_saturate_both``
   * - History across words, zero history after release
     - ``tb_order_align``, ``tb_ffe_cursor_shift`` (words from aligned word 0
       on), ``tb_dp_reset``
     - None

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
     - None
   * - Unordered thresholds, ``h1`` of -128 and 127, NRZ slicer on ``t1``
     - ``unit/dfe``, ``tb_ffe_cursor_shift``, ``tb_random``
     - None for the thresholds and ``h1``. ``c_mode_nrz`` and
       ``c_mode_slicer`` show NRZ and slicer words
   * - ``z`` beyond 8 bits into the histogram as ``sat8(z)``
     - ``tb_ffe_cursor_shift``, ``tb_hist_random``
     - None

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
       codes, ``tb_mlse_apply``, ``tb_mlse_bubbles``, ``tb_mlse_drift``,
       ``fr_target_mlse``
     - ``c_mlse_bubble``
   * - Ties to the lowest state, best final state ties
     - ``tb_mlse_ties`` (reference in the testbench), ``unit/mlse``
     - ``c_acs_tie_T_IJ``, ``c_acs_tie_step_00`` to ``c_acs_tie_step_43``,
       ``c_final_tie_B_IJ``
   * - Spread bound of 12288, asserted in ``fr_mlse_block`` at every step
     - ``tb_mlse_spread`` (the reference spread must reach 8395 and stay
       within 12288), ``tb_mlse_full_scale`` (``a`` at -128 and 127),
       ``unit/mlse``
     - None. The spread is a requirement of ``tb_mlse_spread``, not a cover
   * - Per-observation ``a`` and line code across word boundaries
     - ``tb_mlse_apply``, ``tb_mode_switch``, ``tb_mlse_spread`` (``a``
       changed every few words), ``unit/mlse``
     - ``c_switch_to_nrz``, ``c_switch_to_pam4`` for the line code. None for
       a block whose warm-up reads a word of the other line code or ``a``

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
     - ``dv/formal/delay/delay.sby``, ``tb_dp_reset`` (first valid word at
       release + 61), ``tb_mode_switch``, ``tb_mlse_bubbles``
     - None in simulation. The cover task of ``delay.sby`` reaches a word
       leaving after a bubble and after a reset
   * - Detector select by the word's own ``MODE.MLSE``
     - ``tb_mode_switch``, ``tb_mlse_apply``
     - ``c_switch_to_mlse``, ``c_switch_to_slicer``
   * - Precode and Gray decode, PAM4 and NRZ, carried decision
     - ``tb_pam4``, ``tb_pam4_gray``, ``tb_pam4_precode``,
       ``tb_pam4_gray_precode``, ``tb_nrz``, ``tb_nrz_precode``, the
       ``tb_mlse_`` line codes, ``tb_ffe_cursor_shift`` and
       ``tb_order_align`` (decode in the testbench)
     - ``c_mode_pam4``, ``c_mode_nrz``, ``c_mode_gray_on``,
       ``c_mode_gray_off``, ``c_mode_precode_on``, ``c_mode_precode_off``.
       None for each combination of the settings
   * - Serial bit order of ``rx_data``, ``b1`` of 0 in NRZ
     - ``tb_rx_bit_order`` (the PRBS31 recurrence on ``rx_data`` in the order
       of section 6.5, every line code), ``tb_ffe_cursor_shift``
     - ``c_mode_nrz``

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
     - None
   * - Reseed after ``BAD_WORDS`` bad words in a row, ``BAD_WORDS`` of 0 and
       255, ``WORD_ERRORS`` above the word
     - ``tb_prbs_bad_words`` (locked words against reseeds for 1, 2, 3, 4, 5,
       8 and 255), ``tb_prbs_reference`` (sporadic errors, ``BAD_WORDS`` 0 to
       4, ``WORD_ERRORS`` 1 to 8), ``tb_prbs``
     - None
   * - ``RESEED`` command and ``STATUS.PRBS_LOCKED`` timing, a reseed that
       lands before the first word after a release
     - ``tb_prbs_reference``, ``tb_prbs_status``, ``tb_prbs``,
       ``tb_prbs_reseed_idle``
     - None
   * - Snapshot of every counter at one edge, clear, both in one write
     - ``tb_counters``, ``tb_ffe_cursor_shift``, ``tb_prbs_reference``,
       ``tb_drift_loss``, ``tb_prbs_bad_words``, ``unit/counters``
     - None
   * - Counter saturation
     - ``unit/counters`` (every counter at a width two or four bits above
       its increment, against a reference, failing when no counter
       saturated). At the shipped widths every counter needs at least 2^32
       counts, which no top-level simulation reaches
     - None
   * - Counts of the words in flight dropped by a datapath reset
     - ``tb_counters``, ``tb_dp_reset``, ``tb_random_reset``
     - None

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
     - None
   * - Byte strobes, all 16 values on every register, with the merged value
       deciding a refusal
     - ``tb_reg_strobes`` (expected values from the register table),
       ``tb_registers``, ``tb_apply``
     - None
   * - ``pslverr`` for unmapped addresses, read-only registers, ``ORDER``,
       ``ALIGN`` and ``AFE_LATENCY`` values, with no effect
     - ``tb_apb_errors`` (the address of the removed acquisition register
       included), ``tb_reg_strobes``
     - ``c_apb_unmapped``, ``c_apb_read_only``, ``c_apb_hist_write``,
       ``c_apb_order_repeat``, ``c_apb_align_range``,
       ``c_apb_afe_latency_zero``, ``c_apb_afe_latency_high``
   * - Command bits under their strobe, reading 0
     - ``tb_apb_errors``, ``tb_reg_strobes``, ``tb_counters``
     - None
   * - ``paddr[1:0]`` and ``pprot`` ignored, random bus between transfers
     - Every top-level test
     - None
   * - Shadow and ``APPLY`` on one word boundary, ``APPLY`` in reset,
       ``APPLY`` with ``DP_RESET``, written registers only
     - ``tb_apply_static`` (every word decoded with its own set, held samples
       with the trim and order of their own ADC word, back-to-back
       ``APPLY``), ``tb_apply``, ``tb_registers``, ``tb_reg_strobes``
       (partial strobes then ``APPLY`` to the ``LIVE_`` registers),
       ``tb_mlse_apply``, ``tb_apply_equalizer``, ``tb_adapt_apply``
     - None
   * - Histogram reads with one wait state, refusals while ``RUN`` or
       ``BUSY``
     - ``tb_apb_errors``, ``tb_hist_clear``, ``tb_hist_random``
     - ``c_apb_hist_read_run``, ``c_apb_hist_read_busy``

At eight groups every ``ORDER`` field names a group, so a repeated field is
the only ``ORDER`` refusal and ``c_apb_order_repeat`` covers it.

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
     - None
   * - ``DP_RESET`` set and cleared, ``DP_IN_RESET`` at ``E+2`` and
       ``E+3``, state kept and cleared as section 3 lists
     - ``tb_dp_reset``, ``tb_counters``, ``tb_cdr_reset``,
       ``tb_slip_after_dp_reset``, ``tb_adapt_dp_reset``
     - ``c_adapt_dp_reset_landing`` for the adaptation. None for the other
       units

3.9 Clock recovery
------------------

The rows below cover section 6.6. The tests use the model's clock recovery,
which is compared with the design at every edge through ``pi_code`` and the
live registers. The loop has a single set of gains, and the acquisition
register of earlier releases and its test are gone.

The ``tb_cdr_spec_`` tests also run a clock recovery written in the testbench
from section 6.6 alone. It trims, orders, slips and aligns the samples that
the testbench sends, runs the FFE and the DFE on them with the settings that
the testbench wrote, and forms the detector sums, the loop update, the vote
and the lock indicator. It predicts ``pi_code`` at every edge and every read
of ``CDR_PHASE``, ``CDR_FREQ``, ``STATUS.CDR_LOCKED``, ``CDR_MANUAL``,
``CDR_CTRL``, ``CDR_FD`` and ``CDR_LOCK``, and a test fails on the first
difference with the edge, the expected and the seen value. It runs with the
adaptation disabled. Where section 6.6 leaves a rule open, the reference
takes the reading below, and a ``tb_cdr_spec_`` test of its own checks it.

.. list-table:: Readings of the clock recovery reference
   :header-rows: 1
   :widths: 40 60

   * - Open rule
     - Reading
   * - First loop update after a release landing at ``R``
     - Edge ``R + 3``, the first edge whose state before it has
       ``DP_IN_RESET`` at 0 (``tb_cdr_spec_release``)
   * - Update at the edge at which ``DP_RESET`` is set
     - A normal update with the word that reaches the loop there, and
       ``FREQ`` and the vote state cleared from the next edge
       (``tb_cdr_spec_dp_reset``, ``tb_cdr_spec_release``)
   * - Exit sign at a ``CLOSE_WORDS`` of 1
     - The sign of the closed word that fires (``tb_cdr_spec_exit_sign``)
   * - ``CLOSE_WORDS`` lowered under a running exit run
     - The next closed word fires (``tb_cdr_spec_close_lowered``)
   * - Vote state with ``FD_STEP`` at 0
     - It runs, so ``CDR_LOCKED`` still shows lock (``tb_cdr_spec_vote_off``)

.. list-table:: Clock recovery
   :header-rows: 1
   :widths: 26 40 34

   * - Feature or rule
     - Tests
     - Cover points
   * - Detector, loop filter, ``FREQ`` saturation, gains
     - ``tb_lock_plus``, ``tb_lock_minus``, ``tb_cdr_registers``,
       ``tb_random_cdr``, ``tb_freq_saturation`` (both ``FREQ`` limits
       reached and held), ``fr_target_lock``
     - None
   * - Loop latency of 11 and 12 clocks
     - ``tb_loop_latency`` and its ``_afe1`` and ``_afe8`` variants
     - None
   * - Lock indicator, rotation vote, ``CLOSE_WORDS``
     - ``tb_close_words``, ``tb_cdr_registers``, ``tb_lock_plus``
     - None
   * - Integral on open words only (``CDR_FD.KI_OPEN``), vote after
       ``CDR_LOCK.VOTE_WORDS`` open words, both at their reset values for
       each size
     - ``tb_adapt_lock_plus`` and ``tb_adapt_lock_minus`` (lock at +200 and
       -200 ppm from a random phase with every value adapting from a
       mistuned set, 8 seeds each), ``tb_adapt_pam4``,
       ``tb_adapt_pam4_mlse``, ``tb_adapt_nrz``, ``tb_adapt_nrz_mlse`` (at
       the reset values of the clock recovery, no slip allowed),
       ``tb_registers``, ``fr_target_lock``, ``fr_target_adapt``
     - None
   * - Manual mode, takeover, takeover near the 127/0 boundary
     - ``tb_manual_steps``, ``tb_pi_code``, ``tb_random_cdr``
     - None
   * - Datapath reset and ``rst_n`` while tracking
     - ``tb_cdr_reset``, ``tb_slip_after_dp_reset``, ``tb_slip_after_rst_n``
     - None
   * - Detector, loop filter and lock indicator against the testbench's
       reference, lock from a random phase at +200 and -200 ppm
     - ``tb_cdr_spec_lock_pam4`` (also at 128 symbols),
       ``tb_cdr_spec_lock_nrz``
     - None
   * - ``KI_OPEN``, ``VOTE_WORDS``, ``PAM4_ONLY`` and ``LOCK_WORDS`` at their
       reset values and at others, changed under the loop, against the
       reference
     - ``tb_cdr_spec_guards`` (eight cases by seed, two of which fire votes
       with ``OPEN_RUN`` at ``VOTE_WORDS``)
     - None
   * - Closed eye while tracking (noise or a wrong ``h1``), against the
       reference
     - ``tb_cdr_spec_closed_eye``
     - None
   * - Manual mode, takeover, gains and manual writes under the loop, against
       the reference
     - ``tb_cdr_spec_manual``
     - None
   * - Datapath resets, a back-to-back reset and release and ``rst_n`` while
       tracking, against the reference
     - ``tb_cdr_spec_dp_reset``
     - None
   * - ``FREQ`` saturation at both limits, against the reference
     - ``tb_cdr_spec_freq_saturation``
     - None
   * - Guards of each word by its own line code across PAM4 and NRZ switches
       under the running loop, and the hold of the loop across each switch,
       ``PAM4_ONLY`` at its reset value and cleared once locked
     - ``tb_cdr_line_code`` (8 seeds at 128 symbols and 8 at 16) and
       ``tb_cdr_line_code_toggle`` (8 seeds at 128 symbols and 2 at 16)
     - None
   * - The readings of the table above
     - ``tb_cdr_spec_exit_sign``, ``tb_cdr_spec_close_lowered``,
       ``tb_cdr_spec_vote_off``, ``tb_cdr_spec_release``
     - None

The mistuned bring-up tests run at 16 symbols. At 128 symbols
``tb_adapt_pam4_mlse`` runs on seed 3 with no slip allowed.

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
       ``tb_adapt_loop``, ``tb_adapt_lock_plus``, ``tb_adapt_lock_minus``,
       ``fr_target_adapt``
     - None
   * - Enable and disable at every stage of an update, ``APPLY`` with
       adapted fields
     - ``tb_adapt_disable``, ``tb_adapt_apply``, ``unit/adapt``
     - None
   * - Reset at every stage of an update
     - ``tb_adapt_rst_n``, ``tb_adapt_dp_reset``, ``unit/adapt``
     - ``c_adapt_rst_n_STAGE``, ``c_adapt_dp_reset_STAGE``,
       ``c_adapt_dp_reset_landing``
   * - Bins, read-modify-write bypass, clear, ``BUSY``, freeze
     - ``unit/hist``, ``dv/formal/hist/hist.sby``, ``tb_hist_hazard``,
       ``tb_hist_clear``, ``tb_hist_random``, ``tb_hist_eye``,
       ``tb_trim_extremes``, ``tb_order_align``, ``tb_ffe_cursor_shift``
     - ``c_hist_same_bin``, ``c_hist_same_word_other_bin``,
       ``c_hist_word_between``, ``c_hist_clear_in_flight``,
       ``c_hist_clear_with_run``
   * - Bin saturation at 2^32 - 1
     - ``unit/hist`` (counts preloaded near the limit),
       ``dv/formal/hist/hist.sby``
     - ``c_hist_saturate``

The stages of ``c_adapt_rst_n_STAGE`` and ``c_adapt_dp_reset_STAGE`` are
``window``, ``paired``, ``filtered``, ``decided``, ``picked``, ``signed`` and
``pending``.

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
     - ``c_switch_to_nrz``, ``c_switch_to_pam4``, ``c_switch_to_mlse``,
       ``c_switch_to_slicer``, ``c_switch_gray_on``, ``c_switch_gray_off``,
       ``c_switch_precode_on``, ``c_switch_precode_off``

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
     - ``c_slip_forward_full_scale``, ``c_slip_backward_full_scale``
   * - Switching between PAM4 and NRZ, and between MLSE and DFE, mid-traffic
     - ``tb_mode_switch``, ``tb_mlse_apply``, ``tb_apply_static``
     - ``c_switch_to_nrz``, ``c_switch_to_pam4``, ``c_switch_to_mlse``,
       ``c_switch_to_slicer``
   * - FFE saturation
     - ``tb_ffe_saturation``, ``tb_ffe_cursor_shift``,
       ``tb_mlse_full_scale``, ``tb_mlse_spread``
     - ``c_ffe_saturate_high``, ``c_ffe_saturate_low``,
       ``c_ffe_saturate_both``
   * - Path-metric ties
     - ``tb_mlse_ties``, ``unit/mlse``
     - ``c_acs_tie_T_IJ``, ``c_acs_tie_step_S``, ``c_final_tie_B_IJ``
   * - Reset with adaptation mid-update
     - ``tb_adapt_dp_reset``, ``tb_adapt_rst_n``, ``unit/adapt``
     - ``c_adapt_rst_n_STAGE``, ``c_adapt_dp_reset_STAGE``,
       ``c_adapt_dp_reset_landing``
   * - No symbol lost or duplicated across wraps
     - Symbol accounting in every test, ``unit/slip``,
       ``dv/formal/slip/slip.sby``, ``dv/formal/ingress/ingress.sby``,
       ``dv/formal/delay/delay.sby``, ``tb_drift_loss``
     - None
   * - Path metrics never overflow
     - Spread assertions of ``fr_mlse_block`` in every MLSE test,
       ``tb_mlse_spread`` (spread of 8395 against the bound of 12288),
       ``tb_mlse_full_scale``
     - None

5 Targets
=========

The targets of the requirements are measured by the tests below, the
simulations each on 8 fixed seeds.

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
       ``fr_target_lock``. ``tb_adapt_lock_plus`` and ``tb_adapt_lock_minus``
       check the same error bounds at 16 symbols once every value has
       converged, without the 3,000-clock bound
     - ``make test``
   * - Double model AWGN SER against PAM4 theory
     - ``fr_target_ser``
     - ``make test``
   * - DFE resolver equals the serial recurrence, slip stage loses and
       duplicates nothing, at 4 symbols
     - ``dv/formal/dfe/dfe_resolver.sby``, ``dv/formal/slip/slip.sby``
     - ``make formal``
   * - 90% of the lines and of the branches of the RTL, every exclusion with
       a reason, every cover point of the plan hit
     - The merged builds of section 7
     - ``make coverage``
   * - 30 one-line faults, each caught by its test or waived with a reason,
       at most two waived
     - ``dv/mutants/mutants.tsv``
     - ``make mutants``

6 Proofs
========

``make formal`` runs every task of every ``dv/formal/*/*.sby`` file, as
``dv/formal/README.rst`` describes. Every input of a harness is free at
every step, resets included, and every ``prove`` task is a complete proof by
k-induction, which holds for all time. A ``cover`` task shows that the cases
of the proof are reached within its depth. The proofs are listed below.

.. list-table:: Proofs
   :header-rows: 1
   :widths: 22 40 38

   * - Proof
     - Property
     - Tasks
   * - ``dfe/dfe_resolver.sby``
     - ``fr_dfe_resolver`` at 4 symbols equals the serial recurrence through
       the maps, with the carried decision
     - ``split0``, ``split1``, ``split2`` (one for each split of the prefix
       levels), each complete at depth 4
   * - ``slip/slip.sby``
     - ``fr_ingress_align`` at 4 symbols loses and duplicates no sample
       across slips, bubbles and releases
     - ``prove`` complete at depth 8, ``cover`` at depth 12
   * - ``ingress/ingress.sby``
     - The valid, drop and slip flags of ``fr_ingress`` at 4 symbols follow
       the fill that starts at ``ALIGN`` and moves with each forward slip
     - ``prove`` complete at depth 6, ``cover`` at depth 14
   * - ``hist/hist.sby``
     - Every bin read of ``fr_hist`` returns the samples counted in it since
       the last clear, saturated at the top count
     - ``prove`` (32-bit counts, 2 RAM words) complete at depth 8,
       ``prove_four_words`` (4 RAM words) complete at depth 4,
       ``prove_narrow`` (2-bit counts) complete at depth 12, ``cover`` at
       depth 16
   * - ``delay/delay.sby``
     - The detector delay of 52 words loses and duplicates no word across
       bubbles and resets
     - ``flops`` (16-symbol width on flops) and ``macro`` (128-symbol width
       on the register file model), each complete at depth 3, ``cover`` at
       depth 60

The checkers of the histogram and ingress proofs are also bound into every
top-level test, and the slip checker runs in ``unit/slip``.

7 Coverage
==========

``make coverage`` merges the coverage data that the runs of ``make test``
leave, as ``dv/cover/README.rst`` describes. The merged builds are those of
``COVER_BUILDS`` in the Makefile: the 16-symbol top level, ``unit/dfe`` and
``unit/counters`` at 16 symbols, ``unit/slip`` at 4, 16 and 128 symbols, and
``unit/mlse``, ``unit/adapt`` and ``unit/hist`` at 16 and 128 symbols. The
128-symbol top level runs without coverage, because coverage made its runs
about three times slower, and its units are measured at 128 symbols in their
own testbenches.

The target fails when any file of ``rtl/`` or the total is below 90% of its
lines or of its branches, when a cover point of ``dv/cover/`` has no hit,
when a passed run left no data, and on any line it cannot read. The report
prints the hit count of every cover point. Every exclusion is a line of
``dv/cover/exclusions`` with its reason.

8 Mutants
=========

``make mutants`` plants each of the 30 one-line faults of
``dv/mutants/mutants.tsv`` in its own copy of ``rtl/``, 15 in control logic
and 15 in the datapath, and runs the quickest test that catches it, a unit
testbench wherever one covers the line. The target fails on a mutant that
survives without a waiver and on a test that fails on the unchanged RTL.
The method, the table, the two waived survivors and their reasons are given
in the mutation test document (``doc/mutants.rst``).

9 Limits of the plan
====================

The counters and the histogram bins saturate only after 2^32 counts, which
no top-level simulation reaches, so saturation is checked in ``unit/counters``
at narrow widths, in ``unit/hist`` with counts preloaded near the limit and
in the histogram proof. The model is checked against the design by the
top-level tests and against its own reading of the specification by
``fr_target_selftest``. The tests of sections 3.1 to 3.6 that compute their
own expected values (``tb_trim_extremes``, ``tb_order_align``,
``tb_ffe_cursor_shift``, ``tb_apply_static``, ``tb_slip_static``,
``tb_rx_bit_order``, ``tb_prbs_bad_words``, ``tb_prbs_reference`` and
``tb_reg_strobes``) and the ``tb_cdr_spec_`` tests of section 3.9 give those
two readings a third one. The clock recovery reference runs with the
adaptation disabled, so the loop with adapting taps is compared with the
model only.
``CNT_PRBS_BITS_HI`` stays 0 in every top-level test for the same reason as
the saturation, because its first count needs 2^32 checked bits.

10 FEC decoder
==============

The FEC decoder is tested by the top-level tests of ``dv/fec/tb`` against
its C model, the unit testbenches of ``dv/fec/unit`` and the system test of
``dv/fec/system``. The section numbers in parentheses below are those of
``doc/fec_interface.rst``.

10.1 Steps
----------

``make test`` runs ``make fec-test`` before the receiver's tests, and
``fec-test`` runs the steps in the following table one after another.
``make formal``, ``make coverage`` and ``make mutants`` likewise run
``fec-formal``, ``fec-coverage`` and ``fec-mutants`` first. Every simulation
runs with assertions on and starts from random initial state, except the
simulator runs, which start in four states.

.. list-table:: FEC steps
   :header-rows: 1
   :widths: 22 78

   * - Step
     - Runs
   * - ``fec-test-top``
     - The top-level tests of section 10.2 and the C model's self-test
       (``model/selftest``)
   * - ``fec-test-unit``
     - ``tb_fec_decoder``, every test of section 10.3 on seeds 1 to 8 at four
       lanes and 1 and 2 at two lanes, and ``count_mixed`` on seed 1 in the
       simulator at four lanes
   * - ``fec-test-regs``
     - ``tb_fec_regs`` at four and two lanes on seeds 1 and 2, and on seed 1
       in the simulator at four lanes
   * - ``fec-test-smoke``
     - ``tb_core_smoke`` at four and two lanes on seeds 1 to 4, and on seed 1
       in the simulator at each lane count
   * - ``fec-test-lock``
     - ``tb_lock``, all its tests in one run, at four and two lanes on seeds 1
       and 2, and on seed 1 in the simulator at four lanes
   * - ``fec-test-gearbox``
     - ``tb_gearbox`` at four and two lanes on seeds 1 and 2, and on seed 1 in
       the simulator at four lanes
   * - ``fec-unit-deskew``
     - ``tb_deskew``, all its cases in one run, at four lanes on seeds 1 to 3
   * - ``fec-test-system``
     - The system tests of section 10.4 in the simulator
   * - ``fec-formal``
     - ``fec-formal-deskew``, ``fec-formal-kes`` and ``fec-formal-gearbox``,
       the proofs of ``dv/fec/formal``
   * - ``fec-coverage``
     - Line and branch coverage of ``rtl/fr_fec_*.sv`` and the cover points
       of ``tb_fec_decoder``, from the runs of ``make fec-test``
       (``dv/fec/cover/README.rst``)
   * - ``fec-mutants``
     - The 30 planted faults of ``dv/fec/mutants/mutants.tsv``
       (``doc/fec_mutants.rst``)
   * - ``fec-model``
     - The Murphi models ``align_messages`` and ``align_pipeline``, outside
       CI

10.2 Top-level tests
--------------------

The top-level tests of ``dv/fec/tb/tests.mk`` are listed in the following
table with their seeds at four lanes and at two. Every test compares the
outputs and every register read with the model at every edge, and the table
gives what each test sets up and checks besides.

.. list-table:: FEC top-level tests
   :header-rows: 1
   :widths: 22 12 12 54

   * - Test
     - 4 lanes
     - 2 lanes
     - Stimulus and check
   * - ``fec_smoke``
     - 1, 2
     - 1
     - Random lane order and skews below ``SKEW_WORDS``, 30 pairs
   * - ``fec_random_errors``
     - 1 to 8
     - 1
     - 0 to 15 symbol errors a codeword, no codeword flagged
   * - ``fec_many_errors``
     - 1 to 8
     - None
     - 16 to 40 errors a codeword and pairs with exactly 15 and 16, every
       decoded codeword encoded again by the model, both codewords flagged
       at least once
   * - ``fec_burst``
     - 1 to 8
     - None
     - Bursts on one lane of 15 units and 291 bits, corrected, of 16 units,
       both codewords flagged, and of 292 bits, one flagged
   * - ``fec_syndrome_degree``
     - 1, 2
     - None
     - The syndromes of review case F1 on codeword A or B, flagged
   * - ``fec_mode_switch``
     - 1 to 8
     - None
     - ``CORRECT`` and ``INDICATE`` written 60 times under traffic, every
       mode on two pairs or more, and pairs that start 1, 2 and 3 edges
       after a write
   * - ``fec_registers``
     - 1 to 8
     - 1
     - Reset values, writes with random strobes, the ``AM_PERIOD`` and
       ``MARKER`` limits, read-only and unmapped addresses, then a snapshot
       and a clear under traffic
   * - ``fec_counters``
     - 1 to 8
     - None
     - Snapshots and clears at random under symbol errors and bad markers,
       every counter read queued back to back after its snapshot
   * - ``fec_count_timing``
     - 1 to 8
     - None
     - Snapshots that land 2 to 13 edges after a pair's first word
   * - ``fec_saturation``
     - None
     - 1, 2
     - Every counter narrowed to 8 bits and run past its maximum, on the
       narrowed two-lane build only
   * - ``fec_settings``
     - 1 to 8
     - None
     - ``AM_PERIOD``, ``MARKER`` and ``ALIGN`` written under traffic act only
       at ``RESTART``, and a period that the lanes do not carry keeps the
       block unaligned
   * - ``fec_rst_n``
     - 1 to 8
     - None
     - ``rst_n`` at every word of a pair with pairs inside
   * - ``fec_dp_reset``
     - 1 to 8
     - None
     - ``CTRL.DP_RESET`` at every word of a pair with pairs inside
   * - ``fec_restart``
     - 1 to 8
     - 1
     - ``RESTART`` at every word of a pair, whole pairs leave and no
       alignment loss is counted
   * - ``fec_skew_random``
     - 1 to 8
     - 1 to 8
     - Random skews below ``SKEW_WORDS`` and lane order, ``LANE_STATUS``
   * - ``fec_skew_max``
     - 1 to 8
     - 1
     - One lane exactly ``SKEW_WORDS`` clocks behind another at four
       ``AM_PERIOD`` values, aligned with that skew
   * - ``fec_skew_over``
     - 1 to 8
     - 1
     - ``SKEW_WORDS + 1`` clocks, at least three skew errors and no alignment
   * - ``fec_skew_period``
     - 1 to 8
     - None
     - More than a marker period, at least three skew errors and no
       alignment
   * - ``fec_skew_near_marker``
     - 1, 2
     - 1
     - A marker period less or more 36 clocks, so that a tag meets the next
       marker's, no alignment
   * - ``fec_gaps_long``
     - 1, 2
     - None
     - One-clock valid gaps about every 5,000 clocks on each lane for 24,000
       clocks, alignment kept
   * - ``fec_gaps_dense``
     - 1, 2
     - None
     - One-clock valid gaps every 40 to 300 clocks on each lane, alignment
       kept
   * - ``fec_latency``
     - 1 to 8
     - 1
     - Lanes valid every clock, the same latency for every pair and the
       pair spacing of the line rate
   * - ``fec_marker_offsets``
     - 1 to 8
     - None
     - Eight marker offsets on each lane, every offset from 0 to 255 over
       the eight seeds
   * - ``fec_sync_in_data``
     - 1 to 8
     - None
     - Sync fields and markers planted in data, before and after alignment
   * - ``fec_marker_errors``
     - 1 to 8
     - None
     - Markers with ``TOLERANCE`` and ``TOLERANCE + 1`` bit errors on one
       lane, ``TOLERANCE`` 0 to 4 over the seeds, then ``LOSS`` bad markers
       and a second alignment
   * - ``fec_bit_slip``
     - 1 to 8
     - None
     - A lane that loses or gains two bits while aligned, one alignment loss
       and a second alignment
   * - ``fec_lane_unlock``
     - 1 to 8
     - None
     - A corrupted lane that loses lock after ``LOSS`` bad markers with the
       uncorrectable run off, one alignment loss
   * - ``fec_uncorrectable_run``
     - 1 to 8
     - None
     - A corrupted lane that ends alignment by an ``UNCORRECTABLE_RUN`` of
       1, 2, 5 or 8 pairs, one alignment loss
   * - ``fec_lane_map``
     - 1 to 8
     - None
     - A lane number out of range or duplicated until a later pair, no
       alignment until then, ``STATUS`` and ``LANE_STATUS``
   * - ``fec_overflow``
     - 1 to 8
     - None
     - The lagging lane stalled after a marker until the leading FIFO
       overflows, one alignment loss and a second alignment
   * - ``fec_late_leader``
     - 1, 2
     - 1
     - The leading lane locks a period late, exactly one skew error and the
       stream from the next marker
   * - ``fec_stale_tags``
     - 1, 2
     - 1
     - ``RESTART`` 1 to 14 clocks after the last lane's marker check, no
       alignment on the tags on their way
   * - ``fec_fifo_bound``
     - 1, 2
     - 1
     - The last lane exactly ``SKEW_WORDS`` behind, stalls that keep every
       lane within ``SKEW_WORDS``, no alignment loss
   * - ``fec_fifo_overflow``
     - 1, 2
     - 1
     - One-word gaps on the last lane, ``SKEW_WORDS`` behind, until the
       first FIFO overflows, one alignment loss
   * - ``fec_attempt_restart``
     - 1, 2
     - 1
     - ``RESTART`` at four clocks of an open attempt, each attempt dropped at
       its clock
   * - ``fec_attempt_unlock``
     - 1, 2
     - 1
     - The last lane leaves locked during the first attempt, which is
       dropped without a skew error
   * - ``fec_lock_latency``
     - 1, 2
     - 1
     - ``STATUS.ALIGNED`` read every other edge around an alignment, and
       every lane shown in search once the tag latency limit has passed
       after a ``RESTART``
   * - ``fec_count_edge``
     - 1, 2
     - 1
     - Bad markers, lock losses and slips on one lane, each with a snapshot
       landing one edge before, at and one edge after its count's edge
       (``A + 5`` to ``A + 7``), every counter against the model
   * - ``fec_skew_16_periods``
     - 1, 2
     - 1
     - One lane 16 marker periods behind, within ``SKEW_WORDS``, at
       ``AM_PERIOD_MIN``: aligned on markers 16 instances apart, every pair
       uncorrectable, ended by the uncorrectable run, then no end with the
       run turned off
   * - ``fec_align_loss_words``
     - 1, 2
     - 1
     - Ends of alignment by a bit slip (odd seeds) or an unlock (even seeds)
       at every word of the pair being gathered in turn, with whole pairs
       inside, one alignment loss each and realignment

10.3 Unit testbenches
---------------------

The unit testbenches check their unit against a reference of their own,
written from the specification. They are listed in the following table,
and each folder's ``README.rst`` gives its cases.

.. list-table:: FEC unit testbenches
   :header-rows: 1
   :widths: 18 22 60

   * - Testbench
     - Folder
     - Tests
   * - ``tb_fec_decoder``
     - ``dv/fec/unit/decoder``
     - ``count_low``, ``count_high``, ``count_mixed``, ``short_locator``,
       ``positions``, ``bursts``, ``modes``, ``discard``, ``gaps`` and
       ``reset``, each against a C reference decoder
   * - ``tb_core_smoke``
     - ``dv/fec/unit/core_smoke``
     - One run of 0 to 40 errors, the F1 syndromes and words near another
       codeword through the syndrome, key equation and Chien units
   * - ``tb_lock``
     - ``dv/fec/unit/lock``
     - ``offsets``, ``false_sync``, ``tolerance``, ``slip``,
       ``confirm_loss``, ``gaps``, ``search``, ``period`` and
       ``reset_words``, all in one run
   * - ``tb_gearbox``
     - ``dv/fec/unit/gearbox``
     - One run of ends of alignment after every word index and random words
       with gaps
   * - ``tb_deskew``
     - ``dv/fec/unit/deskew``
     - Every case of its README in one run, among them skews, gaps,
       overflow, unlock, restarts at tags, unlocks and run ends, and stale
       tags
   * - ``tb_fec_regs``
     - ``dv/fec/unit/regs``
     - One run of the register map, the commands, the counters at two
       widths, and counts and reads at the edge of a snapshot or a change

10.4 System test
----------------

The system test places four receivers at 16 symbols a clock in front of the
decoder at four lanes (``dv/fec/system/README.rst``). ``fec-test-system``
runs the tests in the following table in the simulator.
``fec-test-system-verilator`` runs the same tests in Verilator and is not
part of ``make fec-test``.

.. list-table:: FEC system tests
   :header-rows: 1
   :widths: 24 12 64

   * - Test
     - Seeds
     - Stimulus and check
   * - ``fec_system``
     - 1
     - ``RESTART`` before any lane word, every output word against the pair
       sent and the model's decoding of the pair received
   * - ``fec_system``, unknown start
     - 1
     - As above, with every register of the five blocks started unknown
   * - ``fec_system_events``
     - 2
     - As ``fec_system``, then while aligned markers corrupted within
       ``MARKER.TOLERANCE`` and beyond it, single-lane bursts of 300 to 320
       bits, and a ``RESTART`` while a pair is presented, with the counters
       against the model
   * - ``fec_system_late``
     - 1
     - The marker period taken only at a ``RESTART`` after every lane is in
       confirm on the reset period
   * - ``fec_system_errors``
     - 3
     - Symbol errors on both sides of the correction limit and one lane near
       the top of the skew window
   * - ``fec_system_fast``
     - 4
     - One lane at +200 ppm, which never locks, and no output

10.5 Rules
----------

The rules for errors, resets and requests that meet are listed in the
following table with the tests that fail when the stated outcome is not met.
Every unit bench named here places its requests at exact edges, while the
top-level tests compare with the model, which accepts status and counts
within its guard windows.

.. list-table:: Rules and the tests that check them
   :header-rows: 1

   * - Rule
     - Stated outcome
     - Test that fails otherwise
   * - No marker, or a sync field in data (10)
     - The lane stays in search, or fails confirmation and returns to it
     - ``tb_lock`` ``false_sync``, ``fec_sync_in_data``
   * - Lane numbers duplicated or missing (10)
     - No alignment, ``STATUS.MAP_OK`` low, ``LANE_STATUS`` shows the map
     - ``fec_lane_map``, ``tb_fec_regs`` status reads
   * - Skew above ``SKEW_WORDS``, also by more than a period (10)
     - A skew error for every attempt and no alignment
     - ``fec_skew_over``, ``fec_skew_period``, ``tb_deskew`` skew of
       ``SKEW_WORDS + 1`` and count mismatch (at least 3 or 4 skew errors)
   * - Valid gaps on a lane (10)
     - Absorbed while no FIFO holds ``FIFO_DEPTH`` words from its read pointer
     - ``fec_gaps_long``, ``fec_gaps_dense``, ``tb_deskew`` gaps on each lane
   * - Gaps on one lane until another FIFO is full (10, 5.4)
     - One overflow, one alignment loss, the alignment ends
     - ``fec_overflow``, ``fec_fifo_overflow`` (30 gaps hold, 31 overflow),
       ``tb_deskew`` overflow
   * - The last lane to lock leads the others (10, 5.5)
     - Exactly one skew error, then alignment at the next marker
     - ``tb_deskew`` leading lane locks last, ``fec_late_leader``
   * - A lane leaves locked, or ``RESTART``, during an attempt (10)
     - The attempt is dropped without a skew error
     - ``tb_deskew`` unlock during an attempt, restart during an attempt,
       restart at the first tag, ``fec_attempt_restart`` and
       ``fec_attempt_unlock`` (the drop at its clock), ``fec_stale_tags``
   * - ``UNCORRECTABLE_RUN`` pairs in a row while aligned (10)
     - One alignment loss and an end, and a correctable pair restarts the run
     - ``tb_deskew`` uncorrectable run, ``fec_uncorrectable_run``
   * - A lane that gains or loses bits (10)
     - A slip, the lane returns to search and the alignment ends
     - ``tb_lock`` ``slip``, ``fec_bit_slip``
   * - More than 15 symbol errors in a codeword (10)
     - Uncorrectable, flagged and passed as received
     - ``fec_many_errors``, ``fec_burst``
   * - ``RESTART`` or an end of alignment mid-pair (10)
     - The pair being gathered is discarded, whole pairs leave in full, the
       lanes search
     - ``fec_restart`` (every word of a pair), ``tb_gearbox`` (an end after
       every word index, with and without a word in the same clock),
       ``tb_deskew`` restart and realignment
   * - Datapath reset or ``rst_n`` mid-pair (10, 3)
     - Every pair inside is dropped at once, the pair being presented can end
       short, the counters keep their values through a datapath reset
     - ``fec_dp_reset``, ``fec_rst_n`` (every word of a pair)
   * - A count that lands at the edge of a snapshot (8.3)
     - Not in that snapshot and kept in the counter, and after a ``CLEAR`` in
       the same write it starts the counter
     - ``tb_fec_regs`` counts against a snapshot (one edge before, at and one
       edge after, with and without ``CLEAR``), and its random traffic
   * - A read at the edge of a change (8.3)
     - The value as it stood before the edge of the read
     - ``tb_fec_regs`` reads against a status change (two edges before to one
       edge after)
   * - ``CORRECT`` or ``INDICATE`` against a pair boundary (8.3, 6.2)
     - A write at edge ``E`` applies to pairs whose first word is at ``E + 2``
       or later
     - ``fec_mode_switch`` (pairs that start 1, 2 and 3 edges after a write)
   * - ``RESTART`` and a tag in the same clock (8.3)
     - The tag is dropped and every lane starts in search
     - ``tb_deskew`` restart at the last tag (one clock before, same clock,
       one clock after), restart at the first tag
   * - ``RESTART`` and an end of alignment by a lane in the same clock (8.3)
     - No alignment loss
     - ``tb_deskew`` restart at an unlock and restart at a run end (one clock
       before, same clock, one clock after)
   * - ``RESTART`` and a FIFO overflow in the same clock (8.3, 5.4)
     - No alignment loss, one end
     - ``tb_deskew`` restart at an overflow (one clock before, same clock,
       one clock after)
   * - A lane event's count against a snapshot (7, 9)
     - The count lands at ``A + 6``
     - ``fec_count_edge``
   * - ``DP_RESET`` and ``RESTART`` in one ``CTRL`` write (8.3)
     - The datapath is in reset and the settings are taken at its release
     - ``tb_fec_regs`` datapath reset written with ``RESTART``
