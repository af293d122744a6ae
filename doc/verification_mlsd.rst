Sequence detector verification
==============================

``avr_mlsd`` has a testbench of its own in ``dv/tests/mlsd``. It drives
``eq_i``, ``target_i``, ``rel_shift_i`` and ``rst_ni`` in every cycle,
records ``det_o`` in every cycle, and afterwards compares every recorded word
with the cycle model ``dv/model/mlsd.py`` (symbol and both reliabilities of
every position). The model is written from ``mlsd.rst`` alone. Its hard
decisions are checked against a plain one-step Viterbi detector with
traceback on the same branch metrics, and its reliabilities against the
max-log metric gap of every bit, which no soft-output rule of this kind can
undercut (``dv/tests/test_model_mlsd.py``).

The floating-point reference of target 4 is ``dv/model/viterbi.py``, a
four-state maximum-likelihood detector that traces the whole record back from
its best final state, so its path memory is the record length. It is checked
against an exhaustive search over short records, decodes noise-free records
exactly, makes no error at 30 dB and beats a one-tap decision-feedback slicer
on a 0.7 post-cursor (``dv/tests/test_model_viterbi.py``). The demapper model
``dv/model/demap.py`` and its checks (``dv/tests/test_model_demap.py``) follow
``demap.rst``.

Each build is compiled once under ``build/`` and shared by all tests of the
build. Every test has a cycle watchdog, the RTL runs with
``--assert`` and random initial register values, and the seeds are fixed.

.. code-block:: sh

   python dv/tests/mlsd/run.py --build small --jobs 2
   python dv/tests/mlsd/run.py --build large --jobs 2
   python dv/tests/mlsd/run.py --build small --long --jobs 6
   python dv/tests/mlsd/run.py --build large --long --jobs 6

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
       deviations 2, 6, 9 and 14, and the equalized targets of the three
       channel models in ``dv/tests/cases``.
   * - ``error_events_at_boundaries``
     - Error events of one to four symbols placed across every block
       boundary, the input word boundary and the output word boundary, with
       samples pulled just past the midpoint towards the wrong sequence, onto
       the midpoint, and short of it. The test also checks that most placed
       events are really decided.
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

For each target, the SNR at which the floating-point detector reaches a
symbol error rate of 1e-3 is found first on a separate record, then a fresh
record at that SNR is given to the RTL and to the floating-point detector.
Both see the same 8-bit samples (rounded and saturated), the RTL with the
expected values rounded to integers and the floating-point detector with the
exact ones. The SNR is the mean power of the main cursor times the levels
(-60, -20, 20, 60) over the noise variance. Errors are counted over every
stream symbol after the first word. The 95% interval of the ratio comes from
the spread of paired batch counts (100 batches in the long run, 40 in the
quick one). The test passes when the ratio is at most 1.25.

The team's three channel models have first post-cursors of 0.3, 0.5 and 0.7.
Their equalizer settings leave the detector two-tap targets of 23/64, 38/64
and 61/64. Plain two-tap targets of 0.3, 0.5 and 0.7 are measured as well.
The quick version runs in the normal test target with 2e5 symbols per target
and the same limit of 1.25, so its intervals are wider. The long version,
with 2e6 symbols per target, runs outside it (``--long``).

Results
-------

The runs below used Verilator 5.052 with ``--assert``, random initial
register values and fixed seeds. The 48 model self-checks
(``python -m pytest dv/tests/test_model_mlsd.py dv/tests/test_model_viterbi.py
dv/tests/test_model_demap.py``) pass.

In both builds every recorded ``det_o`` word of every test equals the model,
the target 4 records included. Both runs still end as failed, for two
reasons. The RTL assertion ``a_end_symbol`` in
``avr_mlsd_stage`` fails at the first rising edge after every release of
``rst_ni`` (120 instances in the small build and 240 in the large one, once
per release), and target 4 is missed on the third channel model.

.. list-table:: Target 4, long run, 2e6 symbols per target
   :header-rows: 1

   * - Target
     - Post-cursor
     - SNR (dB)
     - Build
     - Reference SER
     - RTL SER
     - Ratio (95% interval)
     - Result
   * - ``channel_post03``
     - 23/64
     - 16.64
     - small
     - 1.106e-3
     - 1.108e-3
     - 1.002 (0.983 to 1.021)
     - Pass
   * - ``channel_post03``
     - 23/64
     - 16.64
     - large
     - 1.088e-3
     - 1.092e-3
     - 1.004 (0.986 to 1.021)
     - Pass
   * - ``channel_post05``
     - 38/64
     - 16.35
     - small
     - 1.020e-3
     - 1.026e-3
     - 1.006 (0.986 to 1.026)
     - Pass
   * - ``channel_post05``
     - 38/64
     - 16.35
     - large
     - 1.004e-3
     - 1.007e-3
     - 1.002 (0.983 to 1.022)
     - Pass
   * - ``channel_post07``
     - 61/64
     - 15.96
     - small
     - 1.125e-3
     - 1.693e-3
     - 1.505 (1.396 to 1.613)
     - Fail
   * - ``channel_post07``
     - 61/64
     - 15.96
     - large
     - 1.022e-3
     - 1.504e-3
     - 1.472 (1.353 to 1.591)
     - Fail
   * - ``two_tap_03``
     - 0.3
     - 16.80
     - small
     - 1.029e-3
     - 1.033e-3
     - 1.004 (0.995 to 1.013)
     - Pass
   * - ``two_tap_03``
     - 0.3
     - 16.80
     - large
     - 9.996e-4
     - 1.001e-3
     - 1.001 (0.992 to 1.010)
     - Pass
   * - ``two_tap_05``
     - 0.5
     - 16.50
     - small
     - 1.003e-3
     - 1.008e-3
     - 1.004 (0.989 to 1.020)
     - Pass
   * - ``two_tap_05``
     - 0.5
     - 16.50
     - large
     - 9.871e-4
     - 1.007e-3
     - 1.020 (1.001 to 1.039)
     - Pass
   * - ``two_tap_07``
     - 0.7
     - 16.20
     - small
     - 1.148e-3
     - 1.158e-3
     - 1.008 (0.992 to 1.024)
     - Pass
   * - ``two_tap_07``
     - 0.7
     - 16.20
     - large
     - 1.167e-3
     - 1.182e-3
     - 1.013 (0.996 to 1.030)
     - Pass

.. list-table:: Target 4, quick run, 2e5 symbols per target, ratio and 95% interval
   :header-rows: 1

   * - Target
     - Small build
     - Large build
   * - ``channel_post03``
     - 0.984 (0.924 to 1.044)
     - 1.069 (1.012 to 1.127)
   * - ``channel_post05``
     - 1.044 (0.991 to 1.096)
     - 0.995 (0.939 to 1.051)
   * - ``channel_post07``
     - 1.351 (1.088 to 1.613), fail
     - 1.710 (1.127 to 2.292), fail
   * - ``two_tap_03``
     - 1.021 (0.996 to 1.045)
     - 1.027 (0.996 to 1.059)
   * - ``two_tap_05``
     - 1.005 (0.944 to 1.066)
     - 0.965 (0.925 to 1.005)
   * - ``two_tap_07``
     - 0.975 (0.917 to 1.033)
     - 1.018 (0.982 to 1.053)

The long figures come from ``python dv/tests/mlsd/run.py --build small
--long`` and the same command with ``--build large``. The quick figures come
from the commands without ``--long``. On a machine shared with other builds,
the Verilator compile took about 40 minutes for the small build and longer
for the large one, the quick run about four minutes per build at three jobs,
and the long run about eleven minutes for the large build at six jobs.

The RTL equals the model bit for bit on the failing record as well, so the
loss on a target of 61/64 comes from the block detector that ``mlsd.rst``
specifies (8 warm-up and 8 look-ahead symbols per block), not from the
implementation. The detector meets target 4 on every two-tap target from 0.3
to 0.7. The requirement's range of 0.3 to 0.7 can be read as bounding the
channel's first post-cursor or the detector's target. On the first reading
the third channel model fails target 4, on the second it lies outside the
range.
