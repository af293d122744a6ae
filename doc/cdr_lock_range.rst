Clock-recovery lock range
=========================

Target 2 asks for lock from any initial phase at up to ±300 ppm within 4,000
cycles. The code moves at most one step per cycle, which follows 97.7 ppm in
the large build and 195 ppm in the small build, so target 2 is not met. The
offsets that do lock were measured in the closed-loop model.

Lock range
----------

The loop runs with its reset settings (``KP_SHIFT`` 6, ``KI_SHIFT`` 14,
``WINDOW_LOG2`` 8, ``THRESHOLD`` 32) on the channel whose post-cursor ratio is
0.5, with 1.0 LSB rms noise. Each run is closed as the top-level bench closes
it. The lane is reset, the equalizer and detector settings of the channel are
written over APB and ``CDR_EN`` is set. The ADC word of every cycle is sampled
at the code of the cycle before. Offsets go from 10 ppm up in steps of 10 ppm,
with both signs, from the initial phases -0.5, -0.25, 0 and +0.25 UI.

A run locks when, 4,000 cycles after ``CDR_EN`` is set, ``CDR_LOCK`` is 1,
the transmit symbol under ADC symbol 0 of the word has not changed in the last
1,000 cycles, and ``CDR_INTEG`` shows the offset to within 10 %. The lock
range is the largest offset up to which every offset from 30 ppm, from every
initial phase, locks.

.. list-table::
   :header-rows: 1

   * - Build
     - Slew limit
     - Lock range
     - Lock flag and no slip
     - No slip
   * - Large
     - ±97.7 ppm
     - +40 ppm, -40 ppm
     - +70 ppm, -40 ppm
     - +70 ppm, -90 ppm
   * - Small
     - ±195 ppm
     - +90 ppm, -80 ppm
     - +150 ppm, -90 ppm
     - +150 ppm, -190 ppm

The last two columns drop the integrator condition and then the lock flag as
well, and count from 10 ppm. They show how far the code follows the offset.

Below 30 ppm the 10 % window is 1 to 2 ppm, which is the spread of a single
``CDR_INTEG`` read at a constant offset. Every run there holds ``CDR_LOCK``
without a slip.

From about half the slew limit the integrator settles 8 to 15 % short of the
offset. The proportional term alone carries the limiter into saturation in a
share of the cycles (16 % at +60 ppm, large build), and the integrator holds
in each of them. The missing rate is made up by a standing mean vote sum of
about 12 per cycle through the proportional path. Isolated offsets further out
meet every condition again (-90 ppm large, -170 and -180 ppm small), but the
offsets between them do not.

Positive offsets fail first. From +80 ppm (large) and +160 ppm (small) the
integrator runs toward the wrong sign from some initial phases and settles
near -40 ppm (large) or -80 ppm (small), and symbols keep slipping (11 to
25 slips in the last 1,000 cycles). ``CDR_LOCK`` reads 1 in most of these
runs, up to +110 ppm in the large build, which is past the slew limit. The lock flag also misses a
single window at -50 ppm (large, from -0.25 UI) and -100 ppm (small, from
+0.25 UI) in runs that do not slip.

The channels whose post-cursor ratios are 0.3 and 0.7 were swept in the large
build only. On the 0.7 channel three of the four starts fail at +40 ppm, and
every start fails from +50 ppm up. The integrator settles near -86 ppm,
symbols slip throughout, and ``CDR_LOCK`` reads 1.

.. list-table::
   :header-rows: 1

   * - Channel
     - Lock range
     - Lock flag and no slip
     - No slip
   * - 0.3
     - +50 ppm, -40 ppm
     - +80 ppm, -90 ppm
     - +80 ppm, -90 ppm
   * - 0.7
     - +30 ppm, -90 ppm
     - +30 ppm, -90 ppm
     - +30 ppm, -90 ppm

The RTL bench runs a coarser form of the measurement, at 0.25, 0.5, 0.7, 0.8
and 0.92 of the slew limit from three initial phases over 3,000 cycles, and
counts an offset when ``CDR_LOCK`` is 1 and no symbol slips in the second
half. It compares every code and register read with the model. On the RTL
every code and read matched the model. The largest offset that locked from
every start in both directions was 68.4 ppm (0.7 of the limit) in the large
build and 97.7 ppm (0.5 of the limit) in the small build, and the next point
up failed in each. The test asks for 0.92 of the limit and fails in both
builds.

.. code-block:: none

   python dv/tests/top/run.py --build large small --long --tests cdr_lock_range_long
