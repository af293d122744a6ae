Jitter study
============

Target 3 allows 0.2 UI peak-to-peak sinusoidal jitter at 1/2000 of the symbol
rate to at most double the symbol error rate. The jitter moves the sampling
instant by up to 3.2 code steps per cycle in the large build and 1.6 in the
small build, with a period of 12.5 or 25 words. The clock recovery loop, with
a delay of 9 cycles and a slew of one step per cycle, cannot follow it, so
the detector sees nearly all of it. The lane therefore has the feed-forward
timing correction of the timing correction document ahead of the detector.
This study finds where the correction loses, compares correction structures
and measures target 3 on the three channel models in ``dv/tests/cases``, in
both builds.

Method
------

The loop is closed in the model the way the top-level bench closes it on the
RTL. The channel model gives the ADC word of every cycle at the phase set by
the code of the cycle before, and the lane model ``dv/model/rxdsp.py`` runs
on it cycle by cycle up to the detector input. After 4 cycles of hardware
reset, the bench's register writes load the channel's FFE coefficients, swap
the banks, set the detector target and levels and enable the loop. The first
3,000 cycles are discarded. The sample streams then go to the bit-exact block
detector model (``dv/model/mlsd.py``), and its decisions are compared with the
transmitted symbols at the single alignment that gives the fewest errors.

Noise is added at the ADC input ahead of the 7-bit rounding and is stated in
ADC LSB rms. The noise of a case is the one at which the lane reaches a
symbol error rate of 1e-3 without jitter, found on a grid of levels with
2e5 symbols each, with log SER interpolated linearly in log noise. For the
structure comparison the reference is the uncorrected lane, and for the lane
as specified it is the lane with the correction on. The runs with and without
jitter carry the same symbols and the same noise samples.

The 95% interval of a ratio comes from paired batches, each of five whole
jitter periods (10,000 symbols), for the jittered and the jitter-free rate
alike. Detector errors come in events of several symbols and bunch at the
peaks of the jitter phase, so a count of symbol errors would give too narrow
an interval. A case passes when the upper end of the interval is at most 2.

The true phase is the channel model's sampling instant minus the settled
phase of the jitter-free run. It is positive when the lane samples late. The
block phase T of the correction is its negative in 1/1024 UI.

Residual of the nine-tap correction
-----------------------------------

The first-order correction y - tau (d * y) with the nine-tap Hann-windowed
differentiator d = (1, -4, 10, -29, 0, 29, -10, 4, -1) / 32 was run with
the true phase, and its output was compared with the lane's own sample at
the ideal instant, rebuilt from the same ADC noise. The difference splits
exactly into the parts below. The differentiator part is tau times the error
of d against the true slope of the equalized signal. The second-order part is
what an exact first-order correction would leave. Block phase is the hold of
one rounded T per 16-symbol block, rounding is the integer arithmetic of the
correction, and noise is the ADC noise through d. Sample rounding is the
difference between the 8-bit equalized samples at the two instants, which has
the same statistics at both and is no loss.

.. list-table:: Residual in equalized LSB rms, whole run / phase beyond 0.08 UI
   :header-rows: 1

   * - Part
     - 0.7 large
     - 0.7 small
     - 0.3 large
     - 0.3 small
   * - Differentiator
     - 1.67 / 2.25
     - 1.89 / 2.45
     - 1.74 / 2.50
     - 2.00 / 2.71
   * - Second order
     - 0.29 / 0.44
     - 0.38 / 0.54
     - 0.69 / 1.07
     - 0.84 / 1.21
   * - Block phase
     - 0.07 / 0.05
     - 0.08 / 0.06
     - 0.07 / 0.05
     - 0.08 / 0.06
   * - Rounding
     - 0.29 / 0.29
     - 0.29 / 0.29
     - 0.29 / 0.29
     - 0.29 / 0.29
   * - Noise through d
     - 0.61 / 0.83
     - 0.72 / 0.94
     - 0.62 / 0.85
     - 0.69 / 0.91
   * - Sample rounding
     - 1.77 / 1.81
     - 1.78 / 1.82
     - 0.72 / 0.74
     - 0.72 / 0.74
   * - Without correction
     - 4.80 / 6.32
     - 5.37 / 6.87
     - 2.83 / 3.81
     - 3.12 / 4.06
   * - Equalized noise
     - 5.38
     - 5.59
     - 6.48
     - 6.55

The differentiator causes most of the loss. On the 0.7 channel it leaves
2.6 to 2.9 LSB rms at the late phase peaks (2.64 large, 2.86 small), against
0.4 to 0.5 for the second-order term, and the rounding is the 0.29 of the
final rounding to whole samples. The same correction with the true slope of
the equalized signal in place of d * y gives ratios of 0.81 (large) and 0.84
(small), so a correct slope would meet the target.

The slope is lost because the equalized signal is not band-limited. The FFE
forces the pulse to the two-tap target at the sampling instants, but between
them the pulse keeps the steep flanks of its pre-cursor taps, and the slope
at a sampling instant depends on symbols that a symbol-spaced filter can only
recover by inverting the target 1 + h1 D. For a post-cursor of 0.75 that
inverse decays slowly, and sampling late pushes the post-cursor further
toward the main cursor.

Correction structures
---------------------

Each structure was run on the same recorded streams with the true phase, and
the named ones also with a floating-point model of the block estimate (the
21-block window of block vote sums times the gain 136, as specified, before
the rounding of T).

``nine`` is the correction above and ``nine exact`` its integer form.
``nine second`` adds the second-order term tau^2 / 2 (d2 * y) with the
nine-tap central difference d2 for the second derivative. ``designed`` and
``designed second`` are first- and second-order corrections whose nine-tap
filters were fitted by least squares to the equalized responses of the three
channels at phases of plus and minus 0.06, 0.085 and 0.1 UI, with the ADC
noise of each channel near its 1e-3 point. The fit minimises the largest
residual on the 0.7 channel while the 0.3 and 0.5 channels stay within 0.44
and 0.38 of their noise rms. ``designed second 0.7`` is fitted to the 0.7
channel alone. ``linear bound`` is the best linear correction from 17
samples, fitted separately in 23 phase bins on one half of the jittered
run and applied to the other half. It bounds every correction that is linear
in the samples, of any order and any taps, and is optimistic because it is
fitted to the channel and the phase it is scored on.

.. list-table:: Ratio (95% interval), true phase
   :header-rows: 1

   * - Structure
     - 0.3 large
     - 0.3 small
     - 0.7 large
     - 0.7 small
   * - None
     - 2.87 (2.75 to 3.00)
     - 3.36 (3.22 to 3.50)
     - 18.02 (16.51 to 19.53)
     - 20.20 (18.84 to 21.55)
   * - ``nine exact``
     - 1.36 (1.31 to 1.41)
     - 1.45 (1.40 to 1.50)
     - 3.11 (2.83 to 3.39)
     - 3.34 (3.12 to 3.57)
   * - ``nine``
     - 1.36 (1.31 to 1.41)
     - 1.45 (1.40 to 1.50)
     - 3.11 (2.83 to 3.39)
     - 3.33 (3.10 to 3.56)
   * - ``nine second``
     - 1.42 (1.37 to 1.48)
     - 1.55 (1.49 to 1.60)
     - 3.07 (2.79 to 3.35)
     - 3.34 (3.11 to 3.56)
   * - ``designed``
     - 1.51 (1.46 to 1.57)
     - 1.64 (1.59 to 1.70)
     - 2.87 (2.61 to 3.13)
     - 3.09 (2.89 to 3.29)
   * - ``designed second``
     - 1.53 (1.47 to 1.59)
     - 1.67 (1.61 to 1.73)
     - 2.70 (2.46 to 2.94)
     - 2.93 (2.73 to 3.13)
   * - ``designed second 0.7``
     - 2.61 (2.48 to 2.74)
     - 3.19 (3.05 to 3.34)
     - 2.46 (2.24 to 2.68)
     - 2.70 (2.52 to 2.89)
   * - ``linear bound``
     - 1.08 (1.05 to 1.12)
     - 1.12 (1.09 to 1.15)
     - 2.11 (1.91 to 2.31)
     - 2.30 (2.13 to 2.46)
   * - True slope
     - 0.92 (0.89 to 0.94)
     - 0.91 (0.89 to 0.94)
     - 0.81 (0.74 to 0.88)
     - 0.84 (0.79 to 0.90)

.. list-table:: Ratio (95% interval), float model of the estimate at gain 136
   :header-rows: 1

   * - Structure
     - 0.3 large
     - 0.3 small
     - 0.7 large
     - 0.7 small
   * - ``nine``
     - 1.19 (1.15 to 1.23)
     - 1.24 (1.20 to 1.28)
     - 3.16 (2.87 to 3.45)
     - 3.80 (3.53 to 4.07)
   * - ``designed``
     - 1.26 (1.21 to 1.30)
     - 1.33 (1.29 to 1.37)
     - 2.92 (2.66 to 3.18)
     - 3.50 (3.25 to 3.74)
   * - ``designed second``
     - 1.29 (1.24 to 1.34)
     - 1.34 (1.29 to 1.39)
     - 2.87 (2.61 to 3.13)
     - 3.34 (3.11 to 3.57)

The 0.7 rows were run with 3e6 symbols and the 0.3 rows with 2e6 symbols.
Phase lock held in every measured cycle of every run. With the estimate the
reference is the jitter-free lane with the same estimated correction. The
run of the 0.5 channel was stopped before it finished, to free the cores for
the runs of the lane as specified, so its rows are missing. In the fit's own
measure the 0.5 channel keeps the most margin of the three (0.38 of its
noise for ``designed`` against 0.44 for the 0.3 channel).

No structure meets the target on the 0.7 channel, in either build, even with
the true phase. The linear bound, at 2.11 (large) and 2.30 (small), shows
that no correction that is linear in the samples can, whatever its order or
taps, because the upper end of its interval is above 2 in both builds. The second-order term of the nine-tap correction gains
nothing, because the differentiator, not the second-order term, causes the
loss. A fit to the 0.7 channel alone gains most on that channel but fails
the 0.3 channel. A slope rebuilt from the slicer decisions and the channel's
own equalized response (row ``decided`` of the script) was tried in a one-off
run on the 0.7 channel in the large build (3.4e6 symbols, true phase) and
gave 3.48 against 3.03 for the nine-tap correction on the same streams,
because a wrong slicer decision spreads a large error over its neighbours.

Choice
------

Since no structure meets the bound on the 0.7 channel, the cheapest one that
improves that channel while the 0.3 and 0.5 channels keep a wide margin is
taken. That is ``designed``, the first-order correction with the fitted
nine-tap filter. It has the cost of the nine-tap correction, one constant
filter and one product per sample, and lowers the 0.7 ratio with the
estimate from 3.16 to 2.92 (large) and from 3.80 to 3.50 (small). The
second-order correction lowers it only to 2.87 and 3.34, which is inside the
intervals of the first-order one, for a second filter and a second product
per sample. The 0.3 channel rises from 1.19 to 1.26 (large) and from 1.24 to
1.33 (small).

The filter taps of the timing correction document, (2, -5, 10, -28, -2, 33,
-15, 7, -2) / 32 for y(k-4) to y(k+4), are the fitted taps rounded to 1/32
and adjusted by one step so that they add up to zero. In the fit's own
measure they leave 0.443, 0.375 and 0.491 of the noise on the 0.3, 0.5 and
0.7 channels, against 0.44, 0.38 and 0.491 for the unrounded taps and 0.36,
0.32 and 0.54 for the nine-tap differentiator. The tables above were run
with the unrounded taps (``designed``), and the row ``chosen`` of the
command below runs the rounded ones.

Gain
----

The gain that fits the float estimate to the true block phase by least
squares was measured on 6e5 symbols per case at 4.3, 3.0 and 1.22 LSB rms
on the 0.3, 0.5 and 0.7 channels.

.. list-table:: Fitted gain and estimate error
   :header-rows: 1

   * - Channel
     - Build
     - Fitted gain
     - Error at 136 (UI rms)
     - Error at the fit (UI rms)
   * - 0.3
     - large
     - 164.6
     - 0.0173
     - 0.0130
   * - 0.5
     - large
     - 138.7
     - 0.0116
     - 0.0116
   * - 0.7
     - large
     - 131.3
     - 0.0120
     - 0.0118
   * - 0.3
     - small
     - 169.9
     - 0.0203
     - 0.0141
   * - 0.5
     - small
     - 147.0
     - 0.0143
     - 0.0131
   * - 0.7
     - small
     - 145.1
     - 0.0166
     - 0.0159

The fits of the 0.5 and 0.7 channels lie on both sides of the reset value of
136, and there the error changes by less than 10%. The 0.3 channel would take
a higher gain, but it has the widest margin. The reset value stays 136.

Lane as specified
-----------------

The bit-exact lane model with the correction of the timing correction
document (the fitted slope filter, the 21-block window in both builds) and
``TC_CFG`` at reset (``ENABLE`` 1, ``GAIN`` 136) gives the ratios below.
``Bypassed`` is the ratio of the same runs with the unit bypassed, against
the bypassed lane without jitter. Phase lock held in every measured cycle of
every run.

.. list-table:: Lane as specified, reset settings
   :header-rows: 1

   * - Channel
     - Build
     - Noise (LSB rms)
     - SER without jitter
     - SER with jitter
     - Ratio (95% interval)
     - Bypassed
     - Result
   * - 0.3
     - large
     - 4.27
     - 1.06e-03
     - 1.34e-03
     - 1.27 (1.21 to 1.33)
     - 2.82
     - Pass
   * - 0.5
     - large
     - 2.97
     - 9.45e-04
     - 1.31e-03
     - 1.38 (1.27 to 1.50)
     - 4.82
     - Pass
   * - 0.7
     - large
     - 1.20
     - 7.53e-04
     - 2.14e-03
     - 2.84 (2.45 to 3.22)
     - 18.31
     - Fail
   * - 0.3
     - small
     - 4.32
     - 1.17e-03
     - 1.53e-03
     - 1.30 (1.24 to 1.36)
     - 3.44
     - Pass
   * - 0.5
     - small
     - 2.99
     - 1.01e-03
     - 1.44e-03
     - 1.43 (1.30 to 1.56)
     - 6.88
     - Pass
   * - 0.7
     - small
     - 1.25
     - 1.14e-03
     - 4.12e-03
     - 3.60 (3.23 to 3.97)
     - 20.25
     - Fail

The 0.7 rows were run with 1.5e6 symbols and the others with 1e6 symbols.
The lane misses target 3 on the 0.7 channel in both builds, at 2.84 (large)
and 3.60 (small), against 3.15 and 3.83 for the lane with the earlier
correction. No linear correction can close the gap. The linear bound with
the true phase is 2.11 (large) and 2.30 (small), and the estimate adds up to
0.2 (large) and about 0.4 (small) to each structure on this channel. Meeting the
target needs a correction that is not linear in the samples and does not
suffer from slicer errors, or less jitter at the detector.

Running the study
-----------------

The tables come from the commands below, run from the repository root. Each
writes its results as JSON under ``build/studies`` and prints one line per
structure.

.. code-block:: sh

   python -m dv.studies.jitter_study structures --ratios 0.7 --builds large small \
       --symbols 3000000 --split --estimate nine designed designed_second --jobs 2
   python -m dv.studies.jitter_study structures --ratios 0.3 --builds large small \
       --symbols 2000000 --split --estimate nine designed designed_second --jobs 1
   python -m dv.studies.jitter_study gain --symbols 600000 --jobs 1
   python -m dv.studies.jitter_study design
   python -m dv.studies.jitter_study built --ratios 0.7 --builds large --symbols 1500000 --jobs 1
   python -m dv.studies.jitter_study built --ratios 0.7 --builds small --symbols 1500000 --jobs 1
   python -m dv.studies.jitter_study built --ratios 0.3 0.5 --builds large small \
       --symbols 1000000 --jobs 1

The 0.3 and 0.7 runs were made before the rows ``chosen``, ``chosen_exact``
and ``decided`` were added to the script, so their tables lack them. The
``built`` command exits with status 1 when the lane misses the target in any
case run.
