.. ============================================================================
.. design_review.rst
.. Review findings of the architecture and their coverage
.. ============================================================================

=============
Design review
=============

1 Findings
==========

The architecture was reviewed before design work by reviewers who had no part
in it and read only the requirements and the plan. They worked concrete cases
through it and reported faults with a failing case each. The plan was fixed
where a fix exists. The table below keeps each finding with its severity, the
fix, and the test or run that covers it. "Not yet covered" marks a finding
whose test belongs to a function that is not in this release.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Lock point on the 127/0 boundary at 0 ppm: a forward wrap then a
       backward wrap lose one symbol per pair with no net drift
     - High
     - Slip tracker and AFE keep the unwrapped phase in a two-UI window
       (-64 to 191 steps) and slip only on leaving it
     - ``tb_boundary_park`` and ``tb_boundary_park_jitter`` (no slip and no
       lost or repeated symbol at 0 ppm on the boundary)
   * - 2
     - A manual write from 127 to 0, or the takeover from manual to loop,
       moves the sampling grid with no slip event
     - Medium
     - The tracker watches the code register whatever sets it, and the loop
       loads its accumulator from the manual code
     - ``tb_manual_steps`` (manual steps across 127/0 both ways and takeovers
       near the boundary, with symbol accounting)
   * - 3
     - Fixed clock-depth MLSE taps read a slip bubble as data
     - High
     - Every unit with state carried between words advances only on valid
       words
     - ``tb_bubbles`` and ``tb_random_cdr`` with forward-slip bubbles, and
       ``tb_mlse_bubbles`` (a slot removed at every position of the word in
       MLSE mode) and ``tb_mlse_drift`` (-200 ppm closed loop in MLSE mode),
       bit-exact against the model
   * - 4
     - A new ``a`` or eight FFE tap writes land mid-word and split words
       between two settings
     - High
     - Settings move from a shadow with ``CTRL.APPLY`` and travel with each
       word from the ingress on
     - ``tb_apply`` (taps, shift and thresholds under traffic, back-to-back
       applies), ``tb_mlse_apply`` (``a``, taps and mode in MLSE mode),
       ``tb_random`` and ``tb_random_reset`` at 16 and 128 symbols, bit-exact
       against the model
   * - 5
     - The Mueller-Muller zero on ``y`` fights the DFE post-cursor, so the
       phase walks with adaptation on
     - High
     - The detector uses ``z``, and the first pre-cursor tap is frozen while
       the loop is closed
     - ``tb_adapt_loop`` (20,000 clocks at +-200 ppm with every adaptation on,
       the phase targets and a drift bound on the mean phase, tap ``p-1``
       frozen), and ``tb_lock_plus`` and ``tb_lock_minus`` for the detector
       on ``z``
   * - 6
     - A histogram of raw ``y`` shows a closed eye on a clean link with
       ``h1`` = 0.5
     - Medium
     - The histogram bins ``z``
     - ``tb_hist_eye`` (noise-free run, every count inside its level's live
       threshold interval) and ``fr_target_adapt`` in the model
   * - 7
     - Histogram read-modify-write with samples X, Y, X or X, X on one RAM
       word loses a count
     - Medium
     - Every read compares with every write in flight, youngest first, and a
       clear starts only with the pipeline empty
     - ``tb_hist_hazard`` and ``tb_hist_clear`` (X,X and X,Y,X on one word
       and on the two bins of one word, clears during collection and while
       busy), the histogram unit testbench (every spacing of repeats from 1
       to 4 clocks, saturation)
   * - 8
     - Two add-compare-select steps do not fit one clock
     - High
     - One step per pipeline stage
     - ``make synth`` (section 2 of ``doc/implementation.rst``)
   * - 9
     - Eight MLSE blocks at any size leave the 16-symbol layout close to full
       size
     - High
     - Blocks of 16 symbols, ``MLSE_BLOCKS = SYMBOLS/16``
     - Synthesis of the MLSE at 128 and 16 symbols (section 2 of
       ``doc/implementation.rst``)
   * - 10
     - At +200 ppm the line carries 128.0256 symbols a clock against 128 taken,
       so a symbol is lost every 39 clocks
     - High
     - None within the stated clock and ports. Listed as a miss
     - ``tb_drift_loss`` counts the lost symbols and PRBS bursts, quoted in the
       known-issues list
   * - 11
     - Offset add, multiply, shift, rounding and saturation in one ingress
       stage take 2.8 to 3.1 ns
     - Medium
     - Side registers hold the effective gains and constants, and the capture
       stage reduces the products to a carry-save pair, with the final add
       and the saturation in the alignment stage
     - ``make synth``, worst slack of ``fr_ingress`` (section 2 of
       ``doc/implementation.rst``)
   * - 12
     - A sample waits up to a clock in the slip buffer, so the loop budget is
       13 to the oldest sample
     - Medium
     - The phase register is the code register and the FFE takes two stages
     - ``tb_loop_latency`` (11 clocks to the newest samples, 12 to the held
       ones)
   * - 13
     - Lock from a random phase at 200 ppm needs pull-in through cycle slips
     - Medium
     - Gains from the loop simulation and a rotation vote (section 2). An
       acquisition gear was built and then removed, because it only slowed
       acquisition
     - ``tb_lock_plus`` and ``tb_lock_minus`` at 128 symbols on 8 seeds, and
       ``fr_target_lock``
   * - 14
     - In NRZ the inner level estimates never adapt, so a threshold from them
       is wrong
     - Medium
     - The NRZ threshold is the midpoint of the outer estimates
     - ``tb_adapt_nrz_threshold`` and ``fr_target_adapt``

2 Review of the clock recovery change
=====================================

The loop of the plan did not pull in at -200 ppm in the loop simulation, so a
rotation vote was added as a frequency detector, and the loop's formats,
timing and registers were fixed. This change was reviewed in the same way,
with a loop simulation of its own. The table below keeps its findings.

.. list-table:: Review findings of the clock recovery change
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Takeover at 0 ppm from the reset code with ``u`` = 0: for 40 of 128
       channel delays the acquisition moves the code below -64 and loses one
       symbol
     - Medium
     - Bring-up takes ``u`` to the middle of the window (``CDR_MANUAL`` 32
       then 64) before ``LOOP`` is set. At 16 symbols the slower pull-in still
       loses symbols for some delays, which stands on the known-issues list
     - ``tb_lock_plus`` and ``tb_lock_minus`` take over after ``CDR_MANUAL`` 32
       then 64, with symbol accounting from clock 3,000
   * - R2
     - The vote's exit test of 3 closed words has no noise margin: no lock at
       a slicer SER of 1.2e-2 at 128 symbols, and 2 to 5 of 8 seeds fail at
       2.7e-3 at 16
     - Medium
     - ``CLOSE_WORDS`` field, new defaults from a noise sweep (``OPEN_MIN``
       88, ``CLOSE_WORDS`` 6, ``LOCK_WORDS`` 512 at 128 symbols, 12, 11 and
       256 at 16)
     - ``fr_target_lock``, ``tb_lock_plus`` and ``tb_lock_minus`` at the
       nominal noise. The noise sweep was run in the loop simulation only
   * - R3
     - A code step of exactly 64 read as +64 by one rule and -64 by another
     - Low
     - The specification states -64, and the AFE model and the tracker follow
       it
     - ``tb_step_half_ui``
   * - R4
     - The AFE's previous code at ``rst_n`` was not specified, so its ``u``
       could drift from the tracker's by a stale step
     - Low
     - The AFE restarts with ``u`` = 0 and previous code 0
     - ``tb_cdr_reset``
   * - R5
     - Slip events in flight across a datapath reset or an ``AFE_LATENCY``
       change were undefined
     - Low
     - Events survive a datapath reset, none applies to a word captured in
       reset or to the first word after release, and ``AFE_LATENCY`` must
       only change in reset
     - ``tb_manual_steps`` (seed 2, a slip raised before a release) and
       ``tb_cdr_reset``
   * - R6
     - The edges at which ``CDR_FD``, ``CDR_LOCK`` and ``AFE_LATENCY``
       writes act were missing
     - Low
     - Each is given in the specification (``CDR_FD`` and ``CDR_LOCK`` from
       the next update, ``AFE_LATENCY`` only in reset)
     - ``tb_cdr_registers``, bit-exact against the model
   * - R7
     - Lowering ``LOCK_WORDS`` while locked dropped the indicator
     - Low
     - ``CDR_LOCKED`` uses ``OPEN_RUN >= LOCK_WORDS``
     - ``tb_cdr_registers`` (random ``CDR_LOCK`` writes under traffic,
       bit-exact against the model)
   * - R8
     - The signedness of ``FD_STEP`` was not stated
     - Low
     - ``FD_STEP`` is unsigned and takes the sign of the vote
     - ``fr_target_selftest`` and ``tb_lock_minus``
   * - R9
     - The gain reset formulas go negative below 16 symbols
     - Low
     - Each is clamped at 0
     - No test (the clamp acts only below the 16-symbol build)
   * - R10
     - ``CDR_ACQ`` written while tracking brings the acquisition gains back
     - Low
     - The gear and ``CDR_ACQ`` were removed, and the address now answers
       ``PSLVERR``
     - ``tb_apb_errors`` (a read and a write at the freed address)
   * - R11
     - ``AFE_LATENCY`` above 2 exceeds the 12-clock budget
     - Low
     - The specification says that the budget assumes 2
     - No test (the loop keeps 56 degrees of margin at 18 clocks in the loop
       simulation)

3 Second review of the plan
===========================

A second reading of the plan against the requirements found three cases. Each
is kept below with what the design does about it and the test that shows it.

.. list-table:: Findings of the second review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - Units that pick up new settings as words enter them would judge the
       two words still in the FFE with the new ``h1`` and the old taps, so one
       APPLY that moves the equalization between the FFE and the DFE corrupts
       about two words
     - High
     - The ingress stamps the whole active set on every word and every later
       unit uses the copy that travels with its word (section 6.1 of the
       specification), so one APPLY takes effect on one word boundary
     - ``tb_apply_equalizer`` (48 applies of two correct equalizations under
       traffic, zero PRBS errors required, at 16 and 128 symbols)
   * - S2
     - With adaptation frozen at a value away from its register, an APPLY
       made for another field would restore the register value, and a field
       that software writes on purpose might never reach the datapath
     - Medium
     - An APPLY copies a field only when its register was written since the
       previous APPLY and its adaptation is off, and never touches an enabled
       field (section 6.1)
     - ``tb_adapt_apply`` (APPLY of other fields while values adapt or are
       frozen, a register written on purpose while disabled), bit-exact
       against the model
   * - S3
     - A reset that restarts the slip tracker from the code alone, while the
       AFE keeps an unwrapped phase above 127, misses the next forward slip
       and a duplicate symbol reaches the FEC
     - High
     - The tracker keeps ``u`` through a datapath reset, and ``rst_n`` sets
       ``u`` to 0 in both the block and the AFE, which also restarts from
       code 0 (sections 3 and 4.3)
     - ``tb_slip_after_dp_reset`` and ``tb_slip_after_rst_n`` (``u`` taken to
       150 before the reset, then past 192, at AFE latencies 1, 2 and 8)

4 Later changes
===============

Two later changes touched the architecture. The clock recovery gained guards
against a mistuned eye and lost its acquisition gear, and the detector delay
moved from flops into a RAM ring behind the RAM wrapper. The table below keeps
the faults found in them, in testing and integration and by a review of the
changed rules against the requirements and the specification.

.. list-table:: Findings of the later changes
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - L1
     - With every value adapting from a mistuned set and the vote on, the
       integral of wrong decisions on closed words and votes from short
       passages through a closed eye pump ``FREQ``, and the phase rotates
       through tens of slips
     - High
     - ``KI_OPEN`` holds the integral on closed words and ``VOTE_WORDS``
       lets only a long passage vote. At 128 symbols ``PAM4_ONLY`` keeps NRZ,
       whose eye is open for a few words a passage, unguarded (section 6.6)
     - ``tb_adapt_lock_plus`` and ``tb_adapt_lock_minus`` on 8 seeds, the
       four convergence tests at the reset values with the slip count checked,
       and the model sweep quoted in the README
   * - L2
     - The acquisition gear made acquisition slower in every measurement
     - Low
     - The gear and ``CDR_ACQ`` were removed
     - ``tb_apb_errors`` (the freed address answers ``PSLVERR``)
   * - L3
     - From a random start state the row pointer of the detector ring holds
       a row outside the RAM at the first edge, in reset, and the RAM reads it
     - Low
     - Both RAM ports stay idle in reset
     - Every top-level test runs from a random start state, and the delay
       proof takes the read data as live from the second step out of reset
   * - L4
     - A read of the ring that meets the write of the same row would take
       the macro's collision behaviour
     - Medium
     - The ring has exactly 52 rows and reads the row that the write pointer
       holds after the edge, which is never the row written at it
     - ``a_read_misses_write`` and the delay proof (``make formal``)
   * - L5
     - With ``PAM4_ONLY`` set, an APPLY that switches between PAM4 and NRZ
       moves the guards at once, while the next 11 loop updates still judge
       words of the old line code, so a short PAM4 passage can vote or an NRZ
       word can be held from the integral
     - Medium
     - The word's ``MODE.NRZ`` travels with its detector sum through the
       three detector stages, and each update takes the guards of the line
       code of the word it judges (section 6.6). The model carries the line
       code in the same way
     - ``tb_cdr_line_code`` on 8 seeds at 16 symbols and one at 128, which
       switches the line code both ways under the running loop with
       ``PAM4_ONLY`` set and clear, checks the held integral and the vote of
       every update against the word's own line code, and counts the updates
       that the active mode would have judged otherwise. At 128 symbols the
       run now passes, because every update that would judge a word of the
       replaced line code falls inside the hold of L10. ``a_nrz_with_word``
       checks the detector stages
   * - L6
     - The bring-up text gave a passage of at least 17 words at 16 symbols,
       while ``VOTE_WORDS`` resets to 24 there
     - Medium
     - The figure was removed, and the text now says that the loop still
       pulls in at 200 ppm at 16 symbols with these values
     - ``fr_target_lock``, ``tb_adapt_lock_plus`` and
       ``tb_adapt_lock_minus`` (NRZ among their seeds)
   * - L7
     - The two bring-up writes of ``CDR_MANUAL`` made during a datapath
       reset act as one step of 64, which reads as -64 and puts ``u`` on the
       floor of the slip window
     - Medium
     - Section 6.6 now says that both writes must land out of reset, the
       second after the first has acted
     - ``tb_lock_plus`` and ``tb_lock_minus`` make the writes in that order
   * - L8
     - The frequency scale of one code a clock was given for 128 symbols
       only, and the effect of ``VOTE_WORDS`` at or above ``LOCK_WORDS``, or
       of a ``LOCK_WORDS`` raised during a passage, was not stated
     - Low
     - Both are given in section 6.6
     - ``tb_cdr_registers`` (random ``CDR_LOCK`` writes under traffic,
       bit-exact against the model)
   * - L9
     - Five rules are not written down: a ``CLOSE_WORDS`` lowered below the
       running closed count, the exit sign at ``CLOSE_WORDS`` of 1, the
       ``CDR_FREQ`` and ``CDR_LOCKED`` read at the edge after ``DP_RESET`` is
       set, the edge of the first update after a release, and whether the
       vote state runs with ``FD_STEP`` at 0
     - Low
     - Each rule is now given in section 6.6. The behaviour of the RTL and
       the model was kept, because each is what a user of the loop expects
     - ``tb_cdr_registers``, ``tb_close_words`` and ``tb_cdr_reset``,
       against the model, and ``tb_cdr_spec_exit_sign``,
       ``tb_cdr_spec_close_lowered``, ``tb_cdr_spec_vote_off``,
       ``tb_cdr_spec_release`` and ``tb_cdr_spec_dp_reset`` against the
       testbench's reference of the specification
   * - L10
     - A PAM4 word sliced as NRZ, or the reverse, near a line-code switch
       closes the eye and biases the detector sum by about -28 a symbol, so
       six such words kick the phase and end the locked passage, and the next
       switch fires a false vote (0.107 UI of error and a half-UI rotation at
       128 symbols)
     - High
     - An APPLY that changes ``MODE.NRZ`` holds the loop for the next 23
       updates (``SWITCH_HOLD``, section 6.6), which take no word and leave
       ``FREQ``, the vote state and ``CDR_LOCKED`` as they stand
     - ``tb_cdr_line_code`` and ``tb_cdr_line_code_toggle`` on 8 seeds at 128
       symbols, with every update checked against the hold

5 Review of the FEC decoder plan
================================

The FEC decoder's plan was reviewed before design work by a reviewer who read
only the requirements, the plan and the receiver's output port. Each finding
below was worked through the plan, and the plan was changed. The table keeps
each finding with the tests that cover it. The top-level tests are those of
``dv/fec/tb/tests.mk`` and compare the outputs and every register read with
the C model.

.. list-table:: Findings of the FEC decoder review
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - With S0 = 1 and Sj = alpha^(100(j-1)) for j = 1 to 29, riBM returns a
       lambda of degree 1 with register length 2, one root is found, one
       symbol is changed and the result is not a codeword, with the flag low
     - High
     - A codeword is correctable only when L <= 15, deg lambda = L and the
       root count is L, with L from riBM's step counter (section 6.1 of
       ``doc/fec_interface.rst``)
     - ``tb_fec_decoder`` ``short_locator`` (the F1 syndromes on A, on B and
       on both, and other words with deg lambda below L) and ``count_high``
       (16 to 40 errors, each decision and correction against the C
       reference), ``tb_core_smoke`` (the F1 syndromes, and 16 to 40 errors with
       every correction checked to be a codeword), and at the top level
       ``fec_syndrome_degree`` (the F1 syndromes on A or B) and
       ``fec_many_errors`` (16 to 40 errors, every decoded codeword encoded
       again by the model)
   * - F2
     - The textbook Forney rule applied to riBM's evaluator gives a wrong
       value at every error position
     - High
     - The extra X^30 factor is folded into the exponents of omega's scan
       constants in the Chien unit (``OMEGA_SHIFT``)
     - ``tb_fec_decoder`` compares every error value of ``fr_fec_chien`` in
       every test with the true values of its C reference, which decodes by
       Berlekamp-Massey and the textbook Forney rule and returns the injected
       errors wherever 15 or fewer were injected. ``tb_core_smoke`` compares
       the error values at every symbol
   * - F3
     - At four lanes, AM_PERIOD 19 and one lane 120 words late, alignment is
       declared one marker period off and never ends
     - High
     - A marker count modulo 16 in every marker, alignment only on equal
       counts, and an end of alignment after a programmable run of
       uncorrectable pairs
     - ``fec_skew_max`` (exactly ``SKEW_WORDS``, aligns), ``fec_skew_over``
       (``SKEW_WORDS + 1``) and ``fec_skew_period`` (more than a marker
       period), the last two never aligning, each at four ``AM_PERIOD``
       values from ``AM_PERIOD_MIN`` over its eight seeds at four lanes,
       ``fec_skew_near_marker`` (a tag that meets the next marker's),
       ``fec_skew_16_periods`` (a lane 16 marker periods behind within
       ``SKEW_WORDS``, aligned on equal counts and ended by the uncorrectable
       run, at four and two lanes) and ``fec_uncorrectable_run``, ``tb_deskew`` (skews 0 to ``SKEW_WORDS``,
       skew of ``SKEW_WORDS + 1``, count mismatch), and the protocol models
       of ``make fec-model``, which runs outside CI
   * - F4
     - An unlock, a datapath reset or ``rst_n`` in mid-pair either cuts the
       pair being presented or drops whole pairs
     - High
     - At an end of alignment or ``RESTART`` only the pair being gathered is
       discarded and whole pairs drain. A reset drops everything at once and
       the pair being presented can end short (section 3)
     - ``fec_restart``, ``fec_dp_reset`` and ``fec_rst_n``, each landing at
       every word of a pair with pairs inside, ``tb_gearbox`` (an end of
       alignment after every word index), ``tb_deskew`` (``RESTART`` one
       clock before, with and after a tag, an unlock and the end of an
       uncorrectable run, and RESTART one clock before, with and after an
       overflow), ``tb_fec_decoder`` ``discard`` (a pair cut after each word
       in turn) and ``reset``, ``fec_align_loss_words`` (an end of alignment
       by a bit slip or an unlock at every word of the pair being gathered,
       at four and two lanes), and ``fec_system_events`` (``RESTART`` while
       aligned under traffic in the system test)
   * - F5
     - A bit slip is found only after ``MARKER.LOSS`` markers, so up to 57
       pairs are decoded from a slipped lane
     - Medium
     - A marker that fails while its sync field shows 1 to 4 bits from its
       expected place is a slip and ends alignment at once
     - ``fec_bit_slip`` (a lane that loses or gains two bits while aligned,
       with the uncorrectable run on and off, exactly one alignment loss),
       and ``tb_lock`` ``slip`` (1, 2 and 4 bits both ways and across word
       edges, and 5 bits as an ordinary bad marker)
   * - F6
     - A marker at offsets 176 to 255 ends beyond a 295-bit window
     - Low
     - Every marker check sees 375 bits of two valid words
     - ``fec_marker_offsets`` (eight offsets on each lane, every offset from
       0 to 255 over its eight seeds at four lanes) and ``tb_lock``
       ``offsets`` (markers at every offset from 0 to 255, found in search
       and checked in place)

The alignment protocol was model-checked before the deskew was written
(section 5.5 of ``doc/fec_interface.rst``). Its findings are listed in the
following table with the rule that was taken from each and the tests that
cover it. The models are ``align_messages`` and ``align_pipeline`` of ``make
fec-model``, and the names in quotes are their error messages and covers.

.. list-table:: Findings of the alignment protocol models
   :header-rows: 1
   :widths: 4 34 28 34

   * - No.
     - Failing case
     - Rule
     - Covered by
   * - P1
     - A tag that waits longer than a marker period less the skew meets a
       tag of a marker a whole count cycle away with the same count
     - A tag within 30 clocks of the word that completes its marker's window
       (section 5.2)
     - ``tb_lock`` (every tag at ``LOCK_TAG_LATENCY`` edges against its
       reference), ``tb_deskew`` tags at the 30-clock limit (aligned, every
       word once and in order) and one clock over it, ``fec_lock_latency`` (``ALIGNED`` within 31 edges of the
       last marker check, every lane in search within the limit after a
       ``RESTART``), and ``align_pipeline`` ("aligned on different markers")
   * - P2
     - Without a release rule, the controller takes a lock's state and tags
       from before a search command as new and opens an attempt on a stale
       tag
     - A lane is released only after it has shown a state other than locked
       since the last search command (section 5.2)
     - ``fec_stale_tags`` (``RESTART`` 1 to 14 clocks after the last lane's
       marker check), ``tb_deskew`` stale tags after restart, and
       ``align_messages`` ("aligned on a stale tag")
   * - P3
     - With a FIFO of ``SKEW_WORDS + 2`` words and tags one clock late, the
       leading lane holds a whole FIFO from its tag when the last tag
       arrives, its occupancy reads 0 and the lanes are read one word apart
     - A FIFO holds at least ``SKEW_WORDS`` words more than the tag latency
       plus 2, which gives the tag latency limit (section 5.2)
     - ``fec_skew_max`` and ``fec_fifo_bound`` (the last lane exactly
       ``SKEW_WORDS`` behind), ``align_pipeline`` ("FIFO holds DEPTH words
       from the tag at alignment"), and the deskew proof of ``make
       fec-formal`` with tags up to ``DEPTH - 1 - SKEW`` words old
   * - P4
     - Lanes within ``SKEW_WORDS`` words of each other never overflow a FIFO
       of ``SKEW_WORDS + 3`` words, and an overflow needs valid gaps that
       move one lane further from the others
     - An overflow is a write into a FIFO that holds ``FIFO_DEPTH`` words
       from its read pointer, and it ends alignment (section 5.4)
     - ``fec_fifo_bound`` (stalls that keep every lane within
       ``SKEW_WORDS``, no alignment loss), ``fec_fifo_overflow`` (one-word
       gaps on the last lane until the overflow), both also at two lanes,
       ``fec_overflow``, ``tb_deskew`` overflow and realignment and
       ``RESTART`` against the overflowing write, and ``align_pipeline``
       ("write overtakes the read pointer")
   * - P5
     - When the last lane to lock leads the others, its first tag comes a
       period after the tags that opened the first attempt, and one skew
       error is counted on a link without faults
     - One skew error is stated for this case, and the next marker aligns
       (sections 5.5 and 10)
     - ``fec_late_leader`` (exactly one skew error and the stream from the
       next marker), ``tb_deskew`` leading lane locks last, and the cover
       "skew error on a clean link" of ``align_pipeline``

6 Review of the calibration engine plan
=======================================

The calibration engine plan was reviewed before any design work by a reviewer
who read only the requirements and the plan, with the receiver's plan, its AFE
interface and its channel model for context. The reviewer worked cases through
ordinary operation, the limits, errors and mode changes, and recomputed the
budgets. Every finding was fixed in the plan before the specification was
written. The findings are listed in the following table with the test or run
that covers each.

.. list-table:: Findings of the calibration engine review
   :header-rows: 1
   :widths: 4 32 8 28 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - An activity guard that counted sign changes passed a noise-only line,
       which has more sign changes than a live one, and the codes wandered.
       A stuck sub-ADC drove its neighbours' codes to the rails, and a
       period-4 pattern passed too
     - High
     - The guard checks every ``C(k)`` of a block against ``GUARD.LOW`` to
       ``GUARD.HIGH``, and a block outside the window moves no code
       (section 5.4 of the specification)
     - ``cal_guard_noise``, ``cal_guard_stuck`` (each time position in
       turn), ``cal_guard_period`` (every code unmoved, every block counted
       as skipped) and ``cal_guard_edges`` (equality passes, one unit beyond
       is skipped), and the window figures of ``fr_cal_target_detector``
   * - C2
     - 8-bit codes of 1/8 UI could not hold seven sub-ADCs at +0.1 UI and one
       at -0.1 UI, which needs +179 on the odd one
     - Medium
     - 9-bit codes of 1/4 UI at 1/1024 UI a step (section 3.2)
     - The C2 skew set in ``fr_cal_target_converge``, and
       ``cal_saturation`` (a skew beyond the range stops at the rail with its
       count and status while the others converge)
   * - C3
     - A common-mode hold of one LSB let the code sum run to -24 in one update
       with a step of 4
     - Medium
     - Every code moves by ``-q``, the rounded mean of the stepped codes
       limited to the step, which keeps the sum within ``GROUPS/2``
       (sections 6.3 and 6.4)
     - ``cal_common_mode`` (acquisition steps and a code write far from
       zero, the sum back by at most one step an update, then held), the
       bound over random starts in ``fr_cal_selftest``, and the assertion of
       the bound in ``fr_cal_update``
   * - C4
     - The convergence target as an RTL run of eight seeds of 1.3 million
       clocks exceeded the CI budget
     - Medium
     - The targets are measured in the model, the RTL is checked bit-exact
       against the model on the same seeds over shorter runs, and the
       channel forms its interpolation weights once a word
     - ``fr_cal_target_converge`` in ``make test``, ``cal_bitexact`` on 8
       seeds, and the engine's two-core CI share in the README
   * - C5
     - A register read set could straddle a decide edge, so a ``D(4)`` read
       no longer equalled ``C(4) - C(3)`` of the same set
     - Low
     - ``C`` and ``D`` of the last block are copied by the counters'
       snapshot command (section 8.3)
     - ``cal_snapshot`` (a snapshot, decide edges passing, one block's read
       set) and the snapshot cases of ``cal_meet``
   * - C6
     - Interpolator code steps make the pair across the word boundary one
       code step off one UI at every word under drift, not one pair a block
     - Low
     - The bias is stated (section 7) and measured
     - ``fr_cal_target_loop`` at +200 and -200 ppm (``make cal-loop``)

7 Resets and port timing at sign-off
====================================

The reset formation and the constraints that all three blocks share were
worked through against the requirements' sign-off rule, with one case for
each fault. The table below keeps the findings with the check that covers
each.

.. list-table:: Findings of the reset and port timing review
   :header-rows: 1
   :widths: 4 32 8 28 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - One port delay of 482 ps with neither ``-min`` nor ``-max`` is also
       the smallest delay, so a receiver's ``rx_data`` flop driving the FEC
       decoder's ``lane_data`` input register, one clock-to-output and a wire
       apart, passes every hold check by about 480 ps
     - High
     - Smallest delays of 32 ps at the inputs and -70 ps at the outputs
       (section 3 of ``doc/implementation.rst``), and hold repaired against
       them in the layout
     - The port slack lines of the layout check at WC and BC (``make pnr``)
   * - R2
     - A ``DP_RESET`` write landing one edge before a calibration decide edge
       moves codes at the next edge if the clear of the decide-edge flop
       reaches the code register after its setup window. With the clear arcs
       not followed by the timer and every asynchronous pin cut in synthesis,
       no report holds the path
     - High
     - Every stage of the layout flow follows the clear arcs, so the paths
       from the ``DP_RESET`` register through the reset tree to data pins
       and ports are timed and repaired
     - The clear arc and reset slack lines of the layout check at WC and BC
       (``make pnr``)
   * - R3
     - The synchronizer's output was its last stage ANDed with ``rst_n``, so
       a low pulse on ``rst_n`` too short to clear the chain cleared and
       released every flop behind it unsynchronized
     - High
     - The output is the last stage alone, and the constraints cut only the
       paths from ``rst_n`` to and through the synchronizers' clears
     - The layout check's count of timed paths from ``rst_n``, which must be
       0 (``make pnr``)
   * - R4
     - With R3 fixed, a two-state simulation from random values can start
       with the system reset's chain low and the datapath reset's chain
       released. The datapath chain's clear is then low from time 0 with no
       edge, and the datapath runs unreset at the first clock edge
     - Medium
     - The datapath reset also follows its synchronizer's clear by level,
       and every testbench starts with a falling edge of ``rst_n``
     - The runs from random two-state values that start in that state
       (``make test``): the FEC decoder's top-level runs at seeds 6 and 8
       and four of its system runs in the simulator, the engine's system run
       at seed 1, and six receiver runs at 128 symbols in the simulator
