.. ============================================================================
.. implementation.rst
.. Synthesis results of the three blocks
.. ============================================================================

=====================
Implementation report
=====================

1 Synthesis set-up
==================

``make synth`` synthesizes the 128-symbol build (``rtl/fr_top_128.f``) for the
ASAP7 RVT cells at the slow corner with the constraints of
``syn/fr_top.sdc``, and ``make synth SYNTH_SIZE=16`` does the same for the
16-symbol build. The clock is 2409 ps (415.04 MHz), and every port except the
clock has an input or output delay of a fifth of the period (482 ps). The four
histogram RAMs, and at 128 symbols the detector delay, are built from the
platform's ``fakeregfile_128x64`` macro, read from its Liberty file. The
hierarchy of the units is kept so that each unit can be reported on its own,
and the detector delay is reported with the top-level glue. The worst slack
of a unit is taken over the register endpoints that it holds, timed with ideal
clocks and with wires estimated from fan-out. The synthesis tool also gives a
worst slack from its own layout estimate, which includes the clock tree and
port buffers. The 16-symbol build is laid out by ``make pnr`` (section 3).

2 Results
=========

The tables below give the figures that ``make synth`` printed for this
release at 128 symbols, and that ``make synth SYNTH_SIZE=16`` (the synthesis
step of ``make pnr``) printed at 16 symbols.

.. list-table:: Synthesis at 128 symbols, slow corner, 2409 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
   * - ``fr_regs``
     - 5,259
     - 316
   * - ``fr_ingress``
     - 61,011
     - 227
   * - ``fr_ffe``
     - 180,251
     - 152
   * - ``fr_dfe``
     - 54,957
     - 484
   * - ``fr_decode``
     - 2,069
     - 1,556
   * - ``fr_prbs_check``
     - 2,146
     - 481
   * - ``fr_cdr``
     - 22,554
     - 88
   * - ``fr_mlse``
     - 816,391
     - 156
   * - ``fr_adapt``
     - 7,263
     - 617
   * - ``fr_hist``
     - 1,913
     - 352
   * - Top-level glue and detector delay
     - 551
     - 361
   * - Total
     - 1,154,365
     - 88

The layout estimate gave a worst slack of 9 ps at 128 symbols, and the run
took 275 s on four threads. The glue holds the five register file macros of
the detector delay, so the build carries nine macros in all.

.. list-table:: Synthesis at 16 symbols, slow corner, 2409 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
   * - ``fr_regs``
     - 5,416
     - 84
   * - ``fr_ingress``
     - 11,759
     - 215
   * - ``fr_ffe``
     - 23,421
     - 281
   * - ``fr_dfe``
     - 7,346
     - 1,075
   * - ``fr_decode``
     - 269
     - 1,365
   * - ``fr_prbs_check``
     - 662
     - 746
   * - ``fr_cdr``
     - 3,629
     - 320
   * - ``fr_mlse``
     - 112,534
     - 271
   * - ``fr_adapt``
     - 4,127
     - 516
   * - ``fr_hist``
     - 1,225
     - 136
   * - Top-level glue and detector delay
     - 8,265
     - 419
   * - Total
     - 178,653
     - 84

The layout estimate gave a worst slack of 124 ps at 16 symbols, and the run
took 47 s on four threads. The detector delay is held in flops at this size,
and the four histogram macros are the only macros. The MLSE has one block at
this size against eight at 128 symbols.

3 Layout
========

``make pnr`` takes two builds whole through synthesis and then through the
OpenROAD flow scripts on ASAP7, at the WC and BC corners: the receiver at 16
symbols (``make pnr-layout``) and the FEC decoder at two lanes (``make
fec-pnr-layout``). Both read ``syn/config.mk`` and the constraints of ``make
synth``. The make target gives the config the top module, the nickname, the
synthesized netlist and the macro placement script (``FR_DESIGN``,
``FR_NICKNAME``, ``FR_NETLIST`` and ``FR_MACROS``), and every other setting is
shared. The reset nets are timed from placement on. A script
(``syn/check_layout.py``) reads the flow's reports and fails on any miss or on
a report or section that it cannot read.

3.1 Receiver
------------

The four histogram register files are placed in one column at the left edge
of the core with their pins towards it (``syn/macros.tcl``), because the
flow's own macro placement left a channel that the router could not clear.

The table below gives the figures that the check printed for this release.

.. list-table:: Layout of the 16-symbol build
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, without taps and fillers
     - 194,545, of which 4 are macros
   * - Cell area and core area
     - 28,169 um2 and 53,817 um2 (52.3 percent)
   * - Signal nets and unrouted nets
     - 214,774 and 0
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC and BC
     - 736.2 ps and 1,103.1 ps
   * - Worst hold slack, WC and BC
     - 51.8 ps and 19.4 ps
   * - Flow run time
     - 3.9 min on eight cores

The equivalence check proves the synthesized and the routed netlist equal to
the RTL from reset (``make pnr``, 10 min in all on eight cores). The
synthesized netlist also passes a locked slicer-mode run against the model in
the simulator, and from unknown state it leaves reset with every control
output and every readable register known.

3.2 FEC decoder
---------------

The four-lane build holds 583,231 cells, so the two-lane build
(``rtl/fr_fec_top_2.f``) is laid out instead. ``make fec-pnr-synth`` runs
``make fec-synth FEC_SYNTH_SIZE=2`` with the inner stages kept for the
equivalence check. The build holds 19 register file macros: four for the
deskew FIFO of each lane and eleven for the data delay of the correction
unit. ``syn/fec_macros.tcl`` places the FIFOs in a row along the bottom edge of
the core and the data delay in a row along the top edge, each macro mirrored
so that its pins face a channel of cell rows on its right. The positions
follow from the core area, on a grid of 0.432 um by 2.16 um.

The first run placed the macros unmirrored, with their pins towards the
channel on their left. The pins then lie on vertical M5 tracks, and the router
stopped with 5,081 violations and unrouted nets. Of the 4,942 violations in
its report, all but 36 lay on the pin edges of the macros, nearly all of them
spacing faults and shorts on M4. The mirrored placement routes clean. Timing met in both runs (620 ps of setup
slack after global routing in the second).

The table below gives the figures that the check printed for this release.

.. list-table:: Layout of the two-lane FEC decoder
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, without taps and fillers
     - 343,340, of which 19 are macros
   * - Cell area and core area
     - 50,651 um2 and 95,624 um2 (53.0 percent)
   * - Signal nets and unrouted nets
     - 346,240 and 0
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC and BC
     - 600.7 ps and 1,069.0 ps
   * - Worst hold slack, WC and BC
     - 38.1 ps and 14.4 ps
   * - Flow run time
     - 18.4 min on six cores of a shared machine

The worst setup path at WC ends in the syndrome unit's word sum, and the worst
hold path at BC at a write data pin of a deskew FIFO macro. The equivalence
check and the simulation of the FEC decoder's netlists are not part of these
figures.

4 Timing fixes
==============

The paths below failed or came close in earlier runs of ``make synth``, and
each was fixed in the RTL with no change of latency.

- The trim stage of ``fr_ingress`` (-440 ps) took the ADC port through the
  multiply-add, the rounding add and the saturation in one stage. The capture
  stage now reduces the products to a carry-save pair and resolves only the
  carry out of the 14 fraction bits. The short final add and the saturation
  moved into the alignment stage, ahead of the order selection and the
  rotator.
- ``fr_ffe`` moved between -15 and +34 ps from run to run. The word's cursor
  now selects the 135-sample window from the span once per word, ahead of the
  products, so the products are formed at 128 positions only. Stage 1 takes
  the radix-4 Booth rows through six levels of a carry-save tree and registers
  four rows. Stage 2 adds the last two levels, the prefix add, the shift and
  the saturation, which is found under a mask of the shift.
- ``fr_dfe`` (-112 ps, later -43 ps) formed the post-cursors and the shifted
  thresholds of each word from ``h1`` in its first stage, with a fan-out to
  every comparator. They are now formed a clock earlier, from the settings of
  the word in the FFE's second stage, and registered with the word. Stage 1
  also forms the compensated sample and the error for each of the four
  possible previous decisions, and stage 2 only selects.
- ``fr_cdr`` (-63 ps) took a gain select into the three-input ``FREQ`` add,
  which synthesis built as a ripple chain. The sum is now a carry-save step
  and a written-out prefix add ahead of the saturation.
- The 48-bit PRBS bit counter of the register file (-28 ps) was built as a
  ripple chain. The counters now add the narrow increment to the low bits and
  increment the upper bits through a log-depth AND prefix.
- ``fr_cdr`` (-38 ps at 16 symbols, after the line-code hold) took
  ``CLOSE_WORDS`` through the closed-run compare and the rotation vote into
  the ``FREQ`` add. The sums with and without ``FD_STEP`` are now both formed
  from the entry and exit signs, the vote selects one, and a single
  saturation follows.
- The add-compare-select step of ``fr_mlse`` (-85 ps) read shared source
  registers with a fan-out of nine to ten. Every step now keeps its own copy
  of the four weighted terms of the observation, loaded a word ahead.

Wire estimates grow with the size of the build, so the same unit shows less
slack in the 1.2 million cell build than when it is synthesized with fewer
units. The layout estimate of the whole 128-symbol build leaves 9 ps.

5 FEC decoder
=============

``make fec-synth`` synthesizes the FEC decoder at four lanes
(``rtl/fr_fec_top_4.f``) for the same cells, corner, clock and constraints as
the receiver, with the hierarchy of its units kept. The deskew FIFOs and the
data delay are built from the ``fakeregfile_128x64`` macro. The table below
gives the figures that it printed. The worst slack of a unit is taken over its
register endpoints with ideal clocks.

.. list-table:: FEC decoder synthesis at four lanes
   :header-rows: 1

   * - Unit
     - Instances
     - Cells each
     - Macros
     - Worst slack (ps)
   * - ``fr_fec_regs``
     - 1
     - 9,997
     - 0
     - 360
   * - ``fr_fec_lock``
     - 4
     - 9,585
     - 0
     - 483
   * - ``fr_fec_deskew``
     - 1
     - 23,808
     - 16
     - 449
   * - ``fr_fec_gearbox``
     - 1
     - 17,433
     - 0
     - 363
   * - ``fr_fec_syndrome``
     - 2
     - 36,973
     - 0
     - 230
   * - ``fr_fec_kes``
     - 2
     - 82,321
     - 0
     - 302
   * - ``fr_fec_chien``
     - 2
     - 121,160
     - 0
     - 129
   * - ``fr_fec_correct``
     - 1
     - 12,726
     - 22
     - 940
   * - Total
     -
     - 583,231
     - 38
     - 129

The layout estimate of the whole design leaves 52 ps, on the Chien unit's
evaluation of omega. The script also takes the worst path of every section of
the estimate, and that figure is -13 ps. The paths below 50 ps there run from
a register to a port of a repeated unit (the Chien unit's decision and error
values, the lock's tag, the key from the key equation to the Chien unit),
timed against the synthesis tool's own budget at that port, while the whole
paths through those ports keep more than 1,100 ps.

The following changes were made in the RTL for timing. The Chien unit takes
a^255 and a^511 of its inverse in stages of their own, taken out of the
error-value delay, and its scan registers load the key as it arrives, with the
load factor moved into the per-unit constants. The key equation engine keeps
a copy of ``delta_0``, ``gamma``, ``delta_1`` and ``theta_0`` for every eight
cells (kept apart from synthesis by an attribute) to cut their fan-out, takes
its first iteration with the load and its last in the result, and iterates
while idle so that no hold select sits in the loop. The syndrome unit loads
its word sum every clock.

At two lanes (``make fec-synth FEC_SYNTH_SIZE=2``, the synthesis step of the
layout) the build holds 309,088 cells, of which 29,731 are registers and 19 are
macros, with a worst register-endpoint slack of 232 ps in the Chien unit. The
layout estimate of synthesis gave -11 ps there, and the layout meets timing
with 600.7 ps to spare (section 3.2).

6 Calibration engine
====================

``make cal-synth`` synthesizes the calibration engine at 128 symbols
(``rtl/fr_cal_top_128.f``) for the same cells, corner, clock and constraints
as the receiver, with the hierarchy of its four units kept. The engine has no
RAM. The table below gives the figures that it printed.

.. list-table:: Calibration engine synthesis at 128 symbols
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
   * - ``fr_cal_regs``
     - 4,246
     - 97
   * - ``fr_cal_sign``
     - 3,423
     - 382
   * - ``fr_cal_correlate``
     - 1,173
     - 620
   * - ``fr_cal_update``
     - 3,713
     - 713
   * - Top-level glue
     - 16
     - 558
   * - Whole engine
     - 12,571
     - 97

The layout estimate of synthesis leaves 81 ps on the whole engine. One change
was made in the RTL for timing. The first synthesis missed the clock by 25 ps
on the path from the common-mode hold through the new codes, the rail
compares and the saturation count into the register file's saturating
counters. The update unit now forms the code sum in its first decide stage
and the sum of the stepped codes in its second, so that its third stage
registers the new codes and the saturation flags, and the decide edge only
loads the codes and counts registered flags. It also registers the decide
condition of the controller, which cut the fan-out of its count compare into
the counters.
