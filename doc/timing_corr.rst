Timing correction
=================

``avr_timing_corr`` removes the residual sampling phase that the clock
recovery loop cannot follow, such as sinusoidal jitter faster than the loop
bandwidth, from the equalized samples before they reach the detector. It
estimates the phase of every 16-symbol block from the correlation of the
multi-bit slicer error with the slicer decisions, smooths the estimate over
160 symbols on either side, and corrects each sample to first order with a
nine-tap slope filter:

.. code-block:: none

   y'(n) = y(n) - tau(n) * dy/dt(n)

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

   c(k) = min(max(e(k), -7), 7)
   v(k) = c(k) a(k-1) - c(k-1) a(k)

For position 0 of a word, symbol k-1 is position N-1 of the previous word.
Block g of word X holds positions 16g to 16g+15, and its block sum S_X(g) is
the sum of its 16 votes. Each block sum is formed once and registered, and
every window below is a sum of registered block sums.

The blocks of all words form one block stream, in which block B-1 of word X
is followed by block 0 of word X+1. The window of a block holds the 21 blocks
from 10 before it to 10 after it in that stream, which is 160 symbols on
either side in both builds. It reaches L = 10 / B words ahead, one word in
the large build and two in the small build. The window of block g of word X
is formed in two parts, an early part from words X-L to X+L-1 and a late
part from word X+L:

.. code-block:: none

   A_X(g) = sum of S_{X-L}(h)  for h = g to B-1
          + sum of S_{X+m}(h)  for m = -L+1 to L-1 and h = 0 to B-1
   W_X(g) = A_X(g) + sum of S_{X+L}(h)  for h = 0 to g
   T_X(g) = sat(round(G W_X(g), 12), 9)

G is the estimator gain, the ``GAIN`` field of ``TC_CFG``, taken as an
unsigned number. It multiplies the window of each block once. T_X(g) is the
phase of block g in units of 1/1024 UI, and a late sampling phase gives a
negative T. The gain converts the window to that phase, so a window W stands
for G W / 2^22 UI. Both builds use the same window, the same shift of 12 and
the same gain reset value of 136.

.. list-table:: Widths
   :header-rows: 1

   * - Value
     - Range
     - Bits
   * - c(k)
     - -7 to 7
     - 4
   * - v(k)
     - -42 to 42
     - 7
   * - S(g)
     - -672 to 672
     - 11
   * - A(g)
     - -13,440 to 13,440
     - 15
   * - W(g)
     - -14,112 to 14,112
     - 15
   * - G W(g)
     - -3,598,560 to 3,598,560
     - 23
   * - T(g)
     - -256 to 255
     - 9

No sum or product can overflow its width, so only T saturates.

Correction
----------

The slope of every sample is taken with a nine-tap filter whose taps were
fitted to the equalized responses of the three channel models, as the jitter
study describes:

.. code-block:: none

   D(k) =  2 y(k-4) -  5 y(k-3) + 10 y(k-2) - 28 y(k-1) - 2 y(k)
        + 33 y(k+1) - 15 y(k+2) +  7 y(k+3) -  2 y(k+4)

where y(k+m) and y(k-m) reach into the next and previous words. The taps are
not antisymmetric and the centre tap is not zero, because the filter
estimates the slope of the equalized two-tap signal at the sampling instants
rather than that of a band-limited signal. D therefore takes nine products,
not four differences. Its taps add up to zero.

Each sample of block g of word X is then corrected with its block's phase:

.. code-block:: none

   y'(k) = sat(y(k) + round(T_X(g) D(k), 15), 8)      correction on
   y'(k) = y(k)                                       correction off

D is 15 bits (at most 13,260 in magnitude), the product T D is 23 bits and
its rounded value is at most 104 in magnitude. D is 32 times the slope per
UI and T is in units of 1/1024 UI, so the shift of 15 leaves the correction
in sample units. ``eq_o`` is the word of y'.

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
       the block sums S_X.
     - u+2
     - u+2
   * - A_X from the registered block sums of words X-L to X+L-1.
     - u+3
     - u+4
   * - W_X from A_X and the registered block sums of word X+L, and T_X with
       the gain of this cycle. D of X from the kept samples of X-1, X and
       X+1.
     - u+4
     - u+5
   * - y' of X with the enable of the previous cycle.
     - u+5
     - u+6
   * - ``eq_o``.
     - u+6
     - u+7

The block sums of a word are kept until the early part of the last window
that needs them is formed, 2L cycles after they are registered. The longest
path of the estimate is in the cycle of T_X, where up to B registered block
sums are added to A_X(g), multiplied by the gain, rounded and saturated. The
samples are kept until the correction, and D is formed one cycle ahead of it
from the kept samples, so that only 8-bit samples are delayed.

The data-path reset clears every register of the unit except ``TC_CFG``.
That includes the kept samples, decisions and block sums, the clipped error
and decision of the last symbol of the previous word, the early parts, the
phases, the derivatives, the delayed enable and the output word. The inputs
are used from the first cycle after the release. The cleared registers
stand for earlier words of zero samples, decision 0 (level -3), clipped
error 0 and zero block sums. The first word after the release therefore
sees a previous symbol of level -3 with error 0, and its windows count zero
for the blocks of words that entered before the release.

Reduced size
------------

The unit holds one estimate per block (``avr_tc_estimate`` with its
``avr_tc_window``) and one correction for the whole word
(``avr_tc_correct`` with ``avr_tc_slope``). ``avr_tc_slice`` is the unit cut
to one or two blocks for layout, built from the same modules. What the other
blocks of the word would supply comes in through ports: their registered
block sums, the samples on either side of the slice and the symbol before
its first block. The last block of a word has the longest window sum, so the
default slice, which ends with that block, keeps the logic depth of the
whole unit. The slice has no register window, and its gain and enable are
ports.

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
     - Clock and data-path reset.
   * - ``eq_i``
     - in
     - ``sample_t [M-1:0]``
     - Samples of the slice's blocks of X, cycle u.
   * - ``eq_before_i``
     - in
     - ``sample_t [3:0]``
     - The four stream samples before the slice, oldest at index 0, cycle u.
   * - ``eq_after_i``
     - in
     - ``sample_t [3:0]``
     - The four stream samples after the slice, cycle u+1.
   * - ``dec_i``, ``lead_dec_i``
     - in
     - ``pam4_t``
     - Decisions of the slice's symbols and of the symbol before them,
       cycle u+1.
   * - ``error_i``, ``lead_error_i``
     - in
     - ``slice_error_t``
     - Slicer errors of the same symbols, cycle u+2.
   * - ``neighbour_sum_i``
     - in
     - ``block_sum_t [B-Blocks-1:0]``
     - Registered block sums of the other blocks of X in block order,
       cycle u+3.
   * - ``gain_i``, ``enable_i``
     - in
     - 8, 1
     - ``GAIN`` and ``ENABLE`` as in ``TC_CFG``.
   * - ``sum_o``
     - out
     - ``block_sum_t [Blocks-1:0]``
     - Block sums of the slice's blocks of X, cycle u+3.
   * - ``eq_o``
     - out
     - ``sample_t [M-1:0]``
     - Corrected samples of the slice, cycle u+5+L.

Registers
---------

The unit answers the window 0xA00 to 0xAFF through ``reg_req_i`` and
``reg_rsp_o`` as described in the data path document. It maps one register,
and every other address in the window is unmapped.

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

A write of ``TC_CFG`` at edge t changes the register from cycle t. The gain
and the enable of cycle t apply to the words that entered in cycle t-3-L
(t-4 in the large build, t-5 in the small build) and later, which leave in
cycle t+2 and later, so every word is corrected or bypassed with one setting
of both fields. The enable is carried to the output stage by one register of
its own, which the data-path reset clears. The
register is cleared only by the hardware reset, and the data-path reset
leaves it unchanged. The correction is on at reset because the jitter study
shows that it lowers the error rate under jitter on every channel in both
builds.

Assertions
----------

The units carry assertions that their outputs are known outside reset, that
each window agrees with the sum of its 21 block sums in the kept block
stream, and that with
the correction off ``eq_o`` is ``eq_i`` of ``timing_corr_latency(BUILD)``
cycles earlier.
