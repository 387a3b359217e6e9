.. ============================================================================
.. cal_interface.rst
.. Finfoot-RX timing-skew calibration engine interface specification
.. ============================================================================

===================================================================
Finfoot-RX timing-skew calibration engine interface specification
===================================================================

1 Overview
==========

The calibration engine sits beside one Finfoot-RX receiver on the same ADC
sample bus. It estimates how far each of the ``GROUPS`` sub-ADCs samples early
or late against its neighbours in time and steers a delay trim of each
sub-ADC in the AFE until the sampling instants are evenly spaced. It reads
``adc_sample`` as the receiver does, never touches the receiver's datapath and
needs no receiver port. The mean sampling phase is left to the receiver's
clock recovery, and the engine never moves it.

The engine works in a repeating cycle. It gathers sign agreements of time
neighbours over a block of clocks, decides at one edge how every trim code
moves, and then lets the AFE settle before the next block. The block is built
at the sizes in the following table from the same source.

.. list-table:: Build sizes
   :header-rows: 1

   * - Parameter
     - Product
     - Small
     - Proofs
     - Meaning
   * - ``SYMBOLS``
     - 128
     - 16
     - 8
     - Samples a clock (``FR_SYMBOLS``)
   * - ``GROUPS``
     - 8
     - 8
     - 4
     - Sub-ADCs (``FR_GROUPS``), ``SYMBOLS/GROUPS`` samples each a clock
   * - ``COUNT_W``
     - 20
     - 17
     - 17
     - Bits of an agreement count, ``16 + log2(SYMBOLS/GROUPS)``

The clock is 415.04 MHz and is the receiver's. Timing in this document is
counted in rising edges of ``clk``. An ADC word is *captured at edge c* when it
is on ``adc_sample`` at edge ``c``, and a register write or read *lands at
edge E* when ``psel``, ``penable`` and ``pready`` are high at edge ``E``. A
value "after edge e" is the value a register holds between edges ``e`` and
``e+1``.

2 Ports
=======

The top level is ``fr_cal_top``. The APB structs are type parameters
(``req_t``, ``rsp_t``) with the receiver's defaults ``fr_pkg::fr_apb_req_t``
and ``fr_pkg::fr_apb_rsp_t``. The ports are listed in the following table.

.. list-table:: Ports of fr_cal_top
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asynchronous assert, synchronized release
   * - ``adc_sample``
     - in
     - ``GROUPS x SYMBOLS/GROUPS x 6``
     - The receiver's ADC word (``fr_pkg::adc_word_t``), every clock,
       ``adc_sample[g][j]`` sample ``j`` of sub-ADC ``g``
   * - ``skew_code``
     - out
     - ``GROUPS x 9``
     - Delay trim code of each sub-ADC, ``skew_code[g]`` for sub-ADC ``g``,
       from a register
   * - ``apb_req``
     - in
     - ``req_t``
     - ``paddr[12:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
   * - ``apb_rsp``
     - out
     - ``rsp_t``
     - ``prdata[31:0]``, ``pready``, ``pslverr``

3 AFE interface
===============

3.1 Word layout and interleave order
------------------------------------

The ADC word is the receiver's (section 4.1 of the receiver's interface
specification). Sample ``j`` of sub-ADC ``g`` holds time slot
``GROUPS*j + pi[g]`` of the word, where ``pi`` is the AFE's interleave
permutation, and time slot 0 is the earliest. The *time position* of slot
``s`` is ``s mod GROUPS``. The engine undoes the interleave with its own
``ORDER`` register, which must hold the same permutation as the receiver's
``ORDER`` and is written by software separately. Slot ``GROUPS*j + ORDER[g]``
of the engine's time-ordered word takes sample ``j`` of sub-ADC ``g``, so
sub-ADC ``g`` sits at time position ``ORDER[g]``.

3.2 Skew code
-------------

``skew_code[g]`` is a 9-bit two's complement code from -256 to 255. Code
``c`` delays every sampling instant of sub-ADC ``g`` by ``c/1024`` UI, so
the range is about 1/4 UI either way. It holds skews of 0.1 UI about their
mean with the mean held at zero: seven sub-ADCs at +0.1 UI and one at
-0.1 UI need +179 on the odd one.

A code that appears on ``skew_code`` after edge ``u`` is applied by the AFE
first to the whole ADC word captured at edge ``u + AFE_LATENCY``, as the
receiver's ``pi_code`` is (section 4.2 of the receiver's interface
specification). The engine does not know ``AFE_LATENCY``. It leaves
``SETTLE`` words out of every block after a code change (section 6.1), and
``SETTLE`` must be at least ``AFE_LATENCY`` for every word of a block and the
word before it to be sampled with the codes of the last decide.

4 Reset
=======

``rst_n`` resets the whole block. Its release passes a two-flop synchronizer,
and the datapath reset a second one. While ``rst_n`` is low, and for the
first two rising edges after it rises, ``pready`` is low, ``skew_code`` is 0
and every register holds its reset value. No APB transfer completes in that
time. The first APB transfer can land at the third edge after ``rst_n``
rises, and the first ADC word accepted is the one captured at the fifth.

``CTRL.DP_RESET`` holds the datapath in reset while the register file stays
reachable. It resets to 0. The datapath holds the thresholds, the sign and
count pipeline, the block accumulators, the controller and its update count.
The codes, the register values, the counters, the last block's counts and the
snapshot are kept through a datapath reset, so a datapath reset of the engine
never moves the receiver's sampling instants. While the datapath is in reset
the ADC samples are ignored and the controller is idle.

- A write that sets ``DP_RESET`` and lands at edge ``E`` puts the datapath in
  reset just after that edge. The datapath registers still take their values
  at edge ``E`` itself, so a decide edge at ``E`` moves the codes and lands
  its counts, and a decide edge later than ``E`` never comes.
- A write that clears ``DP_RESET`` and lands at edge ``E`` releases the
  datapath. The first ADC word accepted is the one captured at edge ``E+3``
  (``RELEASE_LATENCY``). On release every threshold is 0, the pipeline holds
  zeros, the controller is idle with an update count of 0, and the cycle
  starts as at a set of ``ENABLE`` (section 6.1), with rule 1 holding the
  phase idle up to edge ``E + 2``, so with ``ENABLE`` set the first block
  starts at ``E + SETTLE + 4``. After ``rst_n`` the datapath leaves reset as
  after a release that lands at the second edge after ``rst_n`` rises.
- A read of ``STATUS`` that lands at edge ``E+2`` or earlier after a clear
  shows ``DP_IN_RESET`` as 1, and one at ``E+3`` or later shows 0. After a
  set landing at ``E`` a read at ``E+1`` or later shows 1.

5 Detector
==========

5.1 Sign thresholds
-------------------

Each sub-ADC ``g`` has a threshold ``T[g]``, a 12-bit two's complement number
in units of 1/64 of an ADC LSB, from -2048 to 2047. A sample ``x`` gets the
sign bit ``b = 1`` when ``64*x > T[g]`` and ``b = 0`` otherwise. The
threshold therefore sits half a unit above ``T[g]/64`` and never equals a
sample value, so no sample ties.

The threshold tracks the median of its sub-ADC's samples by a sign-sign
step once a clock. Let ``n1`` be the number of the ``SYMBOLS/GROUPS`` samples
of sub-ADC ``g`` in the word captured at edge ``c`` that get ``b = 1``, each
compared with ``T[g]`` as it stood after edge ``c``, and ``n0`` the number
that get 0. At edge ``c+1``, ``T[g]`` rises by 1 when ``n1 > n0``, falls by 1
when ``n1 < n0`` and holds when they are equal, and stops at -2048 and 2047.
The thresholds step on every word accepted, whether ``ENABLE`` is set or not,
and never on a word captured while the datapath is in reset.

The line is scrambled and DC-balanced, so the median is the sub-ADC's
offset. Only signs are used, so a gain mismatch between sub-ADCs does not
bias the detector, while an offset mismatch would have moved the sign
threshold.

5.2 Agreements and counts
-------------------------

The sign bits of the word captured at edge ``c`` are placed in time order by
the ``ORDER`` that the engine holds after edge ``c+1`` (section 6.2), giving
``t[0]`` to ``t[SYMBOLS-1]``. The *agreement* of slot ``s`` of that word is
``a[s] = 1`` when ``t[s-1] = t[s]`` and 0 otherwise, where ``t[-1]`` is the
last sign bit ``t[SYMBOLS-1]`` of the word captured at edge ``c-1``, ordered
the same way when that word was placed. The pair of slot ``s`` belongs to the
time position ``k = (s-1) mod GROUPS`` of its earlier sample, so the pair
across the word boundary is always counted at position ``GROUPS-1``. After a
datapath reset the bit carried into the first accepted word is 0, and the
sign bits of words captured in reset are 0.

For a block of words captured at edges ``b`` to ``b+L-1``, the count of
position ``k`` is

``C(k) = sum over c = b .. b+L-1 and s with (s-1) mod GROUPS = k of a[s]``

which counts ``L*SYMBOLS/GROUPS`` pairs, between 0 and
``2^BLOCK_LOG2 * SYMBOLS/GROUPS``. The count of a word captured at edge ``c``
is in the block's accumulators after edge ``c+4`` (``COUNT_LATENCY``). Every
agreement bit of a block is counted once, and none of a word outside it.

The error of time position ``k`` is

``D(k) = C(k) - C((k-1) mod GROUPS)``

and the error of sub-ADC ``g`` is ``D(ORDER[g])``. ``D`` is positive when
that sub-ADC samples late against its neighbours, because it is nearer its
successor in time than its predecessor and agrees with it more often. A
common shift of every instant changes every ``C`` alike and leaves ``D`` at
0, so the engine never sees the mean phase. The ``D(k)`` of a block sum to
zero.

5.3 Detector gain and convergence
---------------------------------

The linearized ``D`` is a circulant in the skews. On the scenario channels
the model finds the common shift as its only null vector, and every other
mode of the circulant with a positive real part, so the steps of section 6.3
converge. This holds at the receiver's lock phase and 1/8 UI either side of
it. The detector gain, ``dD(k)/dd(k)`` for a skew ``d`` of one sub-ADC alone,
is given in section 9 with the model's figures.

5.4 Activity guard
------------------

A line without data, a stuck sub-ADC and a line whose data repeats with a
period that divides ``GROUPS`` symbols all give counts that no real skew
gives. Noise alone agrees half the time, and so does every pair with a stuck
sub-ADC. A line whose period divides ``GROUPS`` gives each sub-ADC one
constant level, which its threshold then follows, so its signs become noise
and agree half the time too. A noise-free periodic line would agree always or
never. The guard checks every
``C(k)`` of a block against the window ``GUARD.LOW`` to ``GUARD.HIGH``, both
fractions of 256 of the ``N = L*SYMBOLS/GROUPS`` pairs of a position. Position
``k`` is inside the window when

``GUARD.LOW * N <= 256 * C(k) <= GUARD.HIGH * N``

and a block with any position outside it is *skipped*: it moves no code. The
engine needs a line whose neighbours in time agree well above half the time
and well below always. The receiver's loss, lock and MLSE channels give 0.60
to 0.73 (section 9). A channel with strong ISI at one UI can agree less than
``GUARD.LOW``, and then every block is skipped and the codes hold.

6 Cycle
=======

6.1 Controller
--------------

The controller has four phases: idle, settle, gather and decide. Its state
after edge ``e`` follows from the state and the register values after edge
``e-1`` by the rules below, applied in order. ``ENABLE``, ``FREEZE``,
``SETTLE`` and the settings are the register values after edge ``e-1``.

1. While the datapath is in reset the phase is idle and the update count 0.
2. When ``ENABLE`` is 0 the phase becomes idle. A block being gathered or
   decided is dropped, and nothing of it is counted.
3. From idle the phase becomes settle with a count of ``SETTLE``, and the
   update count becomes 0.
4. In settle with a count above 0 the count falls by 1. With a count of 0 the
   phase becomes gather, the block's settings are taken (section 6.2) and the
   count becomes ``L-1``, where ``L = 2^BLOCK_LOG2`` of the block's mode.
5. In gather with a count above 0 the count falls by 1. With a count of 0 the
   phase becomes decide with a count of ``DECIDE_LATENCY - 2``.
6. In decide with a count above 0 the count falls by 1. With a count of 0 the
   edge ``e`` is the *decide edge* of the block (section 6.3), and the phase
   becomes settle with a count of ``SETTLE``.

The word captured at edge ``e`` belongs to the block when the phase after
edge ``e`` is gather. A block whose first word is captured at edge ``b`` holds
the words captured at ``b`` to ``b+L-1``, and its decide edge is
``u = b + L - 1 + DECIDE_LATENCY`` with ``DECIDE_LATENCY`` 8. The next block
starts at ``u + SETTLE + 1``, so a cycle lasts ``L + SETTLE + 8`` clocks, and
the first block after a set of ``ENABLE`` landing at edge ``E`` starts at
``E + SETTLE + 2``.

6.2 Block settings
------------------

The settings that shape a block are taken at the edge ``b`` at which its
first word is captured, from their register values after edge ``b-1``, and
held until the next block starts. A write that lands at ``b-1`` or earlier is
used by the block, and one that lands at ``b`` or later by the next. They
are ``ORDER``, the mode and its ``BLOCK_LOG2``, ``STEP`` and ``DEADBAND``, and
``GUARD``. ``SETTLE`` is read where each settle window starts (section 6.1).

The block is in acquisition mode when the update count is below
``ACQ.UPDATES`` at ``b``, and in tracking mode otherwise. The update count
counts the updates of section 6.3 since the controller left idle, and stops
at 255.

The held ``ORDER`` places every word captured from ``b-1`` on in time order,
so the pair carried into the block's first word is ordered as the block.

6.3 Decide
----------

At the decide edge ``u`` of a block the engine computes, from the block's
counts and held settings and the codes ``code[g]`` after edge ``u-1``:

1. ``D(k)`` for every position, and the guard of section 5.4.
2. For every sub-ADC ``g`` with error ``D = D(ORDER[g])``, the step
   ``delta[g] = -STEP`` when ``D > DEADBAND``, ``+STEP`` when
   ``D < -DEADBAND`` and 0 otherwise.
3. The stepped code ``s[g] = code[g] + delta[g]`` and the sum
   ``S = s[0] + ... + s[GROUPS-1]``, both without limits.
4. The common-mode hold ``q = floor((S + GROUPS/2) / GROUPS)``, limited to
   ``-STEP`` to ``+STEP``.
5. The new code ``n[g] = s[g] - q`` limited to -256 to 255. A sub-ADC whose
   ``s[g] - q`` lies outside that range is *saturated*.

When the block met the guard and ``FREEZE`` is 0 the block is an *update*:
every ``code[g]`` takes ``n[g]`` at edge ``u``, the update count rises by 1
and every saturated sub-ADC counts one saturation. When the guard is not met
the block is skipped and no code moves. When ``FREEZE`` is 1 no code moves,
the update count holds and no saturation is counted, while the block is still
decided and counted. Every decided block, skipped, frozen or an update,
copies its ``C(k)`` and ``D(k)`` into the last block's counts at edge ``u``.

``skew_code`` shows the new codes after edge ``u``. The new code of a block
whose last word is captured at edge ``c`` is on the port after edge ``c+8``.

6.4 Common-mode hold
--------------------

The ``D(k)`` of a block sum to zero, so at most ``GROUPS-2`` codes net move
one way, whatever the dead band. When ``GROUPS-1`` errors lie beyond the dead
band on one side, the last one lies beyond it on the other. From any start whose code sum lies in
``-GROUPS/2`` to ``GROUPS/2``, the hold then brings the sum back into that
range at every update for every step size, because ``floor((S + GROUPS/2) /
GROUPS)`` never exceeds the step. The bound is not claimed while a code is at
a rail, and after a code write the sum can lie outside it, when the hold
brings it back by at most ``STEP`` a sub-ADC at each update.

7 Control cases
===============

The following table gives what the engine does in each case.

.. list-table:: Control cases
   :header-rows: 1

   * - Case
     - Outcome
   * - ``CTRL.ENABLE`` set
     - The first block starts after ``SETTLE + 1`` words, in acquisition
       mode with the update count at 0 (section 6.1)
   * - ``CTRL.ENABLE`` cleared
     - The block being gathered or decided is dropped, codes hold, no
       further update. Counts of a decide edge at or before the edge at
       which the write lands are kept
   * - ``CTRL.FREEZE`` set while enabled
     - Blocks keep running, are counted and leave their ``C`` and ``D`` for
       the snapshot, while the codes hold
   * - ``CODE`` write while ``ENABLE`` is 0
     - The code takes the written value at the edge the write lands, and
       ``skew_code`` shows it after that edge
   * - ``CODE`` write while ``ENABLE`` is 1
     - ``PSLVERR``, nothing changes
   * - A block with a ``C(k)`` outside the guard window (no line, a stuck or
       dead sub-ADC, a periodic pattern)
     - No code moves, the block counts as skipped, the cycle goes on
   * - A code at -256 or 255 after an update
     - It stops there, counts a saturation, and its bit of ``STATUS.RAIL``
       is set while it stays there (the skew about the mean exceeds the
       trim range). The common-mode hold of a later update can move it off
       the rail again
   * - Settings written while enabled
     - Taken at the next block start (section 6.2)
   * - ``CTRL.DP_RESET``
     - Thresholds, pipeline, controller and update count restart, codes and
       counters keep their values (section 4)
   * - ``rst_n``
     - Everything to reset values, the codes to 0
   * - Interpolator code steps of the receiver's loop
     - The AFE moves ``pi_code`` once a word, so the pair across the word
       boundary, always counted at position ``GROUPS-1``, is one code step
       off one UI. At 200 ppm the code moves about 3 steps a word
       (0.026 UI), which biases the two sub-ADCs beside that pair. The loop
       simulation measures the bias (section 9)

Requests that meet on one resource have the outcomes below.

- A code write and a decide edge never meet. A code write is refused while
  ``ENABLE`` is 1, and after a clear of ``ENABLE`` landing at ``E`` no decide
  edge comes later than ``E``, while the next transfer lands at ``E+2`` at the
  earliest.
- A settings write landing at edge ``b-1`` is used by the block starting at
  ``b``, and one landing at ``b`` is not (section 6.2).
- ``ENABLE`` cleared by a write landing at the decide edge ``u`` of a block
  leaves that update in place. Landing at ``u-1`` it drops the block.
- ``FREEZE`` set by a write landing at the decide edge ``u`` leaves that
  update in place. Landing at ``u-1`` it holds the codes of that block.
  ``FREEZE`` cleared at ``u-1`` lets the block update.
- A ``SNAPSHOT`` landing at edge ``E`` copies the counters and the last
  block's counts as they stood after edge ``E-1``. A decide edge at ``E``
  therefore lands in the next snapshot, and one at ``E-1`` in this one.
- ``DP_RESET`` set in any phase ends that phase after the edge it lands at,
  and the engine restarts at release as at a set of ``ENABLE``. A decide
  edge at the landing edge completes.

8 Registers
===========

8.1 Access
----------

The APB4 slave answers every transfer in its access phase with no wait state.
A read that lands at edge ``E`` returns the values held after edge ``E-1``,
and a write that lands at edge ``E`` changes its register at that edge.
``paddr[1:0]`` and ``pprot`` are ignored, and ``pstrb`` selects the bytes that
a write changes. ``prdata`` is 0 except for reads of mapped registers.
Reserved bits read 0 and ignore writes. ``pslverr`` is raised, and the write
has no effect, in these cases:

- an address that is not in the table of section 8.2, including the
  ``CODE``, ``THRESH``, ``SNAP_C`` and ``SNAP_D`` entries of sub-ADCs at or
  above ``GROUPS``,
- a write to a read-only register,
- a write to ``ORDER`` whose merged value is not a permutation of the groups
  (a field of ``GROUPS`` or more, or two equal fields),
- a write to a ``CODE`` register while ``CTRL.ENABLE`` is 1.

Command bits (``SNAPSHOT`` and ``CLEAR`` of ``CNT_CTRL``) act when written with
1 under their byte strobe and read 0.

8.2 Register map
----------------

The registers are listed in the following table. Offsets are in bytes, and
the C header ``include/fr_cal_regs.h`` gives the same names. Signed fields are
two's complement in the bits given, and the bits above them read 0.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``CTRL``
     - RW
     - 0x00000000
     - [0] ``ENABLE``, [1] ``FREEZE``, [2] ``DP_RESET``
   * - 0x004
     - ``STATUS``
     - RO
     - 0x00000000
     - [0] ``DP_IN_RESET``, [2:1] ``PHASE`` (0 idle, 1 settle, 2 gather,
       3 decide), [3] ``TRACKING``, [15:8] ``RAIL``, [23:16] ``UPDATES``
   * - 0x008
     - ``ORDER``
     - RW
     - identity
     - [4g+2:4g] time position of sub-ADC ``g`` (0x76543210 at 8 groups)
   * - 0x00C
     - ``SETTLE``
     - RW
     - 0x00000010
     - [7:0] words left out after a code change
   * - 0x010
     - ``ACQ``
     - RW
     - 0x0040040A
     - [3:0] ``BLOCK_LOG2``, [11:8] ``STEP``, [23:16] ``UPDATES``
       (``ACQ.UPDATES``)
   * - 0x014
     - ``TRACK``
     - RW
     - 0x0000010E
     - [3:0] ``BLOCK_LOG2``, [11:8] ``STEP``
   * - 0x018
     - ``DEADBAND``
     - RW
     - 0x00000000
     - [15:0] acquisition, [31:16] tracking
   * - 0x01C
     - ``GUARD``
     - RW
     - 0x0000F090
     - [7:0] ``LOW``, [15:8] ``HIGH``, fractions of 256
   * - 0x020
     - ``CNT_CTRL``
     - command
     - 0x00000000
     - [0] ``SNAPSHOT``, [1] ``CLEAR``
   * - 0x024
     - ``PARAM``
     - RO
     - build
     - [7:0] ``SYMBOLS``, [15:8] ``GROUPS``, [23:16] ``DECIDE_LATENCY``
   * - 0x040 + 4g
     - ``CODE[g]``
     - RW
     - 0x00000000
     - [8:0] skew code of sub-ADC ``g``, signed
   * - 0x060 + 4g
     - ``THRESH[g]``
     - RO
     - 0x00000000
     - [11:0] threshold of sub-ADC ``g``, signed
   * - 0x080 + 4k
     - ``SNAP_C[k]``
     - RO
     - 0x00000000
     - [COUNT_W-1:0] snapshot of ``C(k)`` of the last decided block
   * - 0x0A0 + 4k
     - ``SNAP_D[k]``
     - RO
     - 0x00000000
     - [COUNT_W:0] snapshot of ``D(k)`` of the last decided block, signed
   * - 0x0C0
     - ``CNT_BLOCKS``
     - RO
     - 0x00000000
     - Snapshot of the decided blocks
   * - 0x0C4
     - ``CNT_SKIPPED``
     - RO
     - 0x00000000
     - Snapshot of the blocks skipped by the guard
   * - 0x0C8
     - ``CNT_UPDATES_ACQ``
     - RO
     - 0x00000000
     - Snapshot of the updates in acquisition mode
   * - 0x0CC
     - ``CNT_UPDATES_TRACK``
     - RO
     - 0x00000000
     - Snapshot of the updates in tracking mode
   * - 0x0D0
     - ``CNT_SATURATIONS``
     - RO
     - 0x00000000
     - Snapshot of the saturated codes

``STATUS.PHASE`` is the controller phase of section 6.1, and idle while the
datapath is in reset. ``STATUS.TRACKING`` is the mode taken at the last block start, and 0 while
the phase is idle and in the settle window that follows idle. ``STATUS.RAIL`` has bit ``g`` set while ``code[g]`` is -256 or
255. ``STATUS.UPDATES`` is the update count. ``CODE[g]`` and ``THRESH[g]``
read the live values, and a threshold reads 0 while the datapath is in reset.

8.3 Counters and snapshot
-------------------------

The engine keeps five 32-bit counters that stop at their maximum: decided
blocks, skipped blocks, updates in each mode and saturated codes. Each count
of a block lands at its decide edge, the saturations as one count for every
saturated sub-ADC. Software reads them through the snapshot. A
``CNT_CTRL.SNAPSHOT`` landing at edge ``E`` copies every counter and the last
block's ``C(k)`` and ``D(k)``, as they stood after edge ``E-1``, into the
readable registers at that one edge, so a read set taken after one snapshot
belongs to one block even when a decide edge falls between its reads. A
``CNT_CTRL.CLEAR`` landing at edge ``E`` restarts every counter from the
count that lands at edge ``E``, so a write with both bits loses no count. The
last block's counts are kept by a clear.

9 Measured figures
==================

The figures below are measured in the model at 128 symbols on 8 seeds, with
every engine setting at its reset value, on the receiver's loss channel at its
SER 1e-4 noise point with the sampling phase at the receiver's lock point,
unless a row says otherwise. The detector figures come from
``fr_cal_target_detector`` in ``make test``, and the bias from the loop
simulation ``fr_cal_target_loop`` (``make cal-loop``, outside CI).

That channel and its scene are, with amplitudes in ADC LSB, time in UI and
the main sample of symbol ``k`` at time ``k``:

- Line: independent PAM4 symbols ``a(k)``, each of -3, -1, +1 and +3 equally
  likely.
- Pulse: samples ``p(-1) = 0.5``, ``p(0) = 5.0``, ``p(1) = 2.5`` and
  ``p(2) = 1.0`` for a unit of ``a``, band-limited between them:
  ``h(t) = sum_j p(j) w(t - j)`` with
  ``w(x) = sin(pi x)/(pi x) * (1 - (x/8)^2)^2`` for ``|x| < 8`` and 0
  beyond. The line is ``r(t) = sum_k a(k) h(t - k)``.
- Noise: white Gaussian, drawn afresh for every sample and added to ``r``
  before the sub-ADC's gain and offset. The SNR is the symbol power through
  the pulse, ``E[a^2] sum_j p(j)^2`` with ``E[a^2] = 5``, over the noise
  power. The SER 1e-4 point is 21.14 dB, the mean over the 8 seeds (21.106
  to 21.164 dB) of the SNR at which the receiver's fixed-point model in
  slicer mode reaches a SER of 1e-4 on this channel with no skew and no
  mismatch, as ``fr_target_loss`` in ``make test`` measures it. There the
  noise is 1.118 LSB rms.
- Sub-ADCs: sub-ADC ``g`` gives ``round(gain(g) (r + n) + offset(g))``,
  halves rounded up and clipped to -32 to 31, with ``gain(g)`` drawn
  uniformly in 1 +- 0.05, ``offset(g)`` uniformly in +-1 LSB and the
  interleave order as a uniform random permutation, all by the seed.
  ``AFE_LATENCY`` is 2.
- Sampling: sub-ADC ``g`` samples time slot ``s`` at
  ``t = s + phi + d(g) + c(g)/1024``, where ``d(g)`` is its skew, ``c(g)``
  its code as applied (section 3.2) and ``phi`` is the lock point less the
  mean of the eight skews. Skews, where drawn, are uniform in +-0.1 UI a
  sub-ADC. The residual of a sub-ADC is ``d(g) + c(g)/1024`` less the mean
  of that sum over the eight.
- Lock point: the falling zero of the mean output of the receiver's
  Mueller-Muller detector (section 6.6 of the receiver's interface
  specification) over the sampling phase, found open loop with no skew and
  the receiver set as software would set it for this channel (MMSE FFE taps
  with the DFE on the first post-cursor, and trims that undo the seed's gain
  and offset): -0.0023 to -0.0017 UI from the main sample on the 8 seeds,
  printed by ``fr_cal_target_converge`` in ``make test``.

.. list-table:: Detector figures
   :header-rows: 1

   * - Figure
     - Value
   * - Agreement fraction of a live line, skews drawn in 0.1 UI
     - 0.60 to 0.73 on the loss, lock and MLSE channels
   * - Agreement fraction of noise alone and of a period-4 line
     - 0.50, every block skipped
   * - Detector gain ``dD(k)/dd(k)``, one sub-ADC skewed alone
     - 0.445 a pair and UI at the lock phase (7.1 counts a code in a block
       of 2^10 clocks), 0.43 at 0.1 UI
   * - Linearized detector at the lock phase and 1/8 UI either side
     - Common shift gives at most 0.018 against a smallest other singular
       value of 0.115, every other eigenvalue with a positive real part
       (smallest 0.106)
   * - Bias from interpolator code steps at 200 ppm
     - Below the resolution of the loop simulation: the sub-ADCs beside the
       word boundary differ from a run at 0 ppm by 0.5 +- 0.4 and
       0.3 +- 1.0 (1/1024 UI, 8 seeds) at +200 ppm, against about 0.7
       expected from the code step, measured with ``TRACK.BLOCK_LOG2`` at 12
