.. ============================================================================
.. mutants.rst
.. Planted RTL faults and the tests that catch them
.. ============================================================================

=============
Mutation test
=============

1 Method
========

``make mutants`` measures whether the tests catch real faults in the RTL.
Each mutant is a one-line fault planted on purpose in a copy of ``rtl/``,
never in the source tree. The mutants are deliberate test bugs and none of
them is a fault of the design. The table of section 4 holds 30 of them, drawn
at random from the logic lines of ``rtl/*.sv``, 15 from control logic and 15
from the datapath. Each names the quickest test that catches it, which is a
unit testbench wherever one covers the line and a 16-symbol top-level test
otherwise.

For each mutant the runner copies ``rtl/`` to ``build/mutants/N/``, finds the
line by its old text, replaces it with the new text, builds the test's bench
from the copy and runs the test. The old text must be found exactly once
within three lines of the line number in the table, or the mutant fails to
apply. A change to the RTL that moves or alters a drawn line is found this
way, and the table is then brought up to date by hand.

2 Drawing the lines
===================

``dv/mutants/candidates.py`` lists the candidate lines of every file in
``rtl/``. A candidate is a line outside the assertion section
(```ifndef SYNTHESIS``) that begins one of these statements:

* a continuous assignment (``assign``) or a procedural assignment
  (``=``, ``<=``, ``|=``, ``&=``, ``^=``, ``+=``, ``-=``), or a ``return``
* a condition (``if`` or ``else if``) or a ``case`` selector
* a case item

Comments, declarations (with or without an initial value), port and
parameter connections, loop headers and the conditions of generate blocks
are never candidates. Continuation lines of a statement are not candidates
either, so a statement is drawn by its first line.

A candidate is placed in the control pool when it is a condition, a case
selector or a case item, when it sits in the reset branch of a flop, or when
the name that it assigns contains one of these words: ``valid``, ``enable``,
``ready``, ``mask``, ``state``, ``pending``, ``running``, ``busy``,
``lock``, ``gear``, ``count``, ``slot``, ``select``, ``address``, ``bank``,
``hit``, ``request``, ``reset``, ``rst``, ``clear``, ``start``, ``apply``,
``slip``, ``event``, ``accept`` and ``mode``. Every other candidate is in the
datapath pool.

``make mutant-draw`` (``dv/mutants/draw.sh``) draws 15 lines from each pool:

.. code-block:: sh

   shuf -n 15 --random-source=<(openssl enc -aes-256-ctr -md sha256 \
     -pass pass:53125 -nosalt < /dev/zero 2> /dev/null)

The seed is 53125. The random source is a stream seeded from it, because
``shuf`` reads a repeated short pattern such as the output of ``yes 53125``
as nearly constant and then draws almost only from the head of the list. The
lines of the table come from one draw, made on the RTL of commit 109f5b6, and
none was chosen or replaced by hand afterwards. Later changes to the clock
recovery, the registers and the assertion sections moved eleven of the drawn
lines but altered none of them, so each row follows its line to the present
RTL by its text, and a draw on today's RTL would give other lines.

3 Running
=========

A mutant is killed when its test fails within the run limit: a mismatch
against the model or a reference, a failed assertion, or the testbench's own
cycle watchdog. The log must hold the failure (``TEST FAILED``, ``FAIL tb_``,
or Verilator's ``%Error`` or ``%Fatal`` line). A build error, a wall-clock
time-out (600 s a run), a crash or a run that ends without a failed check is
not a kill. The target fails on any of these, on a mutant that survives
without a waiver, and on a test that fails on the unchanged RTL, which is
built and run first. At most two mutants may carry a waiver, each with its
reason in the table. A mutant can instead name an equivalence proof as its
test (``eqy/NAME`` for ``dv/mutants/eqy/NAME.eqy``), which reads the
unchanged RTL from ``gold/`` and the copy from ``rtl/`` and must pass.

Verilator's C++ build takes far longer than a short test, so each bench is
built in full once from the unchanged RTL, and a mutant's build starts from a
copy of it. The C++ files that the fault left unchanged get the times of the
unchanged build back, so make recompiles only the few files that the fault
changed. For this the files are kept apart (no output groups), and Verilator's
DFG pass is off, because it numbers its temporaries across the whole model and
one changed line would otherwise rename them in the header that every file
includes. The C++ is compiled at ``-O0``. Up to ``JOBS`` builds and runs go
side by side, the top-level bench first because its build is the longest.

The build options were chosen from the measurements below of the 16-symbol
top-level bench on the shared 8-core machine under a load of about 25. The
full builds ran on one core, and the mutant figures are the time of each
mutant with two jobs, from the copy to the end of its test.

.. list-table:: Build of the 16-symbol top-level bench
   :header-rows: 1

   * - Build
     - Time
   * - Full build, ``-Os`` (the default), one output group
     - 299 s
   * - Full build, ``-O0``, one output group
     - 187 s
   * - Mutant build from the unchanged build, DFG pass on
     - 26 to 72 s for 11 of 15 mutants, 294 to 368 s for the 4 whose fault
       renamed the temporaries
   * - Mutant build from the unchanged build, DFG pass off
     - 26 to 63 s for all 15, 1 to 7 files recompiled

A test of ``tb_smoke`` runs for 1.0 s at ``-O0`` against 0.3 s at ``-Os``,
which is small beside the build.

4 Mutants
=========

The table below lists every mutant of ``dv/mutants/mutants.tsv``, which
``make mutants`` reads. Each is a deliberate fault, planted only in a copy of
the RTL, with the test that kills it and the result of the last run.

.. list-table:: Planted faults, each applied to a copy of the RTL only
   :header-rows: 1
   :widths: 3 7 16 26 26 14 8

   * - No.
     - Pool
     - Line
     - Old text
     - New text (planted fault)
     - Test
     - Result
   * - 1
     - control
     - ``fr_adapt.sv:421``
     - ``pending_agc_active <= 1'b0;``
     - ``pending_agc_active <= 1'b1;``
     - ``unit/adapt16:1``
     - waived (section 5)
   * - 2
     - control
     - ``fr_adapt.sv:583``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``unit/adapt16:1``
     - killed
   * - 3
     - control
     - ``fr_cdr_tracker.sv:100``
     - ``accepting <= 1'b1;``
     - ``accepting <= 1'b0;``
     - ``tb16/tb_wrap_full_scale:1``
     - killed
   * - 4
     - control
     - ``fr_adapt.sv:549``
     - ``if (pending_nrz) begin``
     - ``if (!pending_nrz) begin``
     - ``unit/adapt16:1``
     - killed
   * - 5
     - control
     - ``fr_regs_pkg.sv:268``
     - ``enable.a     = value[ADAPT_A_EN_BIT];``
     - ``enable.a     = value[ADAPT_H1_EN_BIT];``
     - ``tb16/tb_adapt_disable:1``
     - killed
   * - 6
     - control
     - ``fr_ffe.sv:339``
     - ``sat_count_next += BIT_COUNT_W'(sat_flags[slot]);``
     - ``sat_count_next |= BIT_COUNT_W'(sat_flags[slot]);``
     - ``tb16/tb_ffe_saturation:1``
     - killed
   * - 7
     - control
     - ``fr_adapt.sv:615``
     - ``if (!enable.level) begin``
     - ``if (enable.level) begin``
     - ``unit/adapt16:1``
     - killed
   * - 8
     - control
     - ``fr_counters.sv:137``
     - ``live_words         <= '0;``
     - ``live_words         <= '1;``
     - ``tb16/tb_counters:1``
     - killed
   * - 9
     - control
     - ``fr_cdr_detector.sv:112``
     - ``stage1_valid <= in_valid;``
     - ``stage1_valid <= 1'b1;``
     - ``tb16/tb_bubbles:1``
     - killed
   * - 10
     - control
     - ``fr_cdr_detector.sv:202``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``tb16/tb_loop_latency:1``
     - killed
   * - 11
     - control
     - ``fr_ingress_align.sv:147``
     - ``out_valid         <= 1'b0;``
     - ``out_valid         <= 1'b1;``
     - ``unit/slip16:1``
     - killed
   * - 12
     - control
     - ``fr_mlse.sv:183``
     - ``u_square_nrz <= 1'b0;``
     - ``u_square_nrz <= 1'b1;``
     - ``unit/mlse16:1``
     - waived (section 5)
   * - 13
     - control
     - ``fr_regs.sv:270``
     - ``CNT_FFE_SAT_OFFSET: begin``
     - ``CNT_PRBS_ERR_OFFSET: begin``
     - ``tb16/tb_registers:1``
     - killed
   * - 14
     - control
     - ``fr_regs_file.sv:123``
     - ``cdr_ki          <= SHIFT_W'(KI_RESET);``
     - ``cdr_ki          <= SHIFT_W'(KI_RESET + 1);``
     - ``tb16/tb_registers:1``
     - killed
   * - 15
     - control
     - ``fr_regs_file.sv:128``
     - ``cdr_close_words <= CLOSE_WORDS_W'(CLOSE_WORDS_RESET);``
     - ``cdr_close_words <= CLOSE_WORDS_W'(CLOSE_WORDS_RESET - 1);``
     - ``tb16/tb_registers:1``
     - killed
   * - 16
     - datapath
     - ``fr_cdr_loop.sv:231``
     - ``assign freq_signed = $signed(freq);``
     - ``assign freq_signed = $signed(freq) >>> 1;``
     - ``tb16/tb_random_cdr:1``
     - killed
   * - 17
     - datapath
     - ``fr_ffe.sv:291``
     - ``pair                = pair_t'(compress(rows, EARLY_LEVELS, TREE_LEVELS));``
     - ``pair                = pair_t'(compress(rows, EARLY_LEVELS, TREE_LEVELS - 1));``
     - ``tb16/tb_smoke:1``
     - killed
   * - 18
     - datapath
     - ``fr_adapt.sv:389``
     - ``signed_residual   <= residual_t'(picked_y) - residual_t'(level_of(picked_decision));``
     - ``signed_residual   <= residual_t'(picked_y) + residual_t'(level_of(picked_decision));``
     - ``unit/adapt16:1``
     - killed
   * - 19
     - datapath
     - ``fr_adapt.sv:560``
     - ``assign out_update = update;``
     - ``assign out_update = !update;``
     - ``unit/adapt16:1``
     - killed
   * - 20
     - datapath
     - ``fr_regs.sv:130``
     - ``trim_value[g][TRIM_OFFSET_LSB+:SAMPLE_W] = shadow.trim_offset[g];``
     - ``trim_value[g][TRIM_OFFSET_LSB+:SAMPLE_W] = shadow.trim_offset[0];``
     - ``tb16/tb_registers:1``
     - killed
   * - 21
     - datapath
     - ``fr_dfe.sv:90``
     - ``symbol_map[symbol][state] = decision_t'(above[0]) + decision_t'(above[1]) +``
     - ``symbol_map[symbol][state] = decision_t'(above[0]) + decision_t'(above[0]) +``
     - ``unit/dfe``
     - killed
   * - 22
     - datapath
     - ``fr_adapt.sv:529``
     - ``level_moved = whole_step(level_acc[pending_decision], level_direction, level_increment, 1'b1);``
     - ``level_moved = whole_step(level_acc[pending_decision], level_direction, level_increment, 1'b0);``
     - ``unit/adapt16:1``
     - killed
   * - 23
     - datapath
     - ``fr_hist.sv:228``
     - ``updated_word = current_word;``
     - ``updated_word = '0;``
     - ``unit/hist16:1``
     - killed
   * - 24
     - datapath
     - ``fr_cdr_detector.sv:145``
     - ``assign second = g_level[level-1].operand[3*adder+1];``
     - ``assign second = g_level[level-1].operand[3*adder];``
     - ``tb16/tb_random_cdr:1``
     - killed
   * - 25
     - datapath
     - ``fr_adapt.sv:525``
     - ``tap_moved[tap] = whole_step(tap_acc[tap], pending_tap[tap], tap_increment, 1'b1);``
     - ``tap_moved[tap] = whole_step(tap_acc[tap], pending_tap[0], tap_increment, 1'b1);``
     - ``unit/adapt16:1``
     - killed
   * - 26
     - datapath
     - ``fr_cdr_detector.sv:59``
     - ``single = term_t'(z);``
     - ``single = term_t'(z) >>> 1;``
     - ``tb16/tb_random_cdr:1``
     - killed
   * - 27
     - datapath
     - ``fr_cdr_loop.sv:260``
     - ``freq <= '0;``
     - ``freq <= freq;``
     - ``tb16/tb_manual_steps:1``
     - killed
   * - 28
     - datapath
     - ``fr_regs.sv:140``
     - ``ffe_ctrl_value[FFE_SHIFT_LSB+:FFE_SHIFT_W] = shadow.ffe_shift;``
     - ``ffe_ctrl_value[FFE_SHIFT_LSB+:FFE_SHIFT_W] = shadow.ffe_cursor;``
     - ``tb16/tb_registers:1``
     - killed
   * - 29
     - datapath
     - ``fr_regs.sv:295``
     - ``read_only  = 1'b1;``
     - ``read_only  = 1'b0;``
     - ``tb16/tb_apb_errors:1``
     - killed
   * - 30
     - datapath
     - ``fr_regs_file.sv:299``
     - ``active_next.ffe_tap[k] = adapt_value.ffe_tap[k];``
     - ``active_next.ffe_tap[k] = adapt_value.ffe_tap[0];``
     - ``tb16/tb_adapt_apply:1``
     - killed

5 Survivors
===========

Two mutants survived every test that was tried, and both are waived. Each
changes only the reset value of a flop whose reset value is never read.

* Mutant 1 sets the reset value of ``pending_agc_active`` in ``fr_adapt``. The
  flop is read only while ``update`` is high, which needs ``pending_valid``,
  and ``pending_valid`` leaves the same reset at the edge at which this flop
  loads its first value. ``unit/adapt16`` with seeds 1 to 3 passed.
* Mutant 12 sets the reset value of ``u_square_nrz`` in ``fr_mlse``. The value
  that the flop holds at the first word after reset becomes the setting of the
  word before it, which no real word reads, because only the sample line is
  read two words back. ``unit/mlse16`` with seeds 1 to 7 and the top-level
  tests ``tb_mlse_nrz``, ``tb_mlse_pam4``, ``tb_mode_switch``,
  ``tb_mlse_ties``, ``tb_mlse_apply``, ``tb_mlse_bubbles``, ``tb_random`` and
  ``tb_random_reset`` passed.

Neither is proved equivalent. An eqy proof of mutant 1, with ``async2sync``
in both designs and the ``sby`` strategy, had proved 272 of the 629
partitions of ``fr_adapt`` after about 13 minutes and was stopped. Note that eqy's
``sat`` strategy reported a changed reset value of a flop in
``fr_cdr_tracker`` as equivalent, with and without ``async2sync``, where the
``sby`` strategy found the two unequal, so a proof of a reset-value mutant
must use the ``sby`` strategy.

6 Results
=========

``make mutants JOBS=8`` passed on the RTL of this release with 28 mutants
killed and 2 waived. The table below gives the kills of each test.

.. list-table:: Kills per test
   :header-rows: 1

   * - Test
     - Mutants killed
   * - ``unit/adapt16:1``
     - 7
   * - ``unit/dfe``
     - 1
   * - ``unit/hist16:1``
     - 1
   * - ``unit/slip16:1``
     - 1
   * - ``tb16/tb_registers:1``
     - 5
   * - ``tb16/tb_random_cdr:1``
     - 3
   * - ``tb16/tb_adapt_apply:1``, ``tb_adapt_disable:1``, ``tb_apb_errors:1``,
       ``tb_bubbles:1``, ``tb_counters:1``, ``tb_ffe_saturation:1``,
       ``tb_loop_latency:1``, ``tb_manual_steps:1``, ``tb_smoke:1`` and
       ``tb_wrap_full_scale:1``
     - 1 each

The run times below were measured on the shared 8-core machine while other
builds ran, so they are longer than on an idle machine.

.. list-table:: Run time of make mutants
   :header-rows: 1

   * - Jobs
     - Load average during the run
     - Wall time
     - Processor time
   * - 8
     - 37 to 77
     - 566 s
     - 1,035 s
   * - 2
     - 20 to 50
     - 834 s
     - 947 s

The 2-job run had the same 30 mutants before the two waivers were entered.
The processor time is nearly the same at both settings, so on an idle
machine a run should take about its processor time divided by the jobs, with
the full build of the top-level bench (127 s on two threads) at its start.
That gives about 4 minutes at 8 jobs and 9 to 10 minutes at 2 jobs, which
has not been measured.
