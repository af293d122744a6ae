Monitors
========

``avr_mon`` watches the lane without taking part in it. It keeps four
monitors: level histograms of the equalized samples, a count of the symbols
on which the slicer and the sequence detector disagree, forward error
correction counters per payload lane, and a PRBS7, PRBS15 or PRBS31 checker
over the payload stream. It only reads taps of the data path and the payload
ports, so it never changes the payload, the flags, the latency or any other
register. It answers the register window 0x900 to 0x9FF.

Every counter runs in a live register. A ``SNAPSHOT`` command copies all live
counters into their read registers at one edge, so the counter registers read
afterwards belong to one instant. Reads never clear. The histogram bins are
read live.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock.
   * - ``rst_ni``
     - in
     - logic
     - Hardware reset, asynchronous, active low. Clears everything.
   * - ``dp_rst_ni``
     - in
     - logic
     - Data-path reset. Clears everything except ``MON_CFG`` and
       ``HIST_INDEX``.
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - Register window, the top's ``unit_rsp[REG_UNIT_MON]``.
   * - ``eq_i``
     - in
     - ``sample_t [N-1:0]``
     - Equalized word from ``avr_ffe``. Position i is ADC symbol
       ``jN + i - 4`` in cycle j+4.
   * - ``slice_i``
     - in
     - ``slice_t [N-1:0]``
     - Slicer word for the same symbols in cycle j+5. Only ``dec`` is used.
   * - ``det_i``
     - in
     - ``det_sym_t [N-1:0]``
     - Detector word from ``avr_mlsd``. Position i is ADC symbol
       ``jN + i - 12`` in cycle j+29 (large) or j+30 (small). Only ``sym``
       is used.
   * - ``change_count_i``
     - in
     - 3 per lane
     - ``change_count`` of the decoder result that enters the output
       register, one cycle ahead of the payload ports.
   * - ``payload_i``, ``payload_valid_i``
     - in
     - 144 per lane, 1 per lane
     - ``payload_o`` and ``payload_valid_o`` of the top.
   * - ``payload_corrected_i``, ``payload_uncorrectable_i``
     - in
     - 1 per lane
     - ``payload_corrected_o`` and ``payload_uncorrectable_o`` of the top.

N is ``syms_per_word(BUILD)``, 160 or 80, and L is ``lane_count(BUILD)``, 2
or 1. Cycles are counted as in ``interface.rst``. Cycle 0 is the first cycle
in which the data-path reset is released, and ADC word j is the word on
``adc_i`` in cycle j.

Registers
---------

Addresses are byte offsets. Every register is 32 bits and follows the APB
rules of ``interface.rst``: writes to read-only registers and accesses of
addresses that the window does not map answer ``pslverr_o``. In the small
build the lane 1 registers (0x930 to 0x93C) are unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x900
     - ``MON_CFG``
     - RW
     - 0x0000_0000
     - Checker and histogram settings.
   * - 0x904
     - ``MON_CMD``
     - W1P
     - 0x0000_0000
     - Commands. Reads return 0.
   * - 0x908
     - ``MON_STATUS``
     - RO
     - 0x0000_0000
     - Live status.
   * - 0x910
     - ``MON_DISAGREE``
     - RO
     - 0x0000_0000
     - Symbols on which slicer and detector differ (snapshot).
   * - 0x914
     - ``MON_COMPARED``
     - RO
     - 0x0000_0000
     - Symbols compared (snapshot).
   * - 0x920 + 0x10 l
     - ``FEC_CODEWORDS[l]``
     - RO
     - 0x0000_0000
     - Codewords delivered on lane l (snapshot).
   * - 0x924 + 0x10 l
     - ``FEC_CORRECTED[l]``
     - RO
     - 0x0000_0000
     - Of those, flagged corrected (snapshot).
   * - 0x928 + 0x10 l
     - ``FEC_UNCORRECTABLE[l]``
     - RO
     - 0x0000_0000
     - Of those, flagged uncorrectable (snapshot).
   * - 0x92C + 0x10 l
     - ``FEC_BITS[l]``
     - RO
     - 0x0000_0000
     - Codeword bits changed by the decoder (snapshot).
   * - 0x940
     - ``PRBS_ERRORS``
     - RO
     - 0x0000_0000
     - Bit errors counted while locked (snapshot).
   * - 0x944
     - ``PRBS_BITS``
     - RO
     - 0x0000_0000
     - Bits checked while locked (snapshot).
   * - 0x980
     - ``HIST_INDEX``
     - RW
     - 0x0000_0000
     - Bin that ``HIST_DATA`` shows.
   * - 0x984
     - ``HIST_DATA``
     - RO
     - 0x0000_0000
     - Live count of the selected bin.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``MON_CFG``
     - 1:0
     - ``PRBS_SEL``
     - 0 PRBS7, 1 PRBS15, 2 PRBS31, 3 checker idle.
   * - ``MON_CFG``
     - 4
     - ``PRBS_INVERT``
     - The checker expects the inverted sequence.
   * - ``MON_CFG``
     - 8
     - ``HIST_ENABLE``
     - The histogram takes samples.
   * - ``MON_CFG``
     - 15:12
     - ``HIST_DECIM``
     - One word in 2^HIST_DECIM is sampled.
   * - ``MON_CFG``
     - 23:16
     - ``HIST_LOW``
     - Signed sample value of the lower edge of bin 0.
   * - ``MON_CFG``
     - 26:24
     - ``HIST_SHIFT``
     - Bin width of 2^HIST_SHIFT sample LSBs.
   * - ``MON_CMD``
     - 0
     - ``SNAPSHOT``
     - Copies every live counter into its read register.
   * - ``MON_CMD``
     - 1
     - ``CLEAR``
     - Clears every live counter.
   * - ``MON_CMD``
     - 2
     - ``HIST_CLEAR``
     - Clears every histogram bin.
   * - ``MON_CMD``
     - 3
     - ``PRBS_RESYNC``
     - Drops the checker's lock so that it seeds again.
   * - ``MON_STATUS``
     - 0
     - ``PRBS_LOCK``
     - The checker is locked (live).
   * - ``HIST_INDEX``
     - 1:0
     - ``LEVEL``
     - Level index 0 to 3 of the selected bin.
   * - ``HIST_INDEX``
     - 6:2
     - ``BIN``
     - Bin 0 to 31 of the selected bin.
   * - ``HIST_DATA``
     - 15:0
     - ``COUNT``
     - Count of bin ``BIN`` of level ``LEVEL``.

The counter registers use all 32 bits. Reserved bits read 0 and ignore
writes. ``MON_CFG`` and ``HIST_INDEX`` follow the byte strobes. ``MON_CMD``
acts on bits 3:0 when ``pstrb_i[0]`` is set and ignores the write otherwise.

Counters
--------

Every live counter is 32 bits wide and saturates at 0xFFFF_FFFF. It adds its
increment once per cycle at a fixed edge after the event, given in the table.
A payload event is an event on the payload ports in cycle k. A detector event
is the comparison of the detector word of ADC word j, which is on ``det_i``
in cycle j+29 (large) or j+30 (small).

.. list-table::
   :header-rows: 1

   * - Counter
     - Increment
     - Added at edge
   * - ``MON_DISAGREE``
     - Positions of a compared detector word where the detector's level index
       differs from the slicer's
     - j+33 (large), j+34 (small)
   * - ``MON_COMPARED``
     - N for every compared detector word
     - j+33 (large), j+34 (small)
   * - ``FEC_CODEWORDS[l]``
     - 1 when ``payload_valid_o[l]`` is high
     - k+4
   * - ``FEC_CORRECTED[l]``
     - 1 when ``payload_corrected_o[l]`` is high
     - k+4
   * - ``FEC_UNCORRECTABLE[l]``
     - 1 when ``payload_uncorrectable_o[l]`` is high
     - k+4
   * - ``FEC_BITS[l]``
     - ``change_count`` of the codeword when ``payload_valid_o[l]`` is high
     - k+4
   * - ``PRBS_ERRORS``
     - Wrong bits of the lane words checked in locked mode
     - k+4
   * - ``PRBS_BITS``
     - 144 for every lane word checked in locked mode
     - k+4

Snapshot and clear
~~~~~~~~~~~~~~~~~~

A ``MON_CMD`` write that completes at edge t gives a command pulse in cycle
t, which acts at edge t+1.

* ``SNAPSHOT`` loads every read register at edge t+1 with its live counter
  as held in cycle t. The snapshot therefore contains the increments added up
  to edge t: the payload events of cycles k <= t-4 and the detector events of
  ADC words j <= t-32. A read whose access phase is in cycle t+1 or later
  returns the new value. A read immediately after the write has its access
  phase in cycle t+1 at the earliest.
* ``CLEAR`` sets every live counter at edge t+1 to the increment of edge t+1
  alone. An event that meets the clear is therefore kept and counted in the
  new interval.
* ``SNAPSHOT`` and ``CLEAR`` in one write take the snapshot of the values
  before the clear. A sequence of such writes splits the events into
  intervals with none lost and none counted twice.
* The read registers change only at a snapshot and at a reset. A read that
  meets an increment returns the snapshot.

Slicer against detector
-----------------------

The detector word of ADC word j holds ADC symbols jN-12 to jN+N-13 and the
slicer word of ADC word j holds symbols jN-4 to jN+N-5. ``avr_mon`` delays the
slicer words by 23 cycles, so that detector position i (ADC symbol
jN+i-12) meets the slicer decision of the same symbol:

* positions 8 to N-1 take slicer position i-8 of the slicer word of ADC word
  j,
* positions 0 to 7 take slicer position N-8+i of the slicer word of ADC word
  j-1.

Each position compares the detector's level index (``det_sym_t.sym``) with
the slicer's (``slice_t.dec``). Detector words are compared from ADC word 1
on, that is, from the word on ``det_i`` in cycle 30 (large) or 31 (small)
after the data-path reset.
That word is the first whose symbols and slicer decisions all come from ADC
words taken after the release. Every later word is compared, whatever the
state of the lane.

FEC counters
------------

The FEC counters count the codewords that the lane delivers, that is, the
cycles in which ``payload_valid_o[l]`` is high. Codewords seen by the decoder
during the hunt, or while the output is disabled, are not counted, so the
counters agree with the payload ports. ``FEC_BITS[l]`` adds the decoder's
``change_count``, the number of the 160 codeword bits (data and parity) in
which the decoded codeword differs from the decoder's hard input. It is 0 for
an uncorrectable codeword and from 1 to 5 for a corrected one. The field is
specified in ``chase.rst``.

PRBS checker
------------

The checker reads the payload stream in lane order. In every cycle it takes
the lane words whose valid is high: lane 0 bits 0 to 143, then lane 1 bits 0
to 143, bit 0 first. Each taken lane word is 144 stream bits, and a cycle
takes 0, 144 or 288 bits. Words without valid are skipped and the stream
continues with the next taken word.

Sequences
~~~~~~~~~

The stream bit x(n) of a pattern obeys x(n) = x(n-a) XOR x(n-b).

.. list-table::
   :header-rows: 1

   * - ``PRBS_SEL``
     - Pattern
     - Polynomial
     - a
     - b
   * - 0
     - PRBS7
     - x^7 + x^6 + 1
     - 6
     - 7
   * - 1
     - PRBS15
     - x^15 + x^14 + 1
     - 14
     - 15
   * - 2
     - PRBS31
     - x^31 + x^28 + 1
     - 28
     - 31

With ``PRBS_INVERT`` set the checker expects r(n) = NOT x(n), otherwise
r(n) = x(n). ``PRBS_SEL`` = 3 keeps the checker in seed mode with both runs
at zero, so it never locks and counts nothing. A cycle in which ``PRBS_SEL`` is
3 is never checked in locked mode, even when the checker was locked in the
cycle before, and ``PRBS_LOCK`` reads 0 in it.

Seed mode
~~~~~~~~~

While unlocked the checker predicts every taken bit from the bits received
before it, r(n-a) XOR r(n-b) XOR ``PRBS_INVERT``, and the bit is clean when
the prediction equals r(n). The earlier bits are the taken stream bits, across
lane words and cycles. The checker keeps the last 31 of them in every mode,
also while locked and while ``PRBS_SEL`` is 3. Bits before the first taken bit
since the last reset read as 0. A taken lane word whose 144 bits are all clean adds one to the
clean run, and any other taken lane word sets it to zero.

When the clean run is 4 or more at the end of a cycle, the checker is locked
from the next cycle on. It seeds its generator with the last 31 bits it took,
each XOR ``PRBS_INVERT``. So lock needs 4 consecutive clean lane words (576
bits).

Locked mode
~~~~~~~~~~~

While locked the generator runs free over the taken bits, x'(n) =
x'(n-a) XOR x'(n-b), starting from the seed, and bit n is wrong when r(n)
differs from x'(n) XOR ``PRBS_INVERT``. Every wrong bit of every lane word
checked in locked mode is counted once in ``PRBS_ERRORS``, and every such
lane word adds 144 to ``PRBS_BITS``.

A lane word checked in locked mode is bad when at least 5 of its nine 16-bit
groups (bits 16g to 16g+15) hold a wrong bit. A bad word adds one to the bad
run and any other taken lane word sets it to zero. When the bad run is 4 or
more at the end of a cycle, the checker is unlocked from the next cycle on and
seeds again. A random stream has nearly every group wrong, so a pattern change
under traffic drops the lock after 4 lane words and locks again after 4 clean
ones. At a bit error rate of 1e-3 a group is wrong with a probability of
1.6 %, so a false loss of lock is negligible.

Mode changes
~~~~~~~~~~~~

The payload word on the ports in cycle k is checked in cycle k+1, with the
mode, the runs and the ``MON_CFG`` value of cycle k+1. The mode applies to
every lane word of the cycle, and a change decided in a cycle applies from the
next. At the end of each cycle the first case that holds below decides. The
runs that the cases test include the lane words checked in that cycle.

.. list-table::
   :header-rows: 1

   * - Case
     - Result at the end of the cycle
   * - ``PRBS_RESYNC`` pulse, or ``PRBS_SEL`` = 3
     - Unlocked, both runs zero.
   * - Locked, bad run 4 or more
     - Unlocked, both runs zero.
   * - Unlocked, clean run 4 or more
     - Locked, generator seeded, both runs zero.
   * - Otherwise
     - Runs updated. While locked the generator advances over the bits taken.

``MON_STATUS.PRBS_LOCK`` read in cycle c is the mode of cycle c, so it reads
1 from the first cycle checked in locked mode. The lane words checked in the
cycle of a ``PRBS_RESYNC`` pulse are still counted if the checker was locked
in that cycle.

A ``MON_CFG`` write at edge t changes ``PRBS_SEL`` and ``PRBS_INVERT`` for the
check of cycle t, the payload word of port cycle t-1, without a resync. A
locked generator keeps its state, the last 31 bits it produced, and runs with
the new taps from that check on. Software should write ``PRBS_RESYNC`` after
a change, and without it a locked checker drops the lock by itself after 4 bad
lane words.

Histogram
---------

The histogram has 32 bins for each of the four slicer levels, 128 bins of 16
bits that saturate at 0xFFFF. It takes at most one equalized sample per word.

ADC word j (j >= 0) is taken when ``HIST_ENABLE`` is set in cycle j+4 and j
mod 2^HIST_DECIM is 0. The equalized words of cycles 0 to 3 belong to the
cycles before ADC word 0 and are never taken. The k-th word taken since the data-path reset (k = 0, 1,
...) is sampled at position p = k mod N of its equalized word, that is, ADC
symbol jN+p-4, so successive samples rotate through every position. The
sample y is binned as

.. code-block:: none

   bin = min(max(floor((y - HIST_LOW) / 2^HIST_SHIFT), 0), 31)

and counted under the level index of the slicer decision of the same symbol.
``HIST_LOW``, ``HIST_SHIFT`` and ``HIST_DECIM`` are also taken from cycle
j+4. The bin is incremented at edge j+7.

``HIST_DATA`` shows the selected bin live. A ``HIST_INDEX`` written at edge t
selects the bin for reads from cycle t on. To read a consistent histogram,
software clears ``HIST_ENABLE``, lets one more APB access pass (writing
``HIST_INDEX`` is enough), and then reads the bins. A write of ``MON_CFG`` at
edge t stops sampling from ADC word t-4, and the last sample taken reaches
its bin at edge t+2.

A ``HIST_CLEAR`` pulse in cycle t sets every bin to zero at edge t+1, except
the bin that a sample increments at that edge, which holds 1. ``HIST_CLEAR``
does not restart the rotation or the decimation.

Resets
------

The hardware reset clears every register and state of the unit. The
data-path reset clears the live counters, the read registers, the histogram,
the checker (mode, runs, received history and generator), the slicer delay,
the word counts of the histogram and the count of ADC words compared. It
keeps ``MON_CFG`` and ``HIST_INDEX``. While it is asserted every read-only
register of the window reads 0, ``MON_CMD`` has no effect, and no event is
counted. After its release the rules above apply with cycle 0 as the first
cycle after release.

Implementation
--------------

Each counter path is pipelined. The popcounts of the comparison vectors (N
positions, or 288 or 144 checked bits) are summed in 16-bit groups in one
stage and across groups in the next. The checker derives the 288 or 144
expected bits of a cycle from its 31-bit generator through a constant matrix
computed at elaboration, so no bit chain runs through the word. The histogram
bins are flip-flops, and one read-modify-write per cycle updates them.
