Interface specification
=======================

Avior-RXDSP is one PAM4 receive lane. Every cycle it takes one word of ADC
samples and returns one word of error-corrected payload, a fixed 48 cycles
later. The data path never stalls. This document specifies everything that is
seen at the ports and in the registers. The arithmetic of each unit, which a
bit-exact model needs, is given in the unit documents listed at the end.

Builds
------

One RTL source serves two builds, selected by the top-level parameter
``BUILD`` (``avr_pkg::BUILD_LARGE`` or ``avr_pkg::BUILD_SMALL``). No other
value is elaborated or supported.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Large
     - Small
   * - Symbol rate
     - 53.125 GBd
     - 26.5625 GBd
   * - Symbols per word (N)
     - 160
     - 80
   * - Sub-ADCs
     - 32
     - 16
   * - FFE taps (pre-cursor)
     - 24 (4)
     - 12 (4)
   * - Detector blocks
     - 10
     - 5
   * - Payload lanes
     - 2
     - 1
   * - Words per codeword pair
     - 1
     - 2

Both builds run from one clock of 332.03 MHz.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock. APB and data path share it.
   * - ``rst_ni``
     - in
     - 1
     - Hardware reset, asynchronous, active low.
   * - ``adc_i``
     - in
     - 7 N
     - ADC word. Sample k is bits ``[7k+6:7k]``, two's complement, and comes
       from sub-ADC k mod (number of sub-ADCs). Sample 0 is the earliest.
   * - ``pi_code_o``
     - out
     - 6
     - Interpolator code, 64 steps per UI, wraps from 63 to 0.
   * - ``payload_o``
     - out
     - 144 per lane
     - Lane l is bits ``[144l+143:144l]``. Bit p of a lane is data bit p of
       its codeword.
   * - ``payload_valid_o``
     - out
     - 1 per lane
     - The lane carries a codeword of the locked stream.
   * - ``payload_corrected_o``
     - out
     - 1 per lane
     - The decoder changed at least one bit. Low when valid is low.
   * - ``payload_uncorrectable_o``
     - out
     - 1 per lane
     - No decoding candidate was found and the hard decisions are passed
       through. Low when valid is low.
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
     - APB4 control.
   * - ``paddr_i``
     - in
     - 12
     - Byte address. Bits 1:0 are ignored.
   * - ``pwdata_i``, ``prdata_o``
     - in, out
     - 32
     - APB4 data.
   * - ``pstrb_i``
     - in
     - 4
     - Write byte strobes.
   * - ``pprot_i``
     - in
     - 3
     - Accepted and ignored.
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
     - APB4 response.

Cycles are counted by rising edges of ``clk_i``. Cycle k is the interval that
follows edge k. An input presented in cycle k is sampled at edge k+1, and an
output that a register updates at edge k is seen in cycle k.

Port timing
~~~~~~~~~~~

The block is timed at a clock period of 3,012 ps with the port delays below,
taken from the clock at a flop of the block. Every output is driven by a flop
except ``prdata_o`` and ``pslverr_o``, which are combinational from the APB
inputs in the access phase (``psel_i``, ``penable_i``, ``pwrite_i``,
``paddr_i``, ``pwdata_i`` and ``pstrb_i``) through the unit register windows.
No output depends combinationally on ``adc_i``. The assertion of ``rst_ni``
clears the reset synchronizer asynchronously, so ``pready_o`` falls at once,
and ``prdata_o`` and ``pslverr_o``, which depend on it, follow.

.. list-table::
   :header-rows: 1

   * - Ports
     - Max delay (ps)
     - Min delay (ps)
     - Driven by
   * - ``rst_ni`` (recovery and removal)
     - 602
     - 30
     - input
   * - ``adc_i``
     - 602
     - 30
     - input
   * - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i``, ``pwdata_i``,
       ``pstrb_i``, ``pprot_i``
     - 602
     - 30
     - input
   * - ``pi_code_o``
     - 602
     - 0
     - flop
   * - ``payload_o``, ``payload_valid_o``, ``payload_corrected_o``,
       ``payload_uncorrectable_o``
     - 602
     - 0
     - flop
   * - ``prdata_o``, ``pslverr_o``
     - 602
     - 0
     - APB inputs through logic
   * - ``pready_o``
     - 602
     - 0
     - flop of the reset synchronizer

An input delay is the time from the clock edge to the input's change, and an
output delay is the time that the receiving flop needs after the output
settles. A combinational path from an APB input to ``prdata_o`` or
``pslverr_o`` therefore has the period less both maximum delays.

Interpolator
~~~~~~~~~~~~

The code driven in cycle k sets the sampling phase of every sample of the ADC
word presented in cycle k+1. A code step is 1/64 UI. An increase of the code
moves the sampling instant later. Outside the hardware reset the code changes
by at most one step per cycle, modulo 64. The hardware reset sets it to 0. The
data-path reset leaves it where it is.

Symbols, bits and codewords
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A PAM4 symbol has the level index 0, 1, 2 or 3, standing for -3, -1, +1 and
+3. The bit pair (b1, b0) is Gray mapped to the level index as 00 to 0,
01 to 1, 11 to 2 and 10 to 3.

Symbols are grouped in codeword pairs of 160. Pair symbol 2i belongs to
codeword A and pair symbol 2i+1 to codeword B. Codeword symbol i carries
codeword bits 2i (b1) and 2i+1 (b0). Codeword bits 0 to 143 are data and bits
144 to 159 are parity. The stream position of a pair is given by its offset
(0 to 159), the ADC symbol index of its first symbol modulo 160. ADC words
are counted from the first cycle after the data-path reset is released (word
0), and ADC symbol index jN + i is sample i of word j. The origin matters in
the small build, where offsets o and o+80 differ only in which word of a pair
is even.

Codeword bit b is the coefficient of x^(159-b) in the code polynomial. The code
is the binary BCH code of length 255 with 16 parity bits and designed distance
5, over GF(2^8) with primitive polynomial x^8 + x^4 + x^3 + x^2 + 1, shortened
to 160 bits. Its generator polynomial is the product of the minimal
polynomials of alpha and alpha^3. The transmitter adds a fixed coset pattern
to the parity of every codeword, one pattern for A and another for B. The
patterns and their check are given in the codeword lock document.

With precoding on, the transmitter sends level index P(n) = (G(n) - P(n-1))
mod 4, where G(n) is the Gray-mapped index of stream symbol n. The receiver
recovers G(n) = (P(n) + P(n-1)) mod 4. Precoding runs over the whole stream,
across pair boundaries.

Payload and latency
~~~~~~~~~~~~~~~~~~~

A pair whose first symbol is on ``adc_i`` in cycle j leaves as follows.

* Large build. Codeword A is on lane 0 and codeword B on lane 1, both in
  cycle j+48.
* Small build. Codeword A is on lane 0 in cycle j+48 and codeword B in cycle
  j+49.

This holds for every offset, with Chase decoding and precoding on or off, and
after every re-lock. ``payload_valid_o`` is registered. It is high for a lane
in cycle k when, in cycle k-1, the output was enabled, the codeword lock was
in state ``LOCKED`` and the codeword carried the alignment epoch of that
cycle. The output is enabled by ``ENABLE.OUTPUT_EN`` in manual mode and by the
sequencer's data-valid step in automatic mode (``control.rst``). When valid is
low, ``payload_o`` carries the decoder's output for whatever the aligner
selected and must be ignored. While the hardware reset or the data-path reset
holds the data path in reset, ``payload_o`` is zero on every lane.

Resets
------

Hardware reset
~~~~~~~~~~~~~~

``rst_ni`` is the lane's power-on reset. It is asserted asynchronously and
released through a two-stage synchronizer, so the block leaves reset at the
second rising edge after ``rst_ni`` rises. It returns every register to its
reset value, clears all data-path state and sets ``pi_code_o`` to 0.

While the synchronized hardware reset is asserted, ``pready_o`` is low, so an
APB transfer started during reset waits in its access phase and completes
after release. The first access may start in the first cycle after release.
The data path leaves reset two cycles later, in the third cycle with
``pready_o`` high, and the ADC word of that cycle is word 0.

Data-path reset
~~~~~~~~~~~~~~~

Setting ``CTRL.DP_RESET`` holds the data path in reset: every data-path and
control state is cleared (FFE pipeline, slicer, CDR loop filter and lock
detector, detector, demapper, codeword lock, decoder, delay line, statistics,
sequencer step and counters, monitor counters, histogram and PRBS checker).
The registers, the two FFE coefficient banks and the interpolator code keep
their values. While it is set, all payload flags are low, ADC words are
ignored, and status registers of the data path read their reset values,
except ``CDR_STATUS.CODE`` and bits 29:24 of ``CDR_PHASE``, which show the
held code.
Clearing the bit releases the data path through a two-stage synchronizer, and
the lane re-acquires with the programmed configuration, starting the CDR
loop from the code it held. In automatic mode the sequencer then starts at
CDR acquire with a start-set load (``control.rst``). The APB port answers
normally throughout.

APB port
--------

The port is an APB4 slave with zero wait states outside the hardware reset.
Transfers complete in the access phase with ``pready_o`` high.

* A read of a mapped register returns its value. Reserved bits read 0.
* A write to a read-write register updates the bytes whose ``pstrb_i`` bit is
  set. Reserved bits ignore writes.
* A read or write of an unmapped address answers ``pslverr_o`` high and has no
  effect. In the small build the per-sub-ADC registers of sub-ADCs 16 to 31
  and the FFE registers of taps 12 to 23 are unmapped.
* A write to a read-only register answers ``pslverr_o`` high and has no
  effect.
* A register written at edge t holds the new value from cycle t. A read in
  cycle t returns it.
* ``CMD`` bits are write-one pulses. A write at edge t acts on the bits that
  are one as a pulse of one cycle to the unit in cycle t, and reads return 0.
  A write of ``FFE_SHADOW`` at edge t reaches the bank as a write request in
  cycle t. The unit documents state when each takes effect.

A write of ``DET_TARGET`` or ``START_TARGET`` is refused when the value it
would produce breaks the post-cursor ratio (``adapt.rst``). That check is
registered, so it is taken in the cycle before the access phase, which is the
setup phase or, for a transfer held in its access phase through the hardware
reset, the last cycle of that reset. It uses ``paddr_i``, ``pwdata_i`` and
``pstrb_i`` of that cycle and relies on the APB rule that the master holds
them from the setup phase to the end of the access phase. The strobed bytes
are merged into the target of that cycle, with a start-set load of that cycle
already applied, and compared with ``RATIO`` of that cycle. No other access
can land between the two cycles, and adaptation writes the estimates only
while it owns them, which refuses the write in any case. The outcome is
therefore the one that a check in the access cycle would give. The transfer
still completes in its access phase with no wait state. The ownership refusal
and the written value are taken from the access phase. A transfer whose
address, data or strobes change between the two cycles has its ratio refusal
decided from the earlier values, so the value it writes can break the ratio.

Register map
------------

Addresses are byte offsets. Every register is 32 bits.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x000
     - ``ID``
     - RO
     - 0x4156_5258
   * - 0x004
     - ``BUILD``
     - RO
     - build dependent
   * - 0x008
     - ``CTRL``
     - RW
     - 0x0000_0000
   * - 0x00C
     - ``CMD``
     - W1P
     - 0x0000_0000
   * - 0x010
     - ``STATUS``
     - RO
     - 0x0000_0000
   * - 0x014
     - ``ENABLE``
     - RW
     - 0x0000_0000
   * - 0x018
     - ``DEC_CFG``
     - RW
     - 0x0000_0000
   * - 0x01C
     - ``DEC_STATUS``
     - RO
     - 0x0000_0000
   * - 0x100 + 4k
     - ``TRIM[k]``
     - RW, refused while owned
     - 0x0100_0000
   * - 0x180
     - ``CAP_STAT_CFG``
     - RW
     - 0x0000_000A
   * - 0x184
     - ``CAP_STAT_SUM``
     - RO
     - 0x0000_0000
   * - 0x188
     - ``CAP_STAT_MAG``
     - RO
     - 0x0000_0000
   * - 0x200 + 4t
     - ``FFE_SHADOW[t]``
     - RW
     - 0x40 for t = 4, else 0
   * - 0x280 + 4t
     - ``FFE_ACTIVE[t]``
     - RO
     - 0x40 for t = 4, else 0
   * - 0x300 to 0x338
     - ``CDR_*``
     - RW, RO
     - see ``cdr.rst``
   * - 0x400
     - ``DET_TARGET``
     - RW, refused while owned or beyond the ratio
     - 0x0000_2040
   * - 0x404
     - ``DET_LEVELS``
     - RW, refused while owned
     - 0x3C14_ECC4
   * - 0x408
     - ``DET_CFG``
     - RW
     - 0x0000_0002
   * - 0x500
     - ``CW_STATUS``
     - RO
     - 0x0000_0000
   * - 0x504
     - ``CW_COUNT``
     - RO
     - 0x0000_0000
   * - 0x508
     - ``CW_COSET``
     - RO
     - the coset patterns
   * - 0x50C
     - ``CW_PROGRESS``
     - RO
     - 0x0000_0000
   * - 0x600 to 0x7FC
     - ``ADAPT_*``, ``START_*``
     - RW, RO
     - see ``adapt.rst``
   * - 0x800 to 0x830
     - ``SEQ_*``
     - RW, RO
     - see ``control.rst``
   * - 0x900 to 0x984
     - ``MON_*``, ``FEC_*``, ``PRBS_*``, ``HIST_*``
     - RW, W1P, RO
     - see ``mon.rst``
   * - 0xA00
     - ``TC_CFG``
     - RW
     - 0x0000_8801, see ``timing_corr.rst``
   * - 0xA40 + 4m
     - ``SLOPE[m]``
     - RW, refused while owned
     - 0xFB, 0x09, 0xEC, 0x3E, 0x18, 0xC5, 0xF2 for m = 0 to 6, see ``adapt.rst``

Every other address is unmapped.

The map is divided into one window per unit. A unit that keeps registers of
its own answers the addresses of its window, and the register block merges
the answers, so the access rules above hold in every window. ``TRIM[k]``,
``DET_TARGET``, ``DET_LEVELS`` and ``SLOPE[m]`` keep their addresses in the
windows of the units that use the values but are answered by the adaptation
unit, which owns the values they set. The adaptation
registers, and the rules under which these three are refused, are specified
in ``adapt.rst``, the sequencer registers in ``control.rst``, the clock
recovery registers in ``cdr.rst``, the monitor registers in ``mon.rst`` and
the timing correction register in ``timing_corr.rst``.

.. list-table::
   :header-rows: 1

   * - Window
     - Unit
   * - 0x000 to 0x0FF
     - register block (identification, control, enables, decoder modes)
   * - 0x100 to 0x1FF
     - sample capture (trims and statistics)
   * - 0x200 to 0x2FF
     - equalizer banks
   * - 0x300 to 0x3FF
     - clock recovery
   * - 0x400 to 0x4FF
     - detector target and configuration
   * - 0x500 to 0x5FF
     - codeword lock
   * - 0x600 to 0x7FF
     - adaptation
   * - 0x800 to 0x8FF
     - sequencer
   * - 0x900 to 0x9FF
     - monitors
   * - 0xA00 to 0xAFF
     - timing correction

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``BUILD``
     - 7:0
     - ``SYMBOLS``
     - Symbols per word, 160 or 80.
   * - ``BUILD``
     - 15:8
     - ``SUB_ADCS``
     - 32 or 16.
   * - ``BUILD``
     - 23:16
     - ``TAPS``
     - 24 or 12.
   * - ``BUILD``
     - 27:24
     - ``LANES``
     - 2 or 1.
   * - ``CTRL``
     - 0
     - ``DP_RESET``
     - Holds the data path in reset.
   * - ``CMD``
     - 0
     - ``FFE_SWAP``
     - Exchanges the active and shadow FFE banks.
   * - ``CMD``
     - 1
     - ``CDR_STEP_UP``
     - With ``CDR_CFG.HOLD`` set, moves the code one step up.
   * - ``CMD``
     - 2
     - ``CDR_STEP_DOWN``
     - With ``CDR_CFG.HOLD`` set, moves the code one step down.
   * - ``CMD``
     - 3
     - ``HUNT_RESTART``
     - Sends the codeword lock back to hunting, in either mode.
   * - ``CMD``
     - 4
     - ``START_LOAD``
     - Loads the start set into the adapted values in manual mode, and in
       automatic mode while the data-path reset holds the sequencer in
       ``IDLE``. Ignored otherwise.
   * - ``STATUS``
     - 0
     - ``DP_RESET_ACTIVE``
     - The data path is in reset (synchronized).
   * - ``STATUS``
     - 1
     - ``CDR_LOCK``
     - The CDR lock detector reports lock.
   * - ``STATUS``
     - 2
     - ``CW_LOCK``
     - The codeword lock is in state ``LOCKED``.
   * - ``STATUS``
     - 3
     - ``FFE_BANK``
     - Index of the active FFE bank.
   * - ``STATUS``
     - 4
     - ``AUTO``
     - ``SEQ_CTRL.AUTO``.
   * - ``STATUS``
     - 5
     - ``SIGNAL_LOW``
     - The loss-of-signal flag.
   * - ``STATUS``
     - 6
     - ``CDR_EYE_LOCK``
     - The CDR eye lock, judged on the word after the timing correction
       (``cdr.rst``). Never set without ``CDR_LOCK``.
   * - ``STATUS``
     - 10:8
     - ``STEP``
     - Sequencer step, as ``SEQ_STATUS.STEP``.
   * - ``ENABLE``
     - 0
     - ``CDR_EN``
     - Closes the CDR loop. When clear, the code holds. The bits of
       ``ENABLE`` act only in manual mode, and writes are refused in
       automatic mode.
   * - ``ENABLE``
     - 1
     - ``HUNT_EN``
     - Lets the codeword lock hunt. When clear no candidate is tested and the
       aligner does not move. Confirmation and lock monitoring go on, and
       after a loss of lock the unit waits in ``HUNT`` at its offset.
       While set, the FFE taps adapt with ``ADAPT_STEP.TAPS_LOCK``
       (``adapt.rst``).
   * - ``ENABLE``
     - 2
     - ``OUTPUT_EN``
     - Allows ``payload_valid_o``.
   * - ``ENABLE``
     - 3
     - ``EYE_ARM``
     - Arms the eye lock of the clock recovery.
   * - ``ENABLE``
     - 8:4
     - ``ADAPT_TAPS``, ``ADAPT_ESTIMATES``, ``ADAPT_LEVELS``,
       ``ADAPT_TRIMS``, ``ADAPT_SLOPES``
     - Lets the adaptation group run (bit 4 taps, 5 estimates, 6 levels, 7
       trims, 8 slope taps). A frozen group stays frozen.
   * - ``DEC_CFG``
     - 0
     - ``CHASE_EN``
     - Chase-II decoding. When clear only the hard-decision pattern is used.
   * - ``DEC_CFG``
     - 1
     - ``PRECODE_EN``
     - The 1/(1+D) mod 4 precoding inverse.
   * - ``DEC_STATUS``
     - 0
     - ``CHASE``
     - ``CHASE_EN`` as applied at the last pair boundary.
   * - ``DEC_STATUS``
     - 1
     - ``PRECODE``
     - ``PRECODE_EN`` as applied at the last pair boundary.
   * - ``TRIM[k]``
     - 7:0
     - ``OFFSET``
     - Signed offset of sub-ADC k in 1/8 ADC LSB.
   * - ``TRIM[k]``
     - 24:16
     - ``GAIN``
     - Unsigned gain of sub-ADC k, 256 is unity.
   * - ``CAP_STAT_CFG``
     - 3:0
     - ``WINDOW_LOG2``
     - Statistics window of 2^WINDOW_LOG2 words.
   * - ``CAP_STAT_CFG``
     - 12:8
     - ``SELECT``
     - Sub-ADC whose statistics ``CAP_STAT_SUM`` and ``CAP_STAT_MAG`` show.
   * - ``CAP_STAT_SUM``
     - 31:0
     - ``SUM``
     - Signed sum of the selected sub-ADC's corrected samples over the last
       completed window.
   * - ``CAP_STAT_MAG``
     - 31:0
     - ``MAG``
     - Sum of their magnitudes.
   * - ``FFE_SHADOW[t]``
     - 7:0
     - ``COEF``
     - Signed coefficient of tap t in the shadow bank, 64 is unity.
   * - ``FFE_ACTIVE[t]``
     - 7:0
     - ``COEF``
     - Tap t of the active bank.
   * - ``DET_TARGET``
     - 7:0
     - ``H0``
     - Signed main-cursor estimate, 64 is unity.
   * - ``DET_TARGET``
     - 15:8
     - ``H1``
     - Signed first post-cursor estimate, 64 is unity.
   * - ``DET_LEVELS``
     - 8l+7:8l
     - ``LEVEL[l]``
     - Signed level l in equalized-sample units. Reset -60, -20, 20, 60.
   * - ``DET_CFG``
     - 3:0
     - ``REL_SHIFT``
     - Reliability scaling of the detector.
   * - ``SLOPE[m]``
     - 7:0
     - ``TAP``
     - Signed slope tap m of the timing correction, m < 7
       (``adapt.rst``).
   * - ``CW_STATUS``
     - 1:0
     - ``STATE``
     - 0 ``HUNT``, 1 ``CONFIRM``, 2 ``LOCKED``.
   * - ``CW_STATUS``
     - 15:8
     - ``OFFSET``
     - Current pair offset, 0 to 159.
   * - ``CW_STATUS``
     - 17:16
     - ``EPOCH``
     - Alignment epoch.
   * - ``CW_COUNT``
     - 15:0
     - ``MOVES``
     - Aligner moves, saturating.
   * - ``CW_COUNT``
     - 31:16
     - ``LOSSES``
     - Lock losses, saturating.
   * - ``CW_COSET``
     - 15:0
     - ``COSET_A``
     - Coset pattern of codeword A, parity bit 144+i in bit i.
   * - ``CW_COSET``
     - 31:16
     - ``COSET_B``
     - Coset pattern of codeword B.
   * - ``CW_PROGRESS``
     - 7:0
     - ``CANDIDATE``
     - Next candidate offset of the hunt, 0 to 159.
   * - ``CW_PROGRESS``
     - 15:8
     - ``CONFIRMED``
     - Codewords counted in ``CONFIRM``, 0 to 31.
   * - ``CW_PROGRESS``
     - 23:16
     - ``WINDOW_ERRORS``
     - Uncorrectable codewords among the last 64 counted in ``LOCKED``, 0
       to 7.
   * - ``CW_PROGRESS``
     - 31:24
     - ``SYNDROME_RUN``
     - Consecutive codewords with a nonzero syndrome counted in ``LOCKED``,
       0 to 63.

When a write takes effect
-------------------------

A written register holds its new value from the cycle that follows the
write's edge, as stated for the APB port. Most settings act on their unit
from that cycle. A setting whose fields must reach one word, pair or
adaptation period together is a shadow copy, and the unit applies it at its
own safe boundary, so that no word, pair or update is processed with a mix of
old and new fields. The table gives, for each register, when a write at edge
t acts on the data and what happens when the write's access phase falls in
the cycle in which the boundary or the update is taken. The unit documents
give the cycle numbers.

.. list-table::
   :header-rows: 1

   * - Register
     - Applies
     - Write in the boundary or update cycle
   * - ``CTRL``
     - Through the data-path reset synchronizer (Resets).
     - No boundary.
   * - ``CMD``
     - As a pulse to the unit in cycle t. ``FFE_SWAP`` takes effect at a
       word boundary (``FFE_SHADOW``).
     - See Requests that meet.
   * - ``ENABLE``
     - In manual mode each bit acts from cycle t on its own.
     - No boundary. In automatic mode the write is refused.
   * - ``DEC_CFG``
     - Shadow copy. Both fields are applied together at the first pair
       boundary of a word that is on the demapper input in cycle t or later.
       That pair and every later one is demapped and decoded in the new
       modes (``demap.rst``, ``cwlock.rst``). ``DEC_STATUS`` shows the
       applied modes from the cycle after the boundary.
     - The boundary word takes ``DEC_CFG`` as it is in its own cycle. A
       write whose access phase is in that cycle comes too late for the
       pair, which keeps the old modes, and applies at the next boundary.
   * - ``TRIM[k]``
     - From one ADC word on, given in ``adc_cap.rst``. Each register sets
       its offset and gain in one cycle, so every word uses one trim per
       sub-ADC.
     - No boundary. Writes are refused while the trim group is owned
       (``adapt.rst``).
   * - ``SLOPE[m]``
     - The timing correction takes the slope taps with its gain, one
       setting per word (``timing_corr.rst``).
     - No boundary. Writes are refused while the slope group is owned
       (``adapt.rst``).
   * - ``CAP_STAT_CFG``
     - ``SELECT`` from cycle t. ``WINDOW_LOG2`` from the first word
       accumulated after the write, without restarting the current window
       (``adc_cap.rst``).
     - A window that ends in the cycle of the write ends with the old
       length.
   * - ``FFE_SHADOW[t]``
     - Shadow bank. The equalizer sees it only after a swap, which is
       first used for the word that enters the equalizer in cycle t+1
       (``ffe.rst``), so every word uses exactly one bank.
     - A swap and an adaptation update in the same cycle: the swap wins
       (``adapt.rst``).
   * - ``DET_TARGET``, ``DET_LEVELS``
     - All fields of the register change in one cycle, and the detector
       target is rebuilt from one consistent set in the next cycle
       (``ffe.rst``). The detector takes the target of one cycle for a whole
       word (``mlsd.rst``).
     - Writes are refused while the group is owned, so a write never meets
       an update. A change of both registers takes two writes, and the words
       between them see the new estimates with the old levels.
   * - ``DET_CFG``
     - From the word that enters the detector in cycle t (``mlsd.rst``).
     - No boundary.
   * - ``CDR_*``
     - Each field acts on the loop update of the cycle in which it is seen
       (``cdr.rst``).
     - No boundary.
   * - ``ADAPT_STEP``, ``ADAPT_CFG``
     - Step sizes and ``RATIO`` are read once per period, in the cycle
       before the update, so every update uses one set. ``DECIM_LOG2``
       changes the period length and ``SLOPE_THRESHOLD`` the next slope
       vote from the cycle after the write (``adapt.rst``).
     - A write whose access phase is in that read cycle applies from the
       next period.
   * - ``ADAPT_CTRL``
     - Ownership and freeze from cycle t (``adapt.rst``).
     - A freeze stops an update only if it is written at the edge before
       the update cycle or earlier (``adapt.rst``).
   * - ``START_*``
     - At the next start-set load.
     - A write in the cycle of a load lands in the register, and the load
       uses the old value (``adapt.rst``).
   * - ``SEQ_*``
     - The sequencer takes the fields of each cycle (``control.rst``).
     - No boundary.
   * - ``TC_CFG``
     - Both fields from the word that entered the timing correction in
       cycle t-4 (large) or t-5 (small) (``timing_corr.rst``).
     - No boundary. Both fields always reach the same word.

Requests that meet
------------------

APB is the only writer of the registers, and it performs one access per
cycle, so two register writes never meet. The adapted values that adaptation
writes, and the cases in which its updates meet a register write, a bank swap
or a start-set load, are given in ``adapt.rst``. The remaining cases are the
following.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``CDR_STEP_UP`` and ``CDR_STEP_DOWN`` in one write
     - No step.
   * - A step command while ``HOLD`` is clear or ``CDR_EN`` is clear
     - Ignored.
   * - A step command while the code is already moving
     - The code still moves at most one step per cycle. See the CDR document.
   * - ``FFE_SWAP`` and a write of ``FFE_SHADOW`` in one cycle
     - Cannot happen over APB. The write that comes later goes to the new
       shadow bank.
   * - A start-set load in the setup phase of a ``DET_TARGET`` write
     - The ratio check uses the start target that the load writes. If the
       write is accepted, it replaces the loaded estimates at the end of its
       access phase. A load in the access phase itself refuses the write
       (``adapt.rst``).
   * - An adaptation update of the estimates in the setup phase of a
       ``DET_TARGET`` write
     - The estimates are owned in the access phase as well, so the write is
       refused.
   * - A write of ``ADAPT_CFG`` followed at once by a write of
       ``DET_TARGET`` or ``START_TARGET``
     - The second transfer's setup phase follows the first one's access
       phase, so its ratio check uses the new ``RATIO``.
   * - ``HUNT_RESTART`` in the cycle in which the hunt finds a candidate
     - The restart wins.
   * - A write of ``DEC_CFG`` and an aligner move
     - The demapper places its boundaries with the offset of each cycle
       (``demap.rst``). Pairs assembled across the move are not valid, and
       the first pair at the new offset carries the modes of its own
       boundary.
   * - ``DP_RESET`` set with any command
     - ``FFE_SWAP`` and writes of ``FFE_SHADOW`` act on the banks, which are
       configuration, and ``START_LOAD`` loads the start set (``adapt.rst``).
       The other commands have no effect.
   * - A statistics read as a window ends
     - The read returns the value of the last completed window before the
       read's edge.
   * - A write of ``ENABLE`` while ``SEQ_CTRL.AUTO`` is set
     - Refused with ``pslverr_o``, no effect.
   * - A write that clears ``AUTO`` while the sequencer is in a step
     - The sequencer is in ``IDLE`` from the next cycle and the enables
       return to the values in ``ENABLE``. The adapted values stay.
   * - ``HUNT_RESTART`` in automatic mode
     - Acts on the codeword lock as in manual mode. In ``DATA_VALID`` the
       loss of lock then restarts the lock step (cause ``CW_LOSS``).
   * - ``START_LOAD`` in automatic mode
     - Ignored outside ``IDLE``. The sequencer loads the start set on every
       entry into CDR acquire.
   * - ``AUTO`` set while ``DP_RESET`` is set
     - The sequencer stays in ``IDLE`` and starts at CDR acquire in the
       first cycle after the release.
   * - A ``MON_CMD`` clear, snapshot or histogram clear in the cycle of a
       counter increment or histogram sample
     - The snapshot holds the values before the increment, and the cleared
       counter or bin keeps the increment (``mon.rst``).
   * - A sequencer restart and a step command of the CDR
     - The sequencer opens the loop for the first cycle of CDR acquire. A
       step command in that cycle is ignored, as with ``CDR_EN`` clear.

Unit documents
--------------

The arithmetic and timing of each unit, including the cycle at which a
register write first takes effect, are given in ``adc_cap.rst``,
``ffe.rst``, ``cdr.rst``, ``mlsd.rst``, ``demap.rst``, ``cwlock.rst``,
``chase.rst``, ``adapt.rst``, ``control.rst`` and ``mon.rst``.
