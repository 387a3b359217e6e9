.. ============================================================================
.. interface.rst
.. Finfoot-RX interface specification
.. ============================================================================

==================================
Finfoot-RX interface specification
==================================

1 Overview
==========

Finfoot-RX is the receive DSP of one 106.25 Gb/s PAM4 lane. It takes one word
of ``SYMBOLS`` six-bit samples every clock from a time-interleaved ADC, trims
and orders the samples, aligns them to words, equalizes them with an 8-tap FFE
and a 1-tap speculative DFE, and delivers ``SYMBOLS`` decoded symbols every
clock to the FEC. A baud-rate clock recovery loop drives the phase
interpolator code back to the AFE, and a slip stage in the ingress absorbs the
symbol gained or lost when the code moves the sampling grid by a whole UI. A
PRBS31 checker and a set of counters watch the output. The block has one clock
and is programmed over APB4.

The ports, registers, number formats, latencies and ordering rules below are
those that a model of the block needs, and the C model and the testbench are
written from them.

The block is built at two sizes from the same source.

.. list-table:: Build sizes
   :header-rows: 1

   * - Parameter
     - Product
     - Layout
     - Meaning
   * - ``SYMBOLS``
     - 128
     - 16
     - Symbols per clock
   * - ``GROUPS``
     - 8
     - 8
     - Sub-ADC groups, ``SYMBOLS/GROUPS`` samples each
   * - ``MLSE_BLOCKS``
     - 8
     - 1
     - Sliding Viterbi blocks per word (``SYMBOLS/16``)

At the product size the clock is 415.04 MHz (53.125 GBd / 128).

2 Ports
=======

The top level is ``fr_top``. The APB structs are type parameters
(``req_t``, ``rsp_t``) with the defaults ``fr_pkg::fr_apb_req_t`` and
``fr_pkg::fr_apb_rsp_t``. The ports are listed in the following table.

.. list-table:: Ports of fr_top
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
     - One word of sub-ADC samples every clock (section 4)
   * - ``pi_code``
     - out
     - 7
     - Phase interpolator code, 128 steps per UI, from a register
   * - ``rx_valid``
     - out
     - 1
     - Output word valid, from a register. There is no backpressure
   * - ``rx_data``
     - out
     - ``2 x SYMBOLS``
     - Decoded symbols, from a register (section 6.5)
   * - ``apb_req``
     - in
     - ``req_t``
     - ``paddr[12:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
   * - ``apb_rsp``
     - out
     - ``rsp_t``
     - ``prdata[31:0]``, ``pready``, ``pslverr``

``adc_sample`` is the packed type ``fr_pkg::adc_word_t``, indexed
``[group][sample]``. ``rx_data`` holds symbol ``i`` in bits ``[2i+1:2i]``,
symbol 0 earliest.

Timing in this document is counted in rising edges of ``clk``. An ADC word is
*captured at edge t* when it is on ``adc_sample`` at edge ``t``. A register
write *lands at edge E* when ``psel``, ``penable`` and ``pready`` are high at
edge ``E``.

3 Reset
=======

``rst_n`` resets the whole block. Its release passes a two-flop synchronizer.
While ``rst_n`` is low, and for the first two rising edges after it rises,
``pready`` is low, ``rx_valid`` is low, ``pi_code`` is 0 and every register
holds its reset value. No APB transfer completes in that time.

``CTRL.DP_RESET`` holds the datapath in reset while the register file stays
reachable. It resets to 1, so after ``rst_n`` the datapath waits until
software clears the bit. While the datapath is in reset the ADC samples are
ignored, ``rx_valid`` is low, ``pi_code`` holds its value, and the PRBS checker
returns to seeding. Register values, the shadow, the active set and the
counters are kept.

- A write that sets ``DP_RESET`` and lands at edge ``E`` puts the datapath in
  reset at once. Every word in flight is dropped, and ``rx_valid`` is low from
  edge ``E`` on. Registers still take their values at edge ``E`` itself, so
  the loop makes its update at ``E`` and ``pi_code`` keeps the value it takes there.
- A write that clears ``DP_RESET`` and lands at edge ``E`` releases the
  datapath. The first ADC word accepted is the one captured at edge ``E+3``
  (``RELEASE_LATENCY``). A read of ``STATUS`` that lands at edge ``E+2`` or
  earlier shows ``DP_IN_RESET`` as 1, and one at ``E+3`` or later shows 0.

On release every state carried from word to word starts from zero: the
alignment buffer holds zero samples, the FFE history holds zero samples, the
carried DFE decision, the detector history and the carried decode decision are
0, the MLSE observations before the first word are those of section 6.8, the
detector delay is empty, and the PRBS checker is seeding. The adaptation keeps
its accumulators and the histogram keeps its bins. The clock recovery keeps ``PHASE`` (so
``pi_code`` holds) and the slip tracker's unwrapped phase through a datapath
reset, and clears ``FREQ`` and the rotation vote (section 6.6).

4 AFE interface
===============

4.1 Word layout and interleave order
------------------------------------

The AFE delivers every clock ``GROUPS`` groups of ``SYMBOLS/GROUPS`` samples.
The AFE interleaves its sub-ADCs by a permutation ``pi`` of the groups: sample
``j`` of group ``g`` holds time slot ``GROUPS*j + pi[g]`` of the word, and time
slot 0 is the earliest. The block undoes this with the ``ORDER`` register,
which must hold the same permutation. Slot ``GROUPS*j + ORDER[g]`` of the
ordered word takes sample ``j`` of group ``g``.

Samples are 6-bit two's complement.

4.2 Phase code
--------------

``pi_code`` is a 7-bit code with 128 steps per UI. The AFE applies a code to a
whole word. A code that appears on ``pi_code`` at edge ``c`` is used first for
the ADC word captured at edge ``c + AFE_LATENCY``. The ``AFE_LATENCY`` register
resets to 2, which the loop budget assumes.

The code is the integer part of the clock recovery's phase register
(section 6.6), set by the loop or by ``CDR_MANUAL.CODE``.

4.3 Slip rule
-------------

The AFE and the block agree on when a change of code moves the sampling grid
by a whole UI. Let ``code(c)`` be the value on ``pi_code`` after edge ``c``.
At every edge both take the short-way step
``step = ((code(c) - code(c-1) + 64) mod 128) - 64`` (-64 to 63) and add it to
an unwrapped phase ``u``, which is kept in the window ``-64 <= u < 192``.

- When ``u`` reaches 192 it is reduced by 128, and the sampling instant falls
  back by one UI (a forward slip). Slot 0 of the first word sampled with
  ``code(c)`` samples the same symbol as the last slot of the word before it.
- When ``u`` falls below -64 it is increased by 128, and the instant jumps
  forward by one UI (a backward slip). One transmitted symbol falls between two
  samples and is never sampled.

A step of exactly 64 codes counts as -64. Dither around the 127/0 boundary
therefore moves no symbol. ``rst_n`` sets ``u`` to 0 in the block, and the AFE
restarts with ``u`` at 0 and its previous code at 0 on the same reset, so that
``u`` and the code stay equal modulo 128. A datapath reset keeps ``u``.

A slip raised at edge ``c`` applies to the ADC word captured at edge
``c + AFE_LATENCY``, the first word sampled with ``code(c)``. The block's
``AFE_LATENCY`` register must equal the AFE's latency and must only be changed
while the datapath is in reset. The loop budget of section 9 assumes an
``AFE_LATENCY`` of 2, and each further clock of latency costs the loop phase
margin. No slip applies to a word captured while
the datapath is in reset or to the first word accepted after a release, which
has no accepted word before it, and such a slip is not counted.

5 Number formats
================

5.1 Rounding and saturation
---------------------------

Every shift right in the datapath is arithmetic. ``round_s(p)`` is
``(p + 2^(s-1)) >> s`` for ``s > 0`` and ``p`` for ``s = 0`` (round half up).
``sat8(v)`` limits ``v`` to -128..127. Overflow is detected by the
two's-complement rule on the dropped upper bits: the value fits when all
dropped bits equal the new sign bit, and otherwise it saturates to 127 when
the original sign is 0 and to -128 when it is 1.

5.2 Formats at unit boundaries
------------------------------

The following formats are used at the unit boundaries, in the C model and in
the register fields.

.. list-table:: Number formats
   :header-rows: 1

   * - Quantity
     - Format
   * - ADC sample ``x``
     - 6-bit signed, -32..31
   * - Trimmed sample
     - 8-bit signed, one ADC LSB is 4 units at unity gain
   * - Trim offset
     - 8-bit signed, in quarter ADC LSBs (trimmed units)
   * - Trim gain, AGC gain
     - 8-bit unsigned, 7 fraction bits (128 is 1.0)
   * - FFE coefficient
     - 8-bit signed, scaled by the output shift
   * - FFE output ``y``
     - 8-bit signed, saturated
   * - DFE tap ``h1``
     - 8-bit signed, 7 fraction bits (77 is 0.6)
   * - Slicer thresholds ``t0``, ``t1``, ``t2``
     - 8-bit signed, in FFE output units
   * - Decision ``d``
     - 2-bit level index, 0 is the lowest level
   * - DFE-compensated sample ``z``
     - 9-bit signed
   * - Slicer error ``e``
     - 10-bit signed

The nominal levels at the FFE output are ``L(0) = -72``, ``L(1) = -24``,
``L(2) = 24`` and ``L(3) = 72`` (level unit 24). NRZ uses levels 0 and 3.

6 Datapath
==========

6.1 Settings and words
----------------------

Every numeric datapath setting and the mode are written into a shadow and move
to the active set when ``CTRL.APPLY`` is written (section 8.3). The shadowed
settings are ``MODE``, ``ORDER``, ``AGC``, ``TRIM``, ``FFE_TAP``, ``FFE_CTRL``,
``DFE``, ``THRESH``, ``MLSE`` and ``LEVEL``.

ADC word ``n`` (``n = 0`` for the first word accepted after release) is
trimmed with the active set as it stood after edge ``t-3``, where ``t`` is the
edge at which it is captured. The aligned word that ADC word ``n`` completes
(section 6.2) carries that same set through the FFE, the DFE, the MLSE, the
detector delay and the decoder. An APPLY landing at edge ``E`` therefore takes
effect from the ADC word captured at edge ``E+3`` (``APPLY_LATENCY``) in every
unit, and no word ever mixes two sets. The held samples of an aligned word
keep the trim of their own ADC word.

The adaptation (section 6.10) also writes the active set. The values that it
can own are the FFE taps, ``h1``, ``a``, the thresholds, the level estimates
and the AGC gain. An APPLY copies a field of the shadow into the active set
only when its register was written since the previous APPLY (any byte) and
the field's adaptation is disabled. A field whose adaptation is enabled keeps
its live value through an APPLY, and a disabled field whose register was not
written keeps its frozen value. The thresholds count as adapted while
``LEVEL_EN`` is 1. Writes that change nothing still mark the register. A
write with no byte strobe set marks nothing.

6.2 Ingress
-----------

Trim. For a sample ``x`` of group ``g``, with ``G = gain_g * agc`` (16 bits,
14 fraction bits),

``trimmed = sat8( round_14( (4x - offset_g) * G ) )``.

Order. The trimmed samples are placed in time order by ``ORDER`` as in
section 4.1, giving the stream ``s[m]`` with ``m = S*n + slot`` (``S`` is
``SYMBOLS``).

Alignment. The ingress keeps a buffer of held samples. After release it holds
``A = ALIGN`` zero samples, where ``ALIGN`` is read when the datapath leaves
reset (a write at another time takes effect at the next release). Each
accepted ADC word appends its ``S`` ordered samples, and the ingress emits the
oldest ``S`` as one aligned word, so the buffer keeps ``A`` samples. ``ALIGN``
is taken as it stands after edge ``E+2`` of a release that lands at ``E``.

Slips. A forward slip on an ADC word discards time slot 0 of the ordered word
and appends the other ``S-1`` samples. When the buffer then holds fewer than
``S`` samples (the fill was 0), no aligned word leaves for that ADC word, its
clock carries ``rx_valid`` low at ``t+6``, and the fill becomes ``S-1``.
Otherwise a word leaves as usual and the fill drops by one. A backward slip
changes nothing in the buffer. In general the aligned words are the ordered
samples with every forward-slip slot 0 removed, cut into words of ``S`` after
the ``A`` zero samples held at release, so the formula above holds until the
first forward slip. Aligned
word ``n`` is completed by ADC word ``n`` and holds

``a[S*n + i] = s[S*n + i - A]``, ``i = 0 .. S-1``, with ``s[m] = 0`` for
``m < 0``.

6.3 FFE
-------

With taps ``c0 .. c7``, shift ``sh`` and cursor ``p`` from ``FFE_TAP`` and
``FFE_CTRL``, output slot ``i`` of word ``n`` is

``acc = sum over k of c_k * a[S*n + i - 7 + p - k]``, ``k = 0 .. 7``,

``y[S*n + i] = sat8( round_sh(acc) )``.

Samples before the first aligned word are zero. The cursor names the main tap.
The main tap always multiplies ``a[S*n + i - 7]``, so the decision in slot
``i`` of word ``n`` belongs to aligned sample ``S*n + i - 7`` for every cursor,
and a change of cursor moves taps between pre- and post-cursor without moving
the symbols. An output whose value ``sat8`` changed counts as saturated
(``CNT_FFE_SAT``).

6.4 DFE
-------

For each previous decision ``s`` in 0..3 the slicer thresholds move by the
post-cursor of that level,

``c(s) = round_7( h1 * L(s) )``, ``T(j, s) = t_j + c(s)``.

The speculative decision for symbol ``i`` and previous decision ``s`` is

- PAM4: ``M_i(s) = [y_i >= T(0, s)] + [y_i >= T(1, s)] + [y_i >= T(2, s)]``,
- NRZ: ``M_i(s) = 3 * [y_i >= T(1, s)]``,

where ``[.]`` is 1 when the comparison holds. The decision is
``d_i = M_i(d_(i-1))``, where ``d_(-1)`` of a word is the last decision of the
previous word (0 after release). The unit also forms the compensated sample and
the error

``z_i = y_i - c(d_(i-1))``, ``e_i = z_i - L(d_i)``,

which the clock recovery, the adaptation and the histogram will use. Thresholds
need not be ordered, because the count above defines the decision for any
values.

6.5 Decode
----------

The decoder takes the decisions that the detector select of section 6.9 gives
for each output word, and works on that word's mode. In PAM4 the precode step gives
``g_n = (d_n + d_(n-1)) mod 4`` when ``PRECODE`` is set and ``g_n = d_n``
otherwise, and the Gray step gives the symbol bits ``{b1, b0} = {g[1],
g[1] ^ g[0]}`` when ``GRAY`` is set and ``{b1, b0} = g`` otherwise. In NRZ the
decision gives ``v_n = d_n[1]``, the precode step gives ``b0 = v_n ^ v_(n-1)``
when ``PRECODE`` is set and ``b0 = v_n`` otherwise, ``GRAY`` has no effect, and
``b1 = 0``. ``d_(n-1)`` is carried across words (0 after release).

The symbol's field in ``rx_data`` is ``{b1, b0}``. Bit ``b0`` is the earlier of
the two in the serial bit order, so ``rx_data[k]`` is the ``k``-th bit of the
word in time in PAM4. In NRZ the bit of symbol ``i`` is ``rx_data[2i]``.

The transmitter that these steps undo maps each bit pair ``{b1, b0}`` to a
value ``g`` (Gray: 00 to 0, 01 to 1, 11 to 2, 10 to 3) and precodes it as
``d_n = (g_n - d_(n-1)) mod 4``.

6.6 Clock recovery
------------------

Detector. A Mueller-Muller detector works on each valid word with
``m(d) = 2d - 3`` (-3, -1, +1, +3):

``t_i = z_i * m(d_(i-1)) - z_(i-1) * m(d_i)``, ``T = sum of t_i``,

where ``z`` and ``d`` are the DFE outputs of section 6.4 and
``(z_(-1), d_(-1))`` are the last ``z`` and ``d`` of the previous valid word
(0 after release). ``T`` is exact (``|T| <= 1536*S``, ``12 + log2(S)`` bits).
``N_open`` counts the symbols with ``-12 < e_i < 12``. ``T > 0`` means that
the sampling is early, so the loop raises the code, which samples later. The
loop update at edge ``t+9`` uses ``T``, ``N_open``, the valid bit ``v`` and the
line code of the word whose newest ADC word was captured at edge ``t``
(``LOOP_LATENCY``). The line code is the ``MODE.NRZ`` of the set that the word
carries (section 6.1).

Loop filter. ``PHASE`` is a 16-bit register with 9 fraction bits in codes, and
``pi_code`` is ``PHASE[15:9]`` with no further flop. ``FREQ`` is a 20-bit two's
complement register with 16 fraction bits in codes per clock (one code a clock
is 61.0 ppm at 128 symbols and 488 ppm at 16), saturating at -2^19 and 2^19-1. At every edge at which the
datapath is out of reset and ``CDR_CTRL.LOOP`` is 1, with arithmetic shifts,
sign-extended terms and ``FREQ`` as it stood before the edge,

``PHASE' = (PHASE + (v ? T >>> KP : 0) + (FREQ >>> 7)) mod 2^16``,

``FREQ' = sat20(FREQ + (i ? T >>> KI : 0) + vote * FD_STEP)``,

where the second sum is formed at 22 bits before it saturates. The integral
term takes ``i = v and open`` (``open`` as defined for the rotation vote
below) when the word is guarded and ``CDR_FD.KI_OPEN`` is 1, and ``i = v``
otherwise. A word is guarded unless ``CDR_FD.PAM4_ONLY`` is 1, as it stood
before the edge, and the word's own line code is NRZ. ``FD_STEP`` is unsigned
and is added with the sign of the vote.

Each word is judged by the guards of its own line code, not by the active
mode. After an APPLY that changes ``MODE.NRZ`` and lands at edge ``E``, the
updates up to edge ``E+11`` take words of the old line code, and the first
word of the new line code reaches the loop at edge ``E+12``.

Line-code switch. An APPLY that changes ``MODE.NRZ`` and lands at edge ``E``
holds the loop at the edges ``E+1`` to ``E+23`` (``SWITCH_HOLD``). A held
update takes its word as not valid (``v`` = 0), so ``PHASE`` advances by
``FREQ >>> 7`` alone and ``FREQ``, the vote state and ``CDR_LOCKED`` keep
their values. The held words were captured from 11 edges before to 11 edges
after the first word of the new line code, which takes in every word of the
old line code still in flight, and the transmitter must change its line code
within that span. The hold counts edges whether the datapath is in reset or
not, ``rst_n`` ends it, and an APPLY that leaves ``MODE.NRZ`` as it was starts
none. Without the hold, PAM4 words sliced as NRZ (a closed eye and a detector
sum biased by about -28 a symbol on the lock channel) kick ``PHASE`` and end a
locked passage, and the closed words of the next switch then fire a vote.

Manual mode and takeover. While ``LOOP`` is 0, at every edge at which the
datapath is out of reset, ``PHASE`` takes ``{CDR_MANUAL.CODE, 9'b0}``,
``FREQ`` takes 0, and the vote state is cleared. The loop therefore takes
over from the manual code with ``FREQ`` 0. A write to ``CDR_MANUAL``,
``CDR_CTRL``, ``CDR_FD`` or ``CDR_LOCK`` that lands at edge ``E`` acts in the
update at edge ``E+1``, so a manual code shows on ``pi_code`` after edge
``E+1``.

Rotation vote. A frequency detector votes on the direction of the phase
rotation from the sign of ``T`` as the phase enters and then leaves the open
eye. It acts on valid words reaching the loop, with ``open`` as
``N_open >= OPEN_MIN`` and ``neg`` as ``T < 0``. Its state is ``INSIDE``,
``ENTRY_NEG``, ``EXIT_NEG``, ``OPEN_RUN`` (10 bits) and ``CLOSED_RUN`` (4
bits), all 0 after a reset and in manual mode. ``CDR_FD.CLOSE_WORDS`` sets the
number of closed words in a row that end a passage through the eye (a written
0 acts as 1). The following table
gives its transitions.

.. list-table:: Rotation vote
   :header-rows: 1

   * - State
     - Word
     - Action
   * - ``INSIDE`` = 0
     - open
     - ``INSIDE`` = 1, ``ENTRY_NEG`` = neg, ``OPEN_RUN`` = 1, ``CLOSED_RUN`` = 0
   * - ``INSIDE`` = 0
     - closed
     - None
   * - ``INSIDE`` = 1
     - open
     - ``CLOSED_RUN`` = 0, ``OPEN_RUN`` = min(``OPEN_RUN`` + 1, ``LOCK_WORDS``)
   * - ``INSIDE`` = 1
     - closed
     - ``EXIT_NEG`` = neg when ``CLOSED_RUN`` is 0. The word fires the vote
       when ``CLOSED_RUN`` + 1 >= ``CLOSE_WORDS``, and the firing clears
       ``INSIDE``, ``OPEN_RUN`` and ``CLOSED_RUN``. Otherwise
       ``CLOSED_RUN`` = ``CLOSED_RUN`` + 1

A ``CLOSE_WORDS`` lowered to ``CLOSED_RUN`` or below during a run of closed
words therefore fires on the next closed word, and a raised one lengthens the
run.

A firing with ``W <= OPEN_RUN < LOCK_WORDS``, with ``OPEN_RUN`` as it stood
before the firing and ``W`` as ``CDR_LOCK.VOTE_WORDS`` when the firing word is
guarded and 0 otherwise, gives ``vote`` = +1 when ``ENTRY_NEG`` is 1 and
``EXIT_NEG`` is 0, and -1 when ``ENTRY_NEG`` is 0 and ``EXIT_NEG`` is 1, with
``EXIT_NEG`` as it stands after the firing word. At a ``CLOSE_WORDS`` of 1
(or 0) the first closed word fires, so its own sign is the exit sign. Every
other edge has ``vote`` = 0. The vote enters the ``FREQ`` update of the same
edge. An ``FD_STEP`` of 0 makes every vote add 0 to ``FREQ``, and the vote
state still runs as the table gives it, so ``CDR_LOCKED`` works as usual.

``STATUS.CDR_LOCKED`` is ``INSIDE`` and ``OPEN_RUN >= LOCK_WORDS``
with the current ``LOCK_WORDS``, so a lower ``LOCK_WORDS`` written while locked
keeps the bit. A ``VOTE_WORDS`` at or above ``LOCK_WORDS`` turns the vote off for
guarded words, and a ``LOCK_WORDS`` raised while a passage runs lets that
passage vote if it closes below the new value.

Bring-up. The loop should take over from an unwrapped phase near the middle
of the slip window, because acquisition can move the code by up to about 100
steps before it settles. After ``rst_n`` (``u`` = 0), writing ``CDR_MANUAL``
with 32 and then 64 moves ``u`` to 64 without a slip. Both writes must land
after the datapath has left reset, the second after the first has acted,
because manual updates are made only out of reset and a single step of 64
reads as -64 and puts ``u`` on the floor of the window.

Resets. ``rst_n`` clears every register of the loop. A datapath reset holds
``PHASE`` and clears ``FREQ``, the vote state and the detector history. The
clear follows the update at the edge ``E`` where the write that sets
``DP_RESET`` lands (section 3), so a read of ``CDR_FREQ`` or ``STATUS`` that
lands after edge ``E`` shows ``FREQ`` and ``CDR_LOCKED`` as 0 until updates
after the release change them. After a release that lands at edge ``E`` the
first update is made at edge ``E+3``, the edge at which the first ADC word is
accepted, so a manual code written during the reset shows on ``pi_code``
after edge ``E+3``.

The first pre-cursor FFE tap (tap ``p-1``) is not adapted while ``LOOP`` is 1,
because the loop and that tap would chase the same zero crossing (section
6.10).

Loop design. The default gains follow from a loop simulation with 12 clocks of
delay. At 128 symbols, ``KP`` = 4 and ``KI`` = 5 give a crossover of about
1.7 MHz with 64 degrees of phase margin and 14.5 dB of gain margin at the
measured detector gain of about 207 per code. In NRZ the gain is about 373
per code, 1.8 times as high because the mean square of ``m(d)`` is 9 against
5, and the NRZ loop holds the same bounds with the same gains. The phase path
alone holds about 0.4 code a clock, far less than the 3.3 codes a clock of 200 ppm, so
acquisition must pass through cycle slips. A Mueller-Muller loop alone did not
pull in at -200 ppm, because the detector's mean over a whole UI is biased and
the 12 clocks of delay turn the averaged pull-in force, so the rotation vote
supplies the frequency direction. At 16 symbols the sum covers an eighth of the
symbols, so ``KP`` and ``KI`` reset 3 lower. The reset values of ``OPEN_MIN``,
``CLOSE_WORDS`` and ``LOCK_WORDS`` come from a noise sweep up to a slicer
symbol error rate of about 1e-2 at 128 symbols and 3e-3 at 16, which the
first choice (3 ``SYMBOLS``/4, 3 closed words, 256) failed.

Bring-up with adaptation. While a mistuned equalizer keeps the eye closed,
the decisions are unreliable. The detector output of a closed word is then
biased, and ``N_open`` crosses ``OPEN_MIN`` on noise, so short passages fire
votes with no rotation behind them. In the model at 16 symbols, from the
mistuned sets of the convergence tests at 0 ppm, either effect alone put
``FREQ`` far enough off to rotate the phase through dozens of slips. At 16
symbols the loop therefore resets to ``KI_OPEN`` = 1, ``VOTE_WORDS`` = 24 and
``FD_STEP`` = 0x1000, which moves ``FREQ`` by the same 30.5 ppm a vote as
0x8000 does at 128 symbols. With these values the loop still pulls in at
200 ppm at 16 symbols, in PAM4 and in NRZ, in the loop simulation and the
tests. At 128 symbols PAM4 needs both guards,
because a PAM4 MLSE start rotated with either one alone, and ``VOTE_WORDS``
resets to 8 there. In the model, 4 still let PAM4 MLSE starts rotate and 16
lost the PAM4 pull-in at 200 ppm. An NRZ rotation at 200 ppm can pass the eye
of a mistuned set in one to three words, and its frequency pull-in needs the
integral of closed words and those short passages, so ``PAM4_ONLY`` resets to
1 at 128 symbols and takes both guards off NRZ words. With the guards on NRZ
words at 128 symbols, even the tuned set of the lock channel gives NRZ
passages of only 4 to 6 words at 200 ppm, so no vote fires. With a lower
``VOTE_WORDS`` the phase settles about 0.3 UI from the true phase after three
votes, where the NRZ detector sum (up to about 18,000 against 3,200 in PAM4)
holds the remaining frequency error while the closed words hold the integral.
The loop therefore takes over on NRZ at 128 symbols with ``PAM4_ONLY`` set,
and the bit can be cleared once it has locked.

6.7 Output
----------

Aligned words are counted ``j = 0, 1, ...`` from release. The ADC word
captured at edge ``t`` that completes aligned word ``j`` gives ``rx_valid``
high at edge ``t+6`` (``RX_LATENCY``) until the next edge when ``j`` is at
least ``DETECT_WORDS`` (52), and ``rx_data`` then holds the decoded symbols of
aligned word ``j - 52`` (section 6.9). Every other clock has ``rx_valid`` low:
a clock whose ADC word completes no aligned word (a forward slip with the fill
at 0), the first 52 aligned words after release, and the datapath reset.
Every unit that carries state from word to word advances only on aligned
words, so a clock whose ADC word completes no aligned word is a held clock in
every unit. The first 52 aligned words after release are not held. They fill
the detector delay and advance every unit before it, the clock recovery
included. ``rx_data`` is not specified while ``rx_valid`` is low.

Without forward slips, aligned word ``j`` therefore leaves 58 edges after the
ADC word that completed it was captured (``RX_LATENCY + DETECT_WORDS``). The
latency is the same in both detector modes.

6.8 MLSE
--------

The MLSE is a Viterbi detector for the residual channel ``1 + aD``. Its trellis
state is the level index of the previous symbol, with four states in PAM4 and
two (0 and 3) in NRZ. It works on the stream of FFE outputs ``y[m]``, ``m =
S*j + i`` for slot ``i`` of aligned word ``j``, in which ``y[m] = 0`` for
``m < 0``. Every observation ``y[m]`` takes the coefficient ``a`` (``MLSE.A``,
signed, 7 fraction bits) and the line code of its own aligned word. For
``m < 0`` they are ``a = 0`` and PAM4.

Branch metric. With ``l(d) = 2d - 3``, the step at observation ``y`` with
coefficient ``a`` from state ``x'`` to state ``x`` has the metric

``u = 128*l(x) + a*l(x')``, ``Q = (3*u*u) >> 9``, ``p = (a*y) >>> 4``,

``BM(x', x) = Q - 8*l(x)*y - l(x')*p``.

Up to the truncation of ``Q`` and ``p``, ``BM`` is ``(y - yhat)^2 / 6`` less
the term ``y^2 / 6`` that all branches share, with ``yhat = L(x) + a*L(x')/128``.
``BM`` lies between -6144 and 9600.

Path metrics. Each state holds a 16-bit path metric kept modulo 2^16. A metric
``A`` is below a metric ``B`` when ``(A - B) mod 2^16``, read as a signed
16-bit number, is negative. The state set of observation ``m`` is ``{0, 1, 2,
3}`` when its word is PAM4 and ``{0, 3}`` when it is NRZ. The step at ``m``
sets, for every ``x`` in the set of ``m``,

``PM'(x) = min over x' in the set of m-1 of (PM(x') + BM(x', x)) mod 2^16``,

and records the chosen ``x'`` as the survivor of ``x``. Ties select the lowest
``x'``. The metrics of states outside a set are not specified and are never
read.

Spread bound. For every ``a`` and ``y`` the branch metrics of one step span at
most 12288 (``SPREAD_BOUND``, reached at ``a = y = -128``). After a step the
metric of ``x1`` exceeds that of ``x2`` by at most ``BM(s, x1) - BM(s, x2)``,
with ``s`` the survivor of ``x2``. That difference is ``Q(s, x1) - Q(s, x2) -
8*(l(x1) - l(x2))*y``, which never exceeds 9600 whatever the metrics before
the step. The bound is therefore inductive over one step. A set within 12288
before a step is within it after the step, and every candidate comparison of
the step spans less than 2^15 (at most 12288 from the metrics and 12288 from
the branches), so the modulo compare orders the candidates as their true
values. Every block starts with all metrics at 0, so the bound holds at every
step. The design asserts it at every step.

A spread of 9600 needs a set that is already 9600 apart before the step, so
no sequence of observations reaches it. On constant full-scale samples a single
change of ``a`` reaches at most 8395, with ``y = -128`` and ``a`` changing from
-126 to -84 after 32 steps.

Blocks. Aligned word ``j`` is cut into ``MLSE_BLOCKS`` blocks of 16 symbols.
Block ``b`` covers ``m0 = S*j + 16b`` to ``m0 + 15``. Its forward pass starts
with every path metric at 0 and runs 44 steps over the observations ``m0 -
16`` to ``m0 + 27``: 16 of warm-up, the 16 of the block and 12 of look-ahead.
The best final state is the state of the set of ``m0 + 27`` with the lowest
metric, ties to the lowest index. Tracing the survivors back from it, the
state reached at observation ``m`` is the MLSE decision of symbol ``m`` for
``m0 <= m <= m0 + 15``. Block 0 thus reads the last 16 observations of the
previous aligned word and the last block reads the first 12 of the next.

6.9 Detector delay and select
-----------------------------

The DFE decisions of section 6.4 and the MLSE decisions of section 6.8 are
both delayed by ``DETECT_WORDS`` = 52 aligned words, counted in valid words
only, so a bubble never enters either stream. The delay carries each word's
settings and its FFE saturation count with its decisions. For every output
word the ``MODE.MLSE`` bit of its own aligned word selects the MLSE decisions
when 1 and the DFE decisions when 0. A detector switch therefore takes effect
on exactly one word boundary and neither loses nor repeats a symbol.

The DFE always runs, in MLSE mode too, because the clock recovery, the
adaptation and the histogram take its decisions, ``z`` and ``e``.

6.10 Adaptation
---------------

The adaptation takes one sample from each aligned word ``j``, at slot ``q = j
mod S``. With the quantities of section 6.3 and 6.4 for that slot, each formed
with the word's own settings, it has ``d = d_q``, ``d' = d_(q-1)`` (the carried
decision at slot 0), ``z = z_q``, ``e = e_q``, ``y = y[S*j + q]``, the FFE
samples ``x_k = a[S*j + q - 7 + p - k]`` and the MLSE error ``e_a = y -
round_7(a*L(d')) - L(d)`` with the word's ``a``. ``sgn(v)`` is +1, 0 or -1.

Each adapted value has a 16-bit accumulator holding the value over 8 fraction
bits, signed for the taps, ``h1``, ``a`` and the level estimates and unsigned
for the AGC gain. The live value is the accumulator shifted right by 8. A step
field ``s`` of ``ADAPT_STEP`` gives the increment ``inc = 2^(8 - min(s, 8))``
in accumulator units. Every update adds ``inc`` times the sign below and
saturates the accumulator to its format.

.. list-table:: Adaptation updates
   :header-rows: 1

   * - Value
     - Enable
     - Sign of the update
   * - Tap ``c_k``
     - ``TAP_EN[k]``
     - ``-sgn(e) * sgn(x_k)``. The cursor tap ``k = p`` never adapts, and tap
       ``k = p-1`` does not adapt while ``CDR_CTRL.LOOP`` is 1
   * - ``h1``
     - ``H1_EN``
     - ``sgn(e) * sgn(l(d'))``
   * - ``a``
     - ``A_EN``
     - ``sgn(e_a) * sgn(l(d'))``
   * - Level estimate ``E_d``
     - ``LEVEL_EN``
     - ``sgn(z - E_d)`` for the decided level ``d`` only, with ``E_d`` live
   * - AGC gain
     - ``AGC_EN``
     - ``-sgn(e) * sgn(l(d))`` when ``d`` is 0 or 3, otherwise no update

While ``LEVEL_EN`` is 1, every update also sets the thresholds from the level
estimates after it: ``t0 = (E_0 + E_1) >>> 1``, ``t2 = (E_2 + E_3) >>> 1``, and
``t1 = (E_1 + E_2) >>> 1`` for a PAM4 word or ``t1 = (E_0 + E_3) >>> 1`` for
an NRZ word (the sampled word's line code). NRZ never decides levels 1 and 2,
so their estimates stay where they are.

Timing. The update from the sample of the ADC word captured at edge ``t``
lands in the active set at edge ``t+9`` (``ADAPT_LATENCY``), all of its values
at that one edge, and acts from the ADC word captured at ``t+12`` like an
APPLY. A value adapts at edge ``E`` when ``ADAPT_CTRL`` as it stood before
``E`` enables it, and the step fields of ``ADAPT_STEP`` and the freeze of tap
``p-1`` (by ``CDR_CTRL.LOOP``) are taken in the same way. The cursor and the
frozen tap of the sampled word count as enabled when their ``TAP_EN`` bit is
1, so they take no update, keep their accumulator fraction, and are not
copied by an APPLY. While a value is disabled its accumulator follows the live
value with a zero fraction, so a write that sets the enable and lands at edge
``E`` starts the accumulator from the live value, and the first update can
land at ``E+1``. A write that clears the enable at ``E`` still takes an update
landing at ``E``, and the value is frozen after it. A datapath reset drops the updates of the
words in flight and keeps the accumulators and the active set, so an update
that would land at or after the edge at which the reset lands is lost whole.
``rst_n`` returns every value to its register reset value. The ``LIVE_``
registers read the active set.

6.11 Eye histogram
------------------

The histogram counts one sample of each aligned word, at the slot ``q = j mod
S`` of section 6.10, in the bin ``256*d + sat8(z) + 128``, with ``d`` and
``z`` of section 6.4. It has 1024 bins of 32 bits, which saturate at
2^32 - 1. The bins sit two to a word in four 128 x 64 RAMs, one RAM for each
decision.

The sample of the ADC word captured at edge ``t`` enters the histogram at edge
``t+6`` when ``HIST_CTRL.RUN`` as it stood before that edge is 1 and no clear
is pending or running. It is counted at edge ``t+8``, and it is in flight from
edge ``t+6`` up to that edge. Samples that follow one another on one RAM word
are counted in full.

A ``HIST_CTRL.CLEAR`` that lands at edge ``E`` stops new samples from edge
``E`` on. The clear starts at the first edge ``C`` after both ``E`` and the
edge at which the last sample in flight is counted, writes zero to RAM word
``w`` of every RAM at edge ``C + w`` for ``w = 0 .. 127``, and samples may
enter again from edge ``C + 128``.
``HIST_STATUS.BUSY`` is 1 while a sample is in flight or a clear is pending or
running. ``rst_n`` leaves a clear pending, which starts at the first edge ``C``
at which an APB transfer can land after the reset, so every bin reads 0 after
it and ``BUSY`` reads 1 for the transfers that land at edges ``C`` to ``C +
127``. A datapath reset restarts the slot count ``q`` and keeps the bins and
the samples in flight.

Bin ``b`` reads at offset ``0x1000 + 4b``. A read is served while ``RUN`` is 0
and ``BUSY`` is 0. It holds ``pready`` low for one clock of its access phase
and returns the bin with ``pready`` high in the next. A histogram read while
``RUN`` or ``BUSY`` is 1, and any histogram write, is answered with
``pslverr`` in its first access clock.

7 PRBS checker and counters
===========================

7.1 PRBS31 checker
------------------

The checker follows the serial bit order of section 6.5, ``2*SYMBOLS`` bits a
valid word in PAM4 and ``SYMBOLS`` in NRZ (by the word's mode). The sequence is
``b[k] = b[k-31] ^ b[k-28]`` (x^31 + x^28 + 1).

- Seeding. The bits of each valid word are shifted into a 31-bit history.
  When at least 31 bits have been taken since seeding began, the checker is
  locked from the next word on. The state after a seeding word that brings the
  31st bit is locked. Seeding words are not counted.
- Locked. The checker predicts each valid word from its history, counts the
  word's bits in ``CNT_PRBS_BITS`` and the mismatches in ``CNT_PRBS_ERR``, and
  extends its history with the predicted bits, not the received ones. A word
  with at least ``PRBS_CTRL.WORD_ERRORS`` mismatches is bad. After
  ``PRBS_CTRL.BAD_WORDS`` bad words in a row the checker counts a reseed in
  ``CNT_PRBS_RESEED`` and seeds again from the next word. ``BAD_WORDS`` of 0
  never reseeds.
- ``PRBS_CTRL.RESEED``, and a datapath reset, return the checker to seeding.

A locked checker whose received sequence changes (a line-code switch that the
transmitter makes on another word, for example) counts ``BAD_WORDS`` bad words
in a row, reseeds, and seeds again from the next word. It is locked again from
the word after the one in which its 31st seeding bit arrives.

Let ``r`` be the edge from which a word is on ``rx_data``. ``PRBS_CTRL``
writes and a ``RESEED`` that land at edge ``E`` apply to the words with
``r >= E``, and the word with ``r = E`` is the first one seeded after a
``RESEED``. The checker's state after the word with edge ``r`` lands in
``STATUS.PRBS_LOCKED`` at edge ``r+4``, like the word's counts, so a read that
lands at edge ``r+5`` or later shows it. A datapath reset clears the bit at
once.

7.2 Counters
------------

The counters count words on ``rx_data`` and saturate at their maximum. The
count of a word with edge ``r`` lands in the counter at edge ``r+4``
(``COUNT_LATENCY``). A slip, or a clock with ``rx_valid`` low, of the ADC word
captured at edge ``t`` lands at edge ``t+10``, where its word would have
landed. Software reads snapshots. The counters are listed in the following table.

.. list-table:: Counters
   :header-rows: 1

   * - Counter
     - Width
     - Counts
   * - ``CNT_WORDS``
     - 32
     - Valid output words
   * - ``CNT_FFE_SAT``
     - 32
     - Saturated FFE outputs of those words
   * - ``CNT_PRBS_ERR``
     - 32
     - PRBS bit errors
   * - ``CNT_PRBS_BITS``
     - 48
     - PRBS bits checked
   * - ``CNT_PRBS_RESEED``
     - 32
     - PRBS reseeds
   * - ``CNT_SLIP_FWD``
     - 32
     - Forward slips
   * - ``CNT_SLIP_BWD``
     - 32
     - Backward slips, each a transmitted symbol never sampled
   * - ``CNT_DROPPED``
     - 32
     - Clocks with ``rx_valid`` low because of a forward slip

A ``CNT_CTRL.SNAPSHOT`` landing at edge ``E`` copies every counter, as it stood
before edge ``E``, into the readable registers at that one edge. The snapshot
thus holds exactly the words with ``r <= E-5``. A ``CNT_CTRL.CLEAR`` landing at
edge ``E`` restarts every counter from the count that lands at edge ``E``, so
a write with both bits loses no count. A datapath reset that lands at edge
``E`` drops the counts of the words with ``r+4 > E`` together with the words in
flight. The counters themselves and the snapshot are kept.

8 Registers
===========

8.1 Access
----------

The APB4 slave answers every transfer in its access phase with no wait state,
except the histogram bin reads of section 6.11, which take one.
``paddr[1:0]`` and ``pprot`` are ignored, and ``pstrb`` selects the bytes that
a write changes. ``prdata`` is 0 except for reads of mapped registers.
Reserved bits read 0 and ignore writes. ``pslverr`` is raised, and the write
has no effect, in these cases:

- an address that is not in the table of section 8.2,
- a write to a read-only register,
- a write to ``ORDER`` whose merged value is not a permutation of the groups
  (a field of ``GROUPS`` or more, or two equal fields),
- a write to ``ALIGN`` whose merged value is ``SYMBOLS`` or more,
- a write to ``AFE_LATENCY`` whose merged field is 0 or more than 8.

Command bits (``APPLY``, ``RESEED``, ``SNAPSHOT``, ``CLEAR`` of ``CNT_CTRL``
and of ``HIST_CTRL``) act when written
with 1 under their byte strobe and read 0.

8.2 Register map
----------------

The registers are listed in the following table. Shadowed registers read back
the shadow. Offsets are in bytes, and the C header ``include/fr_regs.h`` gives
the same names.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x46520001
     - Block identifier
   * - 0x004
     - ``PARAM``
     - RO
     - build
     - [7:0] ``SYMBOLS``, [15:8] ``GROUPS``, [23:16] ``MLSE_BLOCKS``,
       [31:24] ``RX_LATENCY``
   * - 0x008
     - ``CTRL``
     - RW
     - 0x00000001
     - [0] ``DP_RESET``, [1] ``APPLY`` (command)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x00000001
     - [0] ``DP_IN_RESET``, [1] ``PRBS_LOCKED``, [2] ``CDR_LOCKED``
   * - 0x010
     - ``MODE``
     - shadow
     - 0x00000000
     - [0] ``NRZ``, [1] ``MLSE``, [2] ``GRAY``, [3] ``PRECODE``
   * - 0x014
     - ``ALIGN``
     - RW
     - 0x00000000
     - [6:0] fill offset ``A``, below ``SYMBOLS``
   * - 0x018
     - ``ORDER``
     - shadow
     - 0x76543210
     - [4g+2:4g] slot of group ``g`` (section 4.1)
   * - 0x01C
     - ``AGC``
     - shadow
     - 0x00000080
     - [7:0] AGC gain
   * - 0x020 + 4g
     - ``TRIM[g]``
     - shadow
     - 0x00008000
     - [7:0] offset, [15:8] gain of group ``g``
   * - 0x040
     - ``FFE_TAP_LO``
     - shadow
     - 0x00000040
     - [8k+7:8k] tap ``c_k``, k = 0..3
   * - 0x044
     - ``FFE_TAP_HI``
     - shadow
     - 0x00000000
     - [8(k-4)+7:8(k-4)] tap ``c_k``, k = 4..7
   * - 0x048
     - ``FFE_CTRL``
     - shadow
     - 0x00000006
     - [3:0] shift ``sh``, [10:8] cursor ``p``
   * - 0x04C
     - ``DFE``
     - shadow
     - 0x00000000
     - [7:0] ``h1``
   * - 0x050
     - ``THRESH``
     - shadow
     - 0x003000D0
     - [7:0] ``t0``, [15:8] ``t1``, [23:16] ``t2``
   * - 0x054
     - ``MLSE``
     - shadow
     - 0x00000000
     - [7:0] ``A``, signed with 7 fraction bits
   * - 0x058
     - ``LEVEL``
     - shadow
     - 0x4818E8B8
     - [8j+7:8j] level estimate ``E_j``, j = 0..3 (-72, -24, 24, 72)
   * - 0x060
     - ``CDR_MANUAL``
     - RW
     - 0x00000000
     - [6:0] ``CODE``
   * - 0x064
     - ``CDR_CTRL``
     - RW
     - build
     - [0] ``LOOP``, [7:4] ``KP``, [11:8] ``KI``
   * - 0x068
     - ``CDR_FD``
     - RW
     - build
     - [15:0] ``FD_STEP``, [23:16] ``OPEN_MIN``,
       [27:24] ``CLOSE_WORDS``, [28] ``KI_OPEN``, [29] ``PAM4_ONLY``
   * - 0x06C
     - ``CDR_LOCK``
     - RW
     - build
     - [9:0] ``LOCK_WORDS``, [21:16] ``VOTE_WORDS``
   * - 0x070
     - ``PRBS_CTRL``
     - RW
     - build
     - [8:0] ``WORD_ERRORS``, [23:16] ``BAD_WORDS``, [31] ``RESEED``
       (command)
   * - 0x080
     - ``CNT_CTRL``
     - RW
     - 0x00000000
     - [0] ``SNAPSHOT``, [1] ``CLEAR`` (commands)
   * - 0x084
     - ``CNT_WORDS``
     - RO
     - 0
     - Snapshot
   * - 0x088
     - ``CNT_FFE_SAT``
     - RO
     - 0
     - Snapshot
   * - 0x08C
     - ``CNT_PRBS_ERR``
     - RO
     - 0
     - Snapshot
   * - 0x090
     - ``CNT_PRBS_BITS_LO``
     - RO
     - 0
     - Snapshot, bits [31:0]
   * - 0x094
     - ``CNT_PRBS_BITS_HI``
     - RO
     - 0
     - Snapshot, bits [47:32] in [15:0]
   * - 0x098
     - ``CNT_PRBS_RESEED``
     - RO
     - 0
     - Snapshot
   * - 0x09C
     - ``CNT_SLIP_FWD``
     - RO
     - 0
     - Snapshot
   * - 0x0A0
     - ``CNT_SLIP_BWD``
     - RO
     - 0
     - Snapshot
   * - 0x0A4
     - ``CNT_DROPPED``
     - RO
     - 0
     - Snapshot
   * - 0x0B4
     - ``AFE_LATENCY``
     - RW
     - 0x00000002
     - [3:0] latency of the AFE, 1 to 8
   * - 0x0C0
     - ``CDR_PHASE``
     - RO
     - 0
     - [15:0] ``PHASE``, live
   * - 0x0C4
     - ``CDR_FREQ``
     - RO
     - 0
     - [19:0] ``FREQ``, sign-extended to 32 bits, live
   * - 0x0C8
     - ``DETECT``
     - RO
     - 0x00000034
     - [7:0] ``DETECT_WORDS``
   * - 0x100
     - ``ADAPT_CTRL``
     - RW
     - 0x00000000
     - [7:0] ``TAP_EN``, [8] ``H1_EN``, [9] ``A_EN``, [10] ``LEVEL_EN``,
       [11] ``AGC_EN``
   * - 0x104
     - ``ADAPT_STEP``
     - RW
     - 0x00066666
     - [3:0] ``TAP``, [7:4] ``H1``, [11:8] ``A``, [15:12] ``LEVEL``,
       [19:16] ``AGC`` step fields
   * - 0x110
     - ``LIVE_TAP_LO``
     - RO
     - 0x00000040
     - Live taps ``c_0`` to ``c_3``, laid out as ``FFE_TAP_LO``
   * - 0x114
     - ``LIVE_TAP_HI``
     - RO
     - 0
     - Live taps ``c_4`` to ``c_7``
   * - 0x118
     - ``LIVE_DFE``
     - RO
     - 0
     - [7:0] live ``h1``
   * - 0x11C
     - ``LIVE_MLSE``
     - RO
     - 0
     - [7:0] live ``a``
   * - 0x120
     - ``LIVE_THRESH``
     - RO
     - 0x003000D0
     - Live thresholds, laid out as ``THRESH``
   * - 0x124
     - ``LIVE_LEVEL``
     - RO
     - 0x4818E8B8
     - Live level estimates, laid out as ``LEVEL``
   * - 0x128
     - ``LIVE_AGC``
     - RO
     - 0x00000080
     - [7:0] live AGC gain
   * - 0x140
     - ``HIST_CTRL``
     - RW
     - 0x00000000
     - [0] ``RUN``, [1] ``CLEAR`` (command)
   * - 0x144
     - ``HIST_STATUS``
     - RO
     - 0x00000001
     - [0] ``BUSY``, 0 once the clear after reset ends
   * - 0x1000 + 4b
     - ``HIST[b]``
     - RO
     - 0
     - Count of bin ``b``, b = 0..1023 (section 6.11)

The clock recovery resets to ``LOOP`` = 0, ``KP`` = log2(``SYMBOLS``) - 3,
``KI`` = log2(``SYMBOLS``) - 2, each clamped at 0 (0x00000540 at 128 symbols
and 0x00000210 at 16). From 32 symbols up ``FD_STEP`` resets to 0x8000 (half a
code a clock), ``OPEN_MIN`` to 11 ``SYMBOLS``/16, ``CLOSE_WORDS`` to 6,
``KI_OPEN`` to 1, ``PAM4_ONLY`` to 1, ``LOCK_WORDS`` to 512 and
``VOTE_WORDS`` to 8 (``CDR_FD`` 0x36588000 and ``CDR_LOCK`` 0x00080200 at 128
symbols). Below 32 symbols ``FD_STEP`` resets to 0x1000, ``OPEN_MIN`` to 3
``SYMBOLS``/4, ``CLOSE_WORDS`` to 11, ``KI_OPEN`` to 1, ``PAM4_ONLY`` to 0,
``LOCK_WORDS`` to 256 and ``VOTE_WORDS`` to 24 (0x1B0C1000 and 0x00180100 at
16). Narrow words give noisier votes, which the
longer exit run absorbs, and section 6.6 gives the reasons for the other
narrow values.

``PRBS_CTRL`` resets to ``BAD_WORDS`` = 4 and ``WORD_ERRORS`` = ``SYMBOLS/2``
(0x00040040 at 128 symbols), so a checker that seeded from a corrupted word
reseeds by itself at either size. With the reset values the trims are unity,
the order is the identity, the FFE passes ``a[S*n + i - 7]`` unchanged (``c0 =
64``, ``sh = 6``), ``h1`` is 0 and the thresholds are -48, 0 and 48.

8.3 Requests that meet
----------------------

The outcome is fixed wherever two requests meet on one register or resource.

- A shadow write and ``APPLY`` are separate transfers. The active set takes
  the shadow as it stands at the ``APPLY`` edge, so a shadow write always
  belongs to the next ``APPLY``.
- An ``APPLY`` while the datapath is in reset updates the active set, which the
  first word after release uses.
- A ``CTRL`` write with ``DP_RESET`` and ``APPLY`` both 1 applies the shadow and
  puts the datapath in reset.
- Counters keep counting while a snapshot is taken. The snapshot holds the
  words with ``r <= E-5`` and the live counters miss none.
- ``SNAPSHOT`` and ``CLEAR`` in one write lose no count (section 7.2).
- A read of a snapshot register returns the last snapshot, however many words
  have been counted since.
- A clock recovery setting written while the loop runs acts from the next
  update, and ``AFE_LATENCY`` must only change
  while the datapath is in reset.
- ``CDR_PHASE``, ``CDR_FREQ`` and ``STATUS`` are live and read as they stood
  before the edge at which the read lands, like every register.
- A read returns the register value as it stood before the edge at which the
  read lands.
- An APPLY and an adaptation update that land at one edge never meet on one
  field, because APPLY leaves every enabled field alone (section 6.1).
- An ``ADAPT_CTRL`` write and an update that land at one edge follow section
  6.10: the update obeys the enables as they stood before that edge.
- A ``HIST_CTRL`` write with ``RUN`` and ``CLEAR`` both 1 starts the clear,
  and sampling resumes when it ends.

9 Latencies
===========

The latencies below are in rising edges of ``clk``.

.. list-table:: Latencies
   :header-rows: 1

   * - Path
     - Edges
     - Name
   * - ADC word captured to its aligned word on ``rx_data``
     - 6
     - ``RX_LATENCY``
   * - ``APPLY`` landing to the first ADC word that uses the new set
     - 3
     - ``APPLY_LATENCY``
   * - ``DP_RESET`` cleared to the first ADC word accepted
     - 3
     - ``RELEASE_LATENCY``
   * - Word on ``rx_data`` to its count in the counters
     - 4
     - ``COUNT_LATENCY``
   * - ``APPLY`` or adaptation update landing to first output word using it
       (no forward slip)
     - 61
     -
   * - Detector delay, in aligned words
     - 52
     - ``DETECT_WORDS``
   * - ADC word captured to the adaptation update from its sample
     - 9
     - ``ADAPT_LATENCY``
   * - ADC word captured to its histogram sample entering and being counted
     - 6 and 8
     -
   * - ``HIST_CTRL.CLEAR`` start to the end of the clear
     - 128
     -
   * - ``CDR_MANUAL`` write to ``pi_code``
     - 1
     -
   * - ``pi_code`` to the first ADC word sampled with it (AFE)
     - 2
     - ``AFE_LATENCY``
   * - ADC word captured to the loop update that uses it
     - 9
     - ``LOOP_LATENCY``
   * - ``APPLY`` changing ``MODE.NRZ`` landing to the last loop update it holds
     - 23
     - ``SWITCH_HOLD``
   * - Code register through the AFE and back, to the newest samples of a word
     - 11
     -
   * - Code register through the AFE and back, to samples held one clock in the
       alignment buffer
     - 12
     -
