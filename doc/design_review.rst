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
     - Not yet covered (closed-loop clock recovery)
   * - 2
     - A manual write from 127 to 0, or the takeover from manual to loop,
       moves the sampling grid with no slip event
     - Medium
     - The tracker watches the code register whatever sets it, and the loop
       loads its accumulator from the manual code
     - Not yet covered (slip tracker)
   * - 3
     - Fixed clock-depth MLSE taps read a slip bubble as data
     - High
     - Every unit with state carried between words advances only on valid
       words
     - Not yet covered (MLSE and slip stage)
   * - 4
     - A new ``a`` or eight FFE tap writes land mid-word and split words
       between two settings
     - High
     - Settings move from a shadow with ``CTRL.APPLY`` and travel with each
       word from the ingress on
     - ``tb_apply`` (taps, shift and thresholds under traffic, back-to-back
       applies), ``tb_random`` and ``tb_random_reset`` at 16 and 128 symbols,
       bit-exact against the model
   * - 5
     - The Mueller-Muller zero on ``y`` fights the DFE post-cursor, so the
       phase walks with adaptation on
     - High
     - The detector uses ``z``, and the first pre-cursor tap is frozen while
       the loop is closed
     - Not yet covered (clock recovery and adaptation)
   * - 6
     - A histogram of raw ``y`` shows a closed eye on a clean link with
       ``h1`` = 0.5
     - Medium
     - The histogram bins ``z``
     - Not yet covered (histogram)
   * - 7
     - Histogram read-modify-write with samples X, Y, X or X, X on one RAM
       word loses a count
     - Medium
     - Every read compares with every write in flight, youngest first, and a
       clear starts only with the pipeline empty
     - Not yet covered (histogram)
   * - 8
     - Two add-compare-select steps do not fit one clock
     - High
     - One step per pipeline stage
     - Not yet covered (MLSE)
   * - 9
     - Eight MLSE blocks at any size leave the 16-symbol layout close to full
       size
     - High
     - Blocks of 16 symbols, ``MLSE_BLOCKS = SYMBOLS/16``
     - Not yet covered (MLSE)
   * - 10
     - At +200 ppm the line carries 128.0256 symbols a clock against 128 taken,
       so a symbol is lost every 39 clocks
     - High
     - None within the stated clock and ports. Listed as a miss
     - Not yet covered (slip stage)
   * - 11
     - Offset add, multiply, shift, rounding and saturation in one ingress
       stage take 2.8 to 3.1 ns
     - Medium
     - Side registers hold the effective gains and constants, so the stage is
       one multiply-add
     - ``make synth``, worst slack of ``fr_ingress`` (section 2 of
       ``doc/implementation.rst``)
   * - 12
     - A sample waits up to a clock in the slip buffer, so the loop budget is
       13 to the oldest sample
     - Medium
     - The phase register is the code register and the FFE takes two stages
     - Not yet covered (closed loop)
   * - 13
     - Lock from a random phase at 200 ppm needs pull-in through cycle slips
     - Medium
     - Gains designed in the model, with an acquisition gear
     - Not yet covered (closed loop)
   * - 14
     - In NRZ the inner level estimates never adapt, so a threshold from them
       is wrong
     - Medium
     - The NRZ threshold is the midpoint of the outer estimates
     - Not yet covered (adaptation)
