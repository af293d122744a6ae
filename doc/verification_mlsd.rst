Sequence detector verification
==============================

``avr_mlsd`` has a testbench of its own in ``dv/tests/mlsd``. It drives
``eq_i``, ``target_i``, ``rel_shift_i`` and ``rst_ni`` in every cycle,
records ``det_o`` in every cycle, and afterwards compares every recorded word
with the cycle model ``dv/model/mlsd.py`` (symbol and both reliabilities of
every position). The model is written from ``mlsd.rst`` alone and follows its
arithmetic exactly, including the distance clip, the branch-metric unit and
the reliability scale. Its hard
decisions are checked against a plain one-step Viterbi detector with
traceback on the same branch metrics, on every record in which no compare
along the decided path ties, and its reliabilities against the max-log metric
gap of every bit, which no soft-output rule of this kind can undercut
(``dv/tests/test_model_mlsd.py``).

The floating-point reference of target 4 is ``dv/model/viterbi.py``, a
four-state maximum-likelihood detector that traces the whole record back from
its best final state, so its path memory is the record length. It is checked
against an exhaustive search over short records, decodes noise-free records
exactly, makes no error at 30 dB and beats a one-tap decision-feedback slicer
on a 0.7 post-cursor (``dv/tests/test_model_viterbi.py``). The demapper model
``dv/model/demap.py`` and its checks (``dv/tests/test_model_demap.py``) follow
``demap.rst``.

Each build is compiled once under ``build/`` and shared by all tests of the
build. Every test has a cycle watchdog, the RTL runs with ``--assert`` and
random initial register values, and the seeds are fixed. An RTL assertion
that fails in the log fails the run.

.. code-block:: sh

   python dv/tests/mlsd/run.py --build small --jobs 2
   python dv/tests/mlsd/run.py --build large --jobs 2
   python dv/tests/mlsd/run.py --build small --long --jobs 2
   python dv/tests/mlsd/run.py --build large --long --jobs 2

``make test`` runs the quick set of both builds through ``dv/run_tests.py``,
and ``make test-long`` runs the long set. The quick set holds the unit tests
only, and the long set holds them and the target 4 measurements.

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``random_samples``
     - Uniform random samples, first with one random target, then with the
       target and ``rel_shift_i`` drawn anew in every cycle.
   * - ``channel_samples``
     - Two-tap targets with post-cursors 0.3, 0.5 and 0.7 at noise
       deviations 2, 6, 9 and 14, and the detector targets of the three
       channel models in ``dv/tests/cases``.
   * - ``error_events_at_boundaries``
     - Error events of one to four symbols placed across every block
       boundary, the input word boundary and the output word boundary, with
       samples pulled just past the midpoint towards the wrong sequence, onto
       the midpoint, and short of it. Besides the comparison with the model,
       the test requires that more than half of the placed events are decided
       and that at least 20 decided events straddle each of the three kinds
       of edge.
   * - ``tie_cases``
     - Samples exactly between expected values, a target without
       post-cursor, a target without main cursor, sixteen equal expected
       values and small alphabets of samples and expected values.
   * - ``saturated_inputs``
     - Samples of -128 and 127, expected values of -512 and 511, and a
       target whose peaks exceed the sample range.
   * - ``target_changes_under_traffic``
     - Channel traffic with the target and ``rel_shift_i`` changing after
       1 to 40 cycles.
   * - ``reset_in_mid_traffic``
     - ``rst_ni`` low for one to three cycles at four points of a channel
       record, with traffic running straight on after each release.
   * - ``target4_*``
     - Target 4, below.

Target 4
--------

Target 4 is measured on the three channel models of ``dv/tests/cases``,
which ``dv/model/gen_channels.py`` generates. Each is a three-pole low-pass
whose first post-cursor is 0.3, 0.5 or 0.7 of the main cursor. The generator
designs the FFE of each build for a two-tap target whose post-cursor is at
most 0.75 of the main cursor, the detector's limit at reset, and records the
taps, ``H0``, ``H1`` and the four levels.

.. list-table::
   :header-rows: 1

   * - Case
     - Channel post-cursor
     - Detector target ``H1``/``H0``
     - Levels
   * - ``channel_post03``
     - 0.3
     - 23/64
     - -60, -20, 20, 60
   * - ``channel_post05``
     - 0.5
     - 38/64
     - -60, -20, 20, 60
   * - ``channel_post07``
     - 0.7
     - 48/64
     - -54, -18, 18, 54

The two builds receive the same taps and settings, because the 12 taps of the
small build already hold every tap that the design leaves nonzero.

For a channel model the testbench sends random PAM4 symbols through the
pulse response at the reference phase, adds white Gaussian noise at the ADC
input, rounds and saturates to the 7-bit ADC, doubles the sample as the
capture trim does at unity gain, and runs the FFE of the case with its
rounding and saturation to 8 bits. The equalized samples therefore carry the
residual ISI of the case and noise coloured by the FFE. The RTL and the
floating-point detector get the same equalized samples and the same target,
the RTL as rounded expected values on ``target_i`` and the floating-point
detector as the exact values ``H0``·l(c) + ``H1``·l(p). The SNR is the mean
power of the main cursor times the levels (-3, -1, 1, 3) at the ADC input
over the noise variance.

The SNR at which the floating-point detector reaches a symbol error rate of
1e-3 is found first on a separate record (4e5 symbols in the long run, 1e5 in
the quick one) by narrowing an SNR grid three times and interpolating the
logarithm of the error rate. A fresh record at that SNR then goes to both
detectors. Errors are counted over every stream symbol after the first word.
The ratio is the quotient of the two error counts. Its 95% interval comes
from the spread of paired batch counts (100 batches in the long run, 40 in
the quick one), because the two detectors see the same noise and their
errors come in events of several symbols. Each error rate is also given with
its 95% Clopper-Pearson interval on the symbol error count. That interval
treats symbol errors as independent, so it is narrower than the true one by
about the square root of the mean event length. The test passes when the
measured ratio is at most 1.25, with at least 100 reference errors and a reference
error rate between 5e-4 and 2e-3.

Plain two-tap targets of 0.3, 0.5 and 0.7 with the levels -60, -20, 20, 60
are measured in the long run as well. Their noise is added to the two-tap
samples at the detector input, and their SNR is taken there with those
levels.

The long run (``make test-long``) measures the channel models and the plain
targets with 2e6 symbols each. ``make test`` measured the three channel
models with 2e5 symbols each until this release, and a single channel can
still be run at that length with ``--testcase`` and no ``--long``.

Results
-------

The runs below used Verilator 5.052 with ``--assert``, random initial
register values and fixed seeds. The 65 model self-checks
(``python -m pytest dv/tests/test_model_mlsd.py dv/tests/test_model_viterbi.py
dv/tests/test_model_demap.py dv/tests/test_model_channel.py``) pass.

Both builds passed the quick set (``python dv/tests/mlsd/run.py --build small
--jobs 2`` and the same with ``--build large``) while it still held the
target 4 records at 2e5 symbols. Every recorded ``det_o`` word of every test
equalled the model, the target 4 records included, and no RTL assertion
failed. In ``error_events_at_boundaries`` the decided events that
straddle an edge number as follows.

.. list-table::
   :header-rows: 1

   * - Edge
     - Small build
     - Large build
   * - Block
     - 152 of 269
     - 318 of 612
   * - Input word
     - 28 of 53
     - 33 of 61
   * - Output word
     - 33 of 74
     - 36 of 66

That quick set gave these target 4 ratios with 2e5 symbols per record.

.. list-table:: Target 4, quick run, ratio and 95% interval
   :header-rows: 1

   * - Case
     - Small build
     - Large build
   * - ``channel_post03``
     - 1.032 (0.965 to 1.099)
     - 1.021 (0.950 to 1.093)
   * - ``channel_post05``
     - 1.000 (0.932 to 1.068)
     - 0.985 (0.931 to 1.038)
   * - ``channel_post07``
     - 1.083 (0.932 to 1.234)
     - 1.137 (0.946 to 1.328)

The long figures below come from ``python dv/tests/mlsd/run.py --build small
--long --jobs 1 --testcase target4_channel_post07`` and the same command for
the other two channel models and for the large build. Errors are counted over
1,999,920 symbols per record in the small build and 1,999,840 in the large
one. Every recorded word of these records equals the model as well. All six
records were run again on this release's RTL with the same error counts, and
so were the long set's plain two-tap targets, whose ratios are given in the
Target 4 section of the verification manual.

.. list-table:: Target 4, long run, three channel models
   :header-rows: 1

   * - Case
     - Build
     - SNR (dB)
     - Reference SER (95%)
     - RTL SER (95%)
     - Ratio (95%)
     - Result
   * - ``channel_post03``
     - small
     - 16.91
     - 1.079e-3 (1.034e-3 to 1.125e-3)
     - 1.118e-3 (1.072e-3 to 1.165e-3)
     - 1.037 (1.017 to 1.056)
     - Pass
   * - ``channel_post03``
     - large
     - 16.91
     - 1.089e-3 (1.043e-3 to 1.135e-3)
     - 1.104e-3 (1.058e-3 to 1.151e-3)
     - 1.014 (0.996 to 1.032)
     - Pass
   * - ``channel_post05``
     - small
     - 17.64
     - 1.104e-3 (1.058e-3 to 1.151e-3)
     - 1.096e-3 (1.050e-3 to 1.142e-3)
     - 0.992 (0.968 to 1.016)
     - Pass
   * - ``channel_post05``
     - large
     - 17.64
     - 1.101e-3 (1.055e-3 to 1.148e-3)
     - 1.077e-3 (1.032e-3 to 1.123e-3)
     - 0.978 (0.959 to 0.997)
     - Pass
   * - ``channel_post07``
     - small
     - 22.19
     - 1.036e-3 (9.919e-4 to 1.082e-3)
     - 1.242e-3 (1.194e-3 to 1.292e-3)
     - 1.199 (1.140 to 1.258)
     - Pass
   * - ``channel_post07``
     - large
     - 22.19
     - 9.896e-4 (9.465e-4 to 1.034e-3)
     - 1.183e-3 (1.136e-3 to 1.232e-3)
     - 1.196 (1.127 to 1.264)
     - Pass

The three channel models meet target 4 in both builds. On the first two the
detector is within 4% of the floating-point detector. On ``channel_post07``
the ratio is 1.20 in both builds, and the upper end of its 95% interval (1.258
small, 1.264 large) lies above 1.25, so these records do not exclude a small
miss on that channel. Its error events are longer (about 3.5 symbols against
1.1 on ``channel_post03``). The study in ``mlsd.rst`` puts a plain two-tap
target of 0.75 with white noise at 1.03, so the excess on this channel goes
with the residual ISI and the FFE-coloured noise of its equalized samples.

On a machine shared with other builds, the quick set took 5 minutes for the
small build and 8.5 minutes for the large build at two jobs, the Verilator
compile included. On this release's RTL a long record took about one minute
in either build, after a Verilator compile of about half a minute (small) and
one and a half minutes (large).
