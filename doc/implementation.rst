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
clock has a largest input or output delay of a fifth of the period (482 ps)
and the smallest delays of section 3. The four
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
     - 5,269
     - 268
   * - ``fr_ingress``
     - 60,898
     - 307
   * - ``fr_ffe``
     - 180,272
     - 172
   * - ``fr_dfe``
     - 54,791
     - 414
   * - ``fr_decode``
     - 2,070
     - 1,511
   * - ``fr_prbs_check``
     - 2,143
     - 232
   * - ``fr_cdr``
     - 22,507
     - 122
   * - ``fr_mlse``
     - 816,290
     - 160
   * - ``fr_adapt``
     - 7,228
     - 463
   * - ``fr_hist``
     - 1,891
     - 457
   * - Top-level glue and detector delay
     - 511
     - 224
   * - Total
     - 1,153,870
     - 122

The layout estimate gave a worst slack of 47 ps at 128 symbols, and the run
took 639 s on two threads. The glue holds the five register file macros of
the detector delay, so the build carries nine macros in all.

.. list-table:: Synthesis at 16 symbols, slow corner, 2409 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
   * - ``fr_regs``
     - 5,421
     - 320
   * - ``fr_ingress``
     - 11,782
     - 213
   * - ``fr_ffe``
     - 23,478
     - 301
   * - ``fr_dfe``
     - 7,375
     - 990
   * - ``fr_decode``
     - 256
     - 1,345
   * - ``fr_prbs_check``
     - 651
     - 943
   * - ``fr_cdr``
     - 3,618
     - 313
   * - ``fr_mlse``
     - 112,709
     - 258
   * - ``fr_adapt``
     - 4,119
     - 513
   * - ``fr_hist``
     - 1,254
     - 563
   * - Top-level glue and detector delay
     - 8,247
     - 401
   * - Total
     - 178,910
     - 213

The layout estimate gave a worst slack of 36 ps at 16 symbols, and the run
took 35 s on four threads. The detector delay is held in flops at this size,
and the four histogram macros are the only macros. The MLSE has one block at
this size against eight at 128 symbols.

3 Layout
========

``make pnr`` takes three builds whole through synthesis and then through the
OpenROAD flow scripts on ASAP7, at the WC and BC corners: the receiver at 16
symbols (``make pnr-layout``), the FEC decoder at two lanes (``make
fec-pnr-layout``) and the calibration engine at 128 symbols (``make
cal-pnr-layout``). All three read ``syn/config.mk`` and the constraints of
``make synth``. The make target gives the config the top module, the nickname,
the synthesized netlist and the macro placement script (``FR_DESIGN``,
``FR_NICKNAME``, ``FR_NETLIST`` and ``FR_MACROS``), and every other setting is
shared. The reset nets are timed from placement on. A script
(``syn/check_layout.py``) reads the flow's reports and fails on any miss or on
a report or section that it cannot read.

The far side of every port is a register on the same clock. The constraints
give each port a largest delay of 482 ps and a smallest delay that stands for
that register at its fastest. The smallest input delay is 32 ps, the least
clock-to-output time of ``DFFHQNx1_ASAP7_75t_R`` at the BC corner, and the
smallest output delay is -70 ps, minus the largest hold time of the same flop
at either corner (69.2 ps at WC). The flow repairs hold against these delays,
so the port hold figures below cover the first and last stage of every port.

A ``DP_RESET`` write clears the datapath flops in the clock in which it lands,
through the clear of the datapath reset synchronizer and the reset tree, and
the registers that load from those flops at the next edge must see the
cleared values. These paths are timed, and the loads are not qualified with
the synchronous reset request. Every stage of the flow that times or repairs
the layout follows the clear and preset arcs of the flops
(``syn/clear_arcs.tcl``, set as the stages' hooks in ``syn/config.mk``), so a
path from the ``DP_RESET`` register through the clear arcs to a data pin or a
port is checked and repaired at both corners like any other path. ``rst_n``
reaches only the clears of the system reset synchronizer, and the constraints
cut only its paths to and through them.

Besides the worst setup and hold slack of each corner, the report of every
layout (``syn/signoff.tcl``) gives the worst slack of the paths from the
inputs and to the outputs, whether the timer followed the clear arcs, the
number of timed paths from ``rst_n``, and the worst slack of the paths through
the clear arc of the datapath reset synchronizer. The datapath reset also
reaches the flops directly through the gate that holds it by its clear's
level, a shorter route that the worst slack of each corner covers. The check
fails on a
negative slack of any of them, on a kind of path that has no timed path, on
clear arcs not followed and on any timed path from ``rst_n``.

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
     - 201,568, of which 4 are macros
   * - Cell area and core area
     - 28,857 um2 and 53,842 um2 (53.6 percent)
   * - Signal nets and unrouted nets
     - 221,804 and 0
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC and BC
     - 142.8 ps and 820.8 ps
   * - Worst hold slack, WC and BC
     - 48.0 ps and 22.6 ps
   * - Worst hold slack from the inputs, WC and BC
     - 133.5 ps and 45.9 ps
   * - Worst hold slack to the outputs, WC and BC
     - 133.5 ps and 45.9 ps
   * - Worst setup slack through the datapath reset's clear arcs, WC and BC
     - 251.8 ps and 1,071.1 ps
   * - Worst hold slack through the datapath reset's clear arcs, WC and BC
     - 213.9 ps and 98.8 ps
   * - Timed paths from ``rst_n``
     - 0
   * - Flow run time
     - 6.5 min on four cores

The worst setup path at WC runs from an APB input to ``prdata``, which the
register slave forms from the request in the same clock, so both port delays
and the hold buffers of the inputs lie on it. The equivalence
check proves the synthesized and the routed netlist equal to the RTL from
reset. The synthesized netlist also passes a locked slicer-mode run against
the model in the simulator, and from unknown state it leaves reset with every
control output and every readable register known.

3.2 FEC decoder
---------------

The four-lane build holds 583,176 cells, so the two-lane build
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
     - 367,294, of which 19 are macros
   * - Cell area and core area
     - 52,235 um2 and 95,641 um2 (54.6 percent)
   * - Signal nets and unrouted nets
     - 370,194 and 0
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC and BC
     - 288.8 ps and 920.6 ps
   * - Worst hold slack, WC and BC
     - 44.8 ps and 15.1 ps
   * - Worst hold slack from the inputs, WC and BC
     - 130.3 ps and 43.5 ps
   * - Worst hold slack to the outputs, WC and BC
     - 132.9 ps and 43.5 ps
   * - Worst setup slack through the datapath reset's clear arcs, WC and BC
     - 497.4 ps and 1,186.0 ps
   * - Worst hold slack through the datapath reset's clear arcs, WC and BC
     - 209.7 ps and 97.3 ps
   * - Timed paths from ``rst_n``
     - 0
   * - Flow run time
     - 23.5 min on four cores of a shared machine

The worst setup path at WC runs from an APB input into the settings of the
register file, and the worst hold path at BC ends at a write data pin of a
deskew FIFO macro. The equivalence check and the simulation of the FEC
decoder's netlists are not part of these figures.

3.3 Calibration engine
----------------------

The engine holds no macro and is laid out whole at 128 symbols (``make
cal-pnr-layout``). The table below gives the figures that the check printed
for this release.

.. list-table:: Layout of the 128-symbol calibration engine
   :header-rows: 1

   * - Figure
     - Value
   * - Cells, without taps and fillers
     - 18,103, no macro
   * - Cell area and core area
     - 2,633 um2 and 4,252 um2 (61.9 percent)
   * - Signal nets and unrouted nets
     - 19,593 and 0
   * - Router DRC violations
     - 0
   * - Worst setup slack, WC and BC
     - 378.7 ps and 1,014.9 ps
   * - Worst hold slack, WC and BC
     - 36.2 ps and 21.0 ps
   * - Worst hold slack from the inputs, WC and BC
     - 36.2 ps and 21.0 ps
   * - Worst hold slack to the outputs, WC and BC
     - 138.3 ps and 44.4 ps
   * - Worst setup slack through the datapath reset's clear arcs, WC and BC
     - 378.7 ps and 1,346.8 ps
   * - Worst hold slack through the datapath reset's clear arcs, WC and BC
     - 213.0 ps and 101.9 ps
   * - Timed paths from ``rst_n``
     - 0
   * - Flow run time
     - 0.5 min on four cores

The synthesized and the routed netlist are proved equal to the RTL, and the
synthesized netlist passes a bit-exact run and a register run against the
model in the simulator and the reset test from unknown state.

Every step of ``make pnr`` (three blocks: synthesis, layout, checks,
equivalence and netlist tests) passed on one commit, with four cores beside a
CI run. The receiver's steps ran in one ``make pnr``, which then stopped on a
full disk in the FEC decoder's layout, and the FEC decoder's and the engine's
steps in ``make fec-pnr cal-pnr``.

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
units. The layout estimate of the whole 128-symbol build leaves 47 ps.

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
     - 10,279
     - 0
     - 362
   * - ``fr_fec_lock``
     - 4
     - 9,585
     - 0
     - 487
   * - ``fr_fec_deskew``
     - 1
     - 23,701
     - 16
     - 466
   * - ``fr_fec_gearbox``
     - 1
     - 17,359
     - 0
     - 238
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
     - 12,575
     - 22
     - 942
   * - Total
     -
     - 583,176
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
layout) the build holds 309,312 cells, of which 29,731 are registers and 19 are
macros, with a worst register-endpoint slack of 232 ps in the Chien unit. The
layout estimate of synthesis gave -11 ps there, and the layout meets timing
with 288.8 ps to spare (section 3.2).

6 Calibration engine
====================

``make cal-synth`` synthesizes the calibration engine at 128 symbols
(``rtl/fr_cal_top_128.f``) for the same cells, corner, clock and constraints
as the receiver, with the hierarchy of its four units kept. The engine has no
RAM. The table below gives the figures that it printed as the synthesis step of
``make pnr`` (``cal-pnr-synth``).

.. list-table:: Calibration engine synthesis at 128 symbols
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
   * - ``fr_cal_regs``
     - 4,232
     - 179
   * - ``fr_cal_sign``
     - 3,423
     - 420
   * - ``fr_cal_correlate``
     - 1,186
     - 651
   * - ``fr_cal_update``
     - 3,820
     - 719
   * - Top-level glue
     - 14
     - 438
   * - Whole engine
     - 12,675
     - 179

The layout estimate of synthesis leaves 107 ps on the whole engine. One change
was made in the RTL for timing. The first synthesis missed the clock by 25 ps
on the path from the common-mode hold through the new codes, the rail
compares and the saturation count into the register file's saturating
counters. The update unit now forms the code sum in its first decide stage
and the sum of the stepped codes in its second, so that its third stage
registers the new codes and the saturation flags, and the decide edge only
loads the codes and counts registered flags. It also registers the decide
condition of the controller, which cut the fan-out of its count compare into
the counters.
