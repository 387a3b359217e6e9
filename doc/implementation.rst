.. ============================================================================
.. implementation.rst
.. Synthesis results of the product size
.. ============================================================================

=====================
Implementation report
=====================

1 Synthesis set-up
==================

``make synth`` synthesizes the 128-symbol build (``rtl/fr_top_128.f``) for the
ASAP7 RVT cells at the slow corner with the constraints of
``syn/fr_top.sdc``. The clock is 2409 ps (415.04 MHz), and every port except
the clock has an input or output delay of a fifth of the period (482 ps). The
hierarchy of the seven units is kept so that each unit can be reported on its
own. The worst slack of a unit is taken over the register endpoints that it
holds, timed with ideal clocks and with wires estimated from fan-out. The
synthesis tool also gives a worst slack from its own layout estimate, which
includes the clock tree and port buffers. No layout has been run.

2 Results
=========

The table below gives the figures that ``make synth`` printed for this
release, with the clock recovery closed.

.. list-table:: Synthesis at 128 symbols, slow corner, 2409 ps
   :header-rows: 1

   * - Unit
     - Cells
     - Worst slack (ps)
   * - ``fr_regs``
     - 4,720
     - 423
   * - ``fr_ingress``
     - 61,062
     - 273
   * - ``fr_ffe``
     - 175,206
     - 16
   * - ``fr_dfe``
     - 55,227
     - 98
   * - ``fr_decode``
     - 2,048
     - 1,687
   * - ``fr_prbs_check``
     - 2,166
     - 241
   * - ``fr_cdr``
     - 21,902
     - 105
   * - Top-level glue
     - 547
     - 588
   * - Total
     - 322,878
     - 16

The layout estimate gave a worst slack of 7 ps, and the run took 42 s on three
threads.

3 Timing fixes
==============

Four paths failed in earlier runs of ``make synth``, and each was fixed in the
RTL with no change of latency.

- The trim stage of ``fr_ingress`` (-440 ps) took the ADC port through the
  multiply-add, the rounding add and the saturation in one stage. The capture
  stage now reduces the products to a carry-save pair and resolves only the
  carry out of the 14 fraction bits. The short final add and the saturation
  moved into the alignment stage, ahead of the order selection and the
  rotator.
- ``fr_ffe`` (-281 ps, then -71 ps) failed from the shift and cursor settings,
  which fan out to every output, into the saturation count. The count now
  leaves one edge after its word. The taps are recoded into radix-4 Booth
  digits, stage 1 registers two half sums, and the cursor selection, the final
  prefix add, the rounding and the saturation form stage 2.
- ``fr_dfe`` (-112 ps) formed the compensated sample and the error after the
  late prefix levels and the carried-decision select, by two chained
  subtractions. Stage 1 now forms both for each of the four possible previous
  decisions and registers them, and stage 2 only selects. Synthesis undid the
  speculation when the candidates were formed in stage 2, so they are
  registered, at a cost of about 6,200 flops.
- ``fr_cdr`` (-63 ps) took the gear select into the three-input ``FREQ`` add,
  which synthesis built as a ripple chain. The sum is now formed for each gear
  as a carry-save step and a written-out prefix add, and the gear picks
  between the two saturated results.

The FFE margin of 16 ps is thin, and the figures of a unit move by tens of
picoseconds between runs as the rest of the design changes.
