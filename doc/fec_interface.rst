.. ============================================================================
.. fec_interface.rst
.. Finfoot-RX FEC decoder interface specification
.. ============================================================================

=============================================
Finfoot-RX FEC decoder interface specification
=============================================

1 Overview
==========

The FEC decoder sits behind ``LANES`` Finfoot-RX lanes. It finds the
alignment marker of every lane, removes the skew between the lanes, restores
the lane order and decodes two interleaved RS(544,514) codewords over
GF(2^10) for every codeword pair. The corrected pair leaves on one wide port,
parity included, with a flag for each codeword that could not be corrected.
The block runs on the receiver's clock, has no other clock, has no
backpressure anywhere and is programmed over its own APB4 port.

The block is built at the sizes in the following table from the same source.

.. list-table:: Build sizes
   :header-rows: 1

   * - Parameter
     - Product
     - Small
     - Meaning
   * - ``LANES``
     - 4
     - 2
     - Receiver lanes (``FR_FEC_LANES``, 1, 2 or 4)
   * - ``LANE_BITS``
     - 256
     - 256
     - Bits of one lane word, the receiver's ``rx_data`` in PAM4
   * - ``UNITS``
     - 68
     - 34
     - Units of one decoder word, 17 a lane
   * - ``PAIR_WORDS``
     - 8
     - 16
     - Decoder words of one pair, ``544 / UNITS``
   * - ``SKEW_WORDS``
     - 96
     - 96
     - Largest lane skew that alignment accepts, in clocks
       (``FR_FEC_SKEW_WORDS``)
   * - ``FIFO_DEPTH``
     - 128
     - 128
     - Lane words held by each deskew FIFO

The clock is 415.04 MHz. Timing in this document is counted in rising edges
of ``clk``. A lane word is *accepted at edge t* when ``lane_valid[p]`` is high
at edge ``t``, an output word is *presented at edge t* when ``fec_valid`` is
high at edge ``t`` (as edge ``t`` samples it, set at edge ``t - 1``), and a
register write *lands at edge E* when ``psel``, ``penable`` and ``pready`` are
high at edge ``E``.

2 Ports
=======

The top level is ``fr_fec_top``. The APB structs are type parameters
(``req_t``, ``rsp_t``) with the receiver's defaults ``fr_pkg::fr_apb_req_t``
and ``fr_pkg::fr_apb_rsp_t``. The ports are listed in the following table.

.. list-table:: Ports of fr_fec_top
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
   * - ``lane_valid``
     - in
     - ``LANES``
     - Lane word valid, a receiver's ``rx_valid``
   * - ``lane_data``
     - in
     - ``LANES x 256``
     - Lane words, physical lane ``p`` in ``lane_data[p]``, bit ``k`` the
       ``k``-th bit in time (a receiver's ``rx_data``)
   * - ``fec_valid``
     - out
     - 1
     - Output word valid, from a register
   * - ``fec_data``
     - out
     - ``20 x UNITS``
     - One decoder word of corrected units, unit ``u`` in bits
       ``[20u+19:20u]``, the A symbol in the low ten bits
   * - ``fec_start``
     - out
     - 1
     - The word is the first of its pair
   * - ``fec_marker``
     - out
     - 1
     - High with ``fec_start`` when the pair begins with the marker group,
       and 0 on the pair's other words
   * - ``fec_uncorrectable``
     - out
     - 2
     - Bit 0 for codeword A and bit 1 for B, the same on every word of a pair
   * - ``apb_req``
     - in
     - ``req_t``
     - ``paddr[12:0]``, ``psel``, ``penable``, ``pwrite``, ``pwdata[31:0]``,
       ``pstrb[3:0]``, ``pprot[2:0]``
   * - ``apb_rsp``
     - out
     - ``rsp_t``
     - ``prdata[31:0]``, ``pready``, ``pslverr``

``fec_data``, ``fec_start``, ``fec_marker`` and ``fec_uncorrectable`` are 0
whenever ``fec_valid`` is low.

3 Reset
=======

``rst_n`` resets the whole block, registers included, and its release is
synchronized in two stages. ``CTRL.DP_RESET`` holds the lane side and the
decoder in reset while the registers stay reachable. During either reset the
lane words are ignored, ``fec_valid`` is low, and every lane, the alignment and
every pair inside the decoder are dropped at once, so the pair being presented
can end with fewer than ``PAIR_WORDS`` words after its ``fec_start``. A
downstream block must treat such a pair as lost. ``pready`` is low while
``rst_n`` is low and for the two edges of its synchronizer after release.
The first lane word accepted after a release that lands at edge ``E`` is the
one at edge ``E + 3``, and after ``rst_n`` the one at the fifth edge after it
rises.
The counters and their snapshot keep their values through a datapath reset.
Every ``LANE_STATUS.SKEW`` returns to 0.
After either reset every lane starts in search with the settings as they
stand at release.

4 Line format
=============

4.1 Code
--------

The code is RS(544,514) over GF(2^10) with the primitive polynomial
x^10 + x^3 + 1 and the generator polynomial with the roots alpha^0 to
alpha^29, where alpha is the root of the primitive polynomial. It corrects up
to 15 symbol errors a codeword. Symbol 0 of a codeword is the first in time
and the coefficient of x^543, and symbols 514 to 543 are the parity of a
systematic encoder. A symbol's first bit in time is its bit 0, the coefficient
of alpha^0 in the polynomial basis.

4.2 Pairs, units and lanes
--------------------------

A codeword pair is two codewords, A and B, sent as 544 units of 20 bits. Unit
``k`` is symbol ``k`` of A followed by symbol ``k`` of B. Unit ``k`` goes to
logical lane ``k mod LANES`` as that lane's unit ``k div LANES``, so a lane
carries ``544 / LANES`` units (``10880 / LANES`` bits) of every pair, one after
another with no gap, and pairs follow each other with no gap. Every
``AM_PERIOD`` pairs, the pair is a marker pair, whose first six units on each
logical lane are that lane's marker. Markers are message symbols of the code,
so they are corrected like any other symbol and leave the block as data.

4.3 Alignment marker
--------------------

The marker of logical lane ``l`` carrying marker count ``c`` is 120 bits,
listed in the following table in the order of time.

.. list-table:: Marker bits
   :header-rows: 1

   * - Bits
     - Field
   * - [39:0]
     - Sync field ``0xF252E6B438``, bit 0 first
   * - [47:40]
     - Lane number ``l``
   * - [55:48]
     - Complement of the lane number
   * - [59:56]
     - Marker count ``c``, the marker's instance modulo 16
   * - [63:60]
     - Complement of the count
   * - [119:64]
     - Complement of bits [55:0], for DC balance

``fr_fec_pkg::marker_bits`` forms the same 120 bits. Every 40-bit window of a
marker that starts one to 80 bits after its first bit differs from the sync
field in at least 11 bits for every lane number below 4 and every count, and
the sync field differs from itself shifted by one to eight bits in at least 12
bits. An exact match of the sync field at a wrong place inside a marker, or
next to it by a slip of up to ``SLIP_BITS`` (4), is therefore impossible.

5 Alignment
===========

5.1 Marker lock
---------------

Each physical lane has its own marker lock, which sees the lane's valid words
only. Its marker period is ``P = AM_PERIOD x 10880 / LANES`` bits. A marker
that starts at bit ``o`` of a word ends in the next word when ``o`` is 137 or
more, so every marker check sees 375 bits of two valid words and is made when
the second of them is accepted. A slip check at an offset below ``SLIP_BITS``
also sees the end of the word before.

- **Search.** In each word, the lock looks for an exact match of the 40-bit
  sync field at every bit offset 0 to 255, and takes the lowest offset whose
  lane field is below ``LANES`` and equal to the complement of its complement
  byte, and whose count field is equal to the complement of its complement
  nibble. The lane number ``l`` and count ``c`` of that marker are kept, and
  the lane enters confirm.
- **Confirm.** The next marker is expected exactly ``P`` bits after the
  previous one, with count ``c + 1`` modulo 16. A marker at its expected place
  is *good* when its 120 bits differ from ``marker_bits(l, c + 1)`` in at most
  ``MARKER.TOLERANCE`` bits. ``MARKER.CONFIRM`` good markers in a row lock the
  lane. A bad marker counts one mismatch and returns the lane to search, which
  resumes with the word after the one in which the bad marker began.
- **Locked.** Every expected marker is checked in the same way. A good marker
  is reported to the alignment controller as a *tag*, the FIFO address of the
  word that holds its first bit, its bit offset and its expected count. A bad
  marker counts one mismatch. If the sync field matches exactly at an offset
  of 1 to ``SLIP_BITS`` bits before or after the expected one, the marker is a
  *slip* and the lane returns to search at once. Otherwise ``MARKER.LOSS`` bad
  markers in a row return it to search. Either way one lock loss is counted,
  and the search resumes as in confirm.

Tags of a locked lane are therefore exactly ``P`` bits apart with consecutive
counts. A lane's FIFO address counts its valid words modulo ``FIFO_DEPTH``
from reset.

5.2 Alignment controller
------------------------

The controller waits until every lane is locked, the lane numbers of the
lanes are distinct, which makes them complete, and every lane has been
released. A lane is released once its lock has shown a state other than locked
at an edge after the last search command to it, and after reset. Until then
its state and tags can still be the ones from before the command. The
controller then takes the next tag as the first of an attempt, and the tag's
clock as clock 0 of the attempt. Tags accepted in the same clock are taken
together. The attempt succeeds when every lane has delivered one tag with the
first tag's count by clock ``SKEW_WORDS``. It fails with one skew error when a
tag of another count arrives, when a lane delivers a second tag, or when a lane
has delivered no tag by the end of clock ``SKEW_WORDS``. After a failure the
controller takes the next tag that arrives in a later clock as a new first
tag, so a tag one clock over the limit opens the next attempt. An attempt is dropped without a skew error when a lane leaves locked or
at ``CTRL.RESTART``. A lane's skew is the number of clocks between clock 0 and
its own tag, and ``LANE_STATUS.SKEW`` shows the skews of the last attempt that
succeeded.

When an attempt succeeds the block is *aligned*. The read pointer of every
lane is set to its tag's address and reading starts. A read takes one word
from every lane in the same clock whenever every FIFO holds the word at its
read pointer and the word after it. Here the read pointer is the first word of
the window, and section 5.4 gives it as the FIFO counts it, one word later.
The aligned word of physical lane ``p``
is bits ``o_p`` to ``o_p + 255`` of the two words, where ``o_p`` is the bit
offset of its tag, and it becomes the word of logical lane ``l_p``. The first
aligned word of every lane therefore begins with its marker. Tags that arrive
while the block is aligned are not checked, because a locked lane tags only
markers that are exactly ``P`` bits apart with consecutive counts.

A lock must present each tag at most ``FIFO_DEPTH - SKEW_WORDS - 2`` (30)
clocks after it accepts the word that completes the marker's window, and the
lock's state must follow a search command, and each of its own changes,
within the same time. A lane that leaves locked at clock ``c`` of an attempt
therefore drops the attempt when ``c`` is at most ``SKEW_WORDS - 30``, and a
later one can instead make it fail with a skew error. At the edge of
the last tag, each FIFO then holds fewer than ``FIFO_DEPTH`` words from its
tag's address, so its occupancy is known from the address alone.

5.3 Gearbox and pair framing
----------------------------

The gearbox cuts the aligned words of each logical lane into slices of 17
units (340 bits) and puts the slices of every lane side by side as one
decoder word, unit ``u`` of decoder word ``w`` of a pair being unit
``w x UNITS + u`` of the pair. A decoder word leaves whenever every lane has
340 bits in hand. The first pair after alignment is a marker pair, and so is
every ``AM_PERIOD``-th pair after it.

5.4 End of alignment
--------------------

Alignment ends when a lane loses lock, when a write into a lane FIFO would
overtake its read pointer (one FIFO overflow), when ``ALIGN.UNCORRECTABLE_RUN``
pairs in a row have both codewords uncorrectable (0 turns this off), or at
``CTRL.RESTART``. Every end but ``RESTART`` counts one alignment loss. At an
end of alignment, every lane returns to search, the partly gathered decoder
word and the pair being gathered at the gearbox are discarded, pairs whose last
decoder word has left the gearbox are decoded and presented in full, and no
further word enters the decoder until alignment is found again. The lane FIFOs
keep being written.

A lane word written into a FIFO that holds ``FIFO_DEPTH`` words from its read
pointer is an overflow. A word accepted at edge ``t`` waits in the FIFO's input
register and is written, and held, from edge ``t + 1``. From the edge after
alignment is declared, the read side takes one word from every lane at each
edge at which every FIFO holds the word at its read pointer. The read pointer
starts at the tag's address and moves to the next word at every read, so after
the first read it stands one word past the first word of the window of section
5.2. That word has already been taken and is kept in a register, and neither it
nor the words in the read pipeline are counted. The word accepted at edge ``t``
is an overflow when the FIFO holds ``FIFO_DEPTH`` words from its read pointer
after edge ``t``, that is, when ``FIFO_DEPTH`` of the words accepted before
edge ``t`` lie at or after the read pointer as a read at edge ``t`` leaves it.
The overflow is decided at edge ``t + 1``, the edge of its write, which is the
overflow's clock in section 8.3. That write replaces the word at the read
pointer at the edge at which alignment ends, so no aligned word is made from an
overwritten word.

With lanes ``S`` words apart at full rate, the leading FIFO holds ``S`` words
more than the FIFO of the last lane. Once the reads have caught up with the
last lane, each word is read at the second edge after the last lane accepts it,
and the leading FIFO holds ``S + 1`` words from its read pointer after each
edge. ``FIFO_DEPTH - S - 1`` valid gaps on the last lane alone therefore
overflow it, and one fewer do not. Just after alignment is declared, the reads
lag by the words that arrived between the marker and the last tag, and gaps on
the last lane first take up that lag.

Only the outcomes of pairs that arrive while the block is aligned count toward
the uncorrectable run, and the run restarts from 0 at every alignment. Pairs
that drain after an end cannot reach a new alignment, because the first tag
after a search command comes more than a marker period later.

The end is decided at one edge from the inputs of that edge, and an overflow
from the word in the FIFO's input register. From the next edge the gearbox sees
the end of alignment and every lock sees the search command, and no aligned
word is presented until the first word of the next alignment. Every aligned
word presented before it belongs to the alignment that ended. A search command
returns a lock to search from any state without counting a lock loss.

An uncorrectable run ends alignment at the edge before the first word of its
last pair is presented. A pair whose last word would be presented at edge
``X + DECODE_LATENCY + 1`` or earlier, ``X`` the edge at which the end is
decided, is presented in full.

5.5 Protocol model results
--------------------------

The alignment protocol was checked in two Murphi models at two lanes before
the deskew was written. The message model holds the three lock states, the
lock's state reports and tags on separate channels, the search command, the
controller, restarts and the other ends of alignment. A message that a state
does not expect is an error. The pipeline model follows the deskew edge by
edge with its FIFO tables, read pointers, occupancy counts and shift stages,
and the lane data as stream positions. The models check that alignment uses
one tag of one marker instance from every lane within the skew window, that
the aligned words follow the stream with none lost or repeated, that no write
overtakes a read pointer, that reads never stall while every lane delivers,
and that alignment can always be found again. Their sizes and results are
listed in the following table.

.. list-table:: Protocol models
   :header-rows: 1

   * - Model
     - Size
     - States
     - Run time
   * - Messages
     - Counts modulo 4, ``CONFIRM`` 1, ``LOSS`` 2, two messages in flight a
       channel
     - 1,105,408
     - 10 to 19 s on two threads
   * - Pipeline
     - FIFO of 4 words, ``SKEW_WORDS`` 1, period of 3 words, counts modulo 2,
       lanes up to 3 words apart
     - 412,408
     - 124 to 192 s on two threads

The models found the following, and each point is a rule of sections 5.2 and
5.4.

- A tag that waits longer than a marker period less the skew can meet a tag
  of a marker a whole count cycle away with the same count. The tag latency
  limit of section 5.2 excludes it.
- Without the release rule, the controller takes a lock's state and tags from
  before a search command as new and opens an attempt on a stale tag.
- With a FIFO of ``SKEW_WORDS + 2`` words and tags one clock late, the
  leading lane holds a whole FIFO from its tag when the last tag arrives, its
  occupancy reads 0 and the lanes are read one word apart. A FIFO needs at
  least ``SKEW_WORDS`` words more than the tag latency plus 2, which gives the
  limit of section 5.2.
- Lanes that stay within ``SKEW_WORDS`` words of each other never overflow a
  FIFO of ``SKEW_WORDS + 3`` words. An overflow needs valid gaps that move
  one lane further from the others.
- When the last lane to lock leads the others, its first tag comes a period
  after the tags that opened the first attempt, and one skew error is counted
  on a link without faults. The next marker aligns.

The message model leaves out time, the data, the bit offsets and false sync
matches in search, and treats the skew window as closing before the next
marker. The pipeline model leaves out the bit offsets and the shift, finds
markers at will and takes ``CONFIRM`` and ``LOSS`` as 1. The shift and the
window are covered by the formal proof of the deskew.

6 Decoding
==========

6.1 Correctable rule
--------------------

The result is defined by the code, not by the algorithm. A received codeword
within distance 15 of a codeword is corrected to it, and any other is
uncorrectable and leaves the block as received. A codeword with every
syndrome zero is presented unchanged and counts as zero symbols corrected.

6.2 Output
----------

A pair is presented as ``PAIR_WORDS`` words on consecutive clocks, ``fec_start``
with its first, in unit order, with the parity units in their place at the
end. The flags of a pair are known before its first word and stand on every
word. Pairs are presented in the order they arrived. The last word of a pair
is presented ``DECODE_LATENCY`` clocks after its last decoder word leaves the
gearbox (section 9).

With ``CTRL.CORRECT`` cleared the data passes uncorrected and
``fec_uncorrectable`` marks every codeword with a nonzero syndrome. With
``CTRL.INDICATE`` cleared ``fec_uncorrectable`` stays 0. A write of
``CORRECT`` or ``INDICATE`` that lands at edge ``E`` applies to every pair
whose first word is presented at edge ``E + 2`` or later, and to no pair
presented earlier. The counters count the decoder's outcome in every mode.

7 Statistics
============

The counters saturate at their maximum and are read as a snapshot. A
``CNT_CTRL.SNAPSHOT`` that lands at edge ``E`` copies every counter as it
stood before edge ``E`` into the readable registers at that one edge. A
``CNT_CTRL.CLEAR`` that lands at edge ``E`` restarts every counter from the
counts that land at edge ``E``, so a write with both bits loses no count. A
pair's counts land ``COUNT_LATENCY`` clocks after its last word is presented,
because the bit counts need the error values of every word. A lane event's
count (a bad marker, a lock loss or a slip) lands ``LANE_COUNT_LATENCY`` edges
after the edge at which the lane word that completes the marker's window is
accepted (section 9). A pair cut short by a reset is not counted. A datapath
reset that lands at edge ``E`` also drops every count that would land after
edge ``E + 1``, so the pair whose last word is presented at ``E`` is not
counted. A ``RESTART`` that lands at edge ``E`` drops the lane events whose
counts would land after edge ``E + 3``. The counters are listed in the
following table.

.. list-table:: Counters
   :header-rows: 1

   * - Counter
     - Width
     - Counts
   * - ``CNT_PAIRS``
     - 32
     - Pairs presented
   * - ``CNT_CW_CORRECTED``
     - 32
     - Codewords with 1 to 15 symbols corrected
   * - ``CNT_CW_UNCORRECTABLE``
     - 32
     - Uncorrectable codewords
   * - ``CNT_SYMBOLS``
     - 32
     - Symbols corrected
   * - ``CNT_BITS``
     - 48
     - Bits corrected, the bits set in the error values
   * - ``CNT_ALIGN_LOSS``
     - 32
     - Ends of alignment other than by ``RESTART``
   * - ``CNT_SKEW_ERR``
     - 32
     - Failed alignment attempts
   * - ``CNT_LANE_SYMBOLS[l]``
     - 32
     - Symbols corrected on logical lane ``l``, the units ``k`` with
       ``k mod LANES = l``, A and B
   * - ``CNT_MISMATCH[p]``
     - 32
     - Bad markers at their expected place on physical lane ``p``, a slip
       included (it also counts one lock loss)
   * - ``CNT_LOCK_LOSS[p]``
     - 32
     - Returns to search from locked on physical lane ``p``
   * - ``HIST[b]``
     - 32
     - Codewords with ``b`` symbols corrected, ``b`` from 0 to 15, and
       uncorrectable codewords in ``HIST[16]``

8 Registers
===========

8.1 Access
----------

The APB4 slave answers every transfer in its access phase with no wait state.
``paddr[1:0]`` and ``pprot`` are ignored, and ``pstrb`` selects the bytes that
a write changes. ``prdata`` is 0 except for reads of mapped registers.
Reserved bits read 0 and ignore writes. ``pslverr`` is raised, and the write
has no effect, for an address that is not in the table of section 8.2, a
write to a read-only register, a write to ``AM_PERIOD`` whose merged value is
below ``AM_PERIOD_MIN`` (19 at four lanes, 10 at two), and a write to
``MARKER`` whose merged ``CONFIRM`` or ``LOSS`` is 0. Command bits act when
written with 1 under their byte strobe and read 0.

The settings that shape alignment (``AM_PERIOD``, ``MARKER`` and ``ALIGN``)
are taken by the lane side at ``CTRL.RESTART`` and at the release of either
reset, and a write alone changes only the register.

8.2 Register map
----------------

The registers are listed in the following table. Offsets are in bytes, and
the C header ``include/fr_fec_regs.h`` gives the same names.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields and reset values
   * - 0x000
     - ``CTRL``
     - RW
     - [0] ``DP_RESET`` (0), [1] ``RESTART`` (command), [2] ``CORRECT`` (1),
       [3] ``INDICATE`` (1)
   * - 0x004
     - ``AM_PERIOD``
     - RW
     - [11:0] marker period in pairs (1024)
   * - 0x008
     - ``MARKER``
     - RW
     - [3:0] ``TOLERANCE`` (3), [11:8] ``CONFIRM`` (2), [19:16] ``LOSS`` (3)
   * - 0x00C
     - ``ALIGN``
     - RW
     - [7:0] ``UNCORRECTABLE_RUN`` (8)
   * - 0x010
     - ``STATUS``
     - RO
     - [0] ``ALIGNED``, [1] ``ALL_LOCKED``, [2] ``MAP_OK`` (every lane
       locked with distinct lane numbers)
   * - 0x014
     - ``CNT_CTRL``
     - RW
     - [0] ``SNAPSHOT``, [1] ``CLEAR`` (commands)
   * - 0x020 + 4p
     - ``LANE_STATUS[p]``
     - RO
     - [1:0] lock state (0 search, 1 confirm, 2 locked), [15:8] lane number
       found (0 in search), [22:16] ``SKEW`` in clocks of the last successful
       attempt, one register for each physical lane ``p < LANES``
   * - 0x100
     - ``CNT_PAIRS``
     - RO
     - Snapshot
   * - 0x104
     - ``CNT_CW_CORRECTED``
     - RO
     - Snapshot
   * - 0x108
     - ``CNT_CW_UNCORRECTABLE``
     - RO
     - Snapshot
   * - 0x10C
     - ``CNT_SYMBOLS``
     - RO
     - Snapshot
   * - 0x110
     - ``CNT_BITS_LO``
     - RO
     - Snapshot, bits [31:0]
   * - 0x114
     - ``CNT_BITS_HI``
     - RO
     - Snapshot, bits [47:32] in [15:0]
   * - 0x118
     - ``CNT_ALIGN_LOSS``
     - RO
     - Snapshot
   * - 0x11C
     - ``CNT_SKEW_ERR``
     - RO
     - Snapshot
   * - 0x120 + 4l
     - ``CNT_LANE_SYMBOLS[l]``
     - RO
     - Snapshot, ``l < LANES``
   * - 0x140 + 4p
     - ``CNT_MISMATCH[p]``
     - RO
     - Snapshot, ``p < LANES``
   * - 0x160 + 4p
     - ``CNT_LOCK_LOSS[p]``
     - RO
     - Snapshot, ``p < LANES``
   * - 0x180 + 4b
     - ``HIST[b]``
     - RO
     - Snapshot, ``b`` from 0 to 16

8.3 Requests that meet
----------------------

The outcome is fixed wherever two requests meet on one register or resource.
A ``RESTART`` that lands at edge ``E`` acts at edge ``E + 1``, which is its
clock here and in sections 5.2 and 5.4.

- A count that lands at the edge of a snapshot is not in that snapshot and is
  kept in the counter.
- A read returns the register value as it stood before the edge at which the
  read lands, like the live status registers. ``STATUS`` and
  ``LANE_STATUS`` have no register of their own, so a read that lands at
  edge ``E`` shows the lock and alignment state set at edge ``E - 1`` or
  earlier.
- A ``CORRECT`` or ``INDICATE`` write and a pair boundary follow section 6.2.
- ``RESTART`` and a tag in the same clock: the restart wins, the tag is
  dropped and every lane starts in search.
- ``RESTART`` and any other end of alignment in the same clock (a lane's
  unlock, an overflow or the end of an uncorrectable run) end the alignment
  once and count no alignment loss.
- A ``CTRL`` write with ``DP_RESET`` and ``RESTART`` both 1 puts the datapath
  in reset, and the settings are taken at its release.

9 Latencies
===========

The latencies in the following table are fixed. ``DECODE_LATENCY`` is
``fr_fec_pkg::DECODE_LATENCY``.

.. list-table:: Latencies
   :header-rows: 1

   * - Path
     - Clocks
   * - Last decoder word of a pair to its last output word (``DECODE_LATENCY``)
     - 36 at four lanes, 52 at two
   * - Last output word of a pair to its counts (``COUNT_LATENCY``)
     - 2
   * - Lane word that completes a marker's window to the counts of its lane
       events (``LANE_COUNT_LATENCY``)
     - 6

The lane count latency holds the three stages of the marker check, the
register of the lock's events and the register of the counters' increments,
so every counter adds from a flop. A snapshot that lands at edge ``A + 6``,
where ``A`` is the edge at which the word is accepted, does not hold the count,
and one that lands at edge ``A + 7`` does.

An alignment loss or a skew error lands in its counter two edges after the
edge at which the alignment ends or the attempt fails.

10 Errors, limits and mode changes
==================================

The behaviour in each case of the following table follows from sections 5 to
7.

.. list-table:: Cases
   :header-rows: 1

   * - Case
     - Behaviour
   * - No marker, or a sync field in data
     - The lane stays in search, or fails confirmation and returns to it
   * - Lane numbers duplicated or missing
     - The controller waits, and ``STATUS.MAP_OK`` and ``LANE_STATUS`` show
       the lane map
   * - Skew above ``SKEW_WORDS``, also by more than a marker period
     - A skew error is counted for every attempt and alignment is not
       declared, because the counts of a marker period apart differ
   * - Skew within ``SKEW_WORDS`` of a whole number of 16 marker periods
     - It looks like a small skew, because the marker count is modulo 16.
       Alignment is declared on markers 16 instances apart, every pair is
       uncorrectable, and alignment ends by the uncorrectable run unless
       ``ALIGN.UNCORRECTABLE_RUN`` is 0
   * - Valid gaps on a lane
     - Absorbed by the FIFOs while no word is written into a FIFO that holds
       ``FIFO_DEPTH`` words from its read pointer (section 5.4)
   * - Valid gaps on one lane until another lane's FIFO is full
     - A FIFO overflows, one alignment loss is counted and alignment ends
       (section 5.4)
   * - The last lane to lock leads the others
     - One skew error is counted, and the next marker aligns (section 5.5)
   * - A lane leaves locked, or ``RESTART``, during an attempt
     - The attempt is dropped without a skew error (section 5.2 bounds the
       clock of the unlock). After a ``RESTART``, the lanes whose marker came
       before it lock a period after the others, so the next attempt can
       fail with one skew error, as when the last lane to lock leads
   * - ``ALIGN.UNCORRECTABLE_RUN`` pairs in a row uncorrectable while aligned
     - One alignment loss is counted and alignment ends, and a pair with a
       correctable codeword restarts the run
   * - A lane that gains or loses bits
     - Its next marker shows a slip, the lane returns to search and alignment
       ends at once (section 5.4)
   * - More than 15 symbol errors in a codeword
     - Uncorrectable, flagged and passed as received, unless a codeword lies
       within 15
   * - ``RESTART`` or an end of alignment mid-pair
     - The pair being gathered is discarded, whole pairs are presented in
       full, alignment starts from search
   * - Datapath reset or ``rst_n`` mid-pair
     - Every pair inside is dropped at once, and the pair being presented can
       end short (section 3)
