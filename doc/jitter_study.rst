Jitter study
============

Target 3 allows 0.2 UI peak-to-peak sinusoidal jitter at 1/2000 of the symbol
rate to at most double the symbol error rate. The jitter moves the sampling
instant by up to 3.2 code steps per cycle in the large build and 1.6 in the
small build, with a period of 12.5 or 25 words. The clock recovery loop, with
a delay of 9 cycles and a slew of one step per cycle, cannot follow it, so the
detector sees nearly all of it. This study measures the effect in the model on
the three channel models in ``dv/tests/cases``, first for the design as
specified and then with the feed-forward timing correction of the plan,
modelled in floating point.

Method
------

The loop is closed in the model the way the top-level bench closes it on the
RTL. The channel model gives the ADC word of every cycle at the phase set by
the code of the cycle before, and the front-end models of ``dv/model/rxdsp.py``
(capture, equalizer, slicer and clock recovery) run on it cycle by cycle.
After 4 cycles of hardware reset, the bench's register writes load the
channel's FFE coefficients, swap the banks, set the detector target and levels
and enable the loop with the reset gains (``KP_SHIFT`` 6, ``KI_SHIFT`` 14).
The first 3,000 cycles are discarded. In every run the loop reports lock in
every later cycle, with and without jitter.

The equalized samples of the remaining cycles go to the bit-exact block
detector model (``dv/model/mlsd.py``) and to the floating-point Viterbi
detector (``dv/model/viterbi.py``) with the exact expected values of the same
target. Decisions are compared with the transmitted symbols at the single
alignment that gives the fewest errors.

Noise is added at the ADC input ahead of the 7-bit rounding and is stated in
ADC LSB rms. For each channel and build, the noise level is the one at which
the bit-exact detector reaches a symbol error rate of 1e-3 without jitter. It
is found on a grid of levels with 4e5 symbols each, and log SER is
interpolated linearly in log noise between the two levels around 1e-3. At that
level 3e6 symbols are run without jitter and with jitter (phase 0 at ADC
symbol 0). Both runs carry the same symbols and the same noise samples from
fixed seeds, so the 95% interval of the ratio is taken from the spread of 60
paired batches. A case passes when the ratio is at most 2.

Design as specified
-------------------

.. list-table:: Bit-exact block detector, reset loop gains, 3e6 symbols
   :header-rows: 1

   * - Channel
     - Build
     - Noise (LSB rms)
     - SER without jitter
     - SER with jitter
     - Ratio (95% interval)
     - Result
   * - ``channel_post03``
     - small
     - 4.31
     - 1.14e-3
     - 5.66e-3
     - 4.98 (4.82 to 5.14)
     - Fail
   * - ``channel_post05``
     - small
     - 3.00
     - 1.10e-3
     - 1.10e-2
     - 10.08 (9.55 to 10.61)
     - Fail
   * - ``channel_post07``
     - small
     - 1.23
     - 1.09e-3
     - 3.39e-2
     - 30.96 (28.39 to 33.53)
     - Fail
   * - ``channel_post03``
     - large
     - 4.27
     - 1.02e-3
     - 2.73e-3
     - 2.67 (2.57 to 2.78)
     - Fail
   * - ``channel_post05``
     - large
     - 2.99
     - 1.04e-3
     - 4.22e-3
     - 4.06 (3.85 to 4.28)
     - Fail
   * - ``channel_post07``
     - large
     - 1.21
     - 9.28e-4
     - 1.22e-2
     - 13.16 (11.97 to 14.35)
     - Fail

The design misses target 3 on every channel in both builds. The
floating-point Viterbi detector gives nearly the same ratios on the 0.3 and
0.5 channels (5.01 and 9.90 small, 2.66 and 3.97 large). On the 0.7 channel
its error rate without jitter is lower at the same noise (6.6e-4 small, 5.0e-4
large), and its ratios are 49.5 and 22.8.

The small build does worse because its loop amplifies the jitter at the reset
gains. The residual phase at the detector, taken as the sampling instant
against its mean, has an rms of 0.088 UI in the small build (about 0.32 UI
peak to peak) and 0.063 UI in the large build, against 0.071 UI for the jitter
alone. With ``KP_SHIFT`` 8 and ``KI_SHIFT`` 16 the small build's residual
falls to 0.075 UI and its ratios to 3.46, 6.52 and 22.05 (2e6 symbols), which
still miss the target.

Feed-forward timing correction
------------------------------

The correction follows the plan. The Mueller-Muller vote of every symbol pair
is formed from the slicer decisions and error signs by the rule in
``cdr.rst``. Votes are summed per 16-symbol detector block. The residual
phase of a block is the vote sum over the block and the blocks within one word
on either side (11 blocks in the small build and 21 in the large build) times
a fixed gain, which takes one word of look-ahead. Each equalized sample y is
corrected to y - tau (d * y), where tau is the phase of its block in UI and d
the five-tap central difference (1, -8, 0, 8, -1) / 12. The corrected samples
are rounded to integers for the bit-exact detector.

The gain is the inverse of the slope of the mean vote per pair against a
static phase error. It is measured with the loop open at the settled phase and
at the operating noise, and comes to -3.3, -3.9 and -4.0 votes per pair per UI
on the three channels. The votes carry only the error sign, so the slope
depends on the noise, and hardware would need the gain as a register setting.

For the design with the correction, target 3 compares its own error rates
without and with jitter at the noise level of the table above. The table also
gives the rate with jitter against the uncorrected rate without jitter, and
the ratio when the correction is driven by the true residual phase of the
channel model instead of the estimate, which shows what the first-order
correction with this filter can reach.

.. list-table:: Bit-exact block detector with the correction, 3e6 symbols
   :header-rows: 1

   * - Channel
     - Build
     - SER without jitter
     - SER with jitter
     - Ratio (95% interval)
     - Against uncorrected
     - True phase
     - Result
   * - ``channel_post03``
     - small
     - 1.33e-3
     - 1.78e-3
     - 1.34 (1.30 to 1.38)
     - 1.56
     - 1.29
     - Pass
   * - ``channel_post05``
     - small
     - 1.20e-3
     - 2.39e-3
     - 1.98 (1.90 to 2.07)
     - 2.18
     - 1.55
     - Pass
   * - ``channel_post07``
     - small
     - 1.23e-3
     - 1.11e-2
     - 9.02 (8.34 to 9.70)
     - 10.12
     - 3.20
     - Fail
   * - ``channel_post03``
     - large
     - 1.12e-3
     - 1.25e-3
     - 1.12 (1.09 to 1.15)
     - 1.22
     - 1.12
     - Pass
   * - ``channel_post05``
     - large
     - 1.10e-3
     - 1.40e-3
     - 1.27 (1.21 to 1.32)
     - 1.34
     - 1.23
     - Pass
   * - ``channel_post07``
     - large
     - 9.46e-4
     - 2.69e-3
     - 2.85 (2.57 to 3.13)
     - 2.90
     - 2.40
     - Fail

The correction meets target 3 on the 0.3 and 0.5 channels in both builds. The
0.5 channel in the small build is at the limit, and against the uncorrected
rate it misses, because the noise of the estimate raises the error rate
without jitter by 2% to 17%. The rms error of the estimate is 0.033, 0.032 and
0.049 UI on the three channels in the small build and 0.021, 0.018 and
0.018 UI in the large build. The floating-point detector gives 1.38, 1.97 and
13.33 in the small build and 1.12, 1.29 and 4.19 in the large build.

The 0.7 channel misses even with the true phase, so on this channel the
first-order correction with the five-tap difference leaves too much of the
timing error. A nine-tap differentiator (the ideal taps (-1)^(k+1) / k for k
up to 4, shaped by a Hann window) and lower loop gains were tried on it with
2e6 symbols.

.. list-table:: Correction variants on ``channel_post07``, bit-exact detector, 2e6 symbols
   :header-rows: 1

   * - Build
     - Loop gains
     - Derivative
     - Ratio without correction
     - Ratio with correction (95% interval)
     - True phase
     - Result
   * - large
     - reset
     - nine-tap
     - 12.89
     - 1.98 (1.77 to 2.19)
     - 1.56
     - Pass
   * - small
     - reset
     - nine-tap
     - 31.81
     - 5.87 (5.25 to 6.49)
     - 1.93
     - Fail
   * - small
     - 8 and 16
     - five-tap
     - 22.05
     - 4.63 (4.20 to 5.07)
     - 3.23
     - Fail
   * - small
     - 8 and 16
     - nine-tap
     - 22.05
     - 2.84 (2.56 to 3.11)
     - 1.96
     - Fail

With the nine-tap filter the large build reaches the limit on the 0.7 channel,
with an interval on both sides of 2, and the floating-point detector still
gives 2.69. The small build misses on this channel in every variant. With the
true phase it reaches 1.93 and 1.96, so the phase estimate over 11 blocks is
what limits it. The lower gains also help the 0.3 and 0.5 channels of the
small build (1.20 and 1.51 with the correction).

Conclusion
----------

The design as specified misses target 3 on all three channels in both builds
by factors of 2.7 to 31, so the feed-forward correction is needed. Modelled in
floating point with the five-tap difference, it holds the target on the 0.3
and 0.5 channels and misses on the 0.7 channel. On that channel a longer
derivative filter brings the large build to the limit, and the small build
needs a less noisy phase estimate as well. The reset loop gains amplify the
jitter in the small build.

Running the study
-----------------

The tables come from the commands below, run from the repository root. Each
writes its results as JSON under ``build/studies`` and prints one line per
case. The exit status is 1 when the design without the correction misses the
target in any case run.

.. code-block:: sh

   python -m dv.studies.jitter_study --builds small large --jobs 3
   python -m dv.studies.jitter_study --builds small large --ratios 0.7 \
       --derivative nine --symbols 2000000
   python -m dv.studies.jitter_study --builds small --gains 8 16 \
       --symbols 2000000
   python -m dv.studies.jitter_study --builds small --ratios 0.7 --gains 8 16 \
       --derivative nine --symbols 2000000
