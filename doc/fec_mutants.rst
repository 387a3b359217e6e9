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
15 from the datapath. Each names the quickest FEC test whose bench runs its
line, which is a unit testbench wherever one does and a top-level test
otherwise.

The runner is the receiver's (Mutation test, section 4), given the FEC table
(``dv/fec/mutants/mutants.tsv``) and a table of the FEC benches
(``dv/fec/mutants/benches.tsv``). A row of the bench table matches a test
label and gives the bench, its binary, the pass line and the run arguments.
Each bench is built in the copy by ``fec-mutant-build``, from the command of
its own make include where it has one and from its file list otherwise,
without coverage and at ``-O0``. The C libraries of the benches are built
once in the working tree and linked from there.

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
``dv/fec/mutants/draw.sh --shares`` prints the sizes and shares without
drawing.

3 Drawing the lines
===================

``dv/fec/mutants/draw.sh`` takes its candidates from the receiver's
``dv/mutants/candidates.py``, which lists the assignments, conditions, case
selectors and case items outside the assertion sections (Mutation test,
section 3). The pools are then set again with two changes, because the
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

``make fec-mutant-draw`` runs the script with the seed 544514. Each unit and
pool with a nonzero count draws that count of lines with one call of
``shuf``, whose random source is an AES stream keyed by the seed, the unit
and the pool:

.. code-block:: sh

   shuf -n COUNT --random-source=<(openssl enc -aes-256-ctr -md sha256 \
     -pass pass:"544514:fec:UNIT:POOL" -nosalt < /dev/zero)

The draw rules were committed first. The draw was then made once, after every
FEC unit had landed, on commit dc3b3d3, with GNU coreutils 9.7 and OpenSSL
3.5, and its output is kept in ``dv/fec/mutants/draw.txt``. The faults were
written and committed before any mutant was run, and no line was chosen or
replaced by hand. The command was:

.. code-block:: sh

   dv/fec/mutants/draw.sh 544514 > dv/fec/mutants/draw.txt

4 Running
=========

``make fec-mutants`` runs the step ``fec-mutants-run``, which builds the
benches' C libraries, then the unchanged bench of every test named in the
table, and runs each test on the unchanged RTL before its mutants count. A
mutant is killed when its test fails with a failed check in its log (a
mismatch against a reference, a failed assertion, or the testbench's own
cycle watchdog). A build error, a wall-clock time-out (600 s a run) or a run
that ends without a failed check is not a kill. The step prints the number
of mutants killed, proved equivalent, waived and failed, and it fails on an
unwaived survivor, on any mutant that is neither killed nor proved, and on a
test that fails on the unchanged RTL.

A mutant can name an equivalence proof as its test (``eqy/NAME`` for
``dv/fec/mutants/eqy/NAME.eqy``). The proof reads the unchanged RTL from
``gold/`` and the copy from ``rtl/`` and must pass. ``make fec-mutants
FEC_MUTANTS=1,2`` runs only the mutants named, and
``FEC_MUTANT_ARGS=--record`` writes each verdict into the result column of
the table.

The following table gives the rows of the bench table. Every bench is built
at the lane count in its name.

.. list-table:: Benches of the mutant tests
   :header-rows: 1

   * - Test label
     - Bench
     - Pass line
   * - ``tbL/TEST:SEED``
     - Top-level testbench ``fr_fec_tb``
     - ``TEST PASSED TEST SEED``
   * - ``fec_unit/lanesL/TEST:SEED``
     - Decoder core unit testbench ``tb_fec_decoder``
     - ``PASS tb_fec_decoder TEST seed SEED``
   * - ``unit/core_smokeL:SEED``
     - Decoder core smoke test ``tb_core_smoke``
     - ``PASS tb_core_smoke seed SEED``
   * - ``unit/regsL:SEED``
     - Register unit testbench ``tb_fec_regs``
     - ``PASS tb_fec_regs seed SEED``
   * - ``unit/lockL/TEST:SEED``
     - Marker lock unit testbench ``tb_lock``
     - ``PASS tb_lock TEST``
   * - ``unit/gearboxL:SEED``
     - Gearbox unit testbench ``tb_gearbox``
     - ``PASS tb_gearbox L lanes seed SEED``
   * - ``unit/deskewL:SEED``
     - Deskew unit testbench ``tb_deskew``
     - ``PASS tb_deskew``

5 Mutants
=========

The table below lists every mutant of ``dv/fec/mutants/mutants.tsv``, which
``make fec-mutants`` reads. Each is a deliberate test bug, planted only in a
copy of the RTL, with the test that runs it and the result of the last run.
Rows 1 to 15 are control lines and rows 16 to 30 datapath lines. The tests
were chosen before any mutant ran, from the coverage data of every run on the
unchanged RTL. Seed 1 of the four-lane unit testbench of each unit ran every
drawn line of that unit that carries a coverage point, and the lines without
one (continuous assignments, an enumeration item and a constant function)
take the same bench. Every fault built as first written. The fault of row 21 inverts the whole decoder word,
because its line only opens the word's assignment pattern.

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
     - ``fr_fec_lock.sv:141``
     - ``assign clear_marks = reload || to_search;``
     - ``assign clear_marks = reload;``
     - ``unit/lock4/all:1``
     - survived
   * - 2
     - ``lock``
     - control
     - ``fr_fec_lock.sv:546``
     - ``tag_count   <= '0;``
     - ``tag_count   <= '1;``
     - ``unit/lock4/all:1``
     - survived
   * - 3
     - ``lock``
     - control
     - ``fr_fec_lock.sv:553``
     - ``tag_address <= s3_address;``
     - ``tag_address <= s3_address + 1'b1;``
     - ``unit/lock4/all:1``
     - killed
   * - 4
     - ``lock``
     - control
     - ``fr_fec_lock.sv:169``
     - ``s0_valid    <= 1'b0;``
     - ``s0_valid    <= 1'b1;``
     - ``unit/lock4/all:1``
     - survived
   * - 5
     - ``deskew``
     - control
     - ``fr_fec_deskew_shift.sv:145``
     - ``if (!rst_n) begin``
     - ``if (rst_n) begin``
     - ``unit/deskew4:1``
     - killed
   * - 6
     - ``deskew``
     - control
     - ``fr_fec_deskew_fifo.sv:95``
     - ``end else if (load) begin``
     - ``end else if (!load) begin``
     - ``unit/deskew4:1``
     - killed
   * - 7
     - ``deskew``
     - control
     - ``fr_fec_deskew_shift.sv:98``
     - ``coarse_first <= 1'b0;``
     - ``coarse_first <= 1'b1;``
     - ``unit/deskew4:1``
     - killed
   * - 8
     - ``gearbox``
     - control
     - ``fr_fec_gearbox.sv:79``
     - ``assign accept     = in.valid && (gathering || in.first) && !end_alignment;``
     - ``assign accept     = in.valid && (gathering || in.first);``
     - ``unit/gearbox4:1``
     - killed
   * - 9
     - ``syndrome``
     - control
     - ``fr_fec_syndrome.sv:129``
     - ``finished <= 1'b0;``
     - ``finished <= 1'b1;``
     - ``unit/core_smoke4:1``
     - killed
   * - 10
     - ``kes``
     - control
     - ``fr_fec_kes_engine.sv:87``
     - ``assign next_state = iterate(iterate(state));``
     - ``assign next_state = iterate(state);``
     - ``unit/core_smoke4:1``
     - killed
   * - 11
     - ``chien``
     - control
     - ``fr_fec_chien.sv:123``
     - ``scan_index <= '0;``
     - ``scan_index <= '1;``
     - ``unit/core_smoke4:1``
     - survived
   * - 12
     - ``correct``
     - control
     - ``fr_fec_correct.sv:267``
     - ``count_valid <= 1'b0;``
     - ``count_valid <= 1'b1;``
     - ``fec_unit/lanes4/count_mixed:1``
     - survived
   * - 13
     - ``correct``
     - control
     - ``fr_fec_correct.sv:164``
     - ``pair_correctable <= '0;``
     - ``pair_correctable <= '1;``
     - ``fec_unit/lanes4/count_mixed:1``
     - survived
   * - 14
     - ``registers``
     - control
     - ``fr_fec_regs_file.sv:69``
     - ``taken_tolerance <= CFG_RESET.tolerance;``
     - ``taken_tolerance <= CFG_RESET.confirm;``
     - ``unit/regs4:1``
     - killed
   * - 15
     - ``registers``
     - control
     - ``fr_fec_regs_file.sv:98``
     - ``restart <= 1'b0;``
     - ``restart <= 1'b1;``
     - ``unit/regs4:1``
     - survived
   * - 16
     - ``lock``
     - datapath
     - ``fr_fec_lock.sv:114``
     - ``word_tail <= word_old[LANE_BITS-1-:SLIP_BITS];``
     - ``word_tail <= word_old[SLIP_BITS-1:0];``
     - ``unit/lock4/all:1``
     - killed
   * - 17
     - ``lock``
     - datapath
     - ``fr_fec_lock.sv:204``
     - ``field_bit[k] = window[SLIP_BITS+k+:LANE_BITS];``
     - ``field_bit[k] = window[k+:LANE_BITS];``
     - ``unit/lock4/all:1``
     - killed
   * - 18
     - ``lock``
     - datapath
     - ``fr_fec_lock.sv:356``
     - ``s2_offset       <= s1_offset;``
     - ``s2_offset       <= s1_offset + 1'b1;``
     - ``unit/lock4/all:1``
     - killed
   * - 19
     - ``deskew``
     - datapath
     - ``fr_fec_deskew_shift.sv:104``
     - ``coarse_first <= read_valid && !read_primes && pending;``
     - ``coarse_first <= read_valid && !read_primes;``
     - ``unit/deskew4:1``
     - killed
   * - 20
     - ``deskew``
     - datapath
     - ``fr_fec_align_ctrl.sv:44``
     - ``WAITING = 2'd0,``
     - ``WAITING = 2'd3,``
     - ``unit/deskew4:1``
     - survived
   * - 21
     - ``gearbox``
     - datapath
     - ``fr_fec_gearbox.sv:225``
     - ``assign word = '{``
     - ``assign word = ~fr_fec_word_t'{``
     - ``unit/gearbox4:1``
     - killed
   * - 22
     - ``kes``
     - datapath
     - ``fr_fec_kes_engine.sv:51``
     - ``extended = {gf_t'(0), state.delta};``
     - ``extended = {state.delta, gf_t'(0)};``
     - ``unit/core_smoke4:1``
     - killed
   * - 23
     - ``chien``
     - datapath
     - ``fr_fec_chien.sv:67``
     - ``omega_unit_constants[u] = omega_constants(u);``
     - ``omega_unit_constants[u] = omega_constants(u + 1);``
     - ``unit/core_smoke4:1``
     - killed
   * - 24
     - ``chien``
     - datapath
     - ``fr_fec_chien.sv:201``
     - ``word_roots = '0;``
     - ``word_roots = unit_count_t'(1);``
     - ``unit/core_smoke4:1``
     - killed
   * - 25
     - ``correct``
     - datapath
     - ``fr_fec_correct.sv:173``
     - ``pair_symbols[c]     <= decision[c].symbols;``
     - ``pair_symbols[c]     <= decision[CODEWORDS-1-c].symbols;``
     - ``fec_unit/lanes4/count_mixed:1``
     - killed
   * - 26
     - ``registers``
     - datapath
     - ``fr_fec_regs.sv:62``
     - ``lanes_distinct = 1'b1;``
     - ``lanes_distinct = 1'b0;``
     - ``unit/regs4:1``
     - killed
   * - 27
     - ``registers``
     - datapath
     - ``fr_fec_counters.sv:54``
     - ``upper      = value[WIDTH-1:INCREMENT_W];``
     - ``upper      = value[WIDTH-2:INCREMENT_W-1];``
     - ``unit/regs4:1``
     - killed
   * - 28
     - ``registers``
     - datapath
     - ``fr_fec_regs.sv:211``
     - ``read_value = marker_value;``
     - ``read_value = align_value;``
     - ``unit/regs4:1``
     - killed
   * - 29
     - ``registers``
     - datapath
     - ``fr_fec_regs.sv:158``
     - ``align_value                                     = '0;``
     - ``align_value                                     = '1;``
     - ``unit/regs4:1``
     - killed
   * - 30
     - ``top``
     - datapath
     - ``fr_fec_pkg.sv:172``
     - ``return gf_square(a511);``
     - ``return a511;``
     - ``unit/core_smoke4:1``
     - waived (section 6)

6 Survivors
===========

The first run was made on the RTL of commit dc3b3d3. Mutants 7 and 11 did not
apply in it, because their old text is a reset value that appears twice
within three lines, and the runner now takes such a line at its own number.
Both were run again with that change. Nine mutants survived their test.
Mutant 30 carries the waiver of section 6.1, and the other eight are listed
below. No line was redrawn, no fault was
changed and the RTL was not touched. The following table gives what each
survivor shows and what it still needs. Every survivor is counted as failed
by ``make fec-mutants`` until it has that test or proof.

.. list-table:: Mutants not killed by their test
   :header-rows: 1
   :widths: 6 44 50

   * - No.
     - Finding
     - Still needed
   * - 1
     - Expected marks made before a return to search are no longer cleared.
       They drain in the search state, which does not read them, and the
       reload that leaves search clears every stage.
     - A sequential equivalence proof of ``fr_fec_lock``
   * - 2
     - The tag's count is loaded at every edge at which ``tag.valid`` rises,
       so its reset value is seen only while ``tag.valid`` is low, and the
       deskew reads the count only with ``tag.valid``.
     - A proof of ``fr_fec_lock`` with the tag masked by its valid bit
   * - 4
     - One window slot forms on the first edge after reset from the word
       registers, which have no reset. It can find a marker only when those
       registers hold a sync field from before the reset.
     - A test in ``tb_lock`` that drives lane words holding markers while
       ``rst_n`` is low and checks that none of them is found after
       release
   * - 11
     - The scan index is set to 0 with every key, and the error index that
       it feeds is read only with ``errors.valid``.
     - A proof of ``fr_fec_chien`` with the error word masked by its valid
       bit
   * - 12
     - The count stage takes one spurious word after reset, whose sums every
       pair's first word replaces before the pair event reads them.
     - A sequential equivalence proof of ``fr_fec_correct``
   * - 13
     - The held decision flags are loaded with every pair's first word before
       any output or event reads them.
     - A sequential equivalence proof of ``fr_fec_correct``
   * - 15
     - ``restart`` pulses on the first edge after reset. The register unit
       testbench does not check the pulse outside a ``CTRL.RESTART`` write,
       and at the top level every unit is idle then.
     - A check in ``tb_fec_regs`` that ``restart`` is high only on the edge
       after a ``CTRL.RESTART`` write
   * - 20
     - ``WAITING`` is encoded as 3 instead of 0. The controller resets to
       ``WAITING`` by name, so only the encoding changes.
     - A proof of ``fr_fec_align_ctrl`` with the state recoded. An ``eqy``
       run with a ``recode`` section proved the state partition but not the
       partitions that decode the state. A miter of the two controllers from
       reset showed no difference in 24 clocks, but its induction failed
       without an invariant that relates the two encodings, so no proof file
       is kept

6.1 Waiver
----------

Mutant 30 drops the last squaring of ``gf_inverse`` in the package. No unit
calls ``gf_inverse`` or ``gf_square``, so the fault leaves the elaborated
design unchanged. It was first given the proof ``eqy/gf_inverse``, which
reads the FEC top level, but the reading of the top level in the proof tool
had not finished after 15 minutes, so the mutant runs against the core smoke
test and survives with its waiver. The two functions are the 14 lines that
keep ``fr_fec_pkg.sv`` below the coverage bar. If they are removed, the line
of this mutant goes with them, and the row is then taken out of the table
with a note here.

7 Results
=========

``make fec-mutants`` on the RTL of commit dc3b3d3 ended with 21 mutants
killed, none proved equivalent, 1 waived and 8 failed, all of them the
survivors of section 6, so the step fails. Every test passed on the
unchanged RTL. The table below gives the kills of each test.

.. list-table:: Kills per test
   :header-rows: 1

   * - Test
     - Mutants killed
   * - ``fec_unit/lanes4/count_mixed:1``
     - 1
   * - ``unit/core_smoke4:1``
     - 5
   * - ``unit/deskew4:1``
     - 4
   * - ``unit/gearbox4:1``
     - 2
   * - ``unit/lock4/all:1``
     - 4
   * - ``unit/regs4:1``
     - 5

The run was timed with ``/usr/bin/time`` on two cores of the shared 8-core
machine (``taskset -c 2,3``, ``JOBS=2``), while other builds ran on the
other cores. The table below gives the figures.

.. list-table:: Run time of make fec-mutants on two cores
   :header-rows: 1

   * - Run
     - Wall time
     - Processor time (user and system)
   * - All 30 mutants
     - 1,184 s
     - 1,353 s
   * - Mutants 7 and 11 again
     - 111 s
     - Not measured

Most of the time goes to the marker lock bench. Five of its seven mutants
took 150 to 220 s each, because each of them compiles one C++ file of the
lock bench again, which takes about 150 s at ``-O0``. The mutants of the other benches
took 5 to 130 s.
