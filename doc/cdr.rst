Clock recovery
==============

``avr_cdr`` recovers the sampling phase from the slicer output and drives the
interpolator code. It is a baud-rate Mueller-Muller loop in three pipeline
stages: a phase detector that sums one vote per symbol pair over the word, a
second-order loop filter with a phase accumulator, and a slew limiter that
moves the code by at most one step per cycle. A lock detector watches the
loop. Hold and step commands freeze the loop and move the code by hand.

N is the number of symbols per word (160 or 80). A code step is 1/64 UI. All
arithmetic below is on integers. ``>>`` is an arithmetic shift right, which
rounds toward minus infinity, and ``<<`` is a shift left.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``clk_i``
     - in
     - logic
     - Clock.
   * - ``rst_ni``
     - in
     - logic
     - Hardware reset. Clears the code.
   * - ``dp_rst_ni``
     - in
     - logic
     - Data-path reset. Clears the phase detector, the loop filter and the
       lock detector. It must be asserted whenever ``rst_ni`` is.
   * - ``slice_i``
     - in
     - ``slice_t [N-1:0]``
     - Slicer decision and error sign per symbol.
   * - ``cfg_i``
     - in
     - ``cdr_cfg_t``
     - Enable, hold, step commands, gains and lock settings.
   * - ``code_o``
     - out
     - ``code_t``
     - Interpolator code.
   * - ``status_o``
     - out
     - ``cdr_status_t``
     - Code, lock, integrator and phase accumulator.

Phase detector
--------------

Position i of the ``slice_i`` word holds symbol k with decision ``dec`` and
error sign ``err_pos``. Each symbol is given a sign s, an error sign e and a
magnitude m:

.. code-block:: none

   s = +1 if dec is 2 or 3, else -1
   e = +1 if err_pos is 1, else -1
   m = 3 if dec is 0 or 3 (outer level), else 1

The error is measured against the two-tap target, so its correlation with the
neighbouring decisions measures the first pre-cursor and the error of the
post-cursor estimate. The pair of symbols k-1 and k casts the vote

.. code-block:: none

   v(k) = m(k) * (e(k) * s(k-1) - e(k-1) * s(k)) / 2   if m(k-1) = m(k)
   v(k) = 0                                              otherwise

which is half of z = e(k) d(k-1) - e(k-1) d(k) with d = s m, and takes the
values -3, -1, 0, +1 and +3. Only pairs of two inner levels or two outer levels
vote. In a pair that mixes an inner and an outer level, the pre-cursor and the
post-cursor enter with weights 1 and 9, and a compressed level spacing biases
the vote. Pairs of equal magnitude are free of both effects, and a gain or
offset error of the levels cancels within each such pair.

The word has N pairs. Pair 0 joins symbol 0 of the word with symbol N-1 of the
previous word, which the detector keeps in a register. The vote sum is

.. code-block:: none

   pd_sum = v(0) + v(1) + ... + v(N-1)

and lies in -3N to +3N. It is registered, so the sum of the ``slice_i`` word
of cycle c is seen in cycle c+1.

A positive sum means that the sampling instant should move later. With the
channel pulse p(t) sampled at kT + tau, the first pre-cursor is
h(-1) = p(tau - T) and grows as tau grows. For small errors the mean vote
follows (h(1) - H1) - h(-1), where H1 is the post-cursor estimate of the
target. With H1 adapted to h(1), the mean is negative when sampling is late,
and the loop settles where h(-1) is zero. With H1 fixed, it settles where
h(1) - H1 = h(-1).

Loop filter
-----------

The loop filter keeps three values.

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Unit
     - Range
   * - Code C
     - 6 bits, unsigned
     - 1 step
     - 0 to 63, wraps
   * - Offset D
     - 26 bits, signed
     - 2^-24 step
     - -DMAX to +DMAX
   * - Integrator I
     - 27 bits, signed
     - 2^-24 step per cycle
     - -IMAX to +IMAX

The phase accumulator is P = (C * 2^24 + D) mod 2^30, a 30-bit value with 6
integer and 24 fraction bits. It is stored as the code and the offset D of the
phase from the code. DMAX is 1.5 steps (25,165,824). Since the code of the next
cycle is C + step, P is never more than half a step from that code.

IMAX covers 300 ppm, which is 0.0003 * N * 64 steps per cycle, rounded up to
the next LSB.

.. list-table::
   :header-rows: 1

   * - Build
     - Steps per cycle
     - IMAX
   * - Large
     - 3.072
     - 51,539,608
   * - Small
     - 1.536
     - 25,769,804

Every cycle in which the loop runs, the values seen in that cycle (C, D, I,
``pd_sum``, ``KP_SHIFT`` and ``KI_SHIFT``) give the values of the next cycle:

.. code-block:: none

   step   = +1 if D > 2^23, -1 if D < -2^23, else 0
   C'     = (C + step) mod 64

   prop   = (pd_sum << 24) >> (KP_SHIFT + G)
   incr   = (pd_sum << 24) >> (KI_SHIFT + G)
   raw    = D - step * 2^24 + prop + I
   D'     = min(max(raw, -DMAX), +DMAX)

   sat    = raw > +DMAX or raw < -DMAX
   I'     = I                                   if sat
   I'     = min(max(I + incr, -IMAX), +IMAX)    otherwise

G is 0 in the small build and 1 in the large build, so both paths are scaled
per 80 symbols and the same shifts give the same loop bandwidth in both builds.
The proportional gain is 2^-(KP_SHIFT+G) steps per vote and the integral gain
2^-(KI_SHIFT+G) steps per cycle per vote. Both shifts take the 5-bit field as
it is, 0 to 31, and a shift past 24 drops the low bits with the rounding of
``>>``. The phase moves by ``prop + I`` per cycle, and the code follows it
rounded to the nearest step (half a step exactly stays put).

Slew limiter and anti-windup
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The code moves at most one step per cycle. When the loop asks for more, the
offset saturates at DMAX (``raw`` outside ±DMAX) and the limiter is saturated
(``sat``). Because D never leaves ±DMAX, the code can only step toward the
phase, and it never runs the wrong way around the wrap however far the loop
asks to go.

After the step, D - step lies within half a step, so the loop stays linear for
as long as ``prop + I`` is within one step per cycle. A clamp at one step would
saturate the limiter in a large share of cycles from half a step per cycle on
and lose phase in every one of them.

While the limiter is saturated the integrator holds, whatever the sign of the
increment. Increments that pull back are dropped as well as those that push,
because a pull-back applied only during saturation biases the integrator away
from the offset, and after a slip it lets the code turn against the offset.

One step per cycle is 1/64 UI per word, which follows a frequency offset of
97.7 ppm (large) or 195 ppm (small). The integrator covers ±300 ppm, but
beyond these offsets the code cannot follow and the loop does not lock.

Enable, hold and step
---------------------

The loop runs in a cycle when ``cfg_i.enable`` is set, ``cfg_i.hold`` is clear
and ``dp_rst_ni`` is high. In every other cycle D and I keep their values.

.. list-table::
   :header-rows: 1

   * - enable
     - hold
     - Next C
     - D and I
   * - 0
     - x
     - C
     - hold
   * - 1
     - 0
     - (C + step) mod 64, as above
     - loop filter
   * - 1
     - 1
     - (C + cmd) mod 64
     - hold

Here cmd is +1 when ``step_up`` is set and ``step_down`` is clear, -1 when
``step_down`` is set and ``step_up`` is clear, and 0 otherwise. A step command
therefore acts only while both ``enable`` and ``hold`` are set, and two
commands in one cycle give no step. Since D is held, the phase accumulator
moves with the code, and when the hold is released the loop restarts from the
stepped code. A hold never moves the code by itself, and the loop's own step
and a command step never fall in the same cycle, so the code moves at most one
step per cycle in every mode.

Lock detector
-------------

The lock detector works in windows of W = 2^WINDOW_LOG2 cycles in which the
loop runs. A counter n counts the cycles of the current window from 0. In
every such cycle the balance B accumulates ``pd_sum``. The window ends in the
cycle in which n >= W - 1. In that cycle, with B' = B + ``pd_sum`` the
balance of the whole window and R the integrator value latched at the end of
the previous window, the lock flag is set to

.. code-block:: none

   locked' = (-T * W <= B' <= T * W) and (-T * 2^14 <= I - R <= T * 2^14)
             and 2 * S' <= W

with T = ``THRESHOLD`` and S' = S + ``sat`` the number of cycles of the whole
window in which the limiter was saturated. Then n, B and S restart at 0 and R
takes the value I. In words, the window locks when the mean vote sum per cycle
is within T, the integrator has drifted by at most T * 2^-10 steps per cycle
over the window, and the limiter was saturated in at most half of its cycles.
Lock is decided afresh at the end of every window.

The saturation count keeps the flag clear while the code runs at the slew limit
and the loop cannot follow.

In a cycle in which the loop does not run, the lock detector is cleared: n, B
and S are 0, R takes the value I and ``locked`` is 0. Lock is therefore reported
only while the loop is closed, and the first window starts in the first cycle
in which the loop runs.

B is 25 bits and R 27 bits, both signed, n is 15 bits and S is 16 bits.

Timing
------

Take the ADC word on ``adc_i`` in cycle j. Its ``slice_i`` word is seen in
cycle j+5.

.. list-table::
   :header-rows: 1

   * - Value
     - Seen in cycle
   * - ``slice_i`` word
     - j+5
   * - ``pd_sum``
     - j+6
   * - D and I
     - j+7
   * - C on ``code_o``
     - j+8

The code on ``code_o`` in cycle j+8 sets the phase of the ADC word of cycle
j+9, so the loop delay is 9 cycles.

A configuration value seen on ``cfg_i`` in cycle t acts on the update that is
seen in cycle t+1. With the register block's rule that a register written at
edge t holds the new value from cycle t, this gives the following.

.. list-table::
   :header-rows: 1

   * - Write or command in cycle t
     - First effect
   * - ``KP_SHIFT``, ``KI_SHIFT``
     - D and I of cycle t+1, the code of cycle t+2
   * - ``CDR_EN`` or ``HOLD`` stops the loop
     - C, D and I of cycle t+1 equal those of cycle t
   * - ``CDR_EN`` or ``HOLD`` restarts the loop
     - C, D and I of cycle t+1, lock window starts in cycle t
   * - ``CDR_STEP_UP`` or ``CDR_STEP_DOWN``
     - the code of cycle t+1
   * - ``WINDOW_LOG2``, ``THRESHOLD``
     - a window that ends in cycle t or later

Status
------

``status_o`` is combinational from the registers of the same cycle.

.. list-table::
   :header-rows: 1

   * - Field
     - Register
     - Format
   * - ``code``
     - ``CDR_STATUS.CODE``
     - C
   * - ``locked``
     - ``CDR_STATUS.LOCK``
     - the lock flag
   * - ``integ``
     - ``CDR_INTEG``
     - I sign-extended to 32 bits, 2^-24 step per cycle per LSB
   * - ``phase``
     - ``CDR_PHASE``
     - P in bits 29:0 (integer step in 29:24, fraction in 23:0), bits 31:30
       zero

A positive integrator moves the code up over time. It corresponds to a
received symbol rate below the local one, and I / 2^24 / (64 N) * 10^6 is the
offset in ppm.

Resets
------

.. list-table::
   :header-rows: 1

   * - State
     - Hardware reset
     - Data-path reset
   * - Code C
     - 0
     - holds
   * - Offset D
     - 0
     - 0
   * - Integrator I
     - 0
     - 0
   * - ``pd_sum`` and the previous symbol
     - 0
     - 0
   * - Lock detector (n, B, S, R, ``locked``)
     - 0
     - 0

After a data-path reset D is 0, so the phase accumulator restarts at the held
code. The previous-symbol register resets to level index 0 with ``err_pos``
0, and pair 0 of the first word after reset uses it. While ``dp_rst_ni`` is low
the loop does not run and step commands are ignored, so the code cannot move.

Checks
------

The RTL carries concurrent assertions that the code moves by at most one step
per cycle modulo 64 outside the hardware reset, that D stays within ±DMAX and
D - step within half a step, that I stays within ±IMAX, that I does not change
in a cycle in which the limiter is saturated, and that the code moves only while the loop runs or
a step command acts.
