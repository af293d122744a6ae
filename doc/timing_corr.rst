Timing correction
=================

``avr_timing_corr`` removes the residual sampling phase that the clock
recovery loop cannot follow, such as sinusoidal jitter faster than the loop
bandwidth, from the equalized samples before they reach the detector. It
estimates the phase of every 16-symbol block from the correlation of the
multi-bit slicer error with the slicer decisions, smooths the estimate over
160 symbols on either side, and corrects each sample to first order with the
slope that the slicer decisions around it give:

.. code-block:: none

   y'(k) = y(k) - tau(k) * s(k)

The slope s(k) weighs the decided levels of the neighbouring symbols with a
short span of slope taps. The taps are the derivative of the equalized pulse
at the symbol instants and depend on the channel, so ``avr_adapt`` adapts
them, and the unit hands it the signs of the corrected error and of the
decisions and the phase of every block for that.

``avr_slice_error`` computes the multi-bit slicer error for this unit and
for the clock recovery. The corrected word goes to the detector and to the
eye count of the clock recovery, which judges eye lock on it. The slicer,
the clock recovery loop and adaptation work on the uncorrected
``eq_sample`` word, so the correction stays outside the loop from the
sample to the interpolator code. The unit is placed between ``avr_ffe`` and
``avr_mlsd``. Its latency is ``timing_corr_latency(BUILD)`` in ``avr_pkg``,
6 cycles in the large build and 7 in the small build, with or without the
correction.

Ports
-----

.. list-table:: ``avr_timing_corr``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Hardware reset, asynchronous, active low. Clears the registers.
   * - ``dp_rst_ni``
     - in
     - 1
     - Data-path reset, asynchronous, active low. Clears the pipeline.
   * - ``eq_i``
     - in
     - ``sample_t [N-1:0]``
     - Equalized word from ``avr_ffe``, position i is ADC symbol
       ``jN + i - 4`` in cycle j+4.
   * - ``slice_i``
     - in
     - ``slice_t [N-1:0]``
     - Slicer word for the same symbols in cycle j+5. Only ``dec`` is used.
   * - ``error_i``
     - in
     - ``slice_error_t [N-1:0]``
     - Slicer error for the same symbols in cycle j+6.
   * - ``slope_i``
     - in
     - ``slope_tap_t [SlopeTaps-1:0]``
     - Slope taps g(0) to g(SlopeTaps-1) from ``avr_adapt``, taken every
       cycle.
   * - ``reg_req_i``
     - in
     - ``reg_req_t``
     - Register window request.
   * - ``reg_rsp_o``
     - out
     - ``reg_rsp_t``
     - Register window response, the top's ``unit_rsp[REG_UNIT_TC]``.
   * - ``eq_o``
     - out
     - ``sample_t [N-1:0]``
     - Corrected word for ``avr_mlsd`` and for the eye count of
       ``avr_cdr`` (``eye_sample_i``), position i is ADC symbol
       ``jN + i - 4`` in cycle j+10 (large) or j+11 (small).
   * - ``vote_err_pos_o``
     - out
     - ``logic [N-1:0]``
     - 1 where the corrected error of the symbol is 0 or more, same
       symbols and cycle as ``eq_o``.
   * - ``vote_dec_pos_o``
     - out
     - ``logic [N-1:0]``
     - 1 where the decision of the symbol is 2 or 3 (level +1 or +3), same
       symbols and cycle as ``eq_o``.
   * - ``vote_phase_o``
     - out
     - ``block_phase_t [B-1:0]``
     - Phase T of each block of the word on ``eq_o``, same cycle, or 0 for
       a word that is passed through.

.. list-table:: ``avr_slice_error``
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Data-path reset, asynchronous, active low.
   * - ``eq_i``
     - in
     - ``sample_t [N-1:0]``
     - Equalized word, cycle j+4.
   * - ``slice_i``
     - in
     - ``slice_t [N-1:0]``
     - Slicer word, cycle j+5.
   * - ``target_i``
     - in
     - ``target_t``
     - Expected values from ``avr_target``.
   * - ``error_o``
     - out
     - ``slice_error_t [N-1:0]``
     - Slicer error, position i is ADC symbol ``jN + i - 4`` in cycle j+6.
       It goes to ``avr_timing_corr`` and to ``avr_cdr``.

N is ``syms_per_word(BUILD)``, 160 or 80, and B = N / 16 is the number of
blocks in a word, 10 or 5. Every output is driven from a register.

Slicer error
------------

The slicer word of cycle c belongs to the equalized word y of cycle c-1, and
its decisions were taken with the expected values E of cycle c-1 (see the
equalizer document). ``avr_slice_error`` registers y and E for one cycle and
computes

.. code-block:: none

   p(0)         = dec of position N-1 of the slicer word of cycle c-1
   p(i)         = dec(i-1)                        for i = 1 to N-1
   error_o(i)   = sat10(y(i) - E[dec(i)][p(i)])

which is registered and seen in cycle c+1. ``sat10`` saturates to -512 to
511. The registers hold 0 after the data-path reset.

Block estimate
--------------

All values below are integers, and ``>>`` is an arithmetic shift right.
``round(x, s)`` is ``(x + 2^(s-1)) >> s``, which rounds half up, and
``sat(x, b)`` saturates to the b-bit two's complement range. The unit works
on each word X in order, and X-1 and X+1 are the words that entered in the
cycles before and after it. Every symbol k of the stream carries its
equalized sample y(k), its decision d(k) and its slicer error e(k) from the
three input words. The level a(k) = 2 d(k) - 3 is -3, -1, +1 or +3.

The error is clipped to plus or minus 7, and each symbol gets the
Mueller-Muller vote of the pair that it ends, with the decision levels:

.. code-block:: none

   x(k) = min(max(e(k), -7), 7)
   v(k) = x(k) a(k-1) - x(k-1) a(k)

For position 0 of a word, symbol k-1 is position N-1 of the previous word.
Block b of word X holds positions 16b to 16b+15, and its block sum S_X(b) is
the sum of its 16 votes. Each block sum is formed once and registered, and
every window below is a sum of registered block sums.

The blocks of all words form one block stream, in which block B-1 of word X
is followed by block 0 of word X+1. The window of a block holds the 21 blocks
from 10 before it to 10 after it in that stream, which is 160 symbols on
either side in both builds. It reaches L = 10 / B words ahead, one word in
the large build and two in the small build. The window of block b of word X
is formed in two parts, an early part from words X-L to X+L-1 and a late
part from word X+L:

.. code-block:: none

   A_X(b) = sum of S_{X-L}(h)  for h = b to B-1
          + sum of S_{X+w}(h)  for w = -L+1 to L-1 and h = 0 to B-1
   W_X(b) = A_X(b) + sum of S_{X+L}(h)  for h = 0 to b
   T_X(b) = sat(round(G W_X(b), 12), 9)

G is the estimator gain, the ``GAIN`` field of ``TC_CFG``, taken as an
unsigned number. It multiplies the window of each block once. T_X(b) is the
phase of block b in units of 1/1024 UI, and a late sampling phase gives a
negative T. The gain converts the window to that phase, so a window W stands
for G W / 2^22 UI. Both builds use the same window, the same shift of 12 and
the same gain reset value of 136.

.. list-table:: Widths
   :header-rows: 1

   * - Value
     - Range
     - Bits
   * - x(k)
     - -7 to 7
     - 4
   * - v(k)
     - -42 to 42
     - 7
   * - S(b)
     - -672 to 672
     - 11
   * - A(b)
     - -13,440 to 13,440
     - 15
   * - W(b)
     - -14,112 to 14,112
     - 15
   * - G W(b)
     - -3,598,560 to 3,598,560
     - 23
   * - T(b)
     - -256 to 255
     - 9

No sum or product can overflow its width, so only T saturates.

Correction
----------

The slope at symbol k is formed from the decided levels of the symbols
around it:

.. code-block:: none

   s(k) = sum of g(m) a(k + SL - m)  for m = 0 to NT-1

NT is ``SlopeTaps`` and SL is ``SlopeLead`` in ``avr_pkg``, 7 and 4, and
g(m) is tap m on ``slope_i``, a signed 8-bit number. Tap SL weighs the
symbol itself, a tap m below SL the symbol SL - m places after it and a tap
m above SL the symbol m - SL places before it, the same order as the FFE
taps. The taps are in units of 1/4 sample per UI per unit of
level, so s(k) / 4 is the slope of the equalized signal at symbol k in
samples per UI. For the symbols near the edges of word X, the decisions
before position 0 are the last decisions of word X-1 and those after
position N-1 are the first decisions of word X+1. The span has at least
one tap on either side of the symbol, so SL is at least 1 and at most
NT - 2.

The phase of a block is one number, so its products with the taps are
formed once per block. The gain and the taps are multiplied first, at
control rate, and in the cycle of T the window of each block is multiplied
by these products:

.. code-block:: none

   K(m)      = G g(m)
   P_X(b)    = min(max(G W_X(b), -2^20), 2^20)
   Q_X(b, m) = round(P_X(b) g(m), 16)

P_X(b) is the phase of block b in units of 2^-22 UI, held to a quarter of a
UI. While it is not held, P_X(b) g(m) equals W_X(b) K(m), which is the one
product per tap and block that the unit forms. When it is held, Q_X(b, m) is
16 g(m) or -16 g(m).

Every symbol k of block b of word X multiplies each Q of its block by a
decided level, which is a choice of -3, -1, +1 or +3 times Q and needs no
multiplier, and adds the results:

.. code-block:: none

   r(k)  = sum of a(k + SL - m) Q_X(b, m)  for m = 0 to NT-1
   c(k)  = round(r(k), 8)
   y'(k) = sat(y(k) + c(k), 8)      correction on
   y'(k) = y(k)                     correction off

Q and c are taken with the phase of the symbol's own block, also for the
taps whose decisions come from another block or word. P is in units of
2^-22 UI and s(k) / 4 in samples per UI, so P s is the correction in units
of 2^-24 samples. Q drops 16 of these bits and c the other 8, and c(k) is
close to T_X(b) s(k) / 4096 samples. ``eq_o`` is the word of y'.

.. list-table:: Widths with NT = 7
   :header-rows: 1

   * - Value
     - Range
     - Bits
   * - g(m)
     - -128 to 127
     - 8
   * - K(m)
     - -32,640 to 32,385
     - 16
   * - P(b)
     - -1,048,576 to 1,048,576
     - 22
   * - W(b) K(m)
     - -460,615,680 to 460,615,680
     - 30
   * - Q(b, m)
     - -2,048 to 2,048
     - 13
   * - a Q(b, m)
     - -6,144 to 6,144
     - 14
   * - r(k)
     - -43,008 to 43,008
     - 17
   * - c(k)
     - -168 to 168
     - 9
   * - y(k) + c(k)
     - -296 to 295
     - 10

No sum or product can overflow its width, so only P is held and only y'
saturates. For other spans r(k) lies within plus or minus 6,144 NT and c(k)
within plus or minus 24 NT, and their widths follow.

The unit also gives ``avr_adapt`` what the slope taps adapt from. For
symbol k at position i of word X and block b of that word:

.. code-block:: none

   vote_err_pos_o(i) = 1 if e(k) + y'(k) - y(k) >= 0, else 0
   vote_dec_pos_o(i) = 1 if d(k) >= 2, else 0
   vote_phase_o(b)   = T_X(b)      correction on
   vote_phase_o(b)   = 0           correction off

e(k) is the slicer error on ``error_i``, so e(k) + y'(k) - y(k) is the
corrected sample minus the value the slicer expected, up to the saturation
of e. The three ports carry word X in the cycle in which ``eq_o`` carries
it. A word that is passed through has the corrected error e(k) and a phase
of 0, and it takes the enable of its correction for both, so the slope taps
in ``avr_adapt`` hold while the correction is off.

Pipeline
--------

The word X that enters on ``eq_i`` in cycle u leaves on ``eq_o`` in cycle
u+5+L, that is u+6 in the large build and u+7 in the small build. Each step
is computed in the cycle given and registered at its end.

.. list-table::
   :header-rows: 1

   * - Step for word X
     - Large
     - Small
   * - y of X is registered.
     - u
     - u
   * - ``dec`` of X (on ``slice_i``) is registered.
     - u+1
     - u+1
   * - The votes of X from ``error_i`` and the registered decisions, and
       the block sums S_X. The slicer errors of X are registered.
     - u+2
     - u+2
   * - A_X from the registered block sums of words X-L to X+L-1.
     - u+3
     - u+4
   * - W_X from A_X and the registered block sums of word X+L, T_X and
       P_X with the gain of this cycle, and Q_X with the K of this cycle.
     - u+4
     - u+5
   * - r and y' of X with the enable of the previous cycle, and the
       corrected errors.
     - u+5
     - u+6
   * - ``eq_o``, ``vote_err_pos_o``, ``vote_dec_pos_o`` and
       ``vote_phase_o``.
     - u+6
     - u+7

K is a control register of NT products beside ``TC_CFG``. At every edge it
is loaded with the gain that ``TC_CFG`` holds after that edge times the taps
on ``slope_i`` before it, and a copy of those taps is registered with it for
the held Q. From the first edge after the hardware reset on, K(m) in cycle
t is therefore G(t) g(m, t-1), with G(t) the
gain of cycle t and g(m, t-1) tap m on ``slope_i`` in cycle t-1. Word X is
corrected with the gain and the enable of cycle u+3+L and with the taps on
``slope_i`` in cycle u+2+L. A change of ``slope_i`` in cycle t reaches the
words that entered in cycle t-2-L and later (t-3 in the large build, t-4 in
the small build), which leave from cycle t+3 on. Every word is corrected
with one gain, one enable and one set of taps. The hardware reset clears K
and its taps, and the data-path reset leaves them, as it leaves
``TC_CFG``.

The block sums of a word are kept until the early part of the last window
that needs them is formed, 2L cycles after they are registered. The longest
path of the estimate is in the cycle of T_X, where up to B registered block
sums are added to A_X(b) and the window is multiplied by the gain and by
each K(m). The samples, decisions and slicer errors are kept until the
correction. The decisions of word X+1 that the last symbols of X need come
one cycle after those of X and are kept one cycle less.

The data-path reset clears every register of the unit except ``TC_CFG``, K
and its taps. That includes the kept samples, decisions, slicer errors and
block sums, the clipped error and decision of the last symbol of the
previous word, the early parts, the phases, the products Q, the delayed
enable, the output word and the vote ports, so every output is 0 while the
reset is asserted and in the first cycle after the release. Each input is
used from the first cycle after the release for the word it belongs to. The
cleared registers stand for words of zero samples, decision 0 (level -3),
slicer error 0 and zero block sums. The words that entered before the
release take what they lack from these, their decisions and slicer errors
that arrive after the release from the ports, and pass through the unit like
any other word, so ``eq_o`` and the vote ports carry them from the second
cycle after the release until the first word after the release leaves. The
windows of the first words count zero for the blocks whose votes would have
been formed before the release.

Reduced size
------------

The unit holds one estimate per block (``avr_tc_estimate`` with its
``avr_tc_window``), which forms the block's T and Q, one register of the
products K (``avr_tc_tap_gain``) and one correction for the whole word
(``avr_tc_correct``). ``avr_tc_slice`` is the unit cut to one or two blocks
for layout, built from the same modules. What the other blocks of the word
would supply comes in through ports: their registered block sums, the
decisions on either side of the slice and the slicer error of the symbol
before its first block. The last block of a word has the longest window
sum and the longest reach into the next word, so the default slice, which
ends with that block, keeps the logic depth of the whole unit. The slice has
no register window and no register of the products K, which the unit forms
once for all its blocks, so the gain, the enable, K and its taps are ports.

.. list-table:: ``avr_tc_slice`` parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``BUILD``
     - ``BUILD_SMALL``
     - Build whose word, window and latency the slice follows.
   * - ``Blocks``
     - 1
     - Blocks in the slice, at least 1 and less than B.
   * - ``FirstBlock``
     - B - ``Blocks``
     - Position in the word of the slice's first block.

With M = 16 ``Blocks`` and the word X entering in cycle u, the ports are as
follows.

.. list-table:: ``avr_tc_slice`` ports
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``, ``rst_ni``
     - in
     - 1
     - Clock and the reset of every register of the slice.
   * - ``eq_i``
     - in
     - ``sample_t [M-1:0]``
     - Samples of the slice's blocks of X, cycle u.
   * - ``dec_i``
     - in
     - ``pam4_t [M-1:0]``
     - Decisions of the same symbols, cycle u+1.
   * - ``dec_before_i``
     - in
     - ``pam4_t [NT-SL-2:0]``
     - Decisions of the NT-1-SL stream symbols before the slice, oldest at
       index 0, cycle u+1. The newest is the symbol before the first block.
   * - ``dec_after_i``
     - in
     - ``pam4_t [SL-1:0]``
     - Decisions of the SL stream symbols after the slice, oldest at index
       0, cycle u+2.
   * - ``error_i``, ``lead_error_i``
     - in
     - ``slice_error_t``
     - Slicer errors of the slice's symbols and of the symbol before them,
       cycle u+2.
   * - ``neighbour_sum_i``
     - in
     - ``block_sum_t [B-Blocks-1:0]``
     - Registered block sums of the other blocks of X in block order,
       cycle u+3.
   * - ``gain_i``, ``enable_i``
     - in
     - 8, 1
     - ``GAIN`` and ``ENABLE`` as ``TC_CFG`` holds them in the cycle.
   * - ``tap_gain_i``
     - in
     - ``tap_gain_t [NT-1:0]``
     - K as the unit holds it in the cycle.
   * - ``tap_i``
     - in
     - ``slope_tap_t [NT-1:0]``
     - The registered taps of K, in the same cycle.
   * - ``sum_o``
     - out
     - ``block_sum_t [Blocks-1:0]``
     - Block sums of the slice's blocks of X, cycle u+3.
   * - ``eq_o``
     - out
     - ``sample_t [M-1:0]``
     - Corrected samples of the slice, cycle u+5+L.
   * - ``vote_err_pos_o``, ``vote_dec_pos_o``
     - out
     - ``logic [M-1:0]``
     - Vote signs of the slice's symbols, cycle u+5+L.
   * - ``vote_phase_o``
     - out
     - ``block_phase_t [Blocks-1:0]``
     - Phases of the slice's blocks as on the unit, cycle u+5+L.

Registers
---------

The unit answers the window 0xA00 to 0xAFF through ``reg_req_i`` and
``reg_rsp_o`` as described in the data path document. It maps one register.
The slope taps ``SLOPE[m]`` at 0xA40 + 4m sit in the same window but are
answered by ``avr_adapt`` (``adapt.rst``), and every other address in the
window is unmapped.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0xA00
     - ``TC_CFG``
     - RW
     - 0x0000_8801

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 0
     - ``ENABLE``
     - 1 applies the correction, 0 passes the samples through with the same
       latency.
   * - 15:8
     - ``GAIN``
     - G, unsigned. 0 gives no correction.
   * - 31:16, 7:1
     - reserved
     - Read 0, writes ignored.

A write of ``TC_CFG`` at edge t changes the register from cycle t, and K
takes the new gain at the same edge. The gain and the enable of cycle t
apply to the words that entered in cycle t-3-L (t-4 in the large build, t-5
in the small build) and later, which leave in cycle t+2 and later, so every
word is corrected or bypassed with one setting of both fields. The enable is
carried to the output stage by one register of its own, which the data-path
reset clears. The register is cleared only by the hardware reset, and the
data-path reset leaves it unchanged. The correction is on at reset because
the jitter study shows that it lowers the error rate under jitter on every
channel in both builds.

Assertions
----------

The units carry assertions that their outputs are known outside reset, that
each phase T agrees with the sum of its 21 block sums in the kept block
stream and each Q with the same sum held, multiplied by the gain and the
taps and rounded as above, and that K is the gain times the registered
taps. The correction checks every sample of ``eq_o`` and every bit of
``vote_err_pos_o`` against a sum that multiplies each Q by the decided
level, and ``avr_timing_corr`` checks that ``vote_dec_pos_o`` follows the
decisions on ``slice_i`` of ``timing_corr_latency(BUILD)`` - 1 cycles
earlier and that with the correction off ``eq_o`` is ``eq_i`` of
``timing_corr_latency(BUILD)`` cycles earlier.
