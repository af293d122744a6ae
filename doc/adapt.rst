Adaptation engine
=================

``avr_adapt`` runs decimated sign-sign LMS from the slicer decisions and error
signs. It adapts five groups of values: the FFE taps of the active bank, the
detector estimates ``H0`` and ``H1``, the four PAM4 levels, the offset and
gain trims of every sub-ADC and the slope taps of the timing correction. The
engine keeps the estimates, levels, trims and slope taps itself and answers
their registers (``TRIM[k]``, ``DET_TARGET``, ``DET_LEVELS`` and
``SLOPE[m]``) as well as the adaptation window at 0x600 to 0x7FF. The taps
stay in the active bank of ``avr_ffe``, and the engine keeps only their
fractional parts, writing all taps of the active bank in one cycle through
the equalizer's update port.

Each group has a freeze bit, a manual enable and a step size. In every
period of 2^D cycles, G consecutive slice words vote with one group of 16
symbols each, so every symbol position of the word votes once per period. The
slope taps vote in the same way from the words that leave the timing
correction, and only from blocks whose phase estimate is large enough to
carry timing information. The votes are summed with adder trees and applied
in one update at the end of the vote window. Three directions that the
detector cannot observe are held fixed: the FFE main tap (the equalizer's
gain reference), the level span ``LEVEL[3] - LEVEL[0]`` (the scale reference
between the levels and the estimates) and the mean of each trim field (the
common offset and gain stay with the level loop and the taps). The first pre-cursor tap is held while the
CDR loop is closed, so the two loops cannot trade sampling phase against
pre-cursor. The estimator gain of the timing correction scales the
correction together with the slope taps, so it is a register setting and
only the slope taps adapt.

N is the number of symbols per word (160 or 80), S the number of sub-ADCs
(32 or 16), T the number of taps (24 or 12) and G = N/16 the number of vote
groups (10 or 5). Tap 4 is the main tap and tap 3 the first pre-cursor tap.
M = ``SlopeTaps`` (7) is the number of slope taps and R = ``SlopeLead`` (4)
the position of the symbol itself among them, both from ``avr_pkg``.
All arithmetic is on integers. ``>>>`` is an arithmetic shift right (floor)
and ``<<`` a shift left.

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
     - Hardware reset. Returns every register and value to its reset value.
   * - ``dp_rst_ni``
     - in
     - logic
     - Data-path reset. Clears the vote pipeline, the period counter, the
       update counter and the fractions of every value. It must be asserted
       whenever ``rst_ni`` is.
   * - ``reg_req_i``
     - in
     - ``reg_req_t``
     - Register access, broadcast by ``avr_regs``.
   * - ``reg_rsp_o``
     - out
     - ``reg_rsp_t``
     - Register answer, same cycle.
   * - ``auto_mode_i``
     - in
     - logic
     - The sequencer runs the lane. Every unfrozen group is owned by
       adaptation.
   * - ``run_i``
     - in
     - ``adapt_groups_t``
     - Groups that the sequencer lets update now.
   * - ``start_load_i``
     - in
     - logic
     - One-cycle pulse on every entry to CDR acquire. Loads the start set.
       Must be low while ``rst_ni`` is low, because the registered ratio
       check of a held target write takes the start target as its base in
       a load cycle (the sequencer is reset with the register block, so this
       holds at the top level).
   * - ``cdr_closed_i``
     - in
     - logic
     - The CDR loop is closed, that is ``cdr_cfg_t.enable`` is set and
       ``cdr_cfg_t.hold`` is clear on the ``avr_cdr`` input in the same
       cycle. Holds tap 3.
   * - ``hunt_enable_i``
     - in
     - logic
     - Codeword hunting is enabled (``hunt_enable_o`` of ``avr_seq``, set
       from the ``CW_LOCK`` step on in automatic mode and following
       ``ENABLE.HUNT_EN`` in manual mode). Selects the tap step
       ``TAPS_LOCK``.
   * - ``sample_i``
     - in
     - ``sample_t [N-1:0]``
     - Corrected samples (the ``avr_adc_cap`` output), ADC word j in cycle
       j+2.
   * - ``slice_i``
     - in
     - ``slice_t [N-1:0]``
     - Slicer output of ``avr_ffe``, ADC word j in cycle j+5.
   * - ``ffe_active_i``
     - in
     - ``coef_t [23:0]``
     - Taps of the active bank (``ffe_status_t.active``).
   * - ``ffe_swap_i``
     - in
     - logic
     - The bank swap request that ``avr_ffe`` acts on in this cycle.
   * - ``ffe_update_o``
     - out
     - ``ffe_update_t``
     - All taps of the active bank, written at the edge that ends a cycle
       with ``valid`` set. Entries T to 23 are zero.
   * - ``trim_o``
     - out
     - ``trim_t [31:0]``
     - Trim of every sub-ADC, to ``avr_adc_cap``. Entries S to 31 carry
       offset 0 and gain 256.
   * - ``det_o``
     - out
     - ``det_cfg_t``
     - ``h0``, ``h1`` and ``level[0..3]``, to ``avr_target``. The
       ``rel_shift`` field is driven zero and is taken from ``DET_CFG``.
   * - ``vote_err_pos_i``
     - in
     - ``logic [N-1:0]``
     - Sign of the corrected error of each symbol of the vote word, set for
       an error of 0 or more, from ``avr_timing_corr``.
   * - ``vote_dec_pos_i``
     - in
     - ``logic [N-1:0]``
     - Set for each symbol of the vote word whose slicer decision is 2 or
       3 (level +1 or +3).
   * - ``vote_phase_i``
     - in
     - ``block_phase_t [G-1:0]``
     - Block phase T of each block of the vote word, in 1/1024 UI.
   * - ``slope_o``
     - out
     - ``slope_tap_t [M-1:0]``
     - Slope taps, to ``avr_timing_corr``.

The order of the groups in ``adapt_groups_t``, and of the five bits of every
group field below, is bit 0 taps, bit 1 estimates, bit 2 levels, bit 3 trims
and bit 4 slopes.

``avr_timing_corr`` puts one word of the stream on the three vote ports in
every cycle, the vote word. It is the word that leaves on its ``eq_o`` in the
same cycle (``timing_corr.rst``), so position i of the vote word of cycle c
is ADC symbol jN+i-4 of ADC word j = c - 4 - L, with L =
``timing_corr_latency(BUILD)``, 6 in the large build and 7 in the small
build. Its slicer word was on ``slice_i`` in cycle c - L + 1. Block b of the
vote word holds positions 16b to 16b+15, and ``vote_phase_i[b]`` is the
phase T_X(b) of the timing correction for it. The corrected error of a
symbol is its slicer error plus the correction that the unit adds to its
sample, and with the correction off it is the slicer error.

``avr_ffe`` has a matching input ``update_i`` (``ffe_update_t``). When
``update_i.valid`` is set and ``ctl_i.swap`` is clear, every tap t < T of the
active bank takes ``update_i.coef[t]`` at the edge that ends the cycle. When
both are set the swap wins and the update is discarded. A shadow write in the
same cycle goes to the shadow bank as before, so an update and a shadow write
never touch the same bank.

Registers
---------

All registers are on the hardware reset. Access rules, byte strobes and the
cycle in which a written value is seen are those of the interface
specification. Reserved bits read 0 and ignore writes.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x100 + 4k, k < S
     - ``TRIM[k]``
     - RW, refused while owned
     - 0x0100_0000
   * - 0x400
     - ``DET_TARGET``
     - RW, refused while owned or beyond the ratio
     - 0x0000_2040
   * - 0x404
     - ``DET_LEVELS``
     - RW, refused while owned
     - 0x3C14_ECC4
   * - 0x600
     - ``ADAPT_CTRL``
     - RW
     - 0x0000_0000
   * - 0x604
     - ``ADAPT_STEP``
     - RW
     - 0x0065_4676
   * - 0x608
     - ``ADAPT_CFG``
     - RW
     - 0x0040_6005
   * - 0x60C
     - ``ADAPT_STATUS``
     - RO
     - 0x0000_0000
   * - 0x610
     - ``START_TARGET``
     - RW, refused beyond the ratio
     - 0x0000_1428
   * - 0x614
     - ``START_LEVELS``
     - RW
     - 0x3C14_ECC4
   * - 0x640 + 4m, m < M
     - ``START_SLOPE[m]``
     - RW
     - 0xFB, 0x09, 0xEC, 0x3E, 0x18, 0xC5, 0xF2 for m = 0 to 6
   * - 0x680 + 4t, t < T
     - ``START_TAP[t]``
     - RW
     - 0xF8 for t = 3, 0x40 for t = 4, 0xE8 for t = 5, else 0
   * - 0x700 + 4k, k < S
     - ``START_TRIM[k]``
     - RW
     - 0x0100_0000
   * - 0xA40 + 4m, m < M
     - ``SLOPE[m]``
     - RW, refused while owned
     - 0xFB, 0x09, 0xEC, 0x3E, 0x18, 0xC5, 0xF2 for m = 0 to 6

Every other address from 0x600 to 0x7FF, and ``TRIM`` and ``START_TRIM`` of
sub-ADCs S to 31 and ``START_TAP`` of taps T to 23 in the small build, is
unmapped and is not answered by the unit. ``SLOPE[m]`` sits in the window of
the timing correction, which uses the slope taps, and is answered by this
unit, which owns them. The unit answers no other address of that window.

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``TRIM[k]``, ``START_TRIM[k]``
     - 7:0
     - ``OFFSET``
     - Signed offset of sub-ADC k in 1/8 ADC LSB.
   * - ``TRIM[k]``, ``START_TRIM[k]``
     - 24:16
     - ``GAIN``
     - Unsigned gain of sub-ADC k, 256 is unity.
   * - ``DET_TARGET``, ``START_TARGET``
     - 7:0
     - ``H0``
     - Signed main-cursor estimate, 64 is unity.
   * - ``DET_TARGET``, ``START_TARGET``
     - 15:8
     - ``H1``
     - Signed first post-cursor estimate, 64 is unity.
   * - ``DET_LEVELS``, ``START_LEVELS``
     - 8l+7:8l
     - ``LEVEL[l]``
     - Signed level l in equalized-sample units.
   * - ``START_TAP[t]``
     - 7:0
     - ``COEF``
     - Signed start coefficient of tap t, 64 is unity.
   * - ``SLOPE[m]``, ``START_SLOPE[m]``
     - 7:0
     - ``TAP``
     - Signed slope tap m in 1/4 sample per UI per unit of level. Tap m
       weighs the decision R - m symbols after the corrected symbol
       (``timing_corr.rst``).
   * - ``ADAPT_CTRL``
     - 4:0
     - ``MANUAL``
     - Per group, adaptation owns the group even with ``auto_mode_i`` low.
   * - ``ADAPT_CTRL``
     - 12:8
     - ``FREEZE``
     - Per group, the registers own the group. The start set is not loaded
       into a frozen group.
   * - ``ADAPT_STEP``
     - 3:0
     - ``TAPS``
     - Step exponent of the taps while codeword hunting is not enabled.
       Reset 6.
   * - ``ADAPT_STEP``
     - 7:4
     - ``ESTIMATES``
     - Step exponent of ``H0`` and ``H1``. Reset 7.
   * - ``ADAPT_STEP``
     - 11:8
     - ``LEVELS``
     - Step exponent of the levels. Reset 6.
   * - ``ADAPT_STEP``
     - 15:12
     - ``TRIMS``
     - Step exponent of the offset and gain trims. Reset 4.
   * - ``ADAPT_STEP``
     - 19:16
     - ``SLOPES``
     - Step exponent of the slope taps. Reset 5.
   * - ``ADAPT_STEP``
     - 23:20
     - ``TAPS_LOCK``
     - Step exponent of the taps while codeword hunting is enabled
       (``hunt_enable_i``). Reset 6.
   * - ``ADAPT_CFG``
     - 3:0
     - ``DECIM_LOG2``
     - The period is 2^max(``DECIM_LOG2``, 5) cycles. Reset 5.
   * - ``ADAPT_CFG``
     - 15:8
     - ``RATIO``
     - Largest ratio of ``|H1|`` to ``|H0|``, in units of 1/128. Reset 96
       (0.75).
   * - ``ADAPT_CFG``
     - 23:16
     - ``SLOPE_THRESHOLD``
     - Smallest block phase magnitude ``|T|``, unsigned in 1/1024 UI, with
       which a block votes on the slope taps. Reset 64.
   * - ``ADAPT_STATUS``
     - 4:0
     - ``OWNED``
     - Groups that adaptation owns in the cycle of the read.
   * - ``ADAPT_STATUS``
     - 12:8
     - ``ACTIVE``
     - Groups that are owned and have ``run_i`` set in the cycle of the
       read.
   * - ``ADAPT_STATUS``
     - 31:16
     - ``UPDATES``
     - Number of update edges at which at least one group was updated
       (whether or not a value changed), modulo 2^16. Cleared by the data-path reset and read as 0 while it is
       asserted. ``OWNED`` and ``ACTIVE`` come from the registers and
       ``run_i`` and are shown during the data-path reset as well.

A step exponent s gives a step of 2^-s of the value's LSB per vote, so with
the reset steps a tap or a slope tap moves by 1/64, an estimate by 1/128 and a
trim by 1/16 of its LSB per vote, and ``TAPS_LOCK`` keeps the tap step of
1/64 while codeword hunting is enabled.

``TAPS_LOCK`` lets the taps take a finer step once hunting is enabled,
because their wander with the coarser one can cost codeword lock. With a step
of 2^-6 the taps of the large build move by about 1 LSB per period on the 0.7
channel, and one period with a poor tap set fills the loss window of the
codeword lock (``jitter_study.rst``, Codeword-lock losses). ``TAPS_LOCK`` = 7
removed those losses in the lane model, but it lowers the error rate without
jitter more than the rate with it, and the large build's target 3 ratio in
automatic mode on the 0.7 channel rose from 1.50 to 2.06, past the target
(measured with the frequency detector that preceded the rotational one).
The reset value therefore keeps one step throughout. A step of 2^-7 from reset
on made bring-up under jitter worse.

The reset values of ``SLOPE`` and ``START_SLOPE`` (-5, 9, -20, 62, 24, -59
and -14 for taps 0 to 6), of ``SLOPES`` (5) and of ``SLOPE_THRESHOLD`` (64)
come from the slope study of ``jitter_study.rst``, which chose them to suit
all three channel models.

Ownership
---------

In every cycle a group g is owned by adaptation when

.. code-block:: none

   owned[g]  = (auto_mode_i or MANUAL[g]) and not FREEZE[g]
   active[g] = owned[g] and run_i[g]

Only an active group is updated. A write to a value register of an owned
group (``TRIM[k]`` for the trims, ``DET_TARGET`` for the estimates,
``DET_LEVELS`` for the levels, ``SLOPE[m]`` for the slope taps) answers
``pslverr_o`` and has no effect. Reads
always return the current value. The taps have no value register here.
``FFE_SHADOW`` writes and ``FFE_SWAP`` are allowed at all times, so software
can load the shadow bank and swap while the taps adapt. The start-set and
control registers are always writable.

After the hardware reset ``MANUAL`` and ``FREEZE`` are clear, so with
``auto_mode_i`` low every value register is writable.

Post-cursor ratio
~~~~~~~~~~~~~~~~~

A write of ``DET_TARGET`` or ``START_TARGET`` is refused with ``pslverr_o``,
and has no effect, when the register value that it would produce (after the
byte strobes are applied) breaks

.. code-block:: none

   128 * |H1| <= RATIO * |H0|

with ``RATIO`` as it is in the cycle of the write. ``|-128|`` is 128. The
check is registered from the cycle before the access phase, which gives the
same outcome for every transfer that holds its address, data and strobes as
APB requires (interface specification, APB port). A write of ``RATIO`` itself
is always accepted and changes no estimate. Adaptation keeps the same bound
(see Update).

Values and accumulators
-----------------------

Every adapted value is the integer part of an accumulator with F fractional
bits, F = 16 for the estimates, levels and slope taps and F = 21 for the
trims.

.. list-table::
   :header-rows: 1

   * - Value
     - Integer range
     - Accumulator
   * - ``H0``, ``H1``, ``LEVEL[0..3]``, slope taps
     - -128 to 127
     - 24 bits, signed
   * - ``OFFSET`` of each sub-ADC
     - -128 to 127
     - 29 bits, signed
   * - ``GAIN`` of each sub-ADC
     - 0 to 511
     - 30 bits, unsigned

The value is ``A >>> F`` and is what the registers, ``det_o``, ``trim_o``
and ``slope_o`` show. The taps are held in the active bank of ``avr_ffe``.
The engine keeps one 16-bit fraction per tap, and the accumulator of tap t is
``ffe_active_i[t] * 2^16 + fraction[t]``.

Whenever a value is set from outside (a register write, the start-set load,
either reset) its accumulator is set to ``value * 2^F + 2^(F-1)``, so the
value sits in the middle of its LSB. A register write sets every field of
the register this way, including fields whose bytes were not strobed. A swap
sets every tap fraction to 2^15. The data-path reset sets the fraction of
every accumulator to 2^(F-1) and leaves the integer parts.

The range of an accumulator with integer range [lo, hi] is
[lo * 2^F, hi * 2^F + 2^F - 1], and clamping below means limiting to it.

Period and votes
----------------

A period counter q counts cycles. At every edge it becomes 0 when a swap
(``ffe_swap_i``) or a start-set load (``start_load_i``) is seen in the
cycle, or when q >= P - 1 with P = 2^max(``DECIM_LOG2``, 5) read in that
cycle. Otherwise it counts up by one. While ``dp_rst_ni`` is low q is 0, so
q is 0 in the first cycle after the data-path reset. A period runs from a
cycle with q = 0 to the next cycle with q = 0. A period opens by a wrap when
q wrapped from P - 1 (or more) to 0 at the edge before its first cycle, and
a period that follows a swap, a start-set load or the data-path reset does
not. Only the slope taps depend on this (Slope votes).

In the cycles with q = 5 + k, for k = 0 to G-1, the 16 symbols at positions
i = 16k to 16k+15 of the ``slice_i`` word of that cycle (cycle c) vote. For
each such position:

.. code-block:: none

   e     = +1 if slice_i[i].err_pos else -1
   d     = slice_i[i].dec
   p     = slice_i[i-1].dec, or for i = 0 the dec of position N-1 of the
           slice_i word of cycle c-1 (0 in the first cycle after the
           data-path reset)
   sgn(v)  = +1 if v >= 2 else -1                   (for a level index)
   x[t]  = position i-t of the sample_i word of cycle c-3 when i-t >= 0,
           else position N+i-t of the sample_i word of cycle c-4
           (zero where that cycle was in the data-path reset)
   chi(x)  = +1 if x >= 0 else -1
   m     = +1 if ffe_active_i[4] >= 0 in cycle c, else -1
   s     = (i - 4) mod S                            (the sub-ADC of the symbol)

Position i of the slice word is ADC symbol jN+i-4 of ADC word j = c-5, and
x[t] is the corrected sample that tap t multiplies for it. The votes of the
period are the sums over the G vote cycles:

.. list-table::
   :header-rows: 1

   * - Total
     - Sum over the voting symbols of
     - Range
   * - ``V_tap[t]``, t = 0..T-1
     - e * chi(x[t])
     - -N to N
   * - ``P[t]``, t = 0..T-1
     - 1, for chi(x[t]) = +1
     - 0 to N
   * - ``V_h0``
     - e * sgn(d)
     - -N to N
   * - ``V_h1``
     - e * sgn(p)
     - -N to N
   * - ``V_outer``
     - e, for d = 0 or 3
     - -N to N
   * - ``V_inner1``, ``V_inner2``
     - e, for d = 1 and for d = 2
     - -N to N
   * - ``C[l]``, l = 0..3
     - 1, for d = l
     - 0 to N
   * - ``U[s]``
     - e * m, for the symbols of sub-ADC s with d >= 2
     - -5 to 5
   * - ``L[s]``
     - e * m, for the symbols of sub-ADC s with d <= 1
     - -5 to 5

Every position of the word votes exactly once per period, so every sub-ADC
gets N/S = 5 votes. The votes are summed over the 16 symbols of a cycle by
adder trees and added into the totals in the following cycles, so the totals
are complete in the cycle with q = G + 6.

A tap votes only in a period in which at least N/4 of the samples that fed it
were of each sign, that is N/4 <= P[t] <= N - N/4 (20 to 60 in the small
build, 40 to 120 in the large build). In any other period ``V_tap[t]`` is
taken as 0. Random data gives P[t] near N/2, with a standard deviation of
about sqrt(N)/2, so the rule seldom withholds a vote there. On an all-zero
payload nearly every sample is negative, so chi(x[t]) is -1 at nearly every
position, every tap would get the same vote and all free taps would step
together. That shifts every lowest-level symbol by the same amount, the level
loop follows the shift, and the pair drifts until lowest-level symbols are
decided as level 1. Such a payload leaves P[t] far below N/4, so the taps
hold their values.

A sub-ADC votes on its trims only in a period in which it decided both halves
of the eye, that is at least one of its symbols has d >= 2 and one has
d <= 1. Its trim votes are then

.. code-block:: none

   V_offset[s] = 2 * (sign(U[s]) + sign(L[s]))
   V_gain[s]   = 2 * (sign(U[s]) - sign(L[s]))     (sign(0) = 0)

and both are 0 in any other period. A sub-ADC that sees one half only cannot
tell its offset from its gain, because both move its samples the same way.
With an all-zero payload 146 of the 160 symbols of a pair are the lowest
level, and the other 14 (the coset pattern on the parity) fall on 14 fixed
sub-ADCs, one symbol each. Votes counted symbol by symbol would drive the
offset and gain of such a sub-ADC in opposite directions along that
ambiguity, and any residual ISI next to the parity symbols, which no longer
averages out, can go into the trims as well. Taking the sign of each half
gives both halves the same weight whatever the mix of levels.

The levels and the trims vote only in a period in which every level was
decided at least N/16 times, that is C[l] >= N/16 for l = 0 to 3 (10 in the
large build, 5 in the small build). In any other period ``V_outer``,
``V_inner1`` and ``V_inner2`` are taken as 0, and ``V_offset[s]`` and
``V_gain[s]`` as 0 for every sub-ADC, so the values of both groups stay as
they are at the update, which ``UPDATES`` still counts.
Random data gives C[l] near N/4, with a standard deviation of about
sqrt(3N)/4, so the rule seldom withholds a vote there. An all-zero payload
sends levels 1, 2 and 3 on 6, 2 and 6 of the 160 symbols of a pair, and an
all-one payload sends levels 0, 1 and 3 on 5, 3 and 3. With precoding on,
either payload still leaves one level on 3 symbols of a pair or fewer. Such a
payload repeats one pair, so each sub-ADC sees the same few symbols in every
period and its votes follow the residual ISI at those positions rather than
its mismatch. The inner levels would likewise follow the few parity symbols,
and the lowest level alone cannot separate the level offset from the
estimates. The estimates keep voting on such a payload. A payload that
repeats one pair in which every level is frequent passes the rule.

Slope votes
~~~~~~~~~~~

The slope taps vote in the same cycles as the other groups, one block of the
vote word per cycle. In the cycle c with q = 5 + k, for k = 0 to G-1, the 16
symbols at positions i = 16k to 16k+15 of the vote word of cycle c-1 vote,
all with the phase of block k of that word. The correction of symbol i is
proportional to T s(i), with the slope s(i) = sum over m of g(m) a(i+R-m),
so tap m weighs the decision at position i + R - m, which can lie in the
vote word before or after. For each voting symbol:

.. code-block:: none

   T       = vote_phase_i[k] of cycle c-1
   counted = |T| >= SLOPE_THRESHOLD of cycle c    (|-256| is 256)
   t       = +1 if T >= 0 else -1
   e       = +1 if vote_err_pos_i[i] of cycle c-1 else -1
   p(m)    = i + R - m                             (m = 0 to M-1)
   b(m)    = vote_dec_pos_i[p(m)] of cycle c-1     when 0 <= p(m) < N
             vote_dec_pos_i[p(m) - N] of cycle c   when p(m) >= N
             vote_dec_pos_i[N + p(m)] of cycle c-2 when p(m) < 0
   d(m)    = +1 if b(m) else -1

The vote words of cycles c-2 and c are the words before and after the one
that votes, so b(m) is always the decision R - m symbols after symbol i of
the stream. The totals of the period are sums over the counted symbols of
the G vote cycles:

.. list-table::
   :header-rows: 1

   * - Total
     - Sum over the counted symbols of
     - Range
   * - ``V_slope[m]``, m = 0..M-1
     - e * t * d(m)
     - -N to N
   * - ``P_slope[m]``, m = 0..M-1
     - 1, for d(m) = +1
     - 0 to N
   * - ``C_slope``
     - 1
     - 0 to N, a multiple of 16

A block whose phase is smaller than the threshold does not vote. Without
jitter T is the estimate's own noise, formed from the same slicer errors as
the corrected error, and votes from it would move the taps although there is
no phase to correct. The threshold is therefore chosen above the phase noise
of a lane without jitter and well below the phase swing of the target 3
jitter.

A word that the timing correction passes through uncorrected carries a
phase of 0 on ``vote_phase_i``, so with a threshold above 0 none of its
blocks votes and the slope taps hold while the correction is off. Its
corrected error would be the plain slicer error, and the taps would run to
the end of their range.

A slope tap votes only in a period in which at least a quarter of the counted
decisions at its positions were of each sign, that is 4 * P_slope[m] >=
C_slope and 4 * P_slope[m] <= 3 * C_slope. In any other period
``V_slope[m]`` is taken as 0. On an all-zero payload nearly every decision is
negative, the taps cannot be told apart and would all step together with the
votes of the few other symbols. A period with no counted symbol has C_slope =
0 and V_slope[m] = 0.

The slope group is updated only in a period that opens by a wrap. The vote
words lag the slice words by L - 1 cycles, and their phases are estimated
over the words on either side, so after a swap or a start-set load the first
period's vote words were equalized, estimated or corrected with the values
from before it, and after the data-path reset their phase windows still
count the cleared blocks of the reset. Those votes are discarded with the
period.

With the timing correction off the corrected error is the slicer error,
which the slope taps do not change. Under jitter the votes then keep their
sign and unfrozen slope taps run to the end of their range, so the slope
group is frozen while the correction is off.

Update
------

The update of a period is computed from the totals, accumulators, step sizes,
``RATIO``, ``ffe_active_i``, ``cdr_closed_i`` and ``hunt_enable_i`` of the
cycle with q = G + 6, and it is written at the edge that ends the cycle with
q = G + 7 (cycle 16 and 17 of the period in the large build, 11 and 12 in the
small build). A group is updated only when it was active in every cycle of
the period from q = 0 up to and including q = G + 7. The groups are
independent, and within the estimates ``H0`` is computed before ``H1``.

In the rules below s is the step exponent of the group. For the taps it is
``TAPS_LOCK`` when ``hunt_enable_i`` is set in the cycle with q = G + 6 and
``TAPS`` when it is clear, so a new value of ``hunt_enable_i`` first acts on
the update whose cycle with q = G + 6 is the first cycle with that value or
comes after it.

.. code-block:: none

   taps, for every t except 4, and except 3 while cdr_closed_i,
   with V_tap[t] taken as 0 in a period short of N/4 samples of either sign:
     a = clamp(ffe_active_i[t] * 2^16 + fraction[t] - (V_tap[t] << (16 - s)))
     new tap t = a >>> 16, fraction[t] = a mod 2^16

   estimates:
     a0 = clamp(A_h0 + (V_h0 << (16 - s)))
     h0 = a0 >>> 16
     L  = (RATIO * |h0|) >>> 7
     a1 = A_h1 + (V_h1 << (16 - s)), limited to
          [max(-L, -128) * 2^16, min(L, 127) * 2^16 + 2^16 - 1]

   levels, with V_outer, V_inner1 and V_inner2 taken as 0 in a period
   short of N/16 decisions of any level:
     a0 = A_level0 + (V_outer << (16 - s)), a3 = A_level3 + (V_outer << (16 - s))
     both are written if both lie inside their range, else neither changes
     a1 = clamp(A_level1 + (V_inner1 << (16 - s)))
     a2 = clamp(A_level2 + (V_inner2 << (16 - s)))

   trims, for the offsets and separately for the gains, with
   V = V_offset or V_gain (see Period and votes, 0 for every sub-ADC in a
   period short of N/16 decisions of any level) and Sum = the sum of
   V[s] over all S sub-ADCs:
     b[s] = B[s] + ((Sum - S * V[s]) << (21 - s_trim - log2(S)))
     every b[s] is written if every b[s] lies inside its range,
     else no trim of that field changes

   slope taps, only in a period that opens by a wrap, for every m, with
   V_slope[m] taken as 0 in a period short of a quarter of counted
   decisions of either sign at the tap's positions:
     a = clamp(A_slope[m] - (V_slope[m] << (16 - s)))
     new slope tap m = a >>> 16

The FFE main tap and its fraction never change, and neither does tap 3 while
the loop is closed, so those taps keep their values in ``ffe_update_o``. The
level span changes only through a write or a load. The offsets and the gains
each keep the sum of their accumulators, so the mean of each trim field is
held exactly in the accumulators and to within half an LSB in the register
values. A tap moves against its vote, because a positive error correlated
with a positive sample means the tap is too large. The estimates and levels
move with their votes and the trims against theirs. A slope tap moves
against its vote. The correction of a symbol follows T times the slope, so
when tap m is too large the corrected error gains a part with the sign of T
times the decision that the tap weighs, and the vote is positive.

With the reset step sizes a tap or a slope tap moves by at most N/64 LSB per
update (2.5 in the large build), a tap while hunting is enabled by N/128, an
estimate by N/128 and a trim by up to 8/16.

Timing of an update
~~~~~~~~~~~~~~~~~~~

Let u be the cycle with q = G + 7 of a period in which at least one group
updates.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - First vote (group 0)
     - u - G - 2
   * - Last vote (group G-1)
     - u - 3
   * - Totals, accumulators, step sizes and ``hunt_enable_i`` sampled
     - u - 1
   * - Estimates, levels, trims, tap fractions written
     - edge ending u
   * - New values on ``det_o``, ``trim_o``, ``slope_o`` and in the
       registers
     - u + 1
   * - ``ffe_update_o.valid`` with the new taps
     - u + 1
   * - New taps in the active bank, in ``FFE_ACTIVE``
     - u + 2

``ffe_update_o`` carries all T taps and is set only when the taps group
updates. ``H0``, ``H1`` and the four levels change at one edge, so
``avr_target`` builds every expected-value table from one consistent set and
every slicer and detector word sees exactly one table. With P >= 32 the next
vote window starts at least 32 - G - 2 cycles after u, after the new taps and
trims have reached every sample of the slice words it uses. Its first slope
vote reads the vote word of the cycle with q = 4, at least 28 - G cycles after
the new slope taps appear on ``slope_o`` (18 in the large build, 23 in the
small build). ``avr_timing_corr`` corrects with the new taps every word that
leaves it three or more cycles after a change of ``slope_i``
(``timing_corr.rst``), so every slope vote of a period comes from words
corrected with the taps of that period.

Structure
---------

The slope votes have adder trees of their own, one 16-input count per tap
for the symbols whose error sign agrees with the decision sign and one for
the positive decisions, formed from the registered vote word of the previous
cycle, R decisions of the current word and M - 1 - R decisions of the word
before. The sign of T and the threshold test act on the group's count, not on
each symbol, because the 16 symbols of a group share a block.

The vote stage selects one group of 16 symbols per cycle, so every vote total
and every count P[t] and C[l] needs a 16-input adder tree rather than an
N-input one.
The decimation is what allows this, because the G groups of a word are served in G consecutive
cycles of the period. The sign bits of the corrected samples are kept for
four cycles (about 4N bits) to line them up with the slice word. The update takes two register stages: the first
adds every scaled total to its accumulator and clamps it (for the trims
after forming V_offset and V_gain of every sub-ADC and their sums over the S
sub-ADCs), the second applies
the post-cursor limit, which needs the new ``H0`` and one 8-by-9-bit product,
and writes all values at once.

Start set
---------

The start set is held in ``START_TAP``, ``START_TARGET``, ``START_LEVELS``,
``START_TRIM`` and ``START_SLOPE``, which adaptation never writes. A cycle t
with ``start_load_i`` high loads it into every group whose ``FREEZE`` bit is
clear, whether or not the group is owned, in any mode. Frozen groups keep
their values. The load uses the start registers as they are in cycle t.

* Estimates, levels, trims and slope taps are set at the edge that ends
  cycle t, and the new slope taps are on ``slope_o`` from cycle t+1.
* Taps are written through ``ffe_update_o``, which carries the start taps
  from cycle t+1 on and drops ``valid`` after the first cycle in which no
  swap is seen. The tap fractions are set to 2^15 at the edge that ends t.
* The period restarts (q = 0 in cycle t+1) and the votes gathered so far are
  discarded, so no update is written until the new period's q = G + 7.
  That period does not open by a wrap, so the slope taps are first updated
  in the period after it.

The load is acted on whenever the hardware reset is released, also while
the data-path reset is asserted.

Bank swap
---------

A swap seen in cycle t (``ffe_swap_i``, the same pulse that ``avr_ffe`` acts
on) restarts the period, so q is 0 in cycle t+1 and every vote gathered
before, including the totals in the pipeline, is discarded. The tap
fractions are set to 2^15 at the edge that ends t, so the tap accumulators
reload from the new active bank. The first vote after the swap is taken in
cycle t+6, from a slice word computed entirely with the new bank. An update
that would be written at the edge ending t is not written. An
``ffe_update_o`` presented in cycle t is discarded by ``avr_ffe``.

The slope taps are not held in a bank, so a swap leaves them and their
fractions as they are. The period that the swap starts does not open by a
wrap, so the slope taps are not updated in it, and their first votes after
the swap come from the period after it, from words equalized with the new
bank on both sides of their phase windows.

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Register write to a value whose group is owned
     - ``pslverr_o``, no effect.
   * - Register write and update of the same value
     - Cannot meet. A group that is owned in the cycle of the write is not
       written, and a group that is not owned in some cycle of a period is
       not updated in that period.
   * - Freeze (or a cleared ``MANUAL``, ``auto_mode_i`` or ``run_i``) and an
       update
     - The update at the edge ending cycle u is written only if the group
       was active in every cycle of its period up to u. A freeze written at
       the edge ending cycle u - 1 or earlier stops it.
   * - Swap and update in the same cycle
     - The swap wins. An update due at the edge ending that cycle is dropped
       for every group, a tap update on ``ffe_update_o`` is discarded by
       ``avr_ffe``, and the tap fractions reload.
   * - Swap while the start taps wait on ``ffe_update_o``
     - The swap takes effect, the write is repeated in the next cycle and
       lands in the new active bank. The start taps always end up in the
       bank that is active after the swap, and the other bank is unchanged.
   * - Start-set load and swap in the same cycle t
     - Both take effect. The banks swap at the edge ending t and the start
       taps are written into the new active bank at the edge ending t+1.
   * - Start-set load and update
     - The load wins. An update due at the edge ending the load cycle is not
       written. An ``ffe_update_o`` of an earlier update that is presented in
       the load cycle is still applied, and the start taps follow one cycle
       later.
   * - Start-set load and a register write of a value in the same cycle
     - If the load writes the group (``FREEZE`` clear), the write answers
       ``pslverr_o`` and has no effect. If the group is frozen the write is
       applied.
   * - Start-set load and a write of a start register in the same cycle
     - The load uses the old start value, the write lands in the start
       register.
   * - Two start-set loads in consecutive cycles
     - The later one is used.
   * - Write of ``RATIO`` below the current ``H1`` to ``H0`` ratio
     - Accepted. ``H1`` is limited at the next update of the estimates.
   * - Write of ``FREEZE`` in the cycle of a start-set load
     - The load uses the ``FREEZE`` bits as they are in its cycle, before
       the write.
   * - Write of ``DECIM_LOG2`` or a step size during a period
     - A new period length applies from the cycle after the write, and the
       counter wraps as soon as q >= P - 1. Because P >= 32 > G + 7, a
       period that has started its update always completes it. Step sizes
       are read in the cycle with q = G + 6.
   * - Write of ``SLOPE_THRESHOLD`` during a period
     - Each vote cycle compares with the threshold of its own cycle, so the
       blocks of one period can be counted against the old and the new
       value.
   * - Swap or start-set load and the slope votes
     - The slope taps are not updated in the period that the swap or load
       starts. A slope update due at the edge ending the cycle of the swap
       or load is dropped like every other update.

Reset
-----

.. list-table::
   :header-rows: 1

   * - State
     - Hardware reset
     - Data-path reset
   * - Registers, start set, integer parts of the values
     - reset values
     - kept
   * - Fractions of every value
     - one half
     - one half
   * - Period counter, vote pipeline, totals, previous decision, sample
       history, vote words
     - cleared
     - cleared
   * - Wrap flag (the running period opened by a wrap)
     - cleared
     - cleared
   * - ``UPDATES``
     - 0
     - 0
   * - ``ffe_update_o``
     - not valid
     - kept (a start-set write still lands)

After the hardware reset the values hold their own reset values (main tap
+1.0 = 64, other taps 0, ``H0`` 64, ``H1`` 32, levels -60, -20, 20 and 60,
every trim offset 0 and gain 256, slope taps -5, 9, -20, 62, 24, -59 and
-14), and both FFE banks hold the same taps. The start set differs from them
in the target (``H0`` 40, ``H1`` 20) and in taps 3 and 5 (-8 and -24), so the
first start-set load changes those values. The start slope taps equal the reset slope taps.

The data-path reset keeps the slope taps on ``slope_o``, and the first period
after it does not open by a wrap, so the slope taps are next updated in the
second period after the release.

Convergence
-----------

The slope taps are not part of the study below. Their adaptation is studied
with the timing correction in ``jitter_study.rst``.

The algorithm was studied in fixed point before the RTL was written, with
``dv/studies/adapt_study.py``. The study runs the channel models, the
front-end arithmetic and the clock-recovery model word by word with the votes,
step sizes, held directions, clamps and accumulator widths above, and applies
each update from the word after its last vote word (the vote pipeline is not
modelled). All four groups run together from the start set, at the reset
settings (steps 6, 7, 6 and 4, period 32 cycles), with noise of 0.7 ADC LSB
rms, sub-ADC offsets drawn from -1.5 to 1.5 LSB and gains from -4 % to +4 %,
over 16,000 cycles. The settle time is the first cycle after which the slicer
makes no error in any window of 256 cycles and the mean square slicer error
stays below 1.5 times its final value. The trim residual is the rms distance,
in trim LSB, between the trims and the ideal trims, both taken about their
means, at the end of the run (about 6 at the start). The last column gives
how far ``H0`` and ``H1`` move over the second half of the run.

.. list-table::
   :header-rows: 1

   * - Channel
     - Build
     - CDR loop
     - Settle (cycles)
     - Final MSE
     - Trim residual (offset, gain)
     - ``H0``, ``H1`` range, second half
   * - 0.3
     - large
     - closed
     - 1,280
     - 6.8
     - 0.7, 0.6
     - 8, 4
   * - 0.5
     - large
     - closed
     - 5,632
     - 6.9
     - 0.8, 0.9
     - 6, 3
   * - 0.7
     - large
     - closed
     - not reached
     - 55.5
     - 4.8, 4.6
     - 4, 6
   * - 0.3
     - small
     - closed
     - 1,792
     - 5.3
     - 0.7, 0.6
     - 9, 3
   * - 0.5
     - small
     - closed
     - 2,560
     - 5.0
     - 0.8, 1.0
     - 3, 2
   * - 0.7
     - small
     - closed
     - not reached
     - 53.4
     - 5.4, 5.0
     - 8, 6
   * - 0.3
     - large
     - open, -0.2 UI
     - 1,280
     - 6.7
     - 0.6, 0.7
     - 1, 2
   * - 0.5
     - large
     - open, -0.2 UI
     - 768
     - 6.6
     - 0.6, 1.0
     - 1, 1
   * - 0.7
     - large
     - open, -0.2 UI
     - not reached
     - 7.2
     - 0.8, 1.0
     - 1, 1
   * - 0.3
     - small
     - open, -0.2 UI
     - 2,048
     - 4.8
     - 0.6, 0.6
     - 1, 1
   * - 0.5
     - small
     - open, -0.2 UI
     - 1,280
     - 4.5
     - 0.8, 0.7
     - 1, 1
   * - 0.7
     - small
     - open, -0.2 UI
     - 14,592
     - 6.1
     - 0.9, 2.3
     - 9, 10

On the 0.7 channel the start set leaves the eye closed, the clock-recovery
model does not hold a phase (the code wanders over the whole UI) and the
decision-directed loops settle at a wrong point with a slicer error rate near
0.46. With the interpolator held at a fixed phase of -0.2 UI and the first
pre-cursor tap free, the same loops converge on that channel (rows with the
loop open). In the large build the mean square error there falls to about 10
within 7,424 cycles, but the slicer still errs in some windows (up to 7e-4),
so the settle criterion is never met. Two further runs with the estimate step
at 5 did not change the closed-loop result: adapting the estimates and levels
alone for the first 6,144 cycles before the taps, and tap steps of 5 and 7.
With the loop open and the estimate step at 5, the loops converged at fixed
phases of -0.1, -0.2, -0.3 and -0.4 UI and failed at 0. Convergence on the 0.7
channel with the loop closed is therefore not reached from that start set
(taps 3 and 5 at 0, ``H0`` 64, ``H1`` 32), which was the reset start set at
the time. The start set of the reset values is treated below.

With the loop closed on the 0.3 channel the code, ``H0`` and ``H1`` keep
moving together after settling (the code over 7 to 10 steps), without slicer
errors, because a shift of the sampling phase is nearly compensated by the
ratio of the estimates. With the loop open they stay within 1 or 2 counts.

Bounds
~~~~~~

The design is meant to hold, after convergence and in steady traffic (random
payload, and all-zero payload for the trims), each offset trim within 2 LSB
rms and each gain trim within 3 LSB rms of the trims that compensate the
sub-ADC mismatch (both taken about their means), the levels within 3 and
``H0`` and ``H1`` within 4 of their values at the start of an observation
window. The study meets the trim bounds on the 0.3 and 0.5 channels (table
above). Its trim columns were measured with trim votes counted symbol by
symbol, before the votes of both halves above, and have not been measured
again. The study also has no tap spread rule (Period and votes). With the
CDR loop closed on the 0.3 channel the study does not meet the estimate bound: ``H0`` moves over 8 counts in the large build and 9 in
the small build within 8,000 cycles.

An all-zero payload does not carry the information that the trims need. A
sub-ADC that sees one level only shows one value there, which a whole range
of offset and gain pairs produce equally, so only that combination can be
identified and not the offset and gain apart. The 14 symbols of a pair that
are not the lowest level fall on 14 fixed sub-ADCs, so 18 of the 32 sub-ADCs
of the large build and 2 of the 16 of the small build never see a second
level, and the others see one symbol of it in a pair. An all-zero payload
also decides too few symbols of levels 1 to 3 for the level spread rule
(Period and votes), so the levels and trims hold on it. It therefore keeps
trims that converged on traffic, but it does not let them converge from the
start set, and the trim bound is not met in that case. In
``adapt_trims_zeros`` both builds come up on that payload from the start set
(payload and model checks pass), and every trim keeps its start value, 7.07
(offset) and 6.95 (gain) LSB rms from the compensating trims in the small
build and 7.69 and 5.91 in the large build. On random payload
``adapt_trims`` leaves 1.16 and 1.29 (small) and 0.93 and 1.36 (large).

When the payload changes to all zeros after convergence on random payload,
with every group adapting, the same bounds apply to the trims, levels and
estimates taken about their values at the change, and the lane is meant to
stay in ``DATA_VALID`` (``adapt_trims_idle_hold``, 16,000 cycles on the 0.5
channel). With the level spread rule both builds stay in ``DATA_VALID``
through every cycle after the change (16,734 small, 17,198 large) without a
restart.

.. list-table:: ``adapt_trims_idle_hold``, trim moves and the ranges read over the 16,000 cycles
   :header-rows: 1

   * - Build
     - Offset trims (LSB rms)
     - Gain trims (LSB rms)
     - ``H0``, ``H1`` range
     - Largest level range
   * - small
     - 0.25
     - 0.43
     - 1, 1
     - 1
   * - large
     - 0.47
     - 0.31
     - 1, 3
     - 1

Before that rule the large build's offset trims moved by 2.80 LSB rms and
its levels by 4, because the sub-ADCs that see a parity symbol kept voting
on the same few symbols in every period, and the mean correction passed
their votes on to the others. Before the tap spread rule the lane lost
eye lock 336 cycles after the change, because every tap got the same vote and
the free taps stepped together.

A start-set load replaces every unfrozen value, so from random values
(including a negative main tap) the lane restarts from exactly the start set
and then converges as in the table. Convergence on the RTL is measured by the
top-level tests, not by this study.

Bring-up from the start set
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The reset start set (taps 3 and 5 at -8 and -24, ``H0`` 40 and ``H1`` 20) and
the equalizer dwell of 32 units (``control.rst``) come from
``dv/studies/conv_study.py``. The study runs the whole lane model in automatic
mode against the channel models, from a hardware reset with only ``SEQ_CTRL``
written, at 1.0 ADC LSB rms noise as in the top-level tests. A run converges
when it reaches ``DATA_VALID`` within B = 25,095 cycles and the codewords of
the following 600 cycles match the payload. Every run has its own seed for
the noise, the payload and the ADC word offset, and starts from one of eight
phases, -0.4375 to +0.4375 UI in steps of 0.125 UI. The table gives the runs
of ``python -m dv.studies.conv_study --full --seeds 20 --seed 1000 --cycles
22000`` over those phases that had finished when the sweep was stopped.

.. list-table::
   :header-rows: 1

   * - Build
     - Channel
     - Converged runs
     - Latest first valid (cycles after ``AUTO``)
   * - large
     - 0.3
     - 24 of 24
     - 6,785
   * - large
     - 0.5
     - 24 of 24
     - 6,339
   * - large
     - 0.7
     - 24 of 24
     - 6,506
   * - small
     - 0.3
     - 16 of 17
     - 9,848
   * - small
     - 0.5
     - 16 of 16
     - 6,635
   * - small
     - 0.7
     - 16 of 16
     - 6,336

The failed run stays in CDR acquire. From about cycle 3,000 the code holds
still at a slicer error rate of 0.35 while the integrator stays beyond
``INTEG_LIMIT``, so no lock window passes, and the ``CDR_TIMEOUT`` restarts
keep the integrator (``cdr.rst``). The same run converges from the former
start set and from a start target with ``H1`` at 12
(``start-eq-h1-12-short-dwell`` in the study). The top-level results on the
RTL are listed in ``verification.rst``.
