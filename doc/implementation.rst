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
     - 4,679
     - 82
   * - ``fr_ingress``
     - 62,025
     - 338
   * - ``fr_ffe``
     - 175,330
     - 10
   * - ``fr_dfe``
     - 40,025
     - -112
   * - ``fr_decode``
     - 2,053
     - 1,411
   * - ``fr_prbs_check``
     - 2,160
     - 264
   * - ``fr_cdr``
     - 22,017
     - -63
   * - Top-level glue
     - 373
     - 214
   * - Total
     - 308,662
     - -112

The layout estimate gave a worst slack of 4 ps, and the run took 32 s on six
threads. Two units fail in the register-endpoint timing and are on the
known-issues list. In ``fr_dfe`` the compensated sample and the error of each
symbol are formed after the late prefix levels and the carried-decision
select, by two chained subtractions (-112 ps at ``out_err``). They were unused
before the clock recovery read them, so synthesis had removed them. In
``fr_cdr`` the ``FREQ`` update, whose three-input add synthesis built as a
ripple chain, misses by 63 ps from the gear select.

3 Timing fixes
==============

The first run of ``make synth`` failed in two units, and both were fixed in
the RTL with no change of latency.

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

The FFE margin of 10 ps is thin, and the figures of a unit move by tens of
picoseconds between runs as the rest of the design changes.
