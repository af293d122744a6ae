Timing correction
=================

``avr_timing_corr`` removes the residual sampling phase that the clock
recovery loop cannot follow, such as sinusoidal jitter faster than the loop
bandwidth, from the equalized samples before they reach the detector. It
estimates the phase of every 16-symbol block from the correlation of the
multi-bit slicer error with the slicer decisions, smooths the estimate over
one word on either side, and corrects each sample to first order with a
nine-tap differentiator:

.. code-block:: none

   y'(n) = y(n) - tau(n) * dy/dt(n)

``avr_slice_error`` computes the multi-bit slicer error for this unit and
for the clock recovery. The correction only changes the samples that the
detector sees. The slicer, the clock recovery and adaptation work on the
uncorrected ``eq_sample`` word. The unit is placed between ``avr_ffe`` and
``avr_mlsd`` and has a latency of ``TimingCorrLatency`` (5) cycles, with or
without the correction.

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
     - Corrected word for ``avr_mlsd``, position i is ADC symbol
       ``jN + i - 4`` in cycle j+9.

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
on each word X in order, and the previous and next words are the words that
entered in the cycles before and after it. Every symbol k of the stream
carries its equalized sample y(k), its decision d(k) and its slicer error
e(k) from the three input words. The level a(k) = 2 d(k) - 3 is -3, -1, +1
or +3.

The error is clipped to plus or minus 7, and each symbol gets the
Mueller-Muller vote of the pair that it ends, with the decision levels:

.. code-block:: none

   c(k) = min(max(e(k), -7), 7)
   v(k) = c(k) a(k-1) - c(k-1) a(k)

For position 0 of a word, symbol k-1 is position N-1 of the previous word.
Block g of word X holds positions 16g to 16g+15, and its vote sum S_X(g) is
the sum of v over those positions. The window of block g is the 2B + 1
blocks from g - B to g + B of the block stream, that is, blocks g to B-1 of
the previous word, all of word X and blocks 0 to g of the next word:

.. code-block:: none

   A_X(g) = sum of S_{X-1}(h) for h = g to B-1  +  sum of S_X(h) for h = 0 to B-1
   P_X(g) = sum of S_X(h) for h = 0 to g
   W_X(g) = A_X(g) + P_{X+1}(g)
   T_X(g) = sat(round(W_X(g), TauShift), 7)

``TauShift`` is 7 in the large build and 6 in the small build, so that one
step of T stands for nearly the same phase in both builds (a window of 21
blocks against a divisor of 128, and of 11 blocks against 64). T is the block's phase estimate, and a late sampling
phase gives a negative T.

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
   * - A(g), W(g)
     - -14,112 to 14,112
     - 15
   * - T(g)
     - -64 to 63
     - 7

No sum can overflow its width, so only T saturates.

Correction
----------

The derivative of every sample is taken with the nine-tap differentiator
(1, -4, 10, -29, 0, 29, -10, 4, -1) / 32, taps for the
samples k-4 to k+4, which is the ideal differentiator
(-1)^(m+1) / m for m up to 4 under a Hann window, rounded. The gain G is
applied to it and the product is rounded to 10 bits:

.. code-block:: none

   D(k)  = 29 (y(k+1) - y(k-1)) - 10 (y(k+2) - y(k-2))
         +  4 (y(k+3) - y(k-3)) -      (y(k+4) - y(k-4))
   GD(k) = sat(round(G D(k), 12), 10)

where y(k+m) and y(k-m) reach into the next and previous words. Each sample
of block g of word X is then corrected with its block's estimate:

.. code-block:: none

   y'(k) = sat(y(k) + round(T_X(g) GD(k), 8), 8)      correction on
   y'(k) = y(k)                                       correction off

D is 15 bits (at most 11,176 in magnitude), G D is 23 bits, the product
T GD is 17 bits and its rounded value is at most 128 in magnitude. ``eq_o``
is the word of y'.

The gain converts the vote sum to a phase. At its reset value of 136 one
step of T is about 1/240 UI in both builds. The value suits all three
channels of both builds, and the jitter study gives the error rates that the
lane reaches with it.

Pipeline
--------

The word X that enters on ``eq_i`` in cycle u leaves on ``eq_o`` in cycle
u+5. Each step is computed in the cycle given and registered at its end.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step for word X
   * - u
     - y of X is registered.
   * - u+1
     - D of X, from the last four samples of X-1, X and the first four of X+1
       (on ``eq_i``). ``dec`` of X (on ``slice_i``) is registered.
   * - u+2
     - GD of X with the gain of cycle u+2. The votes and block sums of X from
       ``error_i``, and P_X. T_{X-1} from A_{X-1} and P_X. A_X, and the
       sums of blocks g to B-1 of X for A_{X+1}.
   * - u+3
     - T_X from A_X and P_{X+1}.
   * - u+4
     - y' of X with the enable of cycle u+2.
   * - u+5
     - ``eq_o``.

The longest path is in cycle u+3, where the votes of X+1 are summed into the
windows of X. It holds the clip, the vote, the sum of up to 16 (g+1) votes
and A_X(g), the rounding and the saturation. Each window is written as one flat sum, so that
synthesis can build one carry-save tree per block. The unit has not been
synthesized yet, so its slack at 3,012 ps is not known.

The data-path reset clears every pipeline register, including the kept
samples, decision and clipped error of the previous word and the kept block
sums. Decision 0 is level -3, so the first word after the reset sees a
previous symbol of level -3 with error 0, and a previous word of zero
samples and zero block sums.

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
and the enable of cycle t apply to the words that entered in cycle t-2 and
later, which leave in cycle t+3 and later, so every word is corrected or
bypassed with one setting of both fields. The enable is carried to the output
stage by two registers of its own, which the data-path reset clears. The
register is cleared only by the hardware reset, and the data-path reset
leaves it unchanged. The correction is on at reset because the jitter study
shows that it lowers the error rate under jitter on every channel in both
builds.

Assertions
----------

The units carry assertions that their outputs are known outside reset, that
the prefix and suffix sums of a word agree with its vote total, and that with
the correction off ``eq_o`` is ``eq_i`` of five cycles earlier.
