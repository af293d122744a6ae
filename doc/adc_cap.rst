Sample capture
==============

``avr_adc_cap`` registers the ADC word, applies the offset and gain trim of
each sub-ADC and passes one word of 8-bit corrected samples per cycle to the
equalizer. It also keeps a signed sum and a magnitude sum of every sub-ADC's
corrected samples over a programmable window. The unit runs on the data-path
reset (``dp_rst_n`` at the top level), which clears all of its state. The trims
come from the adaptation unit, which answers the ``TRIM`` registers, and the
statistics settings from the register block. Neither is touched by the reset
of this unit.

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
     - Data-path reset, asynchronous, active low.
   * - ``adc_i``
     - in
     - ``adc_t [N-1:0]``
     - ADC word, sample 0 earliest.
   * - ``cfg_i``
     - in
     - ``cap_cfg_t``
     - Trims, statistics window and statistics select.
   * - ``sample_o``
     - out
     - ``sample_t [N-1:0]``
     - Corrected samples.
   * - ``status_o``
     - out
     - ``cap_status_t``
     - Latched statistics of the selected sub-ADC.
   * - ``los_cfg_i``
     - in
     - ``los_cfg_t``
     - Loss-of-signal window and threshold, from the sequencer registers.
   * - ``los_o``
     - out
     - ``los_status_t``
     - Loss-of-signal flag and the magnitude sum of the last window.

N is the number of symbols per word and S the number of sub-ADCs (160 and 32
in the large build, 80 and 16 in the small one). Sample k of a word belongs
to sub-ADC k mod S, which gives N/S = 5 samples per sub-ADC and word in both
builds.

Trim arithmetic
---------------

Each sample x (7-bit two's complement, -64 to 63) is corrected with the trim
of its sub-ADC, ``OFFSET`` (signed 8-bit, in 1/8 ADC LSB) and ``GAIN``
(unsigned 9-bit, 256 is unity). All steps are exact integer arithmetic.

.. code-block:: none

   t      = 8 x + OFFSET                     (-640 .. 631)
   p      = t * GAIN                         (signed, 21 bits suffice)
   r      = (p + 512) >>> 10                 (arithmetic shift, floor)
   sample = min(max(r, -128), 127)

The shift is a floor, so the rounding is to the nearest integer with halves
rounded up (towards plus infinity). For example p = -512 gives 0 and
p = -1536 gives -1. With the reset trims (offset 0, gain 256) the sample is
exactly 2x, so the nominal output is twice the ADC code. Results outside the
8-bit range are saturated, never wrapped. Trims of sub-ADCs S to 31 are
ignored in the small build.

Timing
------

The unit has two register stages, the port register and the trim register.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ADC word presented on ``adc_i``
     - j
   * - Word held in the port register
     - j+1
   * - Corrected word on ``sample_o``
     - j+2

The trim stage reads ``cfg_i`` combinationally. A trim change seen on
``cfg_i`` in cycle t is therefore first applied to the ``sample_o`` word of
cycle t+1, which is the ADC word presented in cycle t-1. The word of cycle t
still uses the old trims.

Statistics
----------

For every sub-ADC s the unit sums the corrected samples of s and their
magnitudes over a window of 2^W words, where W is ``stat_window_log2``
(``CAP_STAT_CFG.WINDOW_LOG2``, 0 to 15). The magnitude of -128 is 128. At the
end of each window both sums of every sub-ADC are latched, and the
accumulation restarts from zero with the next word, so consecutive windows
neither overlap nor leave gaps.

The largest window holds 2^15 words of 5 samples of magnitude at most 128, so
a signed sum stays within -20,971,520 to 20,807,680 and a magnitude sum within
0 to 20,971,520. The accumulators (26 bits signed and 25 bits unsigned) hold
these ranges exactly, so no sum can wrap and no saturation is needed. On
``status_o`` the signed sum is sign-extended and the magnitude sum
zero-extended to 32 bits.

Window timing
~~~~~~~~~~~~~

A ``sample_o`` word seen in cycle c is accumulated in cycle c+1. Let n be the
number of words already in the current window when the word is accumulated.
The word ends the window when n >= 2^W - 1, with W taken from ``cfg_i`` in
cycle c+1. The latched sums, including that word, are on ``status_o`` from
cycle c+2. Otherwise n grows by one.

A change of W therefore applies from the first word accumulated after it is
seen, and the current window is not restarted. A larger W lengthens the
current window to the new size. A smaller W ends the current window with the
next word if it already holds 2^W words or more, and every later window has
the new size.

``status_o`` shows the latched pair of sub-ADC ``stat_select``. The select is
a combinational multiplexer, so a change seen in cycle t shows in cycle t. A
select of S or more (possible only in the small build) shows zero.

Loss of signal
--------------

A second statistic sums the magnitudes of all samples of the word, for every
word, over a window of its own. It feeds the loss-of-signal flag of the
sequencer. Its arithmetic, timing and threshold are specified with the
sequencer in ``control.rst``.

Reset
-----

While ``rst_ni`` is low the port register, the trim register, the statistics
accumulators, the window count and the latched sums hold zero, so
``sample_o`` and ``status_o`` are zero. The loss-of-signal sum, its window
count, the latched sum and the flag are zero as well.

Let cycle r be the first cycle in which ``rst_ni`` is high. The first edge at
which the unit leaves reset is edge r+1, so the ADC word presented in cycle r
is the first one used. A bit-exact model replaces every ADC word presented
before cycle r by a word of zeros and then applies the timing above. This
gives the following.

.. list-table::
   :header-rows: 1

   * - Cycle
     - ``sample_o``
   * - r and earlier
     - zero
   * - r+1
     - trim of an all-zero ADC word (not zero when an offset trim is set)
   * - r+2 and later
     - trim of the ADC word of two cycles before

The statistics count only words that come from the ADC. The first window
starts with the ``sample_o`` word of cycle r+2 (the ADC word of cycle r), so
the word of cycle r+1 is not counted. With a fixed W the first latched pair
is on ``status_o`` in cycle r+3+2^W, and one more every 2^W cycles after
that.

Both resets at the top level clear this unit the same way, because the unit
only sees the data-path reset, which the hardware reset also asserts.

Assertions
----------

The unit checks that its outputs are known outside reset, that the window
count restarts after every window end, and that the latched sums change only
at a window end.
