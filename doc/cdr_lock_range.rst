Clock-recovery lock range
=========================

The acquisition design of ``avr_cdr`` is settled in a model study. The study
runs the channel, capture, FFE and slicer on the bit-exact unit models, with
each channel's equalizer and detector settings, delays their words as the
clock recovery sees them, and closes the loop through the bit-exact
clock-recovery model with the register settings of reset. Each run starts from
reset with the loop enabled, at a frequency offset and an initial phase, with
1.0 LSB rms noise. The top-level tests compare the RTL with the same model
word for word in every run.

A run meets the requirement when phase lock is set within 4,000 cycles, no
symbol slips from then on, phase lock stays set, and the integrator stays
within the larger of 5 % of the offset and 1 ppm over the last 1,000 cycles of
the run.

Rotational detector
-------------------

The loop alone pulls in only to about 40 % of the slew limit, because while
the phase rotates the mean vote drives the integrator away from the offset.
On the 0.7 channel the vote sum is negative over most of a UI, and its mean
while slipping is about -15 per cycle (large build). The rotational detector
of ``cdr.rst`` measures the direction of a rotation directly and needs no
dwell per frequency.

Its dead zones come from the span sums of the same front end with the dead
zones out of reach, so that the loop never steps or fails lock on them. A
locked run closes the loop at 0 ppm for 40,000 cycles and keeps the sums
after the first phase lock. A slip run opens the loop (KP_SHIFT and KI_SHIFT
31, ``FD_EN`` clear) with the line at a fixed rate in steps per cycle. The
noise is the 1e-3 point of each build and channel (4.263, 2.985 and 1.216 LSB
rms large, 4.303, 2.996 and 1.237 small), the jitter that of target 3, three
seeds per case on the three channels.

.. code-block:: none

   python -m dv.studies.rotation_study --jobs 2 --cycles 40000 --seeds 3 --rates 0.1 -0.1 0.3 -0.3

.. list-table:: Largest and smallest span sums
   :header-rows: 1

   * - Case
     - Large build
     - Small build
   * - Locked, jitter, largest \|SR\| (684 spans)
     - 1.93e6
     - 1.52e6
   * - Locked, no jitter, largest \|SR\|
     - 0.38e6
     - 0.22e6
   * - Slip of 0.1 step per cycle, no jitter, smallest \|SR\| (666 spans)
     - 3.65e6
     - 3.53e6
   * - Slip of 0.1 step per cycle, jitter, smallest \|SR\|
     - 2.04e6
     - 1.65e6
   * - Slip of 0.3 step per cycle, smallest \|SR\|
     - 10.0e6
     - 8.5e6
   * - Locked, jitter, largest \|SF\|
     - 0.63e6
     - 0.65e6
   * - ``ROT_DEAD``, ``FAST_DEAD`` at reset
     - 3.01e6, 1.05e6
     - 2.62e6, 1.05e6

The sums of a locked lane under the jitter grow with the span like noise, not
like a rotation, so a longer span separates them better but acquires more
slowly. With spans of 512 cycles, ``ROT_DEAD`` lies 1.56 (large) and 1.72
(small) times above the largest sum of a locked lane under the jitter, and
below every sum of a slip of 0.1 step per cycle without jitter. Under the
jitter a slip of 0.1 step per cycle is caught in most spans, and one of 0.3
step per cycle in every span. ``FAST_DEAD`` lies 1.6 times above the largest
fast-span sum of a locked lane under the jitter. A step needs a rotation
over a whole rotation span first, so the fast span decides only the
direction of steps that the rotation span has asked for.

The sums depend on the eye. With the start set on the 0.7 channel, the
phase slipped 8.9 UI in CDR acquire of a small-build bring-up while no span
exceeded 0.75e6, and the phase detector's integral path wound the integrator
to -22 ppm with no offset on the line. The integral gain therefore stays
lowered until phase lock, which kept the integrator within 1.3 ppm in those
runs.

Results
-------

The grid covers both builds, the three channels, offsets of -0.9, -0.75,
-0.6, -0.3, 0, +0.3, +0.6, +0.75 and +0.9 of the slew limit and eight initial
phases from -0.5 UI in steps of 1/8 UI, with the reset settings and 6,000
cycles per run. Each row below holds the runs of one offset (three channels
and eight phases).

.. code-block:: none

   python -m dv.studies.cdr_acq_study --builds large small --phases 8 --jobs 3 --beyond-cycles 60000

.. list-table::
   :header-rows: 1

   * - Offset (of the slew limit)
     - Large, runs that meet it
     - Large, latest lock
     - Small, runs that meet it
     - Small, latest lock
   * - -0.90
     - 24 of 24
     - 3,583
     - 24 of 24
     - 3,327
   * - -0.75
     - 24 of 24
     - 3,327
     - 23 of 24
     - 3,839
   * - -0.60
     - 24 of 24
     - 3,839
     - 21 of 24
     - 4,351
   * - -0.30
     - 24 of 24
     - 2,303
     - 24 of 24
     - 3,071
   * - 0
     - 24 of 24
     - 1,791
     - 22 of 24
     - 2,047
   * - +0.30
     - 24 of 24
     - 2,303
     - 23 of 24
     - 3,327
   * - +0.60
     - 24 of 24
     - 3,583
     - 23 of 24
     - 3,327
   * - +0.75
     - 23 of 24
     - 4,351
     - 23 of 24
     - 3,327
   * - +0.90
     - 24 of 24
     - 3,583
     - 22 of 24
     - 2,815

420 of the 432 runs meet the requirement. No run slipped a symbol after
phase lock was set, and the integrator stayed inside its band in every run
(at most 0.62 of the band, at zero offset where the band is 1 ppm). The
frequency steps ended by cycle 3,089. Two runs lock late, after 4,351 cycles
(large, 0.3 channel, +0.75 from 0.125 UI, and small, 0.7 channel, -0.6 from
0.125 UI). Ten runs of the small build drop phase lock once after setting it,
without a slip. Two of them start at the edge of the eye at zero offset,
where the phase detector balances as it does at the centre, so phase lock is
set while the phase still rests there, and is lost when the phase falls to
the centre. In the others the phase is still settling toward the eye centre
after the last frequency step when Rt clears, and phase lock is set at the
next window end. The settling adds a span sum above ``ROT_DEAD`` (6.2e6 in
the small build on the 0.7 channel at +0.9 from -0.25 UI), and phase lock is
lost at the window end after it and set again 768 cycles later. These misses
are known issues.

Beyond the slew limit (the 0.5 channel at 1.001 times the limit and at
+-300 ppm, 60,000 cycles each) phase lock was never set, with 20 to 23 slips
at 1.001 times the limit and 523 to 1,961 at 300 ppm. Under the target 3
jitter at 0 ppm (20,000 cycles per channel) every run locked after 1,279
cycles and held lock without a slip, the integrator within 0.42 ppm of 0.

RTL runs
--------

The CI clock-recovery tests were run on the RTL of this design in both builds
(``python dv/tests/top/run.py --build large small``), and every run matched
the model in every compared cycle. ``cdr_lock_zero_ppm``, ``cdr_lock_edge_ppm``
(lock read at 4,000 cycles), ``cdr_wrap_no_slip``, ``cdr_hold_and_step``,
``cdr_restart_clears_integrator``, ``cdr_lock_at_wrap``,
``cdr_beyond_limit``, ``cdr_beyond_limit_valid``, ``cdr_jitter_lock``,
``cdr_false_frequency``, ``cdr_rotation_jitter_quiet``, ``acq_manual_precursor``
and ``acq_slow_slip`` pass. ``cdr_past_slew_limit`` fails in both builds: from
reset at 1.5 times the slew limit the code steps against the offset 67 times
(large) and 41 times (small) before the first frequency step, which comes
after the second rotation span. ``cdr_false_frequency_travel`` fails in both
builds: after the line returns to 0 ppm with the integrator at +60 ppm (large)
or +120 ppm (small), phase lock reads set for 498 and 510 cycles while the
phase turns 2.12 and 4.08 UI, against 1 UI in the test. Both are known
failures. The long pre-cursor tests give the figures of the README (Measured
results and Known issues): manual acquisition locks within 3,840 cycles at
every offset in the large build and misses 3 of 76 in the small build,
automatic bring-up reaches valid data in 2 of 18 runs (large) and none of 18
(small), for the sign limit given in ``cdr.rst`` (Rotational detector).

The long clock-recovery tests were run on the RTL of this design with ``python
dv/tests/top/run.py --build <build> --long --no-build --jobs 1 --tests
<test>``, the large build's 0.3 and 0.7 grids split with ``--shards 3 --jobs
3``, and every completed run matched the model in every compared cycle. The RTL grids
(``cdr_acquire_grid_post0*_long`` with their single-run tests) hold 0, +-0.3,
+-0.6 and +-0.9 of the slew limit from eight phases on each channel, with
other noise samples than the model grid above. In the large build 166 of the
168 runs meet the requirement, and in the small build 162. No run slipped a
symbol after phase lock, and every integrator settled within 0.10 of its band.
Run 24 of the 0.5 grid (0 ppm from -0.5 UI) in both builds and four more runs
of the small build drop phase lock once for 512 cycles, as the small-build
model runs above do, and two runs at -0.6 of the limit lock late, after 4,609
cycles (large, 0.3 channel) and 4,353 cycles (small, 0.7 channel). They are
known failures.

``cdr_lock_range_long`` finds lock from every start up to 0.92 of the limit in
both builds, except at 0.8 of the limit in the large build, where at least one
of its six starts failed. At 1.001 times the limit and at +-300 ppm the small
build never set phase lock in 200,000 cycles per case
(``cdr_beyond_limit_long``), and the large-build run was not completed. The
Verification document (Clock recovery) gives the figures of each test.

Target 2 (lock at ±300 ppm) stays a miss, because the code moves at most one
step per cycle, which follows 97.7 ppm in the large build and 195 ppm in the
small build (``cdr_target2_300ppm``).
