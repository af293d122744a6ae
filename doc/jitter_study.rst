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

These figures hold for the channel's own coefficients in manual mode. In
automatic mode the lane adapts on the 0.7 channel to a sampling phase about
0.45 UI early, and the RTL gives 1.50 (large) and 2.50 (small) there
(``top:timing_target3_auto_post07_long``, ``verification.rst``).

Decision-directed slope
-----------------------

The lane as specified misses target 3 on the 0.7 channel because its slope
is linear in the samples. The timing correction therefore forms the slope
from the slicer decisions, with slope taps g(m) that ``avr_adapt`` adapts:

.. code-block:: none

   s(k)  = sum over m = 0 to M-1 of g(m) a(k + R - m)
   y'(k) = y(k) + c(k),  c(k) close to T s(k) / 4096

M is ``SlopeTaps`` and R is ``SlopeLead``, so tap R weighs the symbol's own
decision and tap m < R the decision R - m symbols after it. g is a signed
8-bit number in units of 1/4 sample per UI per unit level. The study
chooses M and R, the start values of the taps, their step exponent and the
phase threshold of their votes. The design rule is the smallest span whose
upper bound is at most 2 on all three channels in both builds with the
estimate and the adapted taps.

Runs
~~~~

The runs are those of the method above, with the channel's own equalizer
and detector settings, 3e6 symbols per case, and the noise of the target 3
runs of the lane (4.263, 2.985 and 1.216 LSB rms on the 0.3, 0.5 and 0.7
channels in the large build, 4.303, 2.996 and 1.237 in the small build).
Neither the loop nor the estimate sees the correction, so every correction
is applied to the recorded streams of the same two runs. The correction is
that of the timing correction model (``dv/model/timing_corr.py``), with the
phase P held to a quarter of a UI, Q = round(P g(m), 16) per block and tap,
and c = round(sum of a Q, 8). The tables were run with a copy of the same
arithmetic in the script, and a rerun of (c) and (d) on the 0.7 channel in
the large build with the model's functions gave the same figures. Four
cases are run in turn.

(a) True phase and true decisions. P is the block mean of the true phase,
and the levels are the transmitted symbols. The taps are fitted per channel
and build by least squares, so that the corrected jittered sample comes
closest to the lane's own sample at the ideal instant, which is rebuilt with
the same noise, and are rounded to integers.

(b) The same with the slicer's decisions.

(c) The same with the lane's estimate, P = G W of the 21-block window at the
reset gain of 136. The window of every block is rebuilt from the lane's
slicer errors and decisions, and the lane's own corrected words follow from
it exactly.

(d) The slicer's decisions and the estimate, with the taps adapted from the
start values by the rule of the adaptation document. In every period of 32
words the 16 symbols of block j of the word 5 + j words into the period
vote, each for tap m with sign(e') sign(T) sgn(a(k + R - m)), where e' is
the slicer error plus the correction. A symbol counts only when the
magnitude of T of its block is at least the threshold. A tap whose counted
decisions are not at least a quarter of each sign holds. Otherwise the vote
sum, scaled by 2^-s, moves the tap against it through a 16-bit fraction.
The new taps apply from the next period, a little later than in the unit.

Column Start held is (c) with the start values held, and column Nine-tap
is the lane as specified, on the same symbols. The reference of every ratio
is the same correction in the run without jitter, with that run's own phase,
decisions and adapted taps.

Span and taps
~~~~~~~~~~~~~

For each span the leads within two of the middle were fitted, and the lead
whose largest residual at the jitter peaks (true phase beyond 0.08 UI),
relative to the smallest residual of the case over every span and lead, is
smallest was taken. That gives a lead of 1, 2, 4, 5 and 5 for spans of 3, 5,
7, 9 and 13 taps. The fitted slope reaches four symbols ahead of the symbol,
because the pre-cursor taps of the equalizer give the equalized pulse steep
flanks, and on the 0.7 channel the taps for a(k+3) and a(k+4) are still 25
and -14. Seven taps with a lead of 4 reach the residual of the longest span
to within 1.2 % on every channel, while five taps leave up to 31 % more on
the 0.7 channel.

.. list-table:: Fitted taps, 7 taps with a lead of 4, tap 0 weighs a(k+4)
   :header-rows: 1

   * - Channel
     - Build
     - g(0) to g(6)
   * - 0.3
     - large
     - -0.0, -0.0, -3.0, 47.0, 13.3, -49.3, -9.2
   * - 0.5
     - large
     - -1.0, 3.1, -13.7, 68.3, 18.3, -58.9, -18.2
   * - 0.7
     - large
     - -13.7, 25.1, -42.5, 71.0, 40.1, -70.3, -15.6
   * - 0.3
     - small
     - -0.0, -0.0, -2.9, 46.1, 14.3, -49.4, -9.4
   * - 0.5
     - small
     - -1.0, 3.1, -13.6, 67.8, 18.8, -58.8, -18.4
   * - 0.7
     - small
     - -13.6, 24.9, -42.1, 70.5, 40.4, -70.0, -15.9

Over every span and lead the fitted taps lie between -70.4 and 71.0, so the
signed 8-bit taps have a margin of 1.8. The start values, -5, 9, -20, 62,
24, -59 and -14, are the mean of the six rounded fits.

Target 3 with seven taps
~~~~~~~~~~~~~~~~~~~~~~~~

The adapted taps ran with a step exponent of 5 and a threshold of 64, from
the start values.

.. list-table:: Ratio (95% interval), 7 taps with a lead of 4
   :header-rows: 1

   * - Channel
     - Build
     - Nine-tap
     - (a) True
     - (b) Slicer
     - (c) Estimate
     - Start held
     - (d) Adapted
   * - 0.3
     - large
     - 1.26 (1.23 to 1.30)
     - 1.18 (1.15 to 1.21)
     - 1.17 (1.14 to 1.20)
     - 1.25 (1.22 to 1.29)
     - 1.23 (1.19 to 1.26)
     - 1.18 (1.14 to 1.21)
   * - 0.5
     - large
     - 1.38 (1.31 to 1.44)
     - 1.16 (1.12 to 1.20)
     - 1.30 (1.25 to 1.36)
     - 1.32 (1.27 to 1.37)
     - 1.34 (1.28 to 1.40)
     - 1.33 (1.27 to 1.39)
   * - 0.7
     - large
     - 2.84 (2.60 to 3.09)
     - 1.20 (1.11 to 1.30)
     - 3.46 (3.18 to 3.73)
     - 3.38 (3.12 to 3.64)
     - 3.78 (3.47 to 4.10)
     - 3.47 (3.19 to 3.76)
   * - 0.3
     - small
     - 1.33 (1.29 to 1.37)
     - 1.25 (1.21 to 1.28)
     - 1.22 (1.19 to 1.25)
     - 1.36 (1.32 to 1.40)
     - 1.30 (1.27 to 1.34)
     - 1.25 (1.22 to 1.28)
   * - 0.5
     - small
     - 1.45 (1.38 to 1.51)
     - 1.20 (1.15 to 1.24)
     - 1.42 (1.36 to 1.48)
     - 1.42 (1.36 to 1.49)
     - 1.47 (1.40 to 1.53)
     - 1.43 (1.37 to 1.50)
   * - 0.7
     - small
     - 3.69 (3.40 to 3.98)
     - 1.24 (1.15 to 1.32)
     - 4.39 (4.03 to 4.74)
     - 4.39 (4.05 to 4.73)
     - 5.17 (4.77 to 5.57)
     - 4.47 (4.11 to 4.82)

Phase lock held in every measured cycle of every run. The jitter-free error
rates lie between 7.6e-4 and 1.14e-3 in every column. With the true phase
and the true decisions the 0.7 channel reaches 1.20 and 1.24, well inside
the target. With the slicer's decisions it rises to 3.46 and 4.39, above
the nine-tap correction of the lane as specified on the same symbols, and
neither the estimate nor the adaptation changes that much. On the 0.3 and
0.5 channels every column passes with a wide margin.

At the end of the jittered runs the adapted taps were -13, 22, -37, 63, 36,
-63 and -14 on the 0.7 channel in the large build and -11, 20, -39, 67, 38,
-68 and -15 in the small build, close to the fitted taps. On the 0.3
channel the sign-sign rule settles up to 15 from the least-squares fit (-64
against -49 for a(k-1) in the large build), with no loss there.

Other spans
~~~~~~~~~~~

The table gives every span with its lead. The adapted taps of each span
started from the mean of the six rounded fits of that span, with a step
exponent of 5 and a threshold of 64.

.. list-table:: Ratio (95% interval) by span
   :header-rows: 1

   * - Span, lead
     - Channel
     - Build
     - (a) True
     - (b) Slicer
     - (c) Estimate
     - (d) Adapted
   * - 3, 1
     - 0.3
     - large
     - 1.20 (1.17 to 1.23)
     - 1.19 (1.15 to 1.22)
     - 1.27 (1.23 to 1.31)
     - 1.20 (1.17 to 1.24)
   * - 3, 1
     - 0.5
     - large
     - 1.29 (1.24 to 1.34)
     - 1.41 (1.35 to 1.47)
     - 1.44 (1.38 to 1.50)
     - 1.45 (1.39 to 1.51)
   * - 3, 1
     - 0.7
     - large
     - 4.47 (4.09 to 4.84)
     - 4.69 (4.30 to 5.08)
     - 4.77 (4.37 to 5.18)
     - 4.74 (4.32 to 5.15)
   * - 3, 1
     - 0.3
     - small
     - 1.27 (1.24 to 1.31)
     - 1.26 (1.22 to 1.29)
     - 1.40 (1.36 to 1.44)
     - 1.28 (1.24 to 1.31)
   * - 3, 1
     - 0.5
     - small
     - 1.39 (1.33 to 1.45)
     - 1.58 (1.51 to 1.65)
     - 1.58 (1.51 to 1.66)
     - 1.62 (1.55 to 1.70)
   * - 3, 1
     - 0.7
     - small
     - 5.16 (4.75 to 5.57)
     - 5.62 (5.17 to 6.06)
     - 5.71 (5.25 to 6.17)
     - 5.93 (5.45 to 6.41)
   * - 5, 2
     - 0.3
     - large
     - 1.18 (1.15 to 1.21)
     - 1.17 (1.14 to 1.20)
     - 1.25 (1.22 to 1.29)
     - 1.18 (1.14 to 1.21)
   * - 5, 2
     - 0.5
     - large
     - 1.15 (1.11 to 1.19)
     - 1.29 (1.24 to 1.35)
     - 1.30 (1.25 to 1.35)
     - 1.32 (1.27 to 1.38)
   * - 5, 2
     - 0.7
     - large
     - 1.79 (1.64 to 1.94)
     - 3.60 (3.32 to 3.89)
     - 3.59 (3.31 to 3.86)
     - 3.63 (3.33 to 3.93)
   * - 5, 2
     - 0.3
     - small
     - 1.25 (1.21 to 1.28)
     - 1.22 (1.19 to 1.25)
     - 1.36 (1.32 to 1.40)
     - 1.25 (1.22 to 1.28)
   * - 5, 2
     - 0.5
     - small
     - 1.20 (1.16 to 1.25)
     - 1.41 (1.34 to 1.47)
     - 1.42 (1.36 to 1.49)
     - 1.43 (1.37 to 1.50)
   * - 5, 2
     - 0.7
     - small
     - 1.96 (1.81 to 2.11)
     - 4.51 (4.15 to 4.86)
     - 4.52 (4.16 to 4.88)
     - 4.71 (4.33 to 5.09)
   * - 7, 4
     - 0.3
     - large
     - 1.18 (1.15 to 1.21)
     - 1.17 (1.14 to 1.20)
     - 1.25 (1.22 to 1.29)
     - 1.18 (1.14 to 1.21)
   * - 7, 4
     - 0.5
     - large
     - 1.16 (1.12 to 1.20)
     - 1.30 (1.25 to 1.36)
     - 1.32 (1.27 to 1.37)
     - 1.33 (1.27 to 1.39)
   * - 7, 4
     - 0.7
     - large
     - 1.20 (1.11 to 1.30)
     - 3.46 (3.18 to 3.73)
     - 3.38 (3.12 to 3.64)
     - 3.47 (3.19 to 3.76)
   * - 7, 4
     - 0.3
     - small
     - 1.25 (1.21 to 1.28)
     - 1.22 (1.19 to 1.25)
     - 1.36 (1.32 to 1.40)
     - 1.25 (1.22 to 1.28)
   * - 7, 4
     - 0.5
     - small
     - 1.20 (1.15 to 1.24)
     - 1.42 (1.36 to 1.48)
     - 1.42 (1.36 to 1.49)
     - 1.43 (1.37 to 1.50)
   * - 7, 4
     - 0.7
     - small
     - 1.24 (1.15 to 1.32)
     - 4.39 (4.03 to 4.74)
     - 4.39 (4.05 to 4.73)
     - 4.47 (4.11 to 4.82)
   * - 9, 5
     - 0.3
     - large
     - 1.18 (1.15 to 1.22)
     - 1.17 (1.14 to 1.20)
     - 1.25 (1.22 to 1.29)
     - 1.18 (1.15 to 1.21)
   * - 9, 5
     - 0.5
     - large
     - 1.16 (1.12 to 1.21)
     - 1.30 (1.25 to 1.36)
     - 1.31 (1.26 to 1.36)
     - 1.34 (1.28 to 1.39)
   * - 9, 5
     - 0.7
     - large
     - 1.20 (1.10 to 1.30)
     - 3.41 (3.13 to 3.68)
     - 3.35 (3.08 to 3.61)
     - 3.40 (3.12 to 3.68)
   * - 9, 5
     - 0.3
     - small
     - 1.25 (1.22 to 1.29)
     - 1.23 (1.20 to 1.26)
     - 1.36 (1.32 to 1.40)
     - 1.25 (1.22 to 1.29)
   * - 9, 5
     - 0.5
     - small
     - 1.19 (1.15 to 1.23)
     - 1.40 (1.34 to 1.46)
     - 1.43 (1.37 to 1.50)
     - 1.44 (1.38 to 1.50)
   * - 9, 5
     - 0.7
     - small
     - 1.25 (1.17 to 1.33)
     - 4.43 (4.06 to 4.79)
     - 4.35 (4.01 to 4.69)
     - 4.51 (4.15 to 4.87)
   * - 13, 5
     - 0.3
     - large
     - 1.18 (1.15 to 1.21)
     - 1.17 (1.14 to 1.20)
     - 1.25 (1.22 to 1.29)
     - 1.18 (1.14 to 1.21)
   * - 13, 5
     - 0.5
     - large
     - 1.17 (1.12 to 1.21)
     - 1.31 (1.25 to 1.37)
     - 1.32 (1.27 to 1.37)
     - 1.34 (1.28 to 1.39)
   * - 13, 5
     - 0.7
     - large
     - 1.17 (1.08 to 1.27)
     - 3.39 (3.11 to 3.66)
     - 3.33 (3.06 to 3.59)
     - 3.43 (3.15 to 3.71)
   * - 13, 5
     - 0.3
     - small
     - 1.25 (1.21 to 1.28)
     - 1.23 (1.20 to 1.26)
     - 1.36 (1.32 to 1.40)
     - 1.25 (1.22 to 1.29)
   * - 13, 5
     - 0.5
     - small
     - 1.19 (1.15 to 1.24)
     - 1.40 (1.34 to 1.46)
     - 1.43 (1.37 to 1.50)
     - 1.44 (1.37 to 1.50)
   * - 13, 5
     - 0.7
     - small
     - 1.24 (1.16 to 1.33)
     - 4.44 (4.07 to 4.81)
     - 4.37 (4.02 to 4.71)
     - 4.47 (4.12 to 4.83)

Three taps miss on the 0.7 channel even with the true phase and decisions
(4.47 and 5.16). Five taps reach 1.79 in the large build and 1.96 in the
small build, where the upper end is 2.11, and from seven taps on the
true-decision case stays between 1.17 and 1.25. With the slicer's decisions
every span misses on the 0.7 channel, and the spans longer than seven gain
at most 0.07 over it. On the 0.3 and 0.5 channels every case passes, with
upper ends of at most 1.70.

Why the slicer's decisions lose
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slicer decides on the jittered, uncorrected word, and on the 0.7
channel its decisions are wrong in 3.5 % (large) and 4.9 % (small) of the
symbols under jitter, against 0.55 % and 0.63 % without. The rows below run
the correction of (c) on the 0.7 channel with decisions from other sources.

.. list-table:: Ratio (95% interval), 0.7 channel, 7 taps, estimate, fitted taps
   :header-rows: 1

   * - Decisions
     - Wrong under jitter (large, small)
     - Large
     - Small
   * - Slicer
     - 3.5 %, 4.9 %
     - 3.38 (3.12 to 3.64)
     - 4.39 (4.05 to 4.73)
   * - True
     - 0
     - 1.24 (1.15 to 1.34)
     - 1.50 (1.39 to 1.61)
   * - True, 1 % wrong at random
     - 1 %
     - 1.28 (1.18 to 1.37)
     - 1.55 (1.44 to 1.67)
   * - Detector, on the word corrected with the slicer's decisions
     - 0.29 %, 0.45 %
     - 2.68 (2.47 to 2.88)
     - 3.57 (3.29 to 3.85)
   * - Slicer again, on the corrected word (third pass)
     - 1.1 %, 1.5 %
     - 2.83 (2.61 to 3.05)
     - 3.56 (3.29 to 3.84)
   * - Slicer for a(k+1) only, true for the others
     - 3.5 %, 4.9 %
     - 2.81 (2.60 to 3.03)
     - 3.79 (3.50 to 4.08)
   * - True for a(k+1) only, slicer for the others
     - 3.5 %, 4.9 %
     - 1.54 (1.42 to 1.65)
     - 1.89 (1.75 to 2.02)
   * - Slicer level plus the slicer error in level units
     - 3.5 %, 4.9 %
     - 2.85 (2.63 to 3.06)
     - 3.81 (3.51 to 4.10)

Wrong decisions at random places cost almost nothing, even at 1 %, and the
detector's own decisions, with about a tenth of the slicer's errors, still
miss. The loss
comes from the wrong decisions that sit next to the symbols the detector
finds hard, and most of it from the decision of the next symbol, a(k+1),
whose tap is the largest. A wrong a(k+1) bends the corrected sample toward
the wrong sequence, and the detector then confirms the slicer's error. A
second or third pass of the slicer over the corrected word lowers the wrong
decisions by a factor of three, but the ratio only to 2.83 and 3.56. A soft
level, which needs a product per symbol, gains about as much. Alone, the slicer's
decision for a(k+2) costs 0.5 (large) and 0.7 (small), and for any other
tap at most 0.26.

Taps without jitter
~~~~~~~~~~~~~~~~~~~

Without jitter T is the estimate's own noise, formed from the same slicer
errors as the corrected error, and the taps would move on it. The lane was
run without jitter for 1e7 symbols per case at the noise above, with the
taps adapting from the start values at a step exponent of 5.

.. list-table:: Block phase and taps without jitter, 1e7 symbols per case
   :header-rows: 1

   * - Channel
     - Build
     - T rms (1/1024 UI)
     - Largest magnitude of T
     - Counted symbols, threshold 64
     - Largest tap move, threshold 64
     - Counted symbols, threshold 48
     - Largest tap move, threshold 48
   * - 0.3
     - large
     - 11.5
     - 59
     - 0
     - 0
     - 0
     - 0
   * - 0.5
     - large
     - 12.0
     - 56
     - 0
     - 0
     - 48
     - 1
   * - 0.7
     - large
     - 14.5
     - 57
     - 0
     - 0
     - 32
     - 1
   * - 0.3
     - small
     - 11.5
     - 59
     - 0
     - 0
     - 16
     - 0
   * - 0.5
     - small
     - 11.9
     - 58
     - 0
     - 0
     - 48
     - 1
   * - 0.7
     - small
     - 14.1
     - 52
     - 0
     - 0
     - 16
     - 1

At a threshold of 64 no block voted in any of the six runs, and the taps
kept their start values exactly. The largest magnitude of T was 59, so the
margin is small, and a lane with more noise or a longer run will
see a few counted blocks. At 48 a few blocks voted and no tap moved by more
than 1. Under the jitter a threshold of 64 leaves 34,000 (0.3 channel, large
build) to 57,000 counted symbols per 3e6 symbols, because the estimate
reads the 0.1 UI swing as up to about 80 to 100.

Choice of span and values
~~~~~~~~~~~~~~~~~~~~~~~~~

No span meets the target on the 0.7 channel with the slicer's decisions, in
either build, so the design rule has no answer. With the estimate and the
adapted taps the best figure over all spans is 3.40 (3.12 to 3.68, nine
taps) in the large build and 4.47 (4.11 to 4.82, seven taps) in the small
build, against 2.84 and 3.69 for the nine-tap correction of the lane as
specified on the same symbols. The 0.3 and 0.5 channels pass in every case
of every span.

Seven taps with a lead of 4 are taken, the smallest span that meets the
target on every channel with the true phase and decisions. The start values
are -5, 9, -20, 62, 24, -59 and -14. The step exponent is 5. The runs of
seven taps were repeated with exponents of 4 and 6, with the ratios below.

.. list-table:: Adapted taps by step exponent, 7 taps, threshold 64
   :header-rows: 1

   * - Step exponent
     - Ratio, 0.3 / 0.5 / 0.7 large
     - Ratio, 0.3 / 0.5 / 0.7 small
     - Spread in the second half
     - Off the settled taps after a quarter
   * - 4
     - 1.17 / 1.33 / 3.46
     - 1.25 / 1.44 / 4.46
     - 2.2 to 3.1
     - 3.4 to 7.6
   * - 5
     - 1.18 / 1.33 / 3.47
     - 1.25 / 1.43 / 4.47
     - 1.6 to 2.1
     - 2.8 to 5.9
   * - 6
     - 1.17 / 1.32 / 3.52
     - 1.25 / 1.44 / 4.52
     - 0.8 to 1.5
     - 3.8 to 7.4

The spread is the largest standard deviation of a tap over the second half
of the jittered run, and the last column the largest distance of a tap,
after a quarter of the run, from its mean over the second half. The ratios
differ by at most 0.06. An exponent of 5 has settled best after a quarter of
the run and scatters less than 4. The threshold is 64 (1/1024 UI), of the
two thresholds run the one at which no block voted without jitter.

These values do not meet target 3 on the 0.7 channel, which stays a miss
for this structure. The figures hold for the channel's own coefficients in
manual mode.

Soft look-ahead decisions
~~~~~~~~~~~~~~~~~~~~~~~~~

A decision that the slicer takes close to one of its thresholds is the one
most likely to be wrong, and its slicer error is then large in magnitude.
The rules below give such a decision less weight than its level in the
slope. Every level they use is 0 or plus or minus 1, 2 or 3, and 2 Q is Q
shifted by one place, so the correction still selects and adds multiples of
Q with no multiplier.

.. list-table:: Decision rules
   :header-rows: 1

   * - Rule
     - Level taken for a(j)
   * - Hard
     - a(j), as in the unit.
   * - Toward E
     - a(j) + sgn(e(j)) when abs(e(j)) is at least E and that value is -2,
       0 or +2, otherwise a(j).
   * - Erase E
     - 0 under the same condition, otherwise a(j).
   * - Two passes
     - The decision of the slicer taken again on the word corrected with the
       hard decisions.
   * - Oracle
     - For a wrong decision the middle of a(j) and the sent level, otherwise
       a(j).

e(j) is the slicer error of decision j from ``avr_slice_error``, in units of
the equalized sample, and sgn(0) is +1. Toward E puts a near decision on the
threshold that it is near, and Erase E drops it. An outer level whose error
points outward is far from every threshold and keeps its level. The
expected values of adjacent levels are 36 apart on the 0.7 channel and 40
on the others, so a threshold lies at an error of 18 or 20. A soft rule
applies to every tap of the span (all), to the taps m < R, which weigh the
decisions after the symbol (after), or to tap R - 1 alone, which weighs
a(k+1) (next).

Two passes and the oracle are bounds and cannot be built. Two passes need a
second slicer and a second correction behind the first, for which the
latency of the unit has no room. The oracle moves exactly the wrong
decisions, the best case of any rule toward the threshold, and needs the
sent symbols.

The runs are those of seven taps with a lead of 4 above. (b) and (c) take
the fitted taps of (a), and (d) and Start held take the start values, with a
step exponent of 5 and a threshold of 64 in (d). A rule changes only the
levels of the correction. In (d) every vote keeps the sign of the hard
decision, which is what ``vote_dec_pos_o`` carries, and the corrected error
e' holds the correction formed under the rule. The hard rows were run with
the functions of the timing correction model and differ from the table of
seven taps above by at most 0.02.

The rules were first screened on the 0.7 channel with the first 1e6 of the
3e6 symbols of each run, which widens the intervals to about plus or minus
15 %. In this screen (d) gives 3.29 (large) and 4.52 (small) with hard
decisions and 2.86 and 3.81 with two passes.

.. list-table:: Screen, ratio in (d) large / small, 0.7 channel, 1e6 symbols
   :header-rows: 1

   * - Rule
     - E = 4
     - E = 6
     - E = 9
     - E = 12
     - E = 15
   * - Toward, all
     - 2.97 / 4.31
     - 3.07 / 4.42
     - 3.23 / 4.55
     - 3.39 / 4.77
     - 3.31 / 4.73
   * - Toward, after
     - 3.18 / 4.35
     - 3.19 / 4.23
     - 3.06 / 4.16
     - 3.04 / 4.19
     - 3.09 / 4.27
   * - Toward, next
     - not run
     - 3.29 / 4.53
     - 3.18 / 4.50
     - 3.23 / 4.40
     - not run
   * - Erase, all
     - not run
     - 7.06 / 9.65
     - 6.23 / 8.55
     - 5.40 / 7.74
     - 4.58 / 6.39
   * - Erase, after
     - not run
     - 4.65 / 6.38
     - 3.99 / 5.86
     - 3.57 / 5.31
     - 3.38 / 4.99
   * - Erase, next
     - not run
     - not run
     - 3.51 / 5.17
     - not run
     - 3.32 / 4.63
   * - Decisions moved under jitter, large
     - 49 %
     - 35 %
     - 19 %
     - 9 %
     - 4 %
   * - Wrong decisions among them, large
     - 82 %
     - 74 %
     - 61 %
     - 47 %
     - 32 %

The last two rows give the share of the decisions of the jittered run that
the condition moves, and the share of its wrong decisions that are among
them. Erasure is worse than hard decisions at every margin. It differs from
the rule toward the threshold only where that rule gives plus or minus 2.
There it moves a decision of plus or minus 3 by three units of level, more
than the two units by which a decision one level wrong is off. The best rules of each scope, the bounds and the best erasures
were run again with 3e6 symbols.

.. list-table:: Ratio (95% interval) by rule, 0.7 channel, 3e6 symbols
   :header-rows: 1

   * - Rule
     - Build
     - (b) Slicer
     - (c) Estimate
     - Start held
     - (d) Adapted
   * - Hard
     - large
     - 3.46 (3.18 to 3.74)
     - 3.39 (3.12 to 3.65)
     - 3.79 (3.47 to 4.11)
     - 3.48 (3.19 to 3.77)
   * - Hard
     - small
     - 4.41 (4.05 to 4.77)
     - 4.38 (4.04 to 4.72)
     - 5.18 (4.77 to 5.58)
     - 4.47 (4.12 to 4.83)
   * - Two passes, bound
     - large
     - 2.96 (2.72 to 3.20)
     - 2.99 (2.75 to 3.23)
     - 3.43 (3.14 to 3.73)
     - 3.06 (2.81 to 3.32)
   * - Two passes, bound
     - small
     - 3.58 (3.30 to 3.87)
     - 3.72 (3.44 to 4.00)
     - 4.58 (4.24 to 4.93)
     - 3.83 (3.54 to 4.12)
   * - Oracle, bound
     - large
     - 1.72 (1.58 to 1.85)
     - 1.73 (1.60 to 1.86)
     - 2.64 (2.42 to 2.86)
     - 2.03 (1.87 to 2.20)
   * - Oracle, bound
     - small
     - 1.97 (1.82 to 2.11)
     - 2.18 (2.01 to 2.36)
     - 3.66 (3.38 to 3.94)
     - 2.45 (2.26 to 2.64)
   * - Toward 4, all
     - large
     - 3.13 (2.87 to 3.38)
     - 2.82 (2.60 to 3.05)
     - 3.66 (3.36 to 3.96)
     - 3.05 (2.81 to 3.29)
   * - Toward 4, all
     - small
     - 3.94 (3.64 to 4.24)
     - 3.98 (3.66 to 4.29)
     - 5.30 (4.89 to 5.71)
     - 4.05 (3.73 to 4.38)
   * - Toward 6, all
     - large
     - 3.15 (2.89 to 3.42)
     - 2.89 (2.65 to 3.13)
     - 3.70 (3.39 to 4.00)
     - 3.16 (2.90 to 3.42)
   * - Toward 6, all
     - small
     - 3.98 (3.67 to 4.29)
     - 3.98 (3.67 to 4.29)
     - 5.29 (4.87 to 5.70)
     - 4.17 (3.83 to 4.50)
   * - Toward 9, after
     - large
     - 2.99 (2.75 to 3.24)
     - 2.87 (2.64 to 3.09)
     - 3.78 (3.45 to 4.12)
     - 3.15 (2.88 to 3.42)
   * - Toward 9, after
     - small
     - 3.62 (3.33 to 3.91)
     - 3.78 (3.47 to 4.09)
     - 5.20 (4.79 to 5.61)
     - 3.98 (3.67 to 4.30)
   * - Toward 12, after
     - large
     - 2.99 (2.75 to 3.23)
     - 2.89 (2.67 to 3.11)
     - 3.72 (3.39 to 4.05)
     - 3.20 (2.92 to 3.47)
   * - Toward 12, after
     - small
     - 3.73 (3.43 to 4.03)
     - 3.82 (3.52 to 4.12)
     - 5.15 (4.74 to 5.55)
     - 4.09 (3.77 to 4.40)
   * - Toward 9, next
     - large
     - 3.29 (3.03 to 3.54)
     - 3.17 (2.93 to 3.42)
     - 3.81 (3.48 to 4.15)
     - 3.34 (3.05 to 3.63)
   * - Toward 9, next
     - small
     - 4.06 (3.75 to 4.38)
     - 4.11 (3.79 to 4.43)
     - 5.29 (4.88 to 5.71)
     - 4.34 (4.01 to 4.68)
   * - Erase 15, after
     - large
     - 3.53 (3.25 to 3.81)
     - 3.50 (3.22 to 3.77)
     - 3.98 (3.64 to 4.31)
     - 3.67 (3.36 to 3.98)
   * - Erase 15, after
     - small
     - 4.49 (4.13 to 4.85)
     - 4.47 (4.11 to 4.83)
     - 5.46 (5.03 to 5.89)
     - 4.75 (4.37 to 5.13)
   * - Erase 15, all
     - large
     - 4.86 (4.47 to 5.25)
     - 4.75 (4.37 to 5.14)
     - 4.92 (4.51 to 5.33)
     - 4.79 (4.39 to 5.19)
   * - Erase 15, all
     - small
     - 6.20 (5.73 to 6.68)
     - 6.02 (5.56 to 6.49)
     - 6.75 (6.23 to 7.28)
     - 6.27 (5.78 to 6.76)

No rule meets the target on the 0.7 channel in (d), in either build. The
best of the buildable rules are Toward 4 on every tap, at 3.05 (2.81 to
3.29) in the large build and 4.05 (3.73 to 4.38) in the small build, and
Toward 9 on the taps after the symbol, at 3.15 (2.88 to 3.42) and 3.98
(3.67 to 4.30), against 3.48 and 4.47 with hard decisions. They gain about
as much as two passes. The oracle, too, misses in (d), at 2.03 (1.87 to
2.20) and 2.45 (2.26 to 2.64). With the fitted taps of (c) it reaches 1.73 in
the large build but 2.18 (2.01 to 2.36) in the small build. Its adapted taps
settle about 10 % below the fitted ones on this channel (62 against 71 for
a(k+1) in the large build), the likely cause of the step from (c) to (d).
So no rule toward the threshold can meet the target in both builds, whatever
its margin. At the start values the buildable rules move the held ratio by
at most 0.13 either way, while with the 0.7 fit held they gain up to 0.6
(below).

.. list-table:: Ratio (95% interval), 0.3 and 0.5 channels, 3e6 symbols
   :header-rows: 1

   * - Rule
     - Channel
     - Build
     - (b) Slicer
     - (c) Estimate
     - Start held
     - (d) Adapted
   * - Hard
     - 0.3
     - large
     - 1.17 (1.14 to 1.20)
     - 1.25 (1.22 to 1.29)
     - 1.23 (1.19 to 1.26)
     - 1.18 (1.14 to 1.21)
   * - Hard
     - 0.3
     - small
     - 1.22 (1.18 to 1.25)
     - 1.36 (1.32 to 1.40)
     - 1.30 (1.27 to 1.34)
     - 1.25 (1.21 to 1.28)
   * - Hard
     - 0.5
     - large
     - 1.30 (1.25 to 1.36)
     - 1.32 (1.27 to 1.37)
     - 1.34 (1.28 to 1.40)
     - 1.33 (1.27 to 1.39)
   * - Hard
     - 0.5
     - small
     - 1.42 (1.36 to 1.49)
     - 1.43 (1.36 to 1.49)
     - 1.47 (1.40 to 1.54)
     - 1.44 (1.37 to 1.50)
   * - Toward 4, all
     - 0.3
     - large
     - 1.21 (1.17 to 1.24)
     - 1.29 (1.25 to 1.33)
     - 1.22 (1.19 to 1.26)
     - 1.18 (1.15 to 1.22)
   * - Toward 4, all
     - 0.3
     - small
     - 1.29 (1.25 to 1.33)
     - 1.42 (1.38 to 1.46)
     - 1.32 (1.28 to 1.36)
     - 1.27 (1.23 to 1.30)
   * - Toward 4, all
     - 0.5
     - large
     - 1.31 (1.25 to 1.37)
     - 1.32 (1.26 to 1.38)
     - 1.34 (1.28 to 1.40)
     - 1.31 (1.25 to 1.36)
   * - Toward 4, all
     - 0.5
     - small
     - 1.44 (1.38 to 1.51)
     - 1.46 (1.39 to 1.52)
     - 1.50 (1.43 to 1.57)
     - 1.42 (1.35 to 1.48)
   * - Toward 9, after
     - 0.3
     - large
     - 1.17 (1.14 to 1.21)
     - 1.25 (1.22 to 1.29)
     - 1.20 (1.16 to 1.23)
     - 1.17 (1.13 to 1.20)
   * - Toward 9, after
     - 0.3
     - small
     - 1.23 (1.19 to 1.26)
     - 1.38 (1.34 to 1.43)
     - 1.28 (1.24 to 1.31)
     - 1.24 (1.21 to 1.28)
   * - Toward 9, after
     - 0.5
     - large
     - 1.25 (1.19 to 1.30)
     - 1.27 (1.22 to 1.33)
     - 1.30 (1.24 to 1.35)
     - 1.28 (1.23 to 1.34)
   * - Toward 9, after
     - 0.5
     - small
     - 1.35 (1.29 to 1.41)
     - 1.39 (1.32 to 1.45)
     - 1.42 (1.36 to 1.48)
     - 1.41 (1.34 to 1.47)

On the 0.3 and 0.5 channels both rules pass in every case, with upper ends
of at most 1.57, and change the ratios by at most 0.07 against hard
decisions.

At the reset configuration the taps are held at their start values. Two
other start sets were run with the taps held: the mean of the six rounded
fits with the 0.7 fits counted twice (-7, 13, -25, 64, 28, -62, -15), and
the rounded 0.7 fit itself (-14, 25, -42, 71, 40, -70, -16).

.. list-table:: Ratio (95% interval) with the taps held, by start set, 3e6 symbols
   :header-rows: 1

   * - Rule
     - Channel
     - Build
     - Start values
     - Weighted mean
     - 0.7 fit
   * - Hard
     - 0.3
     - large
     - 1.23 (1.19 to 1.26)
     - 1.27 (1.23 to 1.31)
     - 1.66 (1.60 to 1.72)
   * - Hard
     - 0.3
     - small
     - 1.30 (1.27 to 1.34)
     - 1.34 (1.30 to 1.38)
     - 1.74 (1.69 to 1.80)
   * - Hard
     - 0.5
     - large
     - 1.34 (1.28 to 1.40)
     - 1.36 (1.30 to 1.41)
     - 1.73 (1.65 to 1.81)
   * - Hard
     - 0.5
     - small
     - 1.47 (1.40 to 1.54)
     - 1.50 (1.44 to 1.57)
     - 1.88 (1.79 to 1.97)
   * - Hard
     - 0.7
     - large
     - 3.79 (3.47 to 4.11)
     - 3.60 (3.30 to 3.90)
     - 3.39 (3.12 to 3.65)
   * - Hard
     - 0.7
     - small
     - 5.18 (4.77 to 5.58)
     - 4.80 (4.42 to 5.18)
     - 4.38 (4.04 to 4.72)
   * - Toward 4, all
     - 0.3
     - large
     - 1.22 (1.19 to 1.26)
     - 1.25 (1.21 to 1.29)
     - 1.48 (1.43 to 1.54)
   * - Toward 4, all
     - 0.3
     - small
     - 1.32 (1.28 to 1.36)
     - 1.34 (1.30 to 1.39)
     - 1.57 (1.51 to 1.62)
   * - Toward 4, all
     - 0.5
     - large
     - 1.34 (1.28 to 1.40)
     - 1.35 (1.29 to 1.41)
     - 1.65 (1.58 to 1.73)
   * - Toward 4, all
     - 0.5
     - small
     - 1.50 (1.43 to 1.57)
     - 1.50 (1.44 to 1.57)
     - 1.81 (1.73 to 1.89)
   * - Toward 4, all
     - 0.7
     - large
     - 3.66 (3.36 to 3.96)
     - 3.33 (3.06 to 3.60)
     - 2.82 (2.60 to 3.05)
   * - Toward 4, all
     - 0.7
     - small
     - 5.30 (4.89 to 5.71)
     - 4.75 (4.38 to 5.12)
     - 3.98 (3.66 to 4.29)
   * - Toward 9, after
     - 0.3
     - large
     - 1.20 (1.16 to 1.23)
     - 1.25 (1.21 to 1.28)
     - 1.55 (1.50 to 1.61)
   * - Toward 9, after
     - 0.3
     - small
     - 1.28 (1.24 to 1.31)
     - 1.31 (1.27 to 1.35)
     - 1.63 (1.58 to 1.69)
   * - Toward 9, after
     - 0.5
     - large
     - 1.30 (1.24 to 1.35)
     - 1.30 (1.25 to 1.36)
     - 1.57 (1.50 to 1.65)
   * - Toward 9, after
     - 0.5
     - small
     - 1.42 (1.36 to 1.48)
     - 1.42 (1.35 to 1.48)
     - 1.67 (1.59 to 1.74)
   * - Toward 9, after
     - 0.7
     - large
     - 3.78 (3.45 to 4.12)
     - 3.46 (3.17 to 3.76)
     - 2.87 (2.64 to 3.09)
   * - Toward 9, after
     - 0.7
     - small
     - 5.20 (4.79 to 5.61)
     - 4.72 (4.35 to 5.10)
     - 3.78 (3.47 to 4.09)

The 0.7 fit lowers the held ratio on the 0.7 channel to 3.39 (large) and
4.38 (small) with hard decisions, and to 2.82 and 3.78 with the better of the
two rules in each build, but raises the 0.5 channel in the small build to
1.88 (1.79 to 1.97). The weighted mean gains less on the 0.7 channel, 3.60
and 4.80 with hard decisions, and keeps the other channels within 1.57. No
start set meets the target on the 0.7 channel with the taps held.

Soft decisions, a second pass and other start sets all leave the 0.7
channel above the target, and the oracle shows that no rule toward the
threshold can close the gap in the small build. Of the buildable rules,
Toward 9 on the taps after the symbol gains about as much as any, with the
wider selection on four taps only. In the unit it would take, for every
decision, a comparison of the magnitude of its slicer error with E, kept
with the decision until the correction, and the four taps that weigh later
decisions would select from 0 and plus or minus Q, 2 Q and 3 Q instead of
plus or minus Q and 3 Q. The slicer errors of the look-ahead decisions
arrive before the correction, so the latency would not change. It brings
no case to the target.

Running the slope study
~~~~~~~~~~~~~~~~~~~~~~~

The tables of this section come from the commands below, run from the
repository root in this order. The first runs the lane of every case with
and without jitter, keeps the streams under ``build/studies/slope_cache``
for the others and fits the taps of every span and lead. The second gives
the table of seven taps, the third the other spans, the fourth and fifth
the other step exponents, the sixth the table of decision sources and the
last two the runs without jitter. Each writes its results as JSON under
``build/studies``. On a shared machine they took about two hours
together, with at most three processes.

.. code-block:: sh

   python -m dv.studies.slope_study fit --symbols 3000000 --jobs 3
   FITS=build/studies/slope_fit_large_small_0.3_0.5_0.7_3000000.json
   python -m dv.studies.slope_study ratio --fits $FITS --symbols 3000000 --spans 7 --jobs 3
   python -m dv.studies.slope_study ratio --fits $FITS --symbols 3000000 --spans 3 5 9 13 \
       --rows a_true b_slicer c_estimate d_adapted --jobs 2
   python -m dv.studies.slope_study ratio --fits $FITS --symbols 3000000 --spans 7 \
       --rows d_adapted --step 4 --jobs 1
   python -m dv.studies.slope_study ratio --fits $FITS --symbols 3000000 --spans 7 \
       --rows d_adapted --step 6 --jobs 1
   python -m dv.studies.slope_study decisions --fits $FITS --symbols 3000000 --spans 7 \
       --ratios 0.7 --jobs 2
   python -m dv.studies.slope_study wander --fits $FITS --symbols 10000000 --spans 7 --jobs 1
   python -m dv.studies.slope_study wander --fits $FITS --symbols 10000000 --spans 7 \
       --threshold 48 --jobs 1

The tables of soft look-ahead decisions come from the commands below, which
take the streams kept by the first command above, or run the lanes when they
are missing. The first two give the screen, the next two the table of the
0.7 channel, the fifth the 0.3 and 0.5 channels and the last two the start
sets. They took about 50 minutes together with two processes.

.. code-block:: sh

   python -m dv.studies.soft_slope_study --ratios 0.7 --symbols 1000000 --rules hard two_pass \
       toward:6:all toward:9:all toward:12:all toward:15:all toward:6:after toward:9:after \
       toward:12:after toward:15:after erase:6:all erase:9:all erase:12:all erase:15:all \
       erase:6:after erase:9:after erase:12:after erase:15:after \
       --cases b_slicer c_estimate d_adapted --jobs 2 --tag screen
   python -m dv.studies.soft_slope_study --ratios 0.7 --symbols 1000000 --rules toward:4:all \
       toward:4:after toward:6:next toward:9:next toward:12:next erase:9:next erase:15:next \
       --cases b_slicer c_estimate d_adapted --jobs 2 --tag screen_next
   python -m dv.studies.soft_slope_study --ratios 0.7 --rules hard two_pass toward:4:all \
       toward:6:all toward:9:after toward:12:after toward:9:next erase:15:after erase:15:all \
       --jobs 2 --tag rules
   python -m dv.studies.soft_slope_study --ratios 0.7 --rules oracle --jobs 2 --tag oracle
   python -m dv.studies.soft_slope_study --ratios 0.3 0.5 --rules hard toward:4:all toward:9:after \
       --jobs 2 --tag channels
   python -m dv.studies.soft_slope_study --rules hard toward:4:all toward:9:after --cases start_held \
       --start -7 13 -25 64 28 -62 -15 --jobs 2 --tag weighted
   python -m dv.studies.soft_slope_study --rules hard toward:4:all toward:9:after --cases start_held \
       --start -14 25 -42 71 40 -70 -16 --jobs 2 --tag fit07

Eye lock at the target 3 noise
------------------------------

Eye lock fails a lock window in which more than ``EYE_LIMIT``/1024 of the
corrected samples have an error larger than ``FRACTION``/64 of the inner
level spacing (``cdr.rst``). With ``FRACTION`` 24 and ``EYE_LIMIT`` 32,
adapted lanes at the noise of a 1e-3 symbol error rate exceed the limit with
and without jitter, so eye lock did not hold in automatic mode. This study
measures the share of adapted lanes and of lanes that eye lock must reject
over the whole range of both fields, in the bit-exact lane model of both
builds.

The lane runs in automatic mode without the detector and with
``LOCK_TIMEOUT`` 0, so the sequencer stays in ``CW_LOCK`` with every group
adapting, and with ``EYE_LIMIT`` 255 so that no eye loss restarts it. The
script replaces the clock recovery model with a copy that counts, in every
cycle, the corrected samples beyond the threshold of every ``FRACTION`` from
0 to 63 and sums them per lock window in step with E1. At every window end
the count at the configured ``FRACTION`` equals the model's E1, which was
checked in every window of the 70 runs. Windows are 256 cycles long, that is
40,960 samples in the large build and 20,480 in the small one.

The adapted lanes are the 40 windows that follow 4,096 cycles in
``CW_LOCK`` with phase lock and the eye armed. They were run on the three
channels at the target noise (4.27, 2.97 and 1.20 LSB rms large, 4.30, 3.00
and 1.24 small) with and without the target 3 jitter, and at 0.7 LSB rms
without jitter, with seeds 470, 480 and 490 (plus the channel index). Sixteen
further runs (seeds 570 and 580, 0.3 and 0.5 channels, target noise with and
without jitter) also keep the 16 windows from the arm to the settle time.
That gives 1,040 accepted windows per build at the target noise and 360 at
0.7 LSB rms.

The lanes to be rejected are copies of each converged lane of the first 54
runs, switched to manual mode with adaptation stopped and ``EYE_ARM`` set,
and then damaged in one of the following ways.

.. list-table:: Damaged lanes
   :header-rows: 1

   * - Case
     - Damage
     - Windows
   * - Inverted main tap
     - The main tap of the active bank negated
     - 12
   * - Start set
     - The start set loaded into the active bank (``CMD.START_LOAD``)
     - 12
   * - Slip
     - A frequency offset of 1.1, 1.5 and 3 times the slew limit, so the
       phase slips through whole UIs
     - 16 each
   * - Side tap, pre-cursor tap
     - The largest side tap or the first pre-cursor tap negated (shown only)
     - 12
   * - Start set from reset
     - Manual mode on the start set from reset, no adaptation (shown only)
     - 16

The first window after the damage, which begins before it, is dropped.
Manual mode keeps the sequencer from restarting the lane before its share is
read. In automatic mode an inverted main tap ends in an ``EYE_LOSS`` restart
after two windows in 50 of the 54 runs even at ``EYE_LIMIT`` 255. On the 0.3
channel it took four windows once (small build), and three times (large
build) adaptation lowered the share below 255, to between 126 and 194 at
the target noise and to 0.6 by the twelfth window at 0.7 LSB rms (shares at
``FRACTION`` 24).
Phase lock stays set in every window with an inverted main tap and in 618 of
648 windows on the start set, so eye lock is the only rule that catches them.

A lane keeps eye lock at a limit L when none of its windows is above L. A
damaged lane is caught when two windows in a row are above L
(``UNLOCK_WINDOWS`` 2), so its caught share is the largest, over pairs of
consecutive windows, of the smaller share of the pair. The table gives the
largest accepted share and the smallest caught share over both builds, in
1/1024. Slips, tap damage and inverted main tap are taken at both noises,
the start set at each noise on its own.

.. list-table:: Eye share per lock window, both builds
   :header-rows: 1

   * - ``FRACTION``
     - Adapted, no jitter
     - Adapted, jitter
     - Slip
     - Start set, target noise
     - Start set, 0.7 LSB rms
     - Inverted main tap
     - Side tap
     - Pre-cursor tap
   * - 8
     - 515.3
     - 526.0
     - 495.4
     - 582.3
     - 546.4
     - 736.5
     - 689.5
     - 622.0
   * - 16
     - 189.9
     - 219.1
     - 267.2
     - 293.6
     - 249.8
     - 521.4
     - 385.1
     - 333.2
   * - 20
     - 107.3
     - 130.9
     - 201.7
     - 221.3
     - 176.3
     - 414.3
     - 281.2
     - 224.1
   * - 22
     - 74.5
     - 86.7
     - 159.8
     - 159.3
     - 119.2
     - 376.6
     - 248.8
     - 163.7
   * - 23
     - 64.0
     - 76.8
     - 142.9
     - 159.3
     - 119.2
     - 342.4
     - 218.2
     - 153.9
   * - 24
     - 47.9
     - 64.3
     - 124.5
     - 108.4
     - 73.7
     - 300.1
     - 188.8
     - 131.0
   * - 26
     - 35.0
     - 47.8
     - 86.0
     - 66.4
     - 40.0
     - 237.6
     - 134.5
     - 95.6
   * - 28
     - 21.4
     - 35.0
     - 58.9
     - 66.4
     - 40.0
     - 176.3
     - 109.4
     - 68.2
   * - 30
     - 14.1
     - 26.4
     - 34.8
     - 31.3
     - 16.8
     - 135.6
     - 62.0
     - 41.4
   * - 32
     - 5.5
     - 16.6
     - 15.9
     - 1.8
     - 0.6
     - 92.1
     - 32.4
     - 24.2
   * - 40
     - 0.8
     - 5.3
     - 3.7
     - 0.2
     - 0.0
     - 59.9
     - 11.8
     - 0.5
   * - 48
     - 0.4
     - 1.6
     - 0.4
     - 0.0
     - 0.0
     - 19.2
     - 1.9
     - 0.0
   * - 63
     - 0.1
     - 0.3
     - 0.0
     - 0.0
     - 0.0
     - 0.0
     - 0.0
     - 0.0

The largest accepted shares come from the 0.3 and 0.5 channels under
jitter, and the smallest rejected ones from the start set on the 0.7
channel. A threshold at or above half the level spacing does not separate
them. The slicer decides the nearest level, so the error of an inner level
is at most half a spacing on the uncorrected word, and beyond it only the
overshoot of the outer levels and samples that the correction moves are
counted. At ``FRACTION`` 32 the start set gives 1.8 per 1024 against 16.6
for the jittered adapted lanes. A count of errors beyond half the spacing
would therefore not detect an unequalized eye.

The best region is ``FRACTION`` 22 to 25. The start set's target has an
inner spacing of 25, so its threshold (25 ``FRACTION``) >> 6 is 8 from
``FRACTION`` 21 to 23 and 9 at 24, while the thresholds of the adapted lanes
(spacings of 20 to 53) keep rising with ``FRACTION``. 23 is therefore the
largest value at which the start set's threshold is still 8, and it gives
the widest separation in both builds.

.. list-table:: Separation at ``FRACTION`` 23
   :header-rows: 1

   * - Build
     - Largest accepted share
     - Smallest caught share
     - Best ``EYE_LIMIT``
     - Margin on both sides
   * - large
     - 74.9
     - 121.0
     - 95
     - 1.27
   * - small
     - 76.8
     - 119.2
     - 96
     - 1.24
   * - both
     - 76.8
     - 119.2
     - 96
     - 1.24

The margin is the smaller of the ratios of the limit to the accepted share
and of the caught share to the limit. With the damaged lanes at the target
noise only, the smallest caught share is 159.3 and the best limit 111, with
a margin of 1.44.

Traced window by window with ``LOCK_WINDOWS`` 3 and ``UNLOCK_WINDOWS`` 2,
``FRACTION`` 23 and ``EYE_LIMIT`` 96 set eye lock in all 70 adapted runs and
never lose it, and clear it in every damaged copy (8 cases, 54 runs each)
after exactly two windows. In the 16 runs traced from the arm, eye lock is
set by the end of the sixth window. In the small build the 0.3 channel
starts at shares of 181 to 209 when the eye is armed, which fall below the
limit within four windows while the groups keep adapting. These early
windows only delay eye lock, because the sequencer restarts on a loss of
eye lock and not on its absence (``control.rst``, rule 5). With the former
values, 24 and 32, only 25 of the 70 adapted runs keep eye lock.

``FRACTION`` 23 and ``EYE_LIMIT`` 96 (``CDR_EYE_CFG`` reset 0x0000_6017)
are therefore the reset values. They change no logic. The following
weaknesses remain.

* The margin is about 1.25 on both sides. Even without jitter the adapted
  lanes reach 64.0 at ``FRACTION`` 23, so it is the noise of the 0.3 and 0.5
  channels, not the jitter, that sets the accepted side.
* The choice rests on the start set's inner spacing of 25. Another start
  target moves the best ``FRACTION``.
* The damaged lanes were measured with adaptation stopped. In automatic
  mode adaptation keeps running and can lower the share, as it does for the
  inverted main tap on the large build's 0.3 channel.
* Each case has three seeds, and five on the 0.3 and 0.5 channels at the
  target noise. The frequency offsets cover 1.1 to 3 times the slew limit.
  Slower slips, which phase lock misses, were not run.

Bring-up under jitter
---------------------

The bring-up requirement is checked in the lane model alone
(``dv/studies/bring_up_study.py``). A run starts with the hardware reset and
the ``AUTO`` write as the bench drives them, with the link of the bench for
the seed (570 to 599), and ends 2,400 cycles after the first valid codeword
or B cycles after ``AUTO`` without one. The noise is the 1e-3 point of the
noise searches of ``timing_target3_auto_long`` and
``timing_target3_auto_post07_long`` (4.263, 2.985 and 1.216 LSB rms large,
4.303, 2.996 and 1.237 small). Every register is at its reset value.

A run is clean when it reaches ``DATA_VALID`` without a restart of any
cause. A pair is expected at the latency of 48 cycles from the ADC word of
the first sample that carries its first symbol, where a sample carries the
transmit symbol nearest to its instant measured from the lane's settled phase
(the circular mean of the sampling phase over the last 1,024 cycles). The
wrong valid codewords are split by their flags, uncorrectable, corrected only
(a decoding of three or more errors to another codeword) and none. A walk is
a first attempt whose sampling phase moved more than 0.25 UI between the end
of CDR acquire and the next restart or the end of the run, and a rotation is
one that moved more than 2 UI.

.. list-table:: Bring-up in automatic mode, lane model, 30 seeds per row
   :header-rows: 1

   * - Build
     - Channel
     - Jitter
     - Clean runs
     - No valid within B
     - Restarts
     - Valid codewords
     - Wrong, uncorrectable / corrected / no flag
     - Walks / rotations
   * - large
     - 0.3
     - no
     - 30 of 30
     - 0
     - none
     - 144,060
     - 213 / 51 / 0
     - 11 / 0
   * - large
     - 0.3
     - yes
     - 29 of 30
     - 0
     - 1 ``PHASE_LOSS``
     - 140,496
     - 712 / 192 / 0
     - 5 / 0
   * - large
     - 0.5
     - no
     - 30 of 30
     - 0
     - none
     - 144,060
     - 368 / 77 / 0
     - 0 / 0
   * - large
     - 0.5
     - yes
     - 30 of 30
     - 0
     - none
     - 144,060
     - 609 / 129 / 0
     - 1 / 0
   * - large
     - 0.7
     - no
     - 29 of 30
     - 0
     - 1 ``CW_LOSS``
     - 143,672
     - 129 / 34 / 0
     - 0 / 0
   * - large
     - 0.7
     - yes
     - 25 of 30
     - 0
     - 5 ``CW_LOSS``
     - 141,750
     - 338 / 77 / 0
     - 0 / 0
   * - small
     - 0.3
     - no
     - 30 of 30
     - 0
     - none
     - 72,030
     - 107 / 13 / 0
     - 10 / 0
   * - small
     - 0.3
     - yes
     - 28 of 30
     - 0
     - 2 ``LOCK_TIMEOUT``
     - 72,030
     - 517 / 126 / 0
     - 12 / 1
   * - small
     - 0.5
     - no
     - 30 of 30
     - 0
     - none
     - 72,030
     - 152 / 23 / 0
     - 4 / 0
   * - small
     - 0.5
     - yes
     - 30 of 30
     - 0
     - none
     - 72,030
     - 282 / 65 / 0
     - 6 / 0
   * - small
     - 0.7
     - no
     - 30 of 30
     - 0
     - none
     - 72,030
     - 19 / 2 / 0
     - 1 / 0
   * - small
     - 0.7
     - yes
     - 30 of 30
     - 0
     - none
     - 72,030
     - 144 / 39 / 0
     - 6 / 3

Each row holds 30 seeds (570 to 599), 20 fewer than the 50 runs of the
lock-step limit in ``control.rst``. The runs are of the clock recovery with
the magnitude term of phase lock and the rotation-span step
(``cdr.rst``). Every run reached ``DATA_VALID`` within one bound B (25,095
cycles), the first valid codeword coming 10,024 to 13,043 cycles after
``AUTO``. No run restarted for ``EYE_LOSS``, ``CDR_TIMEOUT`` or
``EST_TIMEOUT``, and no run lost phase lock between the end of CDR acquire
and its first valid codeword. The requirement is missed in nine runs.

* Five runs on the large build's 0.7 channel under jitter (seeds 582, 583,
  586, 590 and 594) and one without it (seed 571) restart once for
  ``CW_LOSS`` after their first valid codeword, with the phase within
  0.13 UI of its value at that codeword. They are the tap wander of the next
  section.
* Two runs of the small build's 0.3 channel under jitter (seeds 575 and 585)
  need a second lock step, where ``control.rst`` allows none in 50 runs.
* One run of the large build's 0.3 channel under jitter (seed 588) loses
  phase lock 1,282 cycles after its first valid codeword and restarts for
  ``PHASE_LOSS``, with the phase within 0.03 UI of its value at that
  codeword. A rotation span above ``ROT_DEAD`` set Rt, the false rotation of
  a locked lane under the jitter that the dead zone must exclude
  (``cdr_lock_range.rst``, Rotational detector).

Four runs of the small build under jitter rotate in their first attempt:
seeds 571, 590 and 599 on the 0.7 channel (4.09, 3.95 and 3.20 UI) and seed
575 on the 0.3 channel (2.94 UI). CDR acquire ended with the integrator up
to 8.6 ppm from a line at 0 ppm, the integral hold of the equalizer and
estimate steps kept that rate, and the phase turned with phase lock held,
since the rotation spans decide nothing and the magnitude term passes while
``settle_i`` is set (``cdr.rst``, Lock detection). All four reached
``DATA_VALID``, and the three on the 0.7 channel did so without a restart.
This is a known issue.

No valid codeword of any run is wrong without a flag. The small build's
lanes on the 0.7 channel settle between 0.41 and 0.5 UI from the transmit
grid, where the jitter carries the sampling instant across the grid's half-UI
point, so each pair is expected at the sample that carries its first symbol
from the lane's phase and not at the first sample of a word on the grid.

``EST_DWELL`` of 8,192 cycles removed the lock-step timeouts of the small
build's 0.3 channel without jitter (11 of 50 runs with 4,096 cycles, in runs
of an earlier clock recovery).

Codeword-lock losses
~~~~~~~~~~~~~~~~~~~~

On the large build's 0.7 channel some runs lose codeword lock after their
first valid codeword with the phase held near -0.45 UI and no phase event.
``dv/studies/cw_loss_study.py`` reruns the bring-up with every unit's output
kept and places every symbol error by its sampling instant. With seeds 600 to
649 at 1.216 LSB rms, 1 run without jitter (seed 619, 2,377 cycles after the
first valid codeword) and 2 with it (seeds 621 and 627) lose lock, each by
the rule of 8 uncorrectable codewords in 64. In the 30 words before the loss
of seed 619 the slicer makes up to 13 and the detector up to 19 symbol errors
per word, against about 1e-3 over the run. A replay of those words with the
FFE taps of 60 cycles earlier removes the burst, while holding the expected
values or removing the timing correction does not. The taps in force for
that one 32-cycle adaptation period are a combination that the sign-sign
update reaches by steps of about 1 LSB, and it gives a slicer error rate of
2.6e-2. In the large build 64 codewords are one adaptation period, so one
such period fills the loss window (up to 17 uncorrectable). The loss rule
itself is not too tight for the average rate, which is 8 to 17 times below
the 1.8e-2 per codeword at which it would lose lock once in 2,400 cycles. A
tap step of 2^-7 written before ``AUTO`` removed every loss in 50 seeds with
and without jitter but made bring-up under jitter worse, and a step of 2^-6
up to the codeword-lock step and 2^-7 from it on is the proposed remedy.

.. code-block:: sh

   python -m dv.studies.cw_loss_study --builds large --ratios 0.7 --seed 600 --seeds 50 --jobs 2
   python -m dv.studies.cw_loss_study --builds large --ratios 0.7 --seed 600 --seeds 50 --jobs 2 --no-jitter
   python -m dv.studies.cw_loss_study --builds large --ratios 0.7 --seed 600 --seeds 50 --jobs 2 \
       --variant tap-step-7

The design takes that remedy as ``ADAPT_STEP.TAPS_LOCK`` (``adapt.rst``), with
a reset value of 6 that keeps one tap step throughout, because the finer step
raised the large build's target 3 ratio on the 0.7 channel past the target.
The study's ``tap-lock-step-6`` variant repeats the reset and ``tap-step-7``
the step of 2^-7 from reset on. With ``TAPS_LOCK`` at 7 no run of seeds 600 to 649 loses codeword lock after its first
valid codeword, with or without jitter. Under jitter the runs come up as
with ``TAPS_LOCK`` at 6, which repeats the two losses of seeds 621 and 627
(47 of 50 runs with a valid codeword, and 22 runs with a restart that is
not a codeword-lock loss), and after the first valid codeword 8.6e-4 of the
codewords are uncorrectable against 2.1e-3, with a detector symbol error
rate of 4.8e-4 against 8.5e-4.

.. code-block:: sh

   python -m dv.studies.cw_loss_study --builds large --ratios 0.7 --seed 600 --seeds 50 --jobs 2 --no-jitter \
       --variant tap-lock-step-7
   python -m dv.studies.cw_loss_study --builds large --ratios 0.7 --seed 600 --seeds 50 --jobs 2 \
       --variant tap-lock-step-7
   python -m dv.studies.cw_loss_study --builds large --ratios 0.7 --seed 600 --seeds 50 --jobs 2 \
       --variant tap-lock-step-6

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

The eye-lock figures come from the commands below, each run with two
processes. The first took 30 minutes and the second 3 minutes. The
last prints every table of the eye-lock section and traces eye lock at the
reset setting. The configured ``FRACTION`` of the runs (24) does not affect
the counts, which are kept for every ``FRACTION``.

.. code-block:: sh

   python -m dv.studies.eye_study --jobs 2 --seeds 3
   python -m dv.studies.eye_study --jobs 2 --seeds 2 --seed 570 --ratios 0.3,0.5        --cases jitter,target --no-damage --out build/studies/eye_study_armed.json
   python -m dv.studies.eye_study --analyse build/studies/eye_study.json        build/studies/eye_study_armed.json --check 23 96

The 0.3 and 0.7 runs were made before the rows ``chosen``, ``chosen_exact``
and ``decided`` were added to the script, so their tables lack them. The
``built`` command exits with status 1 when the lane misses the target in any
case run.

The bring-up figures come from the commands below, each run with one process
(2,383 and 2,312 CPU-s for their 180 runs). The last command prints the
table, the lock-window terms by step and one line per attempt of every run.

.. code-block:: sh

   python -m dv.studies.bring_up_study --ratios 0.3,0.5,0.7 --seed 570 --seeds 30 --jobs 1 \
       --out build/studies/bring_up_jitter_final.json
   python -m dv.studies.bring_up_study --ratios 0.3,0.5,0.7 --seed 570 --seeds 30 --jobs 1 --no-jitter \
       --out build/studies/bring_up_nojitter_final.json
   python -m dv.studies.bring_up_study --attempts --table build/studies/bring_up_jitter_final.json \
       build/studies/bring_up_nojitter_final.json
