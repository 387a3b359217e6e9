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
them is a fault of the design. The table of section 5 holds 30 of them, on
lines drawn at random from the logic lines of each unit, 15 from control logic
and 15 from the datapath. Each names the quickest test that catches it, which
is the unit's own testbench wherever one covers the line and a 16-symbol
top-level test otherwise.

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

The 30 lines are shared among the units in proportion to their sizes by the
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

``dv/mutants/draw.sh --shares`` prints the sizes and shares above without
drawing.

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

``make mutant-draw`` runs ``dv/mutants/draw.sh`` with the seed 41504. For each
unit and pool with a nonzero count it draws that count of lines with one call
of ``shuf`` from the pool's candidates, listed in file and line order:

.. code-block:: sh

   shuf -n COUNT --random-source=<(openssl enc -aes-256-ctr -md sha256 \
     -pass pass:41504:UNIT:POOL -nosalt < /dev/zero 2> /dev/null)

The random source of each call is an AES stream keyed by the seed, the unit
and the pool. ``shuf`` reads a repeated short pattern such as the output of
``yes 41504`` as nearly constant and then draws almost only from the head of
the list. The draw was made with GNU coreutils 9.7 and OpenSSL 3.5, and other
versions of ``shuf`` may turn the same stream into other lines.
