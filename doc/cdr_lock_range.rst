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
     - 1.17e6
     - 0.90e6
   * - Locked, no jitter, largest \|SR\|
     - 0.41e6
     - 0.16e6
   * - Slip of 0.1 step per cycle, no jitter, smallest \|SR\| (666 spans)
     - 1.38e6
     - 1.33e6
   * - Slip of 0.1 step per cycle, jitter, smallest \|SR\|
     - 0.17e6
     - 0.14e6
   * - Slip of 0.3 step per cycle, smallest \|SR\|
     - 2.94e6
     - 2.47e6
   * - Locked, jitter, largest \|SF\|
     - 0.34e6
     - 0.43e6
   * - ``ROT_DEAD``, ``FAST_DEAD`` at reset
     - 1.22e6, 0.53e6
     - 1.14e6, 0.69e6

The sums of a locked lane under the jitter grow with the span like noise, not
like a rotation, so a longer span separates them better but acquires more
slowly. With spans of 512 cycles, ``ROT_DEAD`` lies 1.04 (large) and 1.27
(small) times above the largest sum of a locked lane under the jitter, and
1.13 and 1.17 times below every sum of a slip of 0.1 step per cycle without
jitter. The margin of the large build to the locked lane is therefore only
4 % over 684 spans. In the bring-up runs under jitter one adapted lane of the
large build on the 0.3 channel exceeded ``ROT_DEAD`` with a sum of 1.29e6
after its first valid codeword, and restarted for ``PHASE_LOSS``
(``jitter_study.rst``, Bring-up under jitter). Under the jitter a slip of 0.1
step per cycle is caught in 611 (large) and 618 (small) of its 666 spans, and
one of 0.3 step per cycle in every span. Every span sum of a slip has the sign
of its rate. ``FAST_DEAD`` lies 1.57 (large) and 1.61 (small) times above the
largest fast-span sum of a locked lane under the jitter. A step needs a
rotation over a whole rotation span first, so the fast span decides only the
direction of steps that the rotation span has asked for.

Sign of the products
~~~~~~~~~~~~~~~~~~~~

The frequency steps have the right sign only where the vote's zero lies near
the minimum of the error magnitude. ``dv/studies/rotation_sign_study.py``
holds the code at each of the 64 steps at 0 ppm with 1.0 LSB rms noise and
averages the vote sum and the error-magnitude sum per word, over all levels
and over the inner levels as ``mag`` takes them. The area
sum_c vote(c) (mag(c+1) - mag(c)) is the mean product of a phase that turns
through the codes, and it must be negative. The front ends are the start set
(FFE taps 3, 4 and 5 at -8, 64 and -24, target H0 40 and H1 20), the reset
taps (tap 4 at 64, target 64 and 32) and the case FFE and target of the
standard channel with the same post-cursor p. The channels are the three
standard cases and the pre-cursor channels (0.08, 1, p, p/5) of the
acquisition tests (raised cosine of roll-off 0.7, 9.5 LSB per unit level).
Each code runs 96 cycles, of which the first 16 are discarded.

.. code-block:: none

   python -m dv.studies.rotation_sign_study --jobs 1

.. list-table:: Area in units of 1e3, all levels / inner levels
   :header-rows: 1

   * - Front end
     - Channel
     - Large build
     - Small build
   * - Start set
     - 0.3
     - +58.48 / -7.35
     - +14.66 / -1.84
   * - Start set
     - 0.5
     - +5.98 / -11.12
     - +1.40 / -3.01
   * - Start set
     - 0.7
     - -15.42 / -18.32
     - -3.81 / -4.53
   * - Start set
     - (0.08, 1, 0.3, 0.06)
     - +23.12 / -12.20
     - +5.70 / -3.18
   * - Start set
     - (0.08, 1, 0.5, 0.10)
     - +22.46 / -13.07
     - +5.38 / -3.31
   * - Start set
     - (0.08, 1, 0.7, 0.14)
     - +5.12 / -7.38
     - +1.23 / -1.91
   * - Reset taps
     - 0.3
     - -7.54 / -26.82
     - -2.08 / -6.73
   * - Reset taps
     - 0.5
     - -26.18 / -22.67
     - -6.51 / -5.70
   * - Reset taps
     - 0.7
     - -0.18 / -0.35
     - -0.01 / -0.02
   * - Reset taps
     - (0.08, 1, 0.3, 0.06)
     - -33.27 / -31.16
     - -8.22 / -7.83
   * - Reset taps
     - (0.08, 1, 0.5, 0.10)
     - -63.16 / -54.07
     - -15.51 / -13.27
   * - Reset taps
     - (0.08, 1, 0.7, 0.14)
     - -25.55 / -21.77
     - -6.37 / -5.41
   * - Case
     - 0.3
     - -195.92 / -120.26
     - -48.52 / -29.89
   * - Case
     - 0.5
     - -201.82 / -113.16
     - -49.60 / -27.97
   * - Case
     - 0.7
     - -106.85 / -45.20
     - -26.33 / -11.25
   * - Case
     - (0.08, 1, 0.3, 0.06)
     - -1.99 / +0.56
     - -0.54 / +0.09
   * - Case
     - (0.08, 1, 0.5, 0.10)
     - -96.44 / -66.78
     - -24.29 / -16.82
   * - Case
     - (0.08, 1, 0.7, 0.14)
     - -27.40 / -0.35
     - -6.72 / -0.05

Over all levels the start set gives a positive area on every channel except
the standard 0.7 channel, in both builds, so that its frequency steps would
speed a rotation up. Over the inner levels the area is negative for every
front end and channel except three, in which it lies close to zero in both
builds and the products give no direction. These are the reset taps on the
standard 0.7 channel, where the vote sum stays within 12.0 (large) and 6.5
(small) per word and the area over all levels is close to zero as well, and
the case settings on the 0.3 and 0.7 pre-cursor channels, where the area over
all levels is negative. With other noise samples and 400 cycles per code
(``--seed 1000 --cycles 400``) the inner-level areas of these three cases lie
between -0.35e3 and +0.03e3, and every area outside these three cases keeps
its sign.

The integral gain stays halved until phase lock (``KI_EXTRA`` 1 at reset),
because the mean vote of a phase that has not settled in the eye winds the
integrator away from the line's rate. In the bring-up runs at 0 ppm
(``jitter_study.rst``, Bring-up under jitter, 30 seeds per case) the
integrator still stood at up to 8.6 ppm when CDR acquire ended (small build,
0.7 channel, jitter). In four of those runs the integral hold of the
following steps kept that rate, and the phase turned more than 2 UI with
phase lock held.

Results
-------

The grid covers both builds, the three channels, offsets of -0.9, -0.75,
-0.6, -0.3, 0, +0.3, +0.6, +0.75 and +0.9 of the slew limit and eight initial
phases from -0.5 UI in steps of 1/8 UI, with the reset settings and 6,000
cycles per run. Each row below holds the runs of one offset (three channels
and eight phases).

.. code-block:: none

   python -m dv.studies.cdr_acq_study --builds large small --phases 8 --jobs 2 --beyond-cycles 60000

.. list-table::
   :header-rows: 1

   * - Offset (of the slew limit)
     - Large, runs that meet it
     - Large, latest lock
     - Small, runs that meet it
     - Small, latest lock
   * - -0.90
     - 24 of 24
     - 3,327
     - 22 of 24
     - 4,351
   * - -0.75
     - 24 of 24
     - 3,071
     - 21 of 24
     - 3,327
   * - -0.60
     - 24 of 24
     - 3,327
     - 23 of 24
     - 3,583
   * - -0.30
     - 24 of 24
     - 2,047
     - 24 of 24
     - 3,071
   * - 0
     - 24 of 24
     - 1,791
     - 23 of 24
     - 1,791
   * - +0.30
     - 24 of 24
     - 2,815
     - 24 of 24
     - 3,327
   * - +0.60
     - 24 of 24
     - 3,327
     - 24 of 24
     - 3,327
   * - +0.75
     - 24 of 24
     - 3,839
     - 24 of 24
     - 3,839
   * - +0.90
     - 24 of 24
     - 3,071
     - 23 of 24
     - 4,095

424 of the 432 runs meet the requirement, all 216 of the large build and 208
of the small build. No run slipped a symbol after phase lock was set, and the
integrator stayed inside its band in every run (at most 0.63 of the band, at
zero offset where the band is 1 ppm). The frequency steps ended by cycle
2,057 in the large build and 3,089 in the small build. Two runs of the small
build lock late, after 4,095 and 4,351 cycles (0.7 channel at +0.9 from
0.25 UI, 0.3 channel at -0.9 from -0.25 UI). Six runs of the small build drop
phase lock once after setting it, without a slip (0.3 channel at -0.75 from
-0.5 and 0.375 UI, 0.5 channel at zero offset from -0.5 UI, 0.7 channel at
-0.9 and -0.75 from 0.125 UI and at -0.6 from -0.25 UI). These misses are
known issues.

Beyond the slew limit (the 0.5 channel at 1.001 times the limit and at
+-300 ppm, 60,000 cycles each) phase lock was never set, with 20 (large) and
22 to 23 (small) slips at 1.001 times the limit and 1,961 (large) and 523 to
524 (small) at 300 ppm. Under the target 3 jitter at 0 ppm (20,000 cycles per
channel) every run locked after 1,279 cycles and held lock without a slip,
the integrator within 0.42 ppm of 0.

RTL runs
--------

The CI clock-recovery tests were run on the RTL of the lock-detection revision
in both builds (``make test``), and every run matched the model in every
compared cycle. ``cdr_lock_zero_ppm``, ``cdr_lock_edge_ppm``,
``cdr_wrap_no_slip``, ``cdr_hold_and_step``, ``cdr_restart_clears_integrator``,
``cdr_lock_at_wrap``, ``cdr_beyond_limit``, ``cdr_beyond_limit_valid``,
``cdr_jitter_lock``, ``cdr_false_frequency``, ``cdr_rotation_jitter_quiet``,
``acq_manual_precursor``, ``acq_manual_precursor_from_reset``,
``acq_slow_slip`` and ``acq_auto_precursor`` pass. ``cdr_past_slew_limit``
fails in both builds: from reset at 1.5 times the slew limit the code steps
against the offset 80 times (large) and 44 times (small) before the first
frequency step, which comes after the second rotation span.
``cdr_false_frequency_travel`` fails in both builds: after the line returns
to 0 ppm with the integrator at +60 ppm (large) or +120 ppm (small), phase
lock reads set for 253 cycles while the phase turns 1.83 and 2.22 UI, against
1 UI in the test, and falls at the first lock window end on the magnitude
term. In the small build ``acq_manual_precursor_relock`` sets no phase lock
in its first acquisition within the 3,000 cycles before the second reset, and
the first acquisition of ``acq_manual_precursor_pair`` locks after 4,352
cycles, then holds. These are known failures.

The long clock-recovery tests below were run on the RTL of the
lock-detection revision without its last change (a window sum of 0 leaves
the magnitude floor empty), with ``python dv/tests/top/run.py --build
<build> --long --no-build --jobs 2 --shards 2 --tests <test>``, and every
completed run matched the model in every compared cycle. The RTL grids
(``cdr_acquire_grid_post0*_long`` with their single-run tests) hold 0, +-0.3,
+-0.6 and +-0.9 of the slew limit from eight phases on each channel, with
other noise samples than the model grid above. In the large build all 168
runs meet the requirement, and in the small build 163. No run slipped a
symbol after phase lock. Five runs of the small build drop phase lock once
after setting it: the 0.3 channel at -0.6 of the limit from -0.5 and
0.375 UI, the 0.5 channel at 0 ppm from -0.5 UI (run 24) and the 0.7 channel
at -0.9 of the limit from -0.5 and -0.375 UI. They are known failures.

``cdr_lock_range_long`` and ``cdr_lock_all_channels_long`` pass in both
builds, so every start locks up to 0.92 of the slew limit. At 1.001 times
the limit and at +-300 ppm the small build never set phase lock in 200,000
cycles per case (``cdr_beyond_limit_long``, ``cdr_beyond_limit_valid_long``),
and the large-build run was not made on this RTL. ``cdr_jitter_lock_long``
passes in both builds. The Verification document (Clock recovery) gives the
figures of each test.

Target 2 (lock at ±300 ppm) stays a miss, because the code moves at most one
step per cycle, which follows 97.7 ppm in the large build and 195 ppm in the
small build (``cdr_target2_300ppm``).
