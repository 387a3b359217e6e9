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
them is a fault of the design. The table of section 5 holds 32 of them. Thirty
are on lines drawn at random from the logic lines of each unit, 15 from
control logic and 15 from the datapath, and two control lines were brought
back from an earlier draw (section 3.1). Each names the quickest test that
catches it, which is the unit's own testbench wherever one covers the line and
a 16-symbol top-level test otherwise, or the proof that shows it equivalent.

For each mutant the runner copies ``rtl/`` to ``build/mutants/N/``, finds the
line by its old text, replaces it with the new text, builds the test's bench
from the copy and runs the test. The old text must be found exactly once
within three lines of the line number in the table, or the mutant fails to
apply. A change to the RTL that moves or alters a drawn line is found this
way, and the table is then brought up to date by hand.

2 Units and shares
==================

The RTL is divided into the units of the architecture below. The size of a
unit is its number of candidate lines (section 3), counted on the RTL on which
the lines were drawn.

.. list-table:: Units, sizes and shares
   :header-rows: 1

   * - Unit
     - Files
     - Size
     - Control candidates
     - Datapath candidates
     - Control lines
     - Datapath lines
   * - ``ingress``
     - ``fr_ingress``, ``fr_ingress_trim``, ``fr_ingress_align``
     - 76
     - 31
     - 45
     - 1
     - 1
   * - ``ffe``
     - ``fr_ffe``
     - 86
     - 29
     - 57
     - 1
     - 1
   * - ``dfe``
     - ``fr_dfe``, ``fr_dfe_resolver``
     - 44
     - 11
     - 33
     - 0
     - 1
   * - ``mlse``
     - ``fr_mlse``, ``fr_mlse_block``, ``fr_mlse_acs``, ``fr_mlse_line``
     - 116
     - 34
     - 82
     - 1
     - 1
   * - ``detect``
     - ``fr_detect``, ``fr_word_delay``, ``fr_ram_1r1w``
     - 39
     - 24
     - 15
     - 1
     - 0
   * - ``decode``
     - ``fr_decode``
     - 19
     - 10
     - 9
     - 1
     - 0
   * - ``monitor``
     - ``fr_prbs_check``, ``fr_prbs_sum``, ``fr_counters``
     - 161
     - 75
     - 86
     - 2
     - 1
   * - ``registers``
     - ``fr_regs``, ``fr_regs_file``, ``fr_regs_pkg``
     - 452
     - 194
     - 258
     - 4
     - 5
   * - ``cdr``
     - ``fr_cdr``, ``fr_cdr_detector``, ``fr_cdr_loop``, ``fr_cdr_tracker``
     - 154
     - 68
     - 86
     - 1
     - 2
   * - ``adaptation``
     - ``fr_adapt``
     - 213
     - 102
     - 111
     - 2
     - 2
   * - ``histogram``
     - ``fr_hist``
     - 73
     - 48
     - 25
     - 1
     - 0
   * - ``top``
     - ``fr_top``, ``fr_reset_sync``, ``fr_pkg``, ``fr_delay``
     - 52
     - 25
     - 27
     - 0
     - 1
   * - All
     -
     - 1,485
     - 651
     - 834
     - 15
     - 15

The shared register delay line ``fr_delay`` is placed in the top level with
the other shared pieces, although ``fr_adapt`` also uses it. The RAM wrapper
sits with the detector delay, which is its main user.

The 30 drawn lines are shared among the units in proportion to their sizes by the
largest-remainder method with a floor of one. The quota of a unit is 30 times
its size divided by the size of the whole RTL. Every unit first gets the whole
part of its quota, and a unit whose whole part is zero gets one line. The
lines that are left go one each to the units with the largest fractional
parts, among the units that were not raised to one. A tie goes to the larger
unit and then to the unit listed first in the table.

Each share is then split between the unit's control and datapath pools. The
control quota of a unit is its share times the fraction of its candidates
that are control lines, and the quotas of all units are scaled so that they
add up to 15. Each unit gets the whole part of its scaled quota as control
lines, and the 15 control lines are completed one each by the largest
fractional parts, with the same tie rule. The rest of each share is datapath.
A unit never gets more lines from a pool than the pool holds. Because the
control pool holds only 44% of the candidates, the scaling gives control lines to
small units with many conditions (``detect``, ``decode``, ``histogram``) ahead
of the larger fractional parts of the datapath.

``dv/mutants/draw.sh --shares dv/mutants/units.txt 41504`` prints the sizes
and shares above without drawing.

3 Drawing the lines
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

``make mutant-draw`` runs ``dv/mutants/draw.sh`` with the unit table
``dv/mutants/units.txt`` and the seed 41504. The table names the units of
section 2 and the file list ``rtl/fr_top_128.f``, whose files were every file
of ``rtl/`` when the lines were drawn. The FEC decoder's draw runs the same
script with its own table. For each unit and pool with a nonzero count the
script draws that count of lines with one call of ``shuf`` from the pool's
candidates, listed in file and line order:

.. code-block:: sh

   shuf -n COUNT --random-source=<(openssl enc -aes-256-ctr -md sha256 \
     -pass pass:41504:UNIT:POOL -nosalt < /dev/zero 2> /dev/null)

The random source of each call is an AES stream keyed by the seed, the unit
and the pool. ``shuf`` reads a repeated short pattern such as the output of
``yes 41504`` as nearly constant and then draws almost only from the head of
the list. The draw was made with GNU coreutils 9.7 and OpenSSL 3.5, and other
versions of ``shuf`` may turn the same stream into other lines.

The present draw was made on commit 501e60c, whose ``rtl/`` is that of commit
394a8b4, and its output is kept in ``dv/mutants/draw.txt``. It was committed
before any of its mutants was run, and none of its lines was chosen or
replaced by hand afterwards. The command was then
``dv/mutants/draw.sh 41504``, from the receiver's own script. The present
script, run on a checkout of commit 501e60c with the table above, prints the
same shares and the same 30 lines:

.. code-block:: sh

   dv/mutants/draw.sh dv/mutants/units.txt 41504

``make mutant-draw`` prints the draw again from the present RTL. It gives the
same lines only while the candidates of every unit are unchanged.
The table gives each line's number in the present RTL. Mutant 30 moved from
line 291 to 298 of ``fr_top.sv`` when the clock recovery gained the line code
of each word as a port and the datapath reset gained its hold by its
synchronizer's clear, and the other lines have not moved.

3.1 First draw
--------------

The table was drawn first at commit 80202e7, with the seed 53125 and 15 lines
from each pool of the whole ``rtl/``, before the units had shares. That draw
left two survivors, which were waived by argument and never proved. The
redraw by unit size (commit 5d5cf17) replaced the whole table and dropped both
without a kill or a proof. They are kept as rows 31 and 32 with their first
faults, on the same lines, which still hold the same statements. Row 31 is
proved equivalent (section 4.1) and row 32 is waived (section 6.1).

.. list-table:: Rows brought back from the first draw
   :header-rows: 1

   * - Row
     - First row
     - Line
     - Fault
     - First finding
   * - 31
     - 1
     - ``fr_adapt.sv:421``
     - reset value of ``pending_agc_active`` set to 1
     - survived ``unit/adapt16`` seeds 1 to 3, and an eqy proof of the whole
       module was stopped unfinished
   * - 32
     - 12
     - ``fr_mlse.sv:183``
     - reset value of ``u_square_nrz`` set to 1
     - survived ``unit/mlse16`` seeds 1 to 7 and eight top-level tests

4 Running
=========

A mutant is killed when its test fails within the run limit: a mismatch
against the model or a reference, a failed assertion, or the testbench's own
cycle watchdog. The log must hold the failure (``TEST FAILED``, ``FAIL tb_``,
or Verilator's ``%Error`` or ``%Fatal`` line), and the run must exit nonzero
or end without its pass line, because the counters testbench prints its
``FAIL`` line and still exits 0. A build error, a wall-clock time-out (600 s a run), a crash or a run
that ends without a failed check is not a kill. The target fails on any of
these, on a mutant that survives without a waiver, and on a test that fails
on the unchanged RTL. Every mutant's verdict waits for the run of its test
on the unchanged RTL. The runner starts the proofs first, then the mutants
that need a build (largest first), then the unchanged tests and the simulator
runs, so that no long job is left to run alone at the end. At most two mutants may
carry a waiver, each with its reason in the table. A mutant can instead name
an equivalence proof as its test, ``eqy/NAME`` for ``dv/mutants/eqy/NAME.eqy``
or ``sby/NAME`` for ``dv/mutants/eqy/NAME.sby``. Each reads the unchanged RTL
from ``gold/`` and the copy from ``rtl/``, and every task of the proof must
pass.

Verilator's C++ build takes far longer than a short test, so a mutant's build
starts from a copy of the bench built from the unchanged RTL. The unit
testbenches named in the table are the builds of ``make test`` itself, which
keep their C++ files apart (no output groups) and run without Verilator's DFG
pass for this reason, because that pass numbers its temporaries across the
whole model. The C++ files that the fault left unchanged get the times of the
unchanged build back, so make recompiles only the files that the fault
changed. A fault that removes a signal, or leaves one unread, still changes
the model's root header, which every file includes, and then the whole bench
is compiled again. The top-level mutants run in the simulator, which compiles
the copy at once, and are killed on the testbench's ``TEST FAILED`` line or a
failed RTL assertion. Up to ``JOBS`` builds and runs go side by side, the
largest build first.

``make mutants MUTANT_ARGS=--record`` also writes each verdict into the result
column of the table, and ``MUTANTS=1,2`` runs only the mutants named.

4.1 Equivalence proofs
----------------------

A SymbiYosys proof reads the module from both trees and renames them
``gold`` and ``gate``. Two ways of joining them are used:

* ``miter.ys`` builds a miter that asserts every output equal at every step.
* ``equiv.ys`` builds a lock-step miter. Every signal that has one name in
  both copies is asserted equal at every step, and both copies read it from
  the gold copy, so that they share their state while they agree. This
  still proves the unshared copies equal, because the first step at which a
  signal differs is caught by its own assertion. The signals that the fault
  may change are listed in the proof's ``differ.txt`` and keep a copy each,
  and an output that is read only with its qualifier is compared only while
  the qualifier is set (``qualified.txt``). The comment of such a proof
  names the only reader of that output.

Every input is free at every step, except that the reset is asserted at the
first step. Both copies start from one arbitrary power-up state:
``share_init.py`` constrains every flop without an asynchronous reset to
start equal to its twin in the other copy. Flops with an asynchronous reset
are left out, because at the first step their outputs show their reset
values, and a constraint on them would contradict the fault and pass
vacuously. A memory is mapped to flops first, so that it is paired too.
Logic that both copies share is then merged, and twin flops with the same
input are merged as well. The assertions are joined into one, so that the
proof engine (``abc pdr``, which finds its own invariant) looks for one
invariant of the cone of the fault. A cover task shows that the constraints
leave a run open past the reset. An undecided or timed-out proof is an
error, not a pass. Note that the merge also joins two unreset flops of one
copy that have the same input, which assumes that they power up equal.

.. list-table:: Equivalence proofs of the receiver
   :header-rows: 1

   * - Proof
     - Row
     - Size
     - Run time on one core
   * - ``sby/adapt_agc_active``
     - 31
     - 4 symbols a clock
     - 151 s of processor time

The proofs of the FEC decoder's mutants in ``dv/fec/mutants/eqy`` use the
same scripts. The proof of row 31 runs at 4 symbols a clock, because the
flag and ``pending_valid``, which qualifies it, are single flops at every
size. With ``pending_valid`` reset to 1 instead, the same proof fails with a
counterexample in 19 s.

5 Mutants
=========

The table below lists every mutant of ``dv/mutants/mutants.tsv``, which
``make mutants`` reads. Each is a deliberate test bug, planted only in a copy
of the RTL, with the test that kills it and the result of the last run. Rows
1 to 15, 31 and 32 are control lines and rows 16 to 30 datapath lines. Every
fault built as first written, so none needed a syntax fix. Lines 12, 26 and 27
sit in the clock recovery files.

.. list-table:: Planted faults, each applied to a copy of the RTL only
   :header-rows: 1
   :widths: 3 8 7 14 24 24 14 6

   * - No.
     - Unit
     - Pool
     - Line
     - Old text
     - New text (planted fault)
     - Test
     - Result
   * - 1
     - ``ingress``
     - control
     - ``fr_ingress_align.sv:130``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``unit/slip16:1``
     - killed
   * - 2
     - ``ffe``
     - control
     - ``fr_ffe.sv:283``
     - ``assign fit_mask = {ACC_W{1'b1}} << (SAMPLE_W - 1 + int'(shift));``
     - ``assign fit_mask = {ACC_W{1'b1}} << (SAMPLE_W + int'(shift));``
     - ``tb16/tb_ffe_saturation:1``
     - killed
   * - 3
     - ``mlse``
     - control
     - ``fr_mlse_line.sv:27``
     - ``stage <= '0;``
     - ``stage <= '1;``
     - ``unit/mlse16:1``
     - waived (section 6.1)
   * - 4
     - ``detect``
     - control
     - ``fr_ram_1r1w.sv:85``
     - ``assign bank_read[bank]  = read_enable && read_bank == BANK_W'(bank);``
     - ``assign bank_read[bank]  = read_enable && write_bank == BANK_W'(bank);``
     - ``unit/hist16:1``
     - killed
   * - 5
     - ``decode``
     - control
     - ``fr_decode.sv:39``
     - ``assign mode = in_cfg.mode;``
     - ``assign mode = out_mode;``
     - ``tb16/tb_mode_switch:1``
     - killed
   * - 6
     - ``monitor``
     - control
     - ``fr_counters.sv:152``
     - ``live_slip_backward <= next_slip_backward;``
     - ``live_slip_backward <= next_slip_forward;``
     - ``unit/counters:1``
     - killed
   * - 7
     - ``monitor``
     - control
     - ``fr_counters.sv:166``
     - ``prbs_reseed   <= '0;``
     - ``prbs_reseed   <= '1;``
     - ``unit/counters:1``
     - killed
   * - 8
     - ``registers``
     - control
     - ``fr_regs.sv:264``
     - ``CNT_CTRL_OFFSET:    read_value = '0;``
     - ``CNT_CTRL_OFFSET:    read_value = prbs_ctrl_value;``
     - ``tb16/tb_registers:1``
     - killed
   * - 9
     - ``registers``
     - control
     - ``fr_regs_file.sv:280``
     - ``if (written.mlse && !adapt_en.a) begin``
     - ``if (written.mlse) begin``
     - ``tb16/tb_adapt_apply_mlse:1``
     - killed
   * - 10
     - ``registers``
     - control
     - ``fr_regs.sv:240``
     - ``PARAM_OFFSET: begin``
     - ``STATUS_OFFSET: begin``
     - ``tb16/tb_registers:1``
     - killed
   * - 11
     - ``registers``
     - control
     - ``fr_regs.sv:315``
     - ``ADAPT_CTRL_OFFSET:  read_value = adapt_ctrl_value;``
     - ``ADAPT_CTRL_OFFSET:  read_value = adapt_step_value;``
     - ``tb16/tb_registers:1``
     - killed
   * - 12
     - ``cdr``
     - control
     - ``fr_cdr_tracker.sv:105``
     - ``assign slip_backward = accepting && tap[tap_select][0];``
     - ``assign slip_backward = accepting && tap[tap_select][1];``
     - ``tb16/tb_wrap_full_scale:1``
     - killed
   * - 13
     - ``adaptation``
     - control
     - ``fr_adapt.sv:604``
     - ``end else if (out_mask.h1) begin``
     - ``end else if (out_mask.a) begin``
     - ``unit/adapt16:1``
     - killed
   * - 14
     - ``adaptation``
     - control
     - ``fr_adapt.sv:428``
     - ``pending_tap        <= signed_tap;``
     - ``pending_tap        <= tap_direction_next;``
     - ``unit/adapt16:1``
     - killed
   * - 15
     - ``histogram``
     - control
     - ``fr_hist.sv:107``
     - ``assign clear_write_address = clear_start ? '0 : clear_address;``
     - ``assign clear_write_address = clear_start ? '0 : clear_address - 1'b1;``
     - ``unit/hist16:1``
     - killed
   * - 16
     - ``ingress``
     - datapath
     - ``fr_ingress_trim.sv:79``
     - ``compress.sum_row   = first ^ second ^ third;``
     - ``compress.sum_row   = first ^ second;``
     - ``tb16/tb_trim_extremes:1``
     - killed
   * - 17
     - ``ffe``
     - datapath
     - ``fr_ffe.sv:352``
     - ``out_data <= sample_next;``
     - ``out_data <= in_data;``
     - ``tb16/tb_smoke:1``
     - killed
   * - 18
     - ``dfe``
     - datapath
     - ``fr_dfe.sv:85``
     - ``sample = threshold_t'($signed(in_data[symbol]));``
     - ``sample = threshold_t'(in_data[symbol]);``
     - ``unit/dfe``
     - killed
   * - 19
     - ``mlse``
     - datapath
     - ``fr_mlse_acs.sv:40``
     - ``square_of = table_in[from][to-HALF_STATES];``
     - ``square_of = table_in[MLSE_STATES-1-from][to-HALF_STATES];``
     - ``unit/mlse16:1``
     - killed
   * - 20
     - ``monitor``
     - datapath
     - ``fr_counters.sv:125``
     - ``next_ffe_sat       = add_count(live_ffe_sat, count_inc.ffe_sat);``
     - ``next_ffe_sat       = add_count(live_prbs_err, count_inc.ffe_sat);``
     - ``unit/counters:1``
     - killed
   * - 21
     - ``registers``
     - datapath
     - ``fr_regs_pkg.sv:254``
     - ``marks.agc        = write_enable.agc;``
     - ``marks.agc        = write_enable.trim;``
     - ``tb16/tb_adapt_apply:1``
     - killed
   * - 22
     - ``registers``
     - datapath
     - ``fr_regs_pkg.sv:261``
     - ``marks.mlse       = write_enable.mlse;``
     - ``marks.mlse       = write_enable.thresh;``
     - ``tb16/tb_adapt_apply_mlse:1``
     - killed
   * - 23
     - ``registers``
     - datapath
     - ``fr_regs.sv:130``
     - ``trim_value[g][TRIM_GAIN_LSB+:GAIN_W] = shadow.trim_gain[g];``
     - ``trim_value[g][TRIM_OFFSET_LSB+:GAIN_W] = shadow.trim_gain[g];``
     - ``tb16/tb_registers:1``
     - killed
   * - 24
     - ``registers``
     - datapath
     - ``fr_regs_pkg.sv:221``
     - ``return merged;``
     - ``return written;``
     - ``tb16/tb_reg_strobes:1``
     - killed
   * - 25
     - ``registers``
     - datapath
     - ``fr_regs_pkg.sv:241``
     - ``value = '0;``
     - ``value = '1;``
     - ``tb16/tb_registers:1``
     - killed
   * - 26
     - ``cdr``
     - datapath
     - ``fr_cdr_loop.sv:68``
     - ``assign exit_sign = (closed_run == '0) ? word_negative : exit_negative;``
     - ``assign exit_sign = (closed_run == '0) ? exit_negative : word_negative;``
     - ``tb16/tb_random_cdr:1``
     - killed
   * - 27
     - ``cdr``
     - datapath
     - ``fr_cdr_loop.sv:141``
     - ``vote_bits = freq_sum_t'(fd_step);``
     - ``vote_bits = ~freq_sum_t'(fd_step);``
     - ``tb16/tb_close_words:1``
     - killed
   * - 28
     - ``adaptation``
     - datapath
     - ``fr_adapt.sv:385``
     - ``signed_tap        <= tap_direction_next;``
     - ``signed_tap        <= {tap_direction_next[FFE_TAPS-2:0], tap_direction_next[FFE_TAPS-1]};``
     - ``unit/adapt16:1``
     - killed
   * - 29
     - ``adaptation``
     - datapath
     - ``fr_adapt.sv:489``
     - ``h1_next = step_signed(h1_acc, pending_h1, h1_increment);``
     - ``h1_next = step_signed(h1_acc, pending_h1, a_increment);``
     - ``unit/adapt16:1``
     - killed
   * - 30
     - ``top``
     - datapath
     - ``fr_top.sv:298``
     - ``adapt_live.mlse_a   = cfg.dp.mlse_a;``
     - ``adapt_live.mlse_a   = cfg.dp.dfe_h1;``
     - ``tb16/tb_adapt_apply_mlse:1``
     - killed
   * - 31
     - ``adaptation``
     - control
     - ``fr_adapt.sv:421``
     - ``pending_agc_active <= 1'b0;``
     - ``pending_agc_active <= 1'b1;``
     - ``sby/adapt_agc_active``
     - equivalent
   * - 32
     - ``mlse``
     - control
     - ``fr_mlse.sv:183``
     - ``u_square_nrz <= 1'b0;``
     - ``u_square_nrz <= 1'b1;``
     - ``unit/mlse16:1``
     - waived (section 6.1)

6 Survivors
===========

The first run named for each mutant a test chosen before any result. Seven
mutants were not killed by it, and three more were reported as errors because
the counters testbench exits 0 on failure. No line was redrawn, no fault was
changed and the RTL was not touched. The table below gives what was done for
each.

.. list-table:: Mutants not killed by their first test
   :header-rows: 1
   :widths: 6 22 44 28

   * - No.
     - First test
     - Finding
     - Outcome
   * - 3
     - ``unit/mlse16:1``
     - The reset value of the sample line reaches only the starting metrics
       of block 0 in the first word after reset (section 6.1 below).
     - waived
   * - 4
     - ``unit/hist16:1``
     - Every RAM of the design fits one macro in depth, so the bank select
       of the RAM wrapper is never built.
     - new check in ``tb_hist``
   * - 6, 7, 20
     - ``unit/counters:1``
     - Each run printed ``FAIL tb_counters`` and exited 0, which the runner
       did not take as a kill.
     - runner reads the verdict line
   * - 9
     - ``tb16/tb_adapt_apply:1``
     - ``tb_adapt_apply`` never enables the adaptation of ``a``. Under
       traffic an update lands at nearly every edge and sets ``a`` after the
       APPLY anyway, so a first version of the new test that applied under
       traffic only did not kill it either.
     - new test ``tb_adapt_apply_mlse``
   * - 21
     - ``tb16/tb_apply_static:1``
     - The fault marks ``AGC`` as written only when ``TRIM`` group 0 is
       written, and no APPLY of the test tells the two apart.
     - killed by ``tb_adapt_apply:1``
   * - 22
     - ``tb16/tb_apply_static:1``
     - The fault marks ``MLSE`` as written only when ``THRESH`` is written,
       and no APPLY of the test tells the two apart.
     - killed by ``tb_adapt_apply_mlse:1``
   * - 27
     - ``tb16/tb_lock_plus:1``
     - The fault changes only an up vote, and neither that run nor
       ``tb_freq_saturation:2`` shows its effect.
     - killed by ``tb_close_words:1``
   * - 30
     - ``tb16/tb_adapt_disable:1``
     - The fault makes the accumulator of ``a`` follow ``h1`` while ``a`` is
       disabled, and the test never shows ``a`` adapting from that start.
     - killed by ``tb_adapt_apply_mlse:1``
   * - 31
     - ``unit/adapt16:1``
     - The flag is read only while ``pending_valid`` is set, and that flop
       leaves the same reset at the edge at which the flag loads.
     - proved equivalent (section 4.1)
   * - 32
     - ``unit/mlse16:1``
     - The reset value stands for the line code of the word two words
       before the first word after reset (section 6.1 below).
     - waived

6.1 Waivers
-----------

Mutant 3 sets the reset value of the MLSE sample line to all ones. Only the
first block of the first word after ``rst_n`` reads a sample from before
that word, the one ahead of its warm-up, and it enters only the starting
metrics of that block. The first step of the block uses the setting of the
word before, which the reset capture stage gives as ``a = 0``. With ``a = 0``
the branch metric of a step does not depend on the state it comes from, so
every state takes the same predecessor, the starting metrics leave only a
common offset after the first step, and no decision changes. A run of
``unit/mlse16:1`` with a segment of ties placed straight after a reset also
passed with the fault, and that segment was not kept. A sequential proof of
``fr_mlse`` was not tried, because the fault lives in a register that holds
it for several words.

Mutant 32 sets the reset value of ``u_square_nrz`` to NRZ. At the first valid
word after ``rst_n`` that value enters the settings line as the line code of
the word two words before the first word. The only step of a real word that
reads it is step 0 of block 0 of the first word, as the line code of the
observation before it, which limits the predecessors of that step to the
outer states. The starting metrics of that step are equal for every state,
because the sample line before the first word holds its reset value 0, and
the step runs at the reset setting ``a = 0``, so every candidate of a target
has the same metric and the narrower set leaves the metrics unchanged. The
selects of step 0 belong to the warm-up and never reach a decision. The
words before the first word also read it, but the detector delay never marks
them valid. A proof of ``fr_mlse`` at its smallest size of 16 symbols was not
tried, because the fault reaches every step of a block and the two copies
differ in every metric register while the value is in the line.

6.2 New tests
-------------

Two checks were added, and both run in ``make test``:

* ``tb_hist`` builds a second RAM wrapper of 256 words, two macros deep,
  fills it, and then reads and writes both banks at random for 2,000 clocks
  against a reference array. It kills mutant 4 and passes on the unchanged
  RTL at 16 symbols (seeds 1 and 2) and in the simulator at 16 and 128
  symbols.
* ``tb_adapt_apply_mlse`` (top level, MLSE mode, ``H1_EN`` and ``A_EN`` set)
  writes a far ``MLSE`` shadow and applies it four times under traffic and
  once in datapath reset, where ``a`` must not move, and then applies a
  written ``a`` with ``A_EN`` cleared, which must land. It kills mutants 9,
  22 and 30 and passes on seeds 1 and 2 at 16 symbols.

7 Results
=========

Before rows 31 and 32 were added, ``make mutants JOBS=8`` passed on the RTL
of commit 394a8b4 with 29 mutants killed, none proved equivalent, 1 waived
and none failed, and
gave the same counts in the clean-clone CI run of commit a636172, after the
clock recovery gained the line code of each word.
Every unit's share runs in CI, because the tests of every unit pass, so no
share is still to come. The table below gives the kills of each test.

With rows 31 and 32 the table holds 32 mutants. ``make mutants JOBS=2`` on
two cores passed on the whole table with 29 mutants killed, 1 proved
equivalent, 2 waived and none failed, in 772 s of mutant runs and 12 min 52 s
in all, while the load average of the machine was near 8. The kills of each
test are those of the table below. Rows 3 and 32 survived ``unit/mlse16:1``
(83 s and 76 s), and the proof of row 31 took 264 s of wall time.

.. list-table:: Kills per test
   :header-rows: 1

   * - Test
     - Mutants killed
   * - ``tb16/tb_adapt_apply:1``
     - 1
   * - ``tb16/tb_adapt_apply_mlse:1``
     - 3
   * - ``tb16/tb_close_words:1``
     - 1
   * - ``tb16/tb_ffe_saturation:1``
     - 1
   * - ``tb16/tb_mode_switch:1``
     - 1
   * - ``tb16/tb_random_cdr:1``
     - 1
   * - ``tb16/tb_reg_strobes:1``
     - 1
   * - ``tb16/tb_registers:1``
     - 5
   * - ``tb16/tb_smoke:1``
     - 1
   * - ``tb16/tb_trim_extremes:1``
     - 1
   * - ``tb16/tb_wrap_full_scale:1``
     - 1
   * - ``unit/adapt16:1``
     - 4
   * - ``unit/counters:1``
     - 3
   * - ``unit/dfe``
     - 1
   * - ``unit/hist16:1``
     - 2
   * - ``unit/mlse16:1``
     - 1
   * - ``unit/slip16:1``
     - 1

The run times below were measured with ``/usr/bin/time`` on the shared
8-core machine while other builds ran, so they are longer than on an idle
machine. The 2-job run was the first run of the table, before the new tests,
with its first choice of tests and with coverage still in the mutant builds.

.. list-table:: Run time of make mutants
   :header-rows: 1

   * - Jobs
     - Load average during the run
     - Wall time
     - Processor time (user and system)
   * - 8
     - 15 to 25
     - 1,377 s
     - 2,573 s
   * - 2
     - 15 to 25
     - 3,230 s
     - 3,920 s
   * - 8
     - About 8, from the CI run alone
     - 473 s
     - Not measured apart from the CI run

Most of the processor time goes to the full build of the top-level bench and
to the mutants whose fault changes the shared header, which compile most of
the bench again. The 8-job run under load had 1.9 cores on average and
missed the aim of about 6 minutes. In the CI run on an otherwise idle
machine the target took 473 s, still above that aim, because the full
build of the top-level bench and the mutants that compile most of it again
(mutants 5, 10, 11, 16, 17 and 23, which compile 76 files each, 116 to
263 s) form its critical path.
