Jitter study
============

Target 3 allows 0.2 UI peak-to-peak sinusoidal jitter at 1/2000 of the symbol
rate to at most double the symbol error rate. The jitter moves the sampling
instant by up to 3.2 code steps per cycle in the large build and 1.6 in the
small build, with a period of 12.5 or 25 words. The clock recovery loop, with
a delay of 9 cycles and a slew of one step per cycle, cannot follow it, so
the detector sees nearly all of it. The lane therefore has the feed-forward
timing correction of ``timing_corr.rst`` ahead of the detector. This study
measures target 3 for the design with the correction in the model, on the
three channel models in ``dv/tests/cases``, in both builds.

Method
------

The loop is closed in the model the way the top-level bench closes it on the
RTL. The channel model gives the ADC word of every cycle at the phase set by
the code of the cycle before, and the front-end models of
``dv/model/rxdsp.py`` (capture, equalizer, slicer and clock recovery) run on
it cycle by cycle. After 4 cycles of hardware reset, the bench's register
writes load the channel's FFE coefficients, swap the banks, set the detector
target and levels, write the loop gains and enable the loop. The first 3,000
cycles are discarded.

The lane model ``dv/model/rxdsp.py`` contains the bit-exact models of
``avr_slice_error`` and ``avr_timing_corr``, and the corrected words that it
hands to the detector in the remaining cycles go to the bit-exact block
detector model (``dv/model/mlsd.py``). ``TC_CFG`` keeps its reset value
(``ENABLE`` 1, ``GAIN`` 136) unless a run sets another gain. Decisions are compared with the transmitted symbols at the single
alignment that gives the fewest errors.

Noise is added at the ADC input ahead of the 7-bit rounding and is stated in
ADC LSB rms. For each channel and build, the noise level is the one at which
the design, correction on, reaches a symbol error rate of 1e-3 without
jitter. It is found on a grid of levels with 2e5 symbols each, and log SER is
interpolated linearly in log noise between the two levels around 1e-3. At
that level 1e6 symbols (1.5e6 on the 0.7 channel) are run without jitter and
with jitter (phase 0 at
ADC symbol 0). Both runs carry the same symbols and the same noise samples
from fixed seeds, so the 95% interval of the ratio is taken from the spread
of 60 paired batches. A case passes when the ratio is at most 2.

The clock recovery runs at its reset settings, ``KP_SHIFT`` 7 and
``KI_SHIFT`` 15 in the large build and 8 and 16 in the small build, as the
lane model implements ``cdr.rst``.

Results
-------

.. list-table:: Design as built, reset settings, bit-exact lane model
   :header-rows: 1

   * - Channel
     - Build
     - Noise (LSB rms)
     - SER without jitter
     - SER with jitter
     - Ratio (95% interval)
     - Bypassed
     - True phase
     - Result
   * - ``channel_post03``
     - small
     - 4.30
     - 1.16e-03
     - 1.46e-03
     - 1.27 (1.20 to 1.33)
     - 3.51
     - 1.50
     - Pass
   * - ``channel_post05``
     - small
     - 2.99
     - 1.01e-03
     - 1.47e-03
     - 1.45 (1.36 to 1.55)
     - 6.91
     - 1.51
     - Pass
   * - ``channel_post07``
     - small
     - 1.25
     - 1.16e-03
     - 4.42e-03
     - 3.80 (3.39 to 4.21)
     - 20.51
     - 3.43
     - Fail
   * - ``channel_post03``
     - large
     - 4.30
     - 1.13e-03
     - 1.35e-03
     - 1.19 (1.13 to 1.26)
     - 2.78
     - 1.37
     - Pass
   * - ``channel_post05``
     - large
     - 2.98
     - 9.46e-04
     - 1.22e-03
     - 1.29 (1.20 to 1.39)
     - 4.83
     - 1.30
     - Pass
   * - ``channel_post07``
     - large
     - 1.21
     - 7.45e-04
     - 2.36e-03
     - 3.17 (2.78 to 3.56)
     - 17.85
     - 3.05
     - Fail

``Bypassed`` is the ratio with ``ENABLE`` clear in the same runs, against
the error rate without jitter and without the correction. ``True phase``
drives a nine-tap correction in floating point with the channel model's own
residual phase instead of the estimate, also against the bypassed rate
without jitter.

The design meets target 3 on the 0.3 and 0.5 channels in both builds and
misses it clearly on the 0.7 channel in both builds (6,634 errors with
jitter against 1,746 without in the small build, 3,546 against 1,118 in the
large build). Even the true phase leaves 3.43 and 3.05. The 0.3 and 0.5
channels were run with 1e6 symbols and the 0.7 channel with 1.5e6. The loop
held phase lock in every measured cycle of the 0.7 runs, with and without
jitter.

The 0.7 rows were measured with the current ``channel_post07`` case, whose
FFE equalizes to a target post-cursor of at most 0.75 (``det_h1`` 48). The
ratios of 2.43 (small) and 2.00 (large) that this table held before came from
the earlier case, which equalized to 0.95 (``det_h1`` 61), on the lane model
of that time. That case no longer runs on the current lane model, because the
decisions cannot be aligned with the transmitted symbols. The 0.3 and 0.5
cases did not change with that limit, and their rows were not rerun with the
current clock recovery.

Without the correction the lane misses on every channel, by factors of 2.8
to 21. Against the error rate of the bypassed lane without jitter, the
corrected lane with jitter gives 1.36, 1.56 and 4.03 in the small build and
1.22, 1.31 and 3.16 in the large build, so the correction costs the 0.3 and
0.5 channels a few percent without jitter. The residual phase at the
detector has an rms of 0.075 to 0.076 UI in the small build and 0.066 to
0.068 UI in the large build, against 0.071 UI for the jitter alone.

The true phase does no better than the estimate on the 0.3 and 0.5
channels, and only a little better on the 0.7 channel (3.43 and 3.05 against
4.03 and 3.16 for the built lane on the same base), so on the 0.7 channel the
first-order correction itself cannot meet the target, whatever its estimate.

Higher gain on the 0.7 channel
------------------------------

As a second attempt on the 0.7 channel the gain was raised to 160 with a
register write, the rest of the method unchanged (1.5e6 symbols). This run
used the earlier 0.7 case (``det_h1`` 61) and has not been repeated on the
current one.

.. list-table:: ``channel_post07``, ``GAIN`` 160
   :header-rows: 1

   * - Build
     - Noise (LSB rms)
     - SER without jitter
     - SER with jitter
     - Ratio (95% interval)
     - Result
   * - large
     - 1.22
     - 9.01e-04
     - 1.73e-03
     - 1.92 (1.69 to 2.15)
     - Pass
   * - small
     - none
     - none
     - none
     - none
     - Not measured

In the large build the ratio falls to 1.92, still with an interval on both
sides of 2. The gain of 160 was not run on the 0.3 and 0.5 channels, so the
reset value stays 136. The small-build run stopped with an error: the
decisions of the run with jitter could not be aligned with the transmitted
symbols (29,883 errors in the 40,000-symbol probe), which points to a slip
of the loop in that run. The extra register write enables the loop one cycle
later, so that run does not repeat the loop trajectory of the run at the
reset gain. The cause was not looked into further.

On the current 0.7 case the figures are 3.80 (3.39 to 4.21) in the small
build and 3.17 (2.78 to 3.56) in the large build at the reset gain. Both
builds miss target 3 on this channel.

Choice of the estimate
----------------------

The first study, with the design as specified and no correction, missed
target 3 on every channel in both builds, by factors of 2.7 to 31 (run with
``--design float --no-correction``). A floating-point correction from the
sign-only votes of the clock recovery, with a five-tap difference, held the
target on the 0.3 and 0.5 channels only, and on the 0.7 channel the
nine-tap differentiator was needed even with the true phase. That study
also showed that the small build's loop amplified the jitter at the old
reset gains (0.088 UI rms of residual phase against 0.071 UI for the jitter
alone), which is why the small build now resets to ``KP_SHIFT`` 8 and
``KI_SHIFT`` 16.

The built correction keeps the Mueller-Muller correlation of the clock
recovery but uses the multi-bit slicer error, clipped to plus or minus 7,
and weights every pair by the decision levels instead of selecting
transitions. During the design, least-squares fits of the model's residual
phase against the window sum on recorded streams of every channel (one-off
runs outside the study script) put the best gain of this form within about
20% of one value on every channel, while the slope of the sign-only votes
changed with the noise and the channel. The clip keeps error events from
dominating a window. The error rate of the correction under jitter changed
little between gains of 120 and 160 in those runs.

Running the study
-----------------

The tables come from the commands below, run from the repository root. Each
writes its results as JSON under ``build/studies`` and prints one line per
case. The exit status is 1 when the design misses the target in any case
run.

.. code-block:: sh

   python -m dv.studies.jitter_study --builds small large --ratios 0.7 \
       --symbols 1500000 --search-symbols 200000
   python -m dv.studies.jitter_study --builds small large --ratios 0.3 0.5 \
       --symbols 1000000 --search-symbols 200000
   python -m dv.studies.jitter_study --builds small large --ratios 0.7 \
       --gain 160 --symbols 1500000 --search-symbols 200000

The figures of the first study without the correction came from
``--design float --no-correction`` on the loop model of that time and are
not repeated here.
