Clock-recovery lock range
=========================

The acquisition design of ``avr_cdr`` was settled in a model study before
the RTL was written. The study runs the channel, capture, FFE and slicer on
the bit-exact unit models, with each channel's equalizer and detector
settings, and closes the loop through a fixed-point model of the loop,
frequency detector and lock detector written from the clock-recovery
document. Each run starts from reset with the loop enabled, at a frequency
offset and an initial phase, with 1.0 LSB rms noise. The RTL was compared with
the study's loop model cycle by cycle in two closed-loop runs of 6,000 cycles
(large build at 80 ppm, small build at -170 ppm on the 0.7 channel), and the
code and the phase-lock flag matched in every cycle.

.. code-block:: none

   python -m dv.studies.cdr_acq_study --builds large small --phases 8

A run meets the requirement when phase lock is set within 4,000 cycles, no
symbol slips from then on, phase lock stays set, and the integrator stays
within the larger of 5 % of the offset and 1 ppm over the last 1,000 cycles of
the run.

Choice of detector
------------------

The loop alone pulls in only to about 40 % of the slew limit, because while
the phase rotates the mean vote drives the integrator away from the offset.
On the 0.7 channel the vote sum is negative over most of a UI, and its mean
while slipping is about -15 per cycle (large build). A stepped frequency
search was not tried. The rotational frequency detector was taken because it
needs no dwell per frequency and measures the direction of the rotation
directly.

The first form of the detector (one window of vote sums against the change of
the magnitude sum, two agreeing votes, a silent window restarting the
agreement, full integral gain throughout, KP_SHIFT 7 and KI_SHIFT 15 in
both builds) reached phase lock on most of the
grid but failed in two ways. On the 0.7 channel at +0.9 of the limit the votes
were too rare to outrun the integral path, and the integrator settled near
-92 ppm (large build), where the rotation of 0.46 UI per window aliases the
detector. In the small build at zero offset the detector stepped the
integrator on noise, and 3 of the 8 runs on the 0.5 and 0.7 channels did not
lock in 5,000 cycles.

The second form is the one specified. The vote sum is taken over two windows
so that it is centred on the magnitude change, silent windows keep the
agreement count, the integral path runs at a quarter of its gain while the
detector runs, and the detector stops at the first passing lock window. The
reset gains are lower than before (KP_SHIFT 7 and KI_SHIFT 15 in the large
build, 8 and 16 in the small build), because at 6 and 14 the proportional
noise saturated the slew limiter in about 28 % of the cycles at 0.9 of the
limit. The small build's votes are noisier, because its word has half the
symbols, so it needs three agreeing votes where the large build needs two. An
eight-cycle detector window was also tried, and it failed more runs in both
builds (zero offset in the small build, several starts on the 0.3 channel in
the large build).

Results
-------

The grid covers both builds, the three channels, offsets of -0.9, -0.75,
-0.6, -0.3, 0, +0.3, +0.6, +0.75 and +0.9 of the slew limit and eight initial
phases from -0.5 UI in steps of 1/8 UI, with the reset settings and 6,000
cycles per run. Each row below holds the 24 runs of one offset (three channels
and eight phases).

.. list-table::
   :header-rows: 1

   * - Build
     - Offset (of the slew limit)
     - Runs that meet the requirement
     - Latest phase lock (cycles)
   * - Large
     - -0.90
     - 19 of 24
     - 4,351
   * - Large
     - -0.75
     - 24 of 24
     - 3,839
   * - Large
     - -0.60
     - 22 of 24
     - 4,607
   * - Large
     - -0.30
     - 24 of 24
     - 3,583
   * - Large
     - 0
     - 24 of 24
     - 2,303
   * - Large
     - +0.30
     - 24 of 24
     - 3,327
   * - Large
     - +0.60
     - 23 of 24
     - 4,351
   * - Large
     - +0.75
     - 22 of 24
     - 4,095
   * - Large
     - +0.90
     - 23 of 24
     - 4,607
   * - Small
     - -0.90
     - 24 of 24
     - 3,583
   * - Small
     - -0.75
     - 24 of 24
     - 3,839
   * - Small
     - -0.60
     - 24 of 24
     - 3,583
   * - Small
     - -0.30
     - 23 of 24
     - 4,351
   * - Small
     - 0
     - 24 of 24
     - 2,047
   * - Small
     - +0.30
     - 24 of 24
     - 3,071
   * - Small
     - +0.60
     - 24 of 24
     - 3,839
   * - Small
     - +0.75
     - 23 of 24
     - 4,095
   * - Small
     - +0.90
     - 24 of 24
     - 3,583

No run slipped a symbol after phase lock was set, phase lock never dropped
once set, and the integrator stayed inside its band in every run (at most
0.58 of the band, at zero offset where the band is 1 ppm). The requirement is
missed on the lock time alone, in 13 of the 432 runs: 11 in the large build
(4 on the 0.3 channel, 6 on the 0.5 channel, 1 on the 0.7 channel) and 2 in
the small build (0.5 channel), with phase lock between 4,095 and 4,607
cycles. In each of them the phase stopped slipping by cycle 631, but the
frequency detector went on stepping on noise until cycle 2,463 to 3,551, and
every step fails the steady-integrator test of the window it falls in. These
misses remain after the two design attempts above and are listed as a known
issue.

On the RTL, the top-level clock-recovery tests were run once per build
(``python dv/tests/top/run.py --build small`` and ``--build large`` with the
clock-recovery tests). In the small build every one of them passed except
``cdr_target2_300ppm``, which fails as expected with phase lock low. In the
large build ``cdr_lock_zero_ppm``, ``cdr_wrap_no_slip``,
``cdr_past_slew_limit``, ``cdr_hold_and_step``, ``cdr_acquire_grid``,
``cdr_lock_at_wrap`` and ``cdr_beyond_limit_valid`` passed, and four failed.
``cdr_lock_edge_ppm`` asks for lock at +89.8 ppm (0.92 of the limit) within
3,000 cycles, which is beyond the requirement, and did not lock.
``cdr_jitter_lock`` reached phase lock on the 0.7 channel under target 3
jitter from +0.45 UI only after 4,353 cycles. ``cdr_beyond_limit`` and
``cdr_target2_300ppm`` show phase lock set at ±300 ppm while symbols slip,
which breaks the requirement that phase lock never reads 1 there. At 300 ppm
the large build's phase rotates about 2.07 steps per cycle past the code, so
the 16-cycle frequency window aliases, and with a small integrator every
phase-lock test can pass. Once one window passes, the detector stops and
nothing moves the integrator. This has not been reproduced in the model, and
no fix has been tried.

The RTL is measured by the top-level tests ``cdr_acquire_grid``,
``cdr_beyond_limit``, ``cdr_jitter_lock`` and ``cdr_lock_at_wrap`` and their
long forms. Target 2 (lock at ±300 ppm) stays a miss, because the code moves
at most one step per cycle, which follows 97.7 ppm in the large build and
195 ppm in the small build (``cdr_target2_300ppm``).
