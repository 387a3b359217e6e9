.. ============================================================================
.. fec_mutants.rst
.. Planted FEC decoder faults and the tests that catch them
.. ============================================================================

=========================
FEC decoder mutation test
=========================

1 Method
========

``make fec-mutants`` measures whether the FEC tests catch real faults in the
FEC RTL. Each mutant is a one-line fault planted on purpose in a copy of
``rtl/``, never in the source tree. The mutants are deliberate test bugs and
none of them is a fault of the design. The table of section 5 holds 30 of
them, on lines drawn at random from the FEC files, 15 from control logic and
15 from the datapath. Each names the quickest single test of the unit
testbench that runs its line and catches the fault, or an equivalence proof.

The runner is the receiver's (Mutation test, section 4), given the FEC table
(``dv/fec/mutants/mutants.tsv``) and a table of the FEC benches
(``dv/fec/mutants/benches.tsv``). A row of the bench table matches a test
label and gives the bench, the pass line and the run arguments. Every FEC
mutant test runs in the simulator, which compiles the copy and runs the test
in one step, in four states as in the simulator runs of ``make fec-test``.
The receiver's other path, which copies a Verilator bench of ``make
fec-test`` into the copy and compiles again only the C++ files that the
fault changed, was tried on the FEC benches first. It took 46 to 196 s a
mutant, because each FEC bench holds its RTL in a few large C++ files, where
the simulator took 1 to 32 s.

2 Units and shares
==================

The FEC files of the four-lane list (``rtl/fr_fec_top_4.f``) are divided
into the units of the following table. The shared wrappers
(``fr_ram_1r1w``, ``fr_reset_sync``) and the receiver's package belong to the
receiver's draw and are left out. The size of a unit is its number of
candidate lines (section 3), counted on the RTL on which the lines were
drawn.

.. list-table:: Units, sizes and shares
   :header-rows: 1

   * - Unit
     - Files
     - Size
     - Control candidates
     - Datapath candidates
     - Control lines
     - Datapath lines
   * - ``lock``
     - ``fr_fec_lock``
     - 202
     - 120
     - 82
     - 4
     - 3
   * - ``deskew``
     - ``fr_fec_deskew``, ``fr_fec_deskew_core``, ``fr_fec_deskew_fifo``, ``fr_fec_deskew_shift``, ``fr_fec_align_ctrl``
     - 154
     - 98
     - 56
     - 3
     - 2
   * - ``gearbox``
     - ``fr_fec_gearbox``
     - 66
     - 41
     - 25
     - 1
     - 1
   * - ``syndrome``
     - ``fr_fec_syndrome``
     - 31
     - 24
     - 7
     - 1
     - 0
   * - ``kes``
     - ``fr_fec_kes``, ``fr_fec_kes_engine``
     - 60
     - 35
     - 25
     - 1
     - 1
   * - ``chien``
     - ``fr_fec_chien``
     - 85
     - 32
     - 53
     - 1
     - 2
   * - ``correct``
     - ``fr_fec_correct``
     - 103
     - 87
     - 16
     - 2
     - 1
   * - ``registers``
     - ``fr_fec_regs``, ``fr_fec_regs_file``, ``fr_fec_regs_pkg``, ``fr_fec_counters``
     - 182
     - 88
     - 94
     - 2
     - 4
   * - ``top``
     - ``fr_fec_top``, ``fr_fec_pkg``
     - 23
     - 9
     - 14
     - 0
     - 1

The lines are shared by the receiver's rule (Mutation test, section 2). Each
unit gets the whole part of its quota of 30, with a floor of one, and the
lines left go to the largest fractional parts. The control lines of each
share are then scaled so that they add up to 15. The top level has a
control quota below the others' remainders, so its one line is datapath.
``dv/mutants/draw.sh --shares dv/fec/mutants/units.txt 544514`` prints the
sizes and shares without drawing.

3 Drawing the lines
===================

The receiver's script ``dv/mutants/draw.sh`` draws the lines with the unit
table ``dv/fec/mutants/units.txt``, which names the units above, the FEC
files of ``rtl/fr_fec_top_4.f`` and the control words below. The candidates
come from ``dv/mutants/candidates.py``, which lists the assignments,
conditions, case selectors and case items outside the assertion sections
(Mutation test, section 3). The pools are then set again with two changes, because the
receiver's control words are matched anywhere in a name and miss the FEC's
own control signals:

* The words are matched against whole parts of the assigned name, split at
  underscores and dots, and a part is taken when it begins with a word. A
  pipeline register named ``first_root`` is then not taken for a reset
  (``rst``).
* The FEC's own words are added: ``last``, ``discard``, ``search``,
  ``aligned``, ``marker``, ``tag``, ``pointer``, ``turn``, ``step``,
  ``done``, ``load``, ``take``, ``finish``, ``active``, ``swap``,
  ``correct``, ``uncorrect``, ``indicate``, ``index``, ``loss``,
  ``overflow``, ``flag``, ``snapshot`` and ``strobe``.

A condition, a case selector or item, and an assignment in the reset branch
of a flop stay in the control pool. The rule is applied to the text alone,
so the fields of the key equation's register set (``state.delta``) count as
control and an enumeration item counts as datapath.

``make fec-mutant-draw`` runs the script with the table and the seed 544514.
Each unit and pool with a nonzero count draws that count of lines with one
call of ``shuf``, whose random source is an AES stream keyed by the seed, the
stream name ``fec`` of the table, the unit and the pool:

.. code-block:: sh

   shuf -n COUNT --random-source=<(openssl enc -aes-256-ctr -md sha256 \
     -pass pass:"544514:fec:UNIT:POOL" -nosalt < /dev/zero)

The draw rules were committed first. The draw was then made once, after every
FEC unit had landed, on commit dc3b3d3, with GNU coreutils 9.7 and OpenSSL
3.5, and its output is kept in ``dv/fec/mutants/draw.txt``. The faults were
written and committed before any mutant was run, and no line was chosen or
replaced by hand. The draw was made with a script of the FEC decoder's own,
``dv/fec/mutants/draw.sh 544514``, which the receiver's script has since
replaced. Run on a checkout of commit dc3b3d3 with the table above, the
present script prints the same shares and the same 30 lines:

.. code-block:: sh

   dv/mutants/draw.sh dv/fec/mutants/units.txt 544514

3.1 Lines moved since the draw
------------------------------

The RTL changed after the draw, so the table follows the lines to where they
stand now. Rows 1 to 4, 11, 16 to 18, 22 and 24 keep their text and fault and
carry the present line number. Three rows have their fault moved to the line
that now does the job of the drawn one, with the same effect:

* Row 10 was drawn on ``assign next_state = iterate(iterate(state));`` in
  the key equation engine, which now takes its two iterations in two
  assignments. The fault drops the second (``assign next_state = middle;``).
* Row 23 was drawn on ``omega_unit_constants[u] = omega_constants(u);`` in
  the Chien unit, whose argument now also holds the load factor. The fault
  still moves each unit's constant on by one symbol.
* Row 30 was drawn on the last squaring of ``gf_inverse`` in the package,
  which has since been removed as dead code. The Chien unit stages its own
  inverse, and the fault drops the same squaring there
  (``inverse = square_times(third_power[u], 1);`` becomes
  ``inverse = third_power[u];``). The row keeps its unit and pool.

No other row was redrawn or rewritten.

4 Running
=========

``make fec-mutants`` runs the step ``fec-mutants-run``. It runs every test
named in the table on the unchanged RTL as well, and a mutant counts only when
its test passes there. A mutant is killed when its test fails with a failed
check in its log (a testbench ``FAIL`` line, a mismatch against a
reference, a failed assertion, or an error that the simulator reports). A run
that ends without a failed check is not a kill, and neither is a build or
compile error or a wall-clock time-out (120 s a run). The step prints the
number of mutants killed, proved equivalent, waived and failed, and it fails
on a survivor without a waiver, on any mutant that is neither killed, proved
nor waived, on a test that fails on the unchanged RTL, and on a proof that
cannot run. At most two mutants may carry a waiver, each with its reason in
the table.

A mutant can name an equivalence proof as its test (``sby/NAME`` for
``dv/fec/mutants/eqy/NAME.sby``), built as the receiver's proofs are
(``doc/mutants.rst``, section 4.1). The proof reads the unchanged RTL from
``gold/`` and the copy from ``rtl/``, and every task of it must pass. Each
task is a call of its own, because ``sby -j 1`` was seen to wait without end
for its next task after a task whose base case had failed. ``make fec-mutants
FEC_MUTANTS=1,3`` runs only the mutants named, and
``FEC_MUTANT_ARGS=--record`` writes each verdict into the result column of
the table.

Up to ``JOBS`` runs go side by side, and the longest start first, so that
none is left to run alone at the end. The proofs start first, in table order,
then the unchanged tests and the simulator runs of the mutants, also in
table order.

The following table gives the rows of the bench table. ``L`` is the lane
count, which is the bench's ``FR_FEC_LANES``.

.. list-table:: Benches of the mutant tests
   :header-rows: 1

   * - Test label
     - Bench
     - Pass line
   * - ``sim/lockL/TEST:SEED``
     - Marker lock unit testbench ``tb_lock``, one named test
     - ``PASS tb_lock TEST L lanes seed SEED``
   * - ``sim/decoderL/TEST:SEED``
     - Decoder core unit testbench ``tb_fec_decoder``, one named test
     - ``PASS tb_fec_decoder TEST seed SEED``
   * - ``sim/core_smokeL:SEED``
     - Decoder core smoke test ``tb_core_smoke``
     - ``PASS tb_core_smoke seed SEED``
   * - ``sim/regsL:SEED``
     - Register unit testbench ``tb_fec_regs``
     - ``PASS tb_fec_regs seed SEED``
   * - ``sim/gearboxL:SEED``
     - Gearbox unit testbench ``tb_gearbox``
     - ``PASS tb_gearbox L lanes seed SEED``
   * - ``sim/deskew4:SEED``
     - Deskew unit testbench ``tb_deskew``
     - ``PASS tb_deskew``

5 Mutants
=========

The table below lists every mutant of ``dv/fec/mutants/mutants.tsv``, which
``make fec-mutants`` reads. Each is a deliberate test bug, planted only in a
copy of the RTL, with the test that runs it and the result of the last run.
Rows 1 to 15 are control lines and rows 16 to 30 datapath lines. Each test
was chosen as the quickest single test of its bench that kills the mutant,
from runs of every named test of the lock and decoder benches against their
mutants. The fault of row 21 inverts the whole decoder word, because its
line only opens the word's assignment pattern.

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
     - ``lock``
     - control
     - ``fr_fec_lock.sv:146``
     - ``assign clear_marks = reload || to_search;``
     - ``assign clear_marks = reload;``
     - ``sim/lock4/search:1``
     - waived (section 6.1)
   * - 2
     - ``lock``
     - control
     - ``fr_fec_lock.sv:551``
     - ``tag_count   <= '0;``
     - ``tag_count   <= '1;``
     - ``sby/lock_tag_count``
     - proved equivalent (section 6.2)
   * - 3
     - ``lock``
     - control
     - ``fr_fec_lock.sv:558``
     - ``tag_address <= s3_address;``
     - ``tag_address <= s3_address + 1'b1;``
     - ``sim/lock4/gaps:1``
     - killed
   * - 4
     - ``lock``
     - control
     - ``fr_fec_lock.sv:174``
     - ``s0_valid    <= 1'b0;``
     - ``s0_valid    <= 1'b1;``
     - ``sim/lock4/reset_words:1``
     - killed
   * - 5
     - ``deskew``
     - control
     - ``fr_fec_deskew_shift.sv:145``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``sim/deskew4:1``
     - killed
   * - 6
     - ``deskew``
     - control
     - ``fr_fec_deskew_fifo.sv:95``
     - ``end else if (load) begin``
     - ``end else if (!load) begin``
     - ``sim/deskew4:1``
     - killed
   * - 7
     - ``deskew``
     - control
     - ``fr_fec_deskew_shift.sv:98``
     - ``coarse_first <= 1'b0;``
     - ``coarse_first <= 1'b1;``
     - ``sim/deskew4:1``
     - killed
   * - 8
     - ``gearbox``
     - control
     - ``fr_fec_gearbox.sv:79``
     - ``assign accept     = in.valid && (gathering || in.first) && !end_alignment;``
     - ``assign accept     = in.valid && (gathering || in.first);``
     - ``sim/gearbox4:1``
     - killed
   * - 9
     - ``syndrome``
     - control
     - ``fr_fec_syndrome.sv:129``
     - ``finished <= 1'b0;``
     - ``finished <= 1'b1;``
     - ``sim/core_smoke4:1``
     - killed
   * - 10
     - ``kes``
     - control
     - ``fr_fec_kes_engine.sv:145``
     - ``assign next_state = iterate(middle, second_delta_zero, second_gamma);``
     - ``assign next_state = middle;``
     - ``sim/core_smoke4:1``
     - killed
   * - 11
     - ``chien``
     - control
     - ``fr_fec_chien.sv:119``
     - ``scan_index <= '0;``
     - ``scan_index <= '1;``
     - ``sby/chien_scan_index``
     - proved equivalent (section 6.2)
   * - 12
     - ``correct``
     - control
     - ``fr_fec_correct.sv:267``
     - ``count_valid <= 1'b0;``
     - ``count_valid <= 1'b1;``
     - ``sim/decoder4/reset:1``
     - waived (section 6.1)
   * - 13
     - ``correct``
     - control
     - ``fr_fec_correct.sv:164``
     - ``pair_correctable <= '0;``
     - ``pair_correctable <= '1;``
     - ``sby/correct_pair_correctable``
     - proved equivalent (section 6.2)
   * - 14
     - ``registers``
     - control
     - ``fr_fec_regs_file.sv:69``
     - ``taken_tolerance <= CFG_RESET.tolerance;``
     - ``taken_tolerance <= CFG_RESET.confirm;``
     - ``sim/regs4:1``
     - killed
   * - 15
     - ``registers``
     - control
     - ``fr_fec_regs_file.sv:98``
     - ``restart <= 1'b0;``
     - ``restart <= 1'b1;``
     - ``sim/regs4:1``
     - killed
   * - 16
     - ``lock``
     - datapath
     - ``fr_fec_lock.sv:119``
     - ``word_tail <= word_old[LANE_BITS-1-:SLIP_BITS];``
     - ``word_tail <= word_old[SLIP_BITS-1:0];``
     - ``sim/lock4/slip:1``
     - killed
   * - 17
     - ``lock``
     - datapath
     - ``fr_fec_lock.sv:209``
     - ``field_bit[k] = window[SLIP_BITS+k+:LANE_BITS];``
     - ``field_bit[k] = window[k+:LANE_BITS];``
     - ``sim/lock4/gaps:1``
     - killed
   * - 18
     - ``lock``
     - datapath
     - ``fr_fec_lock.sv:361``
     - ``s2_offset       <= s1_offset;``
     - ``s2_offset       <= s1_offset + 1'b1;``
     - ``sim/lock4/gaps:1``
     - killed
   * - 19
     - ``deskew``
     - datapath
     - ``fr_fec_deskew_shift.sv:104``
     - ``coarse_first <= read_valid && !read_primes && pending;``
     - ``coarse_first <= read_valid && !read_primes;``
     - ``sim/deskew4:1``
     - killed
   * - 20
     - ``deskew``
     - datapath
     - ``fr_fec_align_ctrl.sv:44``
     - ``WAITING = 2'd0,``
     - ``WAITING = 2'd3,``
     - ``sby/align_state_code``
     - proved equivalent (section 6.2)
   * - 21
     - ``gearbox``
     - datapath
     - ``fr_fec_gearbox.sv:225``
     - ``assign word = '{``
     - ``assign word = ~fr_fec_word_t'{``
     - ``sim/gearbox4:1``
     - killed
   * - 22
     - ``kes``
     - datapath
     - ``fr_fec_kes_engine.sv:63``
     - ``extended = {gf_t'(0), state.delta};``
     - ``extended = {state.delta, gf_t'(0)};``
     - ``sim/core_smoke4:1``
     - killed
   * - 23
     - ``chien``
     - datapath
     - ``fr_fec_chien.sv:69``
     - ``omega_unit_constants[u] = omega_constants(u - (CODE_N - 1));``
     - ``omega_unit_constants[u] = omega_constants(u - (CODE_N - 1) + 1);``
     - ``sim/core_smoke4:1``
     - killed
   * - 24
     - ``chien``
     - datapath
     - ``fr_fec_chien.sv:197``
     - ``word_roots = '0;``
     - ``word_roots = unit_count_t'(1);``
     - ``sim/core_smoke4:1``
     - killed
   * - 25
     - ``correct``
     - datapath
     - ``fr_fec_correct.sv:173``
     - ``pair_symbols[c]     <= decision[c].symbols;``
     - ``pair_symbols[c]     <= decision[CODEWORDS-1-c].symbols;``
     - ``sim/decoder4/count_mixed:1``
     - killed
   * - 26
     - ``registers``
     - datapath
     - ``fr_fec_regs.sv:62``
     - ``lanes_distinct = 1'b1;``
     - ``lanes_distinct = 1'b0;``
     - ``sim/regs4:1``
     - killed
   * - 27
     - ``registers``
     - datapath
     - ``fr_fec_counters.sv:54``
     - ``upper      = value[WIDTH-1:INCREMENT_W];``
     - ``upper      = value[WIDTH-2:INCREMENT_W-1];``
     - ``sim/regs4:1``
     - killed
   * - 28
     - ``registers``
     - datapath
     - ``fr_fec_regs.sv:211``
     - ``read_value = marker_value;``
     - ``read_value = align_value;``
     - ``sim/regs4:1``
     - killed
   * - 29
     - ``registers``
     - datapath
     - ``fr_fec_regs.sv:158``
     - ``align_value                                     = '0;``
     - ``align_value                                     = '1;``
     - ``sim/regs4:1``
     - killed
   * - 30
     - ``top``
     - datapath
     - ``fr_fec_chien.sv:277``
     - ``inverse              = square_times(third_power[u], 1);``
     - ``inverse              = third_power[u];``
     - ``sim/core_smoke4:1``
     - killed

6 Survivors
===========

Eight mutants survived their tests in the first run, and mutant 30 was
waived there as a fault in a function that no unit called. The following
table gives what became of each. No RTL was changed to lose a survivor.

.. list-table:: Mutants that survived the first run
   :header-rows: 1
   :widths: 6 47 47

   * - No.
     - Finding
     - Outcome
   * - 1
     - Without ``to_search`` in ``clear_marks``, a mark made or in flight at
       a return to search stays in the pipeline. The lane is then in search,
       which reads no mark, and it leaves search only by a reload, which
       clears every stage. None of the nine lock tests kills it.
     - Waived as equivalent (section 6.1)
   * - 2
     - The tag's count reset value is seen only while ``tag.valid`` is low.
     - Equivalence proof ``sby/lock_tag_count``
   * - 4
     - One window slot forms on the first edge after reset from the word
       registers, which have no reset.
     - Killed by the lock test ``reset_words``, which gives words holding
       a marker while ``rst_n`` is low. Lane words are ignored in reset (FEC
       decoder interface specification, section 3), so the lane must stay
       in search after release. The mutant enters confirm three edges after
       release.
   * - 11
     - The scan index is set to 0 with every key, and the error index that
       it feeds is read only with ``errors.valid``.
     - Equivalence proof ``sby/chien_scan_index``
   * - 12
     - The count stage takes one spurious word after reset. Every pair
       starts with its first word, whose count replaces the running sums,
       and the pair event reads them only after its last word. Nine of the
       ten decoder tests were run against it, and none kills it.
     - Waived as equivalent (section 6.1)
   * - 13
     - The held decision flags are loaded with every pair's first word before
       any output or event reads them.
     - Equivalence proof ``sby/correct_pair_correctable``
   * - 15
     - ``restart`` is high while the registers are in reset, up to the first
       edge after release.
     - Killed by a check in ``tb_fec_regs`` at every edge that ``restart``
       is high exactly after a ``CTRL`` write with ``RESTART`` set under its
       strobe, because command bits act only when written with 1 (FEC
       decoder interface specification, section 8.1). The mutant fails at
       the first edge in reset.
   * - 20
     - ``WAITING`` is encoded as 3 instead of 0, and the controller resets to
       it by name.
     - Equivalence proof ``sby/align_state_code``
   * - 30
     - The drawn function was removed.
     - Moved to the Chien unit's inverse (section 3.1) and killed by the
       core smoke test

6.1 Waivers
-----------

Mutants 1 and 12 are waived, each with its reason in the table. Both are
reset or clear values of a pipeline flag whose effect every path to an
output or assertion overwrites first, as argued above. Neither is proved by a
tool, and each waiver can give way to a proof in ``dv/fec/mutants/eqy/``.

6.2 Proofs
----------

Mutants 2, 11, 13 and 20 are proved equivalent by the lock-step proofs of
``dv/fec/mutants/eqy/``, built as the receiver's (``doc/mutants.rst``,
section 4.1). The table below gives their sizes, engines and run times in the
last run of the step, which ran each proof beside other work on two cores.

.. list-table:: Equivalence proofs of the FEC decoder
   :header-rows: 1

   * - Proof
     - Row
     - Size
     - Engine of the proof task
     - Run time
   * - ``sby/lock_tag_count``
     - 2
     - the lock, which has no lane-count parameter
     - k-induction at depth 4 (smtbmc, yices)
     - 24 s
   * - ``sby/chien_scan_index``
     - 11
     - 2 lanes, with the evaluation and the Forney inverse cut out as inputs
       shared by both copies
     - abc pdr
     - 42 s
   * - ``sby/correct_pair_correctable``
     - 13
     - 2 lanes, with the data-delay RAM cut at its ports
     - k-induction at depth 4 (smtbmc, bitwuzla)
     - 30 s
   * - ``sby/align_state_code``
     - 20
     - 2 lanes
     - abc pdr
     - 2 s

Most of each run time is spent reading the two copies, once for the proof
task and once for the cover task. The lock proof closes by k-induction alone.
abc pdr took 366 s on the proof of row 13, so its harness asserts the
invariants that close k-induction as well. Until the first word of a pair
has been read since reset, no later word, count or event is on its way. From
that word on, the held flags of both copies are equal, and the unit counts
are equal whenever the count stage is valid. These are asserted beside the
equal signals, so they add to what is proved and take nothing away.

Each proof was checked against real faults planted in a scratch copy of the
unchanged RTL, and none of them passed. The faults of the two proofs by
k-induction are listed in the following table. A fault that first shows
more than 4 steps after reset fails the induction step, which ends the task
as undecided, and the runner counts it as not proved.

.. list-table:: Planted faults of the proofs by k-induction
   :header-rows: 1

   * - Proof
     - Fault
     - Result
   * - ``sby/lock_tag_count``
     - ``tag_valid`` resets to 1
     - Fails in the base case at step 0
   * - ``sby/lock_tag_count``
     - ``primed <= in_valid;`` drops the held value
     - Fails in the base case at step 3
   * - ``sby/correct_pair_correctable``
     - ``data_valid`` resets to 1
     - Fails in the base case at step 0
   * - ``sby/correct_pair_correctable``
     - The first word of a pair takes the held flags, not the decision
     - Fails the induction step. A bounded check of the same miter finds
       the difference at step 38.

The Chien proof reads the two processes of the datapath without their
bodies, and it stops with an error if an edit of ``fr_fec_chien.sv`` moves
their first lines. A failing proof by abc pdr can end as an error of the
proof tool rather than as a failure, because the tool cannot write the trace
of the merged signals. Neither an error nor an undecided task is ever
counted as a pass.

7 Results
=========

``make fec-mutants`` on the RTL of this revision ended with 24 mutants
killed, 4 proved equivalent, 2 waived and none failed. Every test passed on
the unchanged RTL. The table below gives the kills of each test.

.. list-table:: Kills per test
   :header-rows: 1

   * - Test
     - Mutants killed
   * - ``sim/core_smoke4:1``
     - 6
   * - ``sim/decoder4/count_mixed:1``
     - 1
   * - ``sim/deskew4:1``
     - 4
   * - ``sim/gearbox4:1``
     - 2
   * - ``sim/lock4/gaps:1``
     - 3
   * - ``sim/lock4/reset_words:1``
     - 1
   * - ``sim/lock4/slip:1``
     - 1
   * - ``sim/regs4:1``
     - 6

The run was timed on two otherwise idle cores of the 8-core machine
(``taskset -c 4,5 make fec-mutants JOBS=2``), while other jobs ran on the
rest of it. The table below gives the figures, before and after the proofs
were started first and the proofs of rows 2 and 13 were moved to
k-induction.

.. list-table:: Run time of make fec-mutants on two cores
   :header-rows: 1

   * - Run
     - Wall time
     - Processor time (user and system)
   * - All 30 mutants and the 10 unchanged tests, proof of row 13 by abc pdr
       and started after rows 1 to 12
     - 419 s
     - 541 s
   * - All 30 mutants and the 10 unchanged tests, as in this revision
     - 98 s
     - 190 s

The Chien proof takes longest, 42 s. The gearbox mutants take 9 and 11 s,
and every other mutant takes 0 to 6 s. The first run of the table, on
the Verilator benches with a fresh bench built in each copy, took 1,184 s.
