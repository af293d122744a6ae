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

In the second form the vote sum is taken over two windows so that it is
centred on the magnitude change, silent windows keep the agreement count, the
integral path runs at a quarter of its gain while the detector runs, and the
detector stopped at the first passing lock window. The
reset gains are lower than before (KP_SHIFT 7 and KI_SHIFT 15 in the large
build, 8 and 16 in the small build), because at 6 and 14 the proportional
noise saturated the slew limiter in about 28 % of the cycles at 0.9 of the
limit. The small build's votes are noisier, because its word has half the
symbols, so it needs three agreeing votes where the large build needs two. An
eight-cycle detector window was also tried, and it failed more runs in both
builds (zero offset in the small build, several starts on the 0.3 channel in
the large build).

The second form failed in three ways. In the large build at 300 ppm the phase
turned 2 (RTL run) to 3.8 (this study) steps per cycle past the code, 0.5 to
0.95 UI per 16-cycle detector window, so the detector's votes were aliased,
and in the study they drove the integrator to about -70 ppm at +300 ppm.
With the code moving slowly, every phase-lock test passed (balance, steady
integrator, no saturation, wraps that agree with the integrator), and phase
lock was set while symbols slipped. At +89.8 ppm (0.92 of the limit, large
build) the phase stopped slipping about 25 ppm short of the offset, where the
detector sees no rotation, and the remaining error was left to the integral
path at a quarter of its gain, so phase lock came after 2,300 to 2,800 cycles.
In 13 of the 432 grid runs the detector went on stepping the integrator after
the phase had stopped slipping, and each step failed the steady-integrator
test of its window, so phase lock came after 4,095 to 4,607 cycles.

The specified form adds two rotation monitors to the lock detector. They are
rotational frequency detectors with fixed windows of 4 and 16 cycles, and the
phase-lock test requires their net votes over the lock window to be small
against the vote count. The 4-cycle monitor cannot alias below 8 steps per
cycle, twice the fastest rotation at 300 ppm. The frequency detector also
stops after every lock window without rotation, and no longer only after a
passing one. Their limits come from runs of the study's front end with the
loop open at fixed rotation rates (0.06 to 4.1 steps per cycle) and with the
loop locked, with and without the target-3 jitter, on the three channels in
both builds. Per 256-cycle lock window, under the rule ``4 |net| <= votes + 32``, the
4-cycle monitor failed the worst window of every run in which the phase
turned 0.5 step per cycle or faster (the closest had 20 net votes of 42, at
4.1 steps per cycle on the 0.7 channel in the small build), while a locked
loop gave at most 6 net votes, and a locked loop under jitter at most 13 of 35
to 57. The weakest windows of the 16-cycle monitor had 3 to 5 net votes,
all of one sign, at 0.25 step per cycle, of which only 5 fails its rule
``4 |net| <= votes + 12``, and 6 to 8 at 0.5 step per cycle, which fail, while a
locked loop, with or without jitter, gave at most 4. A single 4-cycle monitor with a fixed limit of
12 missed a false lock on the 0.7 channel at +0.9 of the limit in the small
build, where the integrator stopped at 130 ppm and the phase slipped one UI
every 160 cycles. The 16-cycle monitor catches it.

Results
-------

The grid covers both builds, the three channels, offsets of -0.9, -0.75,
-0.6, -0.3, 0, +0.3, +0.6, +0.75 and +0.9 of the slew limit and eight initial
phases from -0.5 UI in steps of 1/8 UI, with the reset settings and 6,000
cycles per run. Each row below holds the runs of one offset (three channels
and eight phases).

.. list-table::
   :header-rows: 1

   * - Build
     - Offset (of the slew limit)
     - Runs that meet the requirement
     - Latest phase lock (cycles)
   * - Large
     - -0.90
     - 24 of 24
     - 2,303
   * - Large
     - -0.75
     - 24 of 24
     - 2,303
   * - Large
     - -0.60
     - 24 of 24
     - 2,047
   * - Large
     - -0.30
     - 24 of 24
     - 1,535
   * - Large
     - 0
     - 24 of 24
     - 1,791
   * - Large
     - +0.30
     - 24 of 24
     - 1,791
   * - Large
     - +0.60
     - 24 of 24
     - 1,791
   * - Large
     - +0.75
     - 24 of 24
     - 2,047
   * - Large
     - +0.90
     - 24 of 24
     - 2,047
   * - Small
     - -0.90
     - 24 of 24
     - 3,071
   * - Small
     - -0.75
     - 24 of 24
     - 3,071
   * - Small
     - -0.60
     - 24 of 24
     - 2,815
   * - Small
     - -0.30
     - 24 of 24
     - 2,303
   * - Small
     - 0
     - 23 of 24
     - 1,791
   * - Small
     - +0.30
     - 24 of 24
     - 2,047
   * - Small
     - +0.60
     - 24 of 24
     - 2,559
   * - Small
     - +0.75
     - 24 of 24
     - 2,559
   * - Small
     - +0.90
     - 24 of 24
     - 2,815

The grid was run in full. No run slipped a symbol after phase lock was set,
and the integrator stayed inside its band in every run (at most 0.59 of the
band, at zero offset where the band is 1 ppm). The latest phase lock came
after 3,071 cycles, and the frequency detector made its last step by cycle
1,471. The requirement is missed in one run, by a lock that was set and
dropped again: in the small build on the 0.5 channel at zero offset from -0.5
UI, phase lock was set after 767 cycles while the phase was still moving from
the edge of the eye toward its centre. The 16-cycle monitor counted that
motion as rotation in the next window, the steady-integrator test failed the
window after, and phase lock was lost at cycle 1,535 and set again at cycle
2,303, without a slip. This miss is a known issue. A hysteresis that ignores
the rotation tests while phase lock is set would avoid it, and has not been
tried.

On the RTL, the top-level clock-recovery tests were run once per build on
this design (``python dv/tests/top/run.py --build small`` and
``--build large`` with the clock-recovery tests), and every run was compared
with the model word for word. The results are below. ``cdr_target2_300ppm``
and ``cdr_acquire_grid`` have since moved to the long set. ``cdr_target2_300ppm``
fails as expected in both builds, with phase lock low and the symbols
slipping (integrator at +245.6 and -237.3 ppm in the small build, and at
-66.4 and +69.8 ppm in the large build, where the frequency detector's votes
alias at ±300 ppm).

.. list-table::
   :header-rows: 1

   * - Test
     - Small build
     - Large build
   * - ``cdr_lock_zero_ppm``
     - pass
     - pass
   * - ``cdr_lock_edge_ppm``
     - pass
     - pass
   * - ``cdr_wrap_no_slip``
     - pass
     - pass
   * - ``cdr_past_slew_limit``
     - pass
     - pass
   * - ``cdr_hold_and_step``
     - pass
     - pass
   * - ``cdr_restart_clears_integrator``
     - pass
     - pass
   * - ``ffe_swap_under_traffic``
     - pass
     - pass
   * - ``cdr_target2_300ppm``
     - fail
     - fail
   * - ``cdr_acquire_grid``
     - pass
     - pass
   * - ``cdr_lock_at_wrap``
     - pass
     - pass
   * - ``cdr_beyond_limit``
     - pass
     - pass
   * - ``cdr_beyond_limit_valid``
     - pass
     - pass
   * - ``cdr_jitter_lock``
     - pass
     - pass

In the large build, ``cdr_beyond_limit`` no longer sees phase lock at
±300 ppm (0 of 1,500 status reads in each of the four cases, with 168 and 170
slips at ±300 ppm), and ``cdr_lock_edge_ppm`` locks at ±89.8 ppm within its
3,000 cycles with the integrator at +89.75 and -89.89 ppm. In the small build
``cdr_restart_clears_integrator`` reads the integrator as +0.03 ppm eight
cycles after the entry into CDR acquire, after +117.13 ppm before it.

``cdr_lock_range_long`` was run in both builds and passed. It asks for phase
lock within 3,000 cycles and no slip in their second half, on the 0.5 channel
from three initial phases at both signs of five offsets up to 0.92 of the slew
limit. Every start locked at every offset up to the largest, 89.8 ppm in the
large build and 179.7 ppm in the small build, in 534 s and 353 s.

The long grids (``cdr_acquire_grid_post03_long``, ``_post05_long`` and
``_post07_long``) were run once in each build, each split over three
processes (``run.py --shards 3``, ``verification.rst``). The runs that fail
are tests of their own (``cdr_acquire_grid_post05_run24_long`` in both builds
and ``cdr_acquire_grid_post07_run18_long`` in the small build, known
failures), so the grids hold the others. 333 of the 336 runs
meet the requirement, and every run locks within 4,000 cycles, the latest
after 2,305 cycles (large) and 3,329 (small). In both builds the 0.5 channel
at 0 ppm from -0.5 UI loses phase lock at cycle 1,281 after locking at 769,
and sets it again at 2,049 without a slip, as the model grid showed for the
small build. In the small build the 0.7 channel at -58.6 ppm from -0.25 UI
loses lock at 3,073 after locking at 1,793, with 13 symbol slips, and sets
it again at 3,841. The model grid above, with other noise samples, has no
such run on that channel. Each grid took 4 to 10 minutes on three cores.

The other long forms were run once in each build with ``python
dv/tests/top/run.py --build large`` (or ``small``) ``--long --no-build --jobs
1 --tests`` and the test name, the beyond-limit pair in one process.

.. list-table::
   :header-rows: 1

   * - Test
     - Large build
     - Small build
   * - ``cdr_lock_at_wrap_long``
     - Pass. Lock after 769 cycles on every channel, no drop, no slip, 63,
       63 and 72 to 73 crossings of the wrap each way in the last 2,000
       cycles (0.3, 0.5, 0.7)
     - Pass. Lock after 769 cycles on every channel, no drop, no slip, 57,
       74 to 75 and 90 crossings each way
   * - ``cdr_jitter_lock_long``
     - Pass. Lock after 1,281 (0.3), 1,281 (0.5) and 769 (0.7) cycles, no
       drop, no slip, integrator within 0.01 ppm of 0
     - Pass. Lock after 1,281, 769 and 1,537 cycles, no drop, no slip,
       integrator within 0.03 ppm of 0
   * - ``cdr_lock_all_channels_long`` (35 runs) and
       ``cdr_lock_all_channels_run23_long``
     - The 35 runs pass, reading phase lock after 3,000 cycles with the
       settled phase within 8 code steps of the best. Run 23, the 0.5
       channel at -89.8 ppm from +0.25 UI, reads no lock, settled at -0.5
       code steps against the best -1.0 (known failure)
     - Pass, all 36 runs
   * - ``cdr_beyond_limit_long``, ``cdr_beyond_limit_valid_long``
     - Pass. Over 200,000 cycles per case phase lock read 0 in all 100,000
       ``STATUS`` reads and in every model cycle, and valid never rose. 13
       slips at +-97.75 ppm, 12,205 at +300 ppm and 11,788 at -300 ppm
     - Pass, the same. 17 slips at +-195.51 ppm, 1,686 at +300 ppm and 1,684
       at -300 ppm

Every run matched the model. The beyond-limit pair took 1,313 s (large) and
923 s (small) on one core each, and each of the others 24 to 171 s.

Target 2 (lock at ±300 ppm) stays a miss, because the code moves at most one
step per cycle, which follows 97.7 ppm in the large build and 195 ppm in the
small build (``cdr_target2_300ppm``).
