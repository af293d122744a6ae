Clock recovery
==============

``avr_cdr`` recovers the sampling phase from the slicer output and drives the
interpolator code. It is a baud-rate Mueller-Muller loop: a phase detector
that sums one vote per symbol pair over the word, a second-order loop filter
with a phase accumulator, and a slew limiter that moves the code by at most
one step per cycle. A rotational detector tells a phase that turns against
the data from one that stays put. It steps the loop's integrator while the
phase rotates and fails phase lock. Two lock flags report phase lock and eye
lock. Hold and step commands freeze the loop and move the code by
hand. The unit keeps its own registers in the clock-recovery window.

N is the number of symbols per word (160 or 80). A code step is 1/64 UI. All
arithmetic below is on integers. ``>>`` is an arithmetic shift right, which
rounds toward minus infinity, ``<<`` is a shift left, and ``|x|`` is the
magnitude.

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
     - Hardware reset. Clears the code and the registers.
   * - ``dp_rst_ni``
     - in
     - logic
     - Data-path reset. Clears every loop, detector and lock state. It must
       be asserted whenever ``rst_ni`` is.
   * - ``enable_i``
     - in
     - logic
     - Closes the loop. Driven from ``ENABLE.CDR_EN``.
   * - ``restart_i``
     - in
     - logic
     - One-cycle pulse from the sequencer on every entry to CDR acquire. It
       clears the integrator, the lock state and the frequency detector, so
       the loop acquires afresh.
   * - ``eye_arm_i``
     - in
     - logic
     - Arms eye lock. Driven by the sequencer, which follows
       ``ENABLE.EYE_ARM`` in manual mode.
   * - ``settle_i``
     - in
     - logic
     - Holds the phase detector's integral path. Driven by the sequencer in
       the equalizer and estimate adaptation steps of automatic mode.
   * - ``step_up_i``, ``step_down_i``
     - in
     - logic
     - Step command pulses from ``CMD``.
   * - ``slice_i``
     - in
     - ``slice_t [N-1:0]``
     - Slicer decision and error sign per symbol.
   * - ``error_i``
     - in
     - ``slice_error_t [N-1:0]``
     - Multi-bit slicer error per symbol, the equalized sample minus the
       expected value of its decision and the decision before.
   * - ``eye_sample_i``
     - in
     - ``sample_t [N-1:0]``
     - Corrected word of the timing correction (``eq_o`` of
       ``avr_timing_corr``), used for the eye count only.
   * - ``target_i``
     - in
     - ``target_t``
     - Expected values of the detector target.
   * - ``reg_req_i``
     - in
     - ``reg_req_t``
     - Register access, broadcast by the register block.
   * - ``reg_rsp_o``
     - out
     - ``reg_rsp_t``
     - Answer for the clock-recovery window.
   * - ``code_o``
     - out
     - ``code_t``
     - Interpolator code.
   * - ``phase_lock_o``
     - out
     - logic
     - Phase lock. Shown as ``STATUS.CDR_LOCK`` (bit 1).
   * - ``eye_lock_o``
     - out
     - logic
     - Eye lock. Shown as ``STATUS.CDR_EYE_LOCK`` (bit 6).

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

Error magnitude and eye count
-----------------------------

Every cycle the unit registers the magnitude sum of the ``error_i`` word
seen in that cycle over the symbols whose decision is an inner level. The
decisions are those of the ``slice_i`` word that the error word belongs to,
seen a cycle earlier, which the unit keeps in a register. With d(i) the
registered decision of symbol i,

.. code-block:: none

   u(i) = 1 if d(i) is 1 or 2, else 0
   mag  = u(0) |error(0)| + u(1) |error(1)| + ... + u(N-1) |error(N-1)|

The registered decisions are cleared by both resets, so the first error word
after a reset adds nothing to ``mag``. The unit also registers, from
``target_i`` and ``CDR_EYE_CFG.FRACTION``,

.. code-block:: none

   spacing       = expected[2][0] - expected[1][0]
   eye_threshold = (spacing * FRACTION) >> 6

``spacing`` is the inner level spacing of the target, signed, and
``eye_threshold`` is signed, so a negative spacing counts every symbol. The
error word of the ``slice_i`` word of cycle c is seen in cycle c+1, so
``mag`` of that word is seen in cycle c+2, one cycle after its ``pd_sum``.

The eye count is taken from the corrected word on ``eye_sample_i``, so
that the sinusoidal jitter which the timing correction removes does not
count against the eye. The corrected word of cycle t belongs to the
``slice_i`` word of cycle t - (L_TC - 1), where L_TC is
``timing_corr_latency(BUILD)`` (6 large, 7 small). The unit delays the
slicer decisions by L_TC - 1 cycles to meet it and keeps the last delayed
decision of the previous word. With q(i) the delayed decisions of cycle t,
q(-1) the kept one, x(i) the corrected word and E the expected values of
``target_i`` in cycle t,

.. code-block:: none

   b(i)      = 1 if |x(i) - E[q(i)][q(i-1)]| > eye_threshold, else 0
   eye_count = b(0) + b(1) + ... + b(N-1)

b is registered in cycle t with the ``eye_threshold`` seen in cycle t, and
``eye_count`` is the registered sum of b, seen in cycle t+2. The difference
is formed without saturation. The decisions are those of the slicer on the
uncorrected word, so a sample that the correction moves across a decision
threshold counts as a large error.

``mag`` is 17 bits, ``eye_count`` 8 bits and ``eye_threshold`` 11 bits. The
magnitude sum stays on the uncorrected error because it serves the frequency
detector and the rotational detector, which must see the phase that the loop
sets.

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
``pd_sum``, the frequency step F of the frequency detector and the register
fields) give the values of the next cycle:

.. code-block:: none

   step   = +1 if D > 2^23, -1 if D < -2^23, else 0
   C'     = (C + step) mod 64

   prop   = (pd_sum << 24) >> (KP_SHIFT + G)
   integ  = 0 if settle_i = 1, else (pd_sum << 24) >> (KI_SHIFT + G + X)
   incr   = integ + F * (2^24 >> STEP_SHIFT)
   raw    = D - step * 2^24 + prop + I
   D'     = min(max(raw, -DMAX), +DMAX)

   sat    = raw > +DMAX or raw < -DMAX
   I'     = I                                   if sat
   I'     = min(max(I + incr, -IMAX), +IMAX)    otherwise

In a cycle in which ``restart_i`` is set, I' is 0 instead, whether the loop
runs or not. D and the code are updated as above, so a restart never moves
the code. The start set that the sequencer loads on the same entry restores a
known equalizer, and the cleared integrator likewise restarts acquisition from
zero offset. An integrator kept from a lost lock can hold a false frequency
(for example one reached while the phase slipped), and the acquisition range
is specified from zero.

F is the frequency step of the rotational detector, -1, 0 or +1. X is
``CDR_ACQ_CFG.KI_EXTRA`` in a cycle in which ``FD_EN`` is set and either phase
lock is clear or Rt is set (see Rotational detector), and 0 otherwise.
G is 0 in the small build and 1 in the large build, so both
paths are scaled per 80 symbols and the same shifts give the same loop
bandwidth in both builds. The proportional gain is 2^-(KP_SHIFT+G) steps per
vote and the integral gain 2^-(KI_SHIFT+G) steps per cycle per vote. The
shifts take their 5-bit fields as they are, 0 to 31, and a shift past 24
drops the low bits with the rounding of ``>>``. The phase moves by
``prop + I`` per cycle, and the code follows it rounded to the nearest step
(half a step exactly stays put).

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
increment and whether it comes from the phase detector or the frequency
detector. Increments that pull back are dropped as well as those that push,
because a pull-back applied only during saturation biases the integrator away
from the offset, and after a slip it lets the code turn against the offset.

One step per cycle is 1/64 UI per word, which follows a frequency offset of
97.7 ppm (large) or 195 ppm (small). The integrator covers ±300 ppm, but
beyond these offsets the code cannot follow. With the reset window sizes of
``CDR_ACQ_CFG`` and the reset dead zones, phase lock is then never reported
(Rotational detector).

Rotational detector
-------------------

While the phase rotates through whole UIs, the mean vote of the phase
detector is not zero and drives the integrator away from the offset on some
channels, and the votes of a phase that turns steadily average out, so the
loop can also hold a frequency that is not on the line. The rotational
detector tells a phase that turns against the data from one that stays put.
It correlates the vote sum, which is odd in the phase error, with the change
of the error magnitude sum, which is even in it. Where the vote's zero lies
at the magnitude minimum, the product of a sampling phase that moves earlier
is positive on both sides of the eye centre, and the integrator must rise. Over a span of many products the terms of a phase that
only swings, such as the target 3 jitter, cancel, while those of a rotation
add up. The detector therefore decides on the signed sum of its products over
a span against a dead zone, never on a count of products that agree in sign.

The detector runs in every cycle in which the loop runs. It is cleared in
every cycle in which the loop does not run or ``restart_i`` is set. Clearing
sets every value of this section to 0, except ``FD_COUNT`` and ``ROT_SUM``,
which keep their values (below), and the flag Z, which is set to 1.

Products
~~~~~~~~

The detector sums ``pd_sum`` and ``mag`` over half-windows of H = 2^L
cycles, with L = min(``CDR_ACQ_CFG.WINDOW_LOG2``, 4). It keeps the sums P and
M of the current half-window, a cycle counter h, the sums Pn and Mn of the
previous half-window, a flag V that they are valid, and a two-stage product
pipeline (A, B and K1, then X and K2). In every cycle in which it is not
cleared, with ``pd_sum`` and ``mag`` as seen in that cycle:

.. code-block:: none

   P1 = P + pd_sum
   M1 = M + mag

   if h < H - 1:
       h' = h + 1, P' = P1, M' = M1, K1' = 0
   else:
       A'  = Pn + P1
       B'  = M1 - Mn
       K1' = V
       Pn' = P1, Mn' = M1, V' = 1
       h' = 0, P' = 0, M' = 0

   X'  = clamp(A * B, XMAX)    if K1 = 1, else X
   K2' = K1

A is the vote sum over two half-windows and B the change of the magnitude
sum between them, so both are centred on the same instant. The product X of a
half-window that ends in cycle t is taken into the spans below in cycle t+2.
XMAX is 2^27 - 1, and ``clamp`` limits a value to -XMAX to +XMAX.

In the large build H is 8 at reset, and at 300 ppm the phase turns 0.38 UI
per half-window, below the half UI at which the sign of a windowed detector
of this kind turns over. In the small build H is 16, so that the two
half-windows of a product cover 32 words, more than the 25-word period of the
target 3 jitter.

Spans and decisions
~~~~~~~~~~~~~~~~~~~

Every product enters two spans. The fast span of 2^FAST_LOG2 products (32
cycles in the large build and 64 in the small one at reset) steps the
integrator. The rotation span of 2^ROT_LOG2 products (512 cycles at reset in
both builds) decides the rotation flag Rt. The detector keeps the span sums SF
and SR, the product counts nf and nr, the flags Rt, Rd (a rotation span was
decided since the detector was cleared) and Z (the current rotation span
decides nothing), the frequency step F and the register value ``ROT_SUM``. In
a cycle in which K2 is set, with ``FAST_DEAD`` and ``ROT_DEAD`` from
``CDR_ROT_CFG`` and Z1 = Z or ``settle_i``:

.. code-block:: none

   SF1 = SF + X,  nf1 = nf + 1
   SR1 = SR + X,  nr1 = nr + 1

   if nf1 >= 2^FAST_LOG2:
       F'  = sign(SF1)   if FD_EN = 1 and Rt = 1 and |SF1| > FAST_DEAD
       F'  = 0           otherwise
       SF' = 0, nf' = 0
   else:
       F' = 0, SF' = SF1, nf' = nf1

   if nr1 >= 2^ROT_LOG2:
       if Z1 = 0:
           if F' = 0 and FD_EN = 1 and Rt = 1 and |SR1| > ROT_DEAD and Y = 0:
               F' = sign(SR1)
           Rt' = 1 if |SR1| > ROT_DEAD, else 0
           Rd' = 1
       Z' = 0, Y' = 0
       ROT_SUM' = clamp(SR1, 2^31 - 1)
       SR' = 0, nr' = 0
   else:
       SR' = SR1, nr' = nr1, Z' = Z1
       Y' = 1 if F' is not 0, else Y

The flag Y records a step of the fast span within the current rotation span.
In a cycle in which K2 is clear, F' is 0, the spans keep their values,
Z' = Z1 and Y' = Y. F
is a register, so a step decided in cycle t reaches the integrator in cycle
t+1 through ``incr`` above. A step that meets a saturated cycle is lost.
``FD_COUNT`` counts the cycles in which F' is not 0, saturating at 65,535,
and is cleared by the data-path reset and by ``restart_i``. ``ROT_SUM``
changes only at the end of a rotation span and by the data-path reset.

The first rotation span after a clear decides nothing. It spans the pull-in
from the initial phase, whose products add up like those of a slip of half a
UI, and it would otherwise let the fast span step the integrator at zero
offset. Nor does a span in which ``settle_i`` was set in any cycle. While the
equalizer and the estimates adapt, the error magnitudes fall steadily and the
proportional path keeps a mean vote to follow the eye centre, so their product
adds up like a slow slip although the phase stays in the eye. The integrator
is held meanwhile, so no false frequency can build up. Every other span
decides, Rt holds the decision of the last such span, and a span whose sum
lies in the dead zone clears it.

Frequency steps are taken only while Rt is set, that is, after a whole
rotation span has shown a rotation. A rotation span that shows the rotation
again steps the integrator by its own sign when no fast span stepped within
it. With the start set on a channel with an uncancelled first pre-cursor the
products are small, few fast spans pass ``FAST_DEAD`` and the phase detector's
mean vote winds the integrator away from the offset, while the rotation span
still sums the rotation with the right sign. Near the eye centre of an unequalized or
partly equalized channel the fast span can have the wrong sign, and a step
taken there starts the very rotation it reads. A rotation that lasts over a
span is the only case in which the steps are needed: the phase loop alone
pulls in slower offsets. The rotation span also stays on after phase lock, so
that a frequency which the loop holds without an offset on the line is
stepped back, and the rotation fails phase lock (see Lock detection).

The steps have the right sign only while the vote's zero lies near the
minimum of the error magnitude. For this reason ``mag`` sums the inner levels
only. The error of a symbol also carries the gain error of the target in
proportion to its level, three times as much on an outer level as on an inner
one. The start set targets a main cursor (H0 = 40) well below that of the
signal, and there the magnitude of the outer levels is dominated by the gain
error, with its minimum away from the eye centre. The products of a rotation
would then sum with the wrong sign, so that every frequency step would speed
the rotation up until the limiter saturates.

The dead zones lie above the largest span sum that the target 3 jitter gives
on a locked lane at the noise of a 1e-3 symbol error rate on the three
channels (``cdr_lock_range.rst``, Rotational detector). ``FAST_DEAD`` also
lies below the sums of a rotation at 0.3 of the slew limit, and ``ROT_DEAD``
below those of a slip of 0.1 step per cycle without jitter. Under the jitter
such a slip on the 0.7 channel exceeds ``ROT_DEAD`` in about three spans of
four.

SF is 31 bits signed and SR 35 bits signed, X 28 bits signed, A 15 bits
signed, B 22 bits signed, P and Pn 14 bits signed, M and Mn 21 bits
unsigned, h 4 bits, nf 3 bits and nr 7 bits.

Lock detection
--------------

The lock detector works in windows of W = 2^WINDOW_LOG2 cycles in which the
loop runs. A counter n counts the cycles of the current window from 0. It
keeps the window sums B (vote sums), S (saturated cycles), Q (code wraps),
E (eye counts) and U (error magnitudes), the integrator value R latched at the
end of the previous window, the magnitude sums Up and Upp of the previous two
windows, the magnitude floor L, the pass and fail counts Gp and Fp of phase lock, the pass
and fail counts Ge and Fe of eye lock, and the flags ``phase_lock`` and
``eye_lock``. Up, Upp and L each carry a flag that they hold a value, and a
flag
Zs records that ``settle_i`` was set in a cycle of the current window.

The lock detector is cleared in every cycle in which the loop does not run or
``restart_i`` is set. Clearing sets n, B, S, Q, E, U, Zs, Gp, Fp, Ge, Fe,
``phase_lock`` and ``eye_lock`` to 0, marks Up, Upp and L empty, and sets R to the
value I (0 if ``restart_i`` is set). In every other cycle, with ``step`` and
``sat`` of the loop filter, ``mag`` and Rt and Rd of the rotational detector
in that cycle:

.. code-block:: none

   wrap = +1 if C = 63 and step = +1
          -1 if C = 0 and step = -1
           0 otherwise

   cap = (2 * L) >> WINDOW_LOG2   if L holds a value
   u   = min(mag, cap)            if L holds a value, else mag

   B1 = B + pd_sum
   S1 = S + sat
   Q1 = Q + wrap
   E1 = E + eye_count
   U1 = U + u
   Zs1 = Zs or settle_i

   if Rt = 1:
       phase_lock' = 0, eye_lock' = 0

   if n < W - 1:
       n' = n + 1, B' = B1, S' = S1, Q' = Q1, E' = E1, U' = U1, Zs' = Zs1
   else:
       (window end, below)
       n' = 0, B' = 0, S' = 0, Q' = 0, E' = 0, U' = 0, Zs' = 0, R' = I
       Upp' = Up, or empty if Zs1 = 1
       Up'  = U1
       L'  = empty                       if U1 = 0
       L'  = U1                          if L is empty or Zs1 = 1
       L'  = min(U1, L + (L >> CREEP))   otherwise

A window passes phase lock when all of the following hold, with T =
``THRESHOLD``:

.. code-block:: none

   -T * W <= B1 <= T * W                  balanced phase detector
   -T * 2^14 <= I - R <= T * 2^14         steady integrator
   S1 <= SAT_MAX                          limiter unsaturated
   |I| <= INTEG_LIMIT * 2^16              integrator below the slew rate
   not (I > WRAP_MIN * 2^14 and Q1 < 0)   no net wraps against the integrator
   not (I < -WRAP_MIN * 2^14 and Q1 > 0)
   magnitude pass                         eye no wider than at the lock point

The magnitude term passes when ``CDR_MAG_CFG.ENABLE`` is clear or Zs1 is set,
or when both of the following hold, with Um the smaller of Up and Upp (the one
that holds a value if only one does), each taken as true while its values are
empty:

.. code-block:: none

   U1 <= L + (L >> MARGIN)                near the floor
   U1 <= Um + (Um >> RISE)                no steep rise over two windows

and it passes eye lock when it passes phase lock and

.. code-block:: none

   E1 * 2^10 <= EYE_LIMIT * N * W

At the window end the counts and flags are updated as follows.

.. code-block:: none

   if phase pass:  Gp' = min(Gp + 1, 15), Fp' = 0
                   phase_lock' = 1 if Gp' >= LOCK_WINDOWS, else phase_lock
   else:           Fp' = min(Fp + 1, 15), Gp' = 0
                   phase_lock' = 0 if Fp' >= UNLOCK_WINDOWS, else phase_lock
   phase_lock' = 0 if Rt = 1 or Rd = 0 or the magnitude term fails

   if eye_arm_i = 0:
                   Ge' = 0, Fe' = 0, eye_lock' = 0
   elif eye pass:  Ge' = min(Ge + 1, 15), Fe' = 0
                   eye_lock' = 1 if Ge' >= LOCK_WINDOWS, else eye_lock
   else:           Fe' = min(Fe + 1, 15), Ge' = 0
                   eye_lock' = 0 if Fe' >= UNLOCK_WINDOWS, else eye_lock
   eye_lock' = 0 if phase_lock' = 0

   EYE_COUNT' = E1

In a cycle that is not a window end, Gp and Fp keep their values, and so does
``phase_lock`` unless Rt is set. Ge, Fe and ``eye_lock`` keep theirs likewise
if ``eye_arm_i`` is 1. If
``eye_arm_i`` is 0, Ge, Fe and ``eye_lock`` are 0 after every cycle.
``EYE_COUNT`` changes only at a window end and by the data-path reset, and
so does ``MAG_SUM``, which shows U1 of the last completed window.
``MAG_FLOOR`` shows L, 0 while it is empty, and changes at a window end and
at a clear of the lock detector.

In words, phase lock is set after LOCK_WINDOWS consecutive passing windows,
once a rotation span has been decided, while Rt is clear, and cleared after
UNLOCK_WINDOWS consecutive failing ones, in the first cycle that sees Rt, or
at the first window end whose magnitude term fails. Phase lock must never be
set or held while the phase turns past the code by a UI, and the terms share
that work.

The balance term bounds the frequency error that the proportional path can
hold at the lock point. Such an error needs a mean vote of the error times
2^(KP_SHIFT+G) per cycle, so the term passes only within T * 2^-(KP_SHIFT+G)
step per cycle of the line's rate (1/8 step per cycle at reset, 12.2 ppm
large and 24.4 ppm small). It does not show lock by itself, because the votes
of a phase that slips through whole UIs also average near zero, and on a
channel with an uncancelled first pre-cursor the mean vote over a UI has a
bias that lets the integrator rest up to about 0.1 step per cycle from the
line while the phase slips.

The magnitude term catches such a slip. The error magnitude of a phase that
sits at its lock point is steady from window to window, and it rises as the
phase leaves the eye on either side. U is therefore compared with the floor
L, the lowest window sum since the clear or the last window that saw
``settle_i``, which follows a rising sum only by 1/2^CREEP per window so that
a slow change of the eye is tracked, and with the smaller
sum of the two windows before it, which catches a phase that leaves the eye
before the floor has been set at the lock point, also where the rise is
spread over two windows. Every cycle's ``mag`` is taken up to twice the
floor's mean per cycle, so that a burst of a few tens of noisy words cannot
fail the term (up to W/4 cycles at the cap), while a phase that leaves the
eye fails it within a window or two of reaching the flank. A failing
magnitude term clears phase lock at that window end. A window sum of 0 (no
inner-level error, as on a line held beyond the outer thresholds) leaves the
floor empty, so that a floor of 0 cannot turn the term off. The floor is kept
in sums of the window size at which it was taken, so ``WINDOW_LOG2`` must be
changed only while the loop is stopped or the data path is held in reset. A
larger value written while the loop runs caps every cycle's magnitude below
that of the locked lane, so the term fails at the next window ends and
clears phase lock, and after a floor taken over a window of a few cycles the
cap keeps the term blind until the floor has crept up. A smaller value is
taken over at the first window end.

While ``settle_i`` is set the equalizer and the estimates change the scale of
the error, which can rise by a fifth per window with the phase at rest, so a
window that sees ``settle_i`` passes the term and restarts the floor and the
history from its own sum. A phase that slips while ``settle_i`` holds the
integral path is therefore seen only once the rotation spans decide again.

The term has two further limits. A lane whose windows all average over
several UIs (a fast slip from the start) sets its floor at that average, and
the term cannot tell it from lock. Such a slip must reach ``ROT_DEAD`` in a
rotation span, and Rt then clears phase lock in the cycle in which it is set.
With the start set on a channel whose eye it leaves nearly closed, the
magnitude varies little with the phase, and the term adds little to the
rotation flag.

A false frequency held without an offset loses phase lock while the detector
steps it back, and in automatic mode that loss restarts the lane. The windows
that pass while Rt is set still count, so that the lock after an acquisition
comes at the first window end after the span that clears Rt, unless a
frequency step falls in one of the last LOCK_WINDOWS windows. A step changes
I by 2^(24 - STEP_SHIFT), more than the steady-integrator term allows, and
the count starts again after it. The same term clears phase lock when the
line's rate changes by more than about 0.08 step per cycle at once. The first lock after a clear waits for the end of the second
rotation span, about 1,030 cycles after the clear at reset, and comes at the
lock window end after it.
Beyond the slew limit the phase can turn 2 to 4 steps per cycle past a code
that moves slowly, with a small integrator, a balanced detector and an
unsaturated limiter. The saturation count and the integrator limit keep the
flag clear just past the slew limit, where the phase drifts so slowly that the
other tests hold for thousands of cycles. The wrap test catches an integrator
of the wrong sign, and it is judged only above WRAP_MIN so that a loop that
dithers across codes 63 and 0 at zero offset keeps its lock. Eye lock adds the
share of corrected samples whose error is larger than the FRACTION of the
level spacing. It is armed only after the equalizer and the estimates have
adapted, because the start set leaves an eye whose share is as large as that
of a slipping lane. The share is taken after the timing correction so that
the target 3 jitter (0.2 UI pk-pk at 1/2000 of the symbol rate), which the
correction removes, does not count against the eye. The reset FRACTION and
EYE_LIMIT keep eye lock on adapted lanes at the noise of a 1e-3 symbol error
rate, with and without that jitter, and clear it on a lane that slips at 1.1
times the slew limit or more, on an inverted main tap and on the start set
(``jitter_study.rst``, Eye lock at the target 3 noise). Just past the slew
limit the phase drifts so slowly that many windows show an open eye, and
such a lane fails eye lock through phase lock, which eye lock requires.

n is 15 bits, B 25 bits signed, S 16 bits, Q 11 bits signed, E 23 bits, U, Up,
Upp and L 32 bits, R 27 bits signed, and the four counts 4 bits each. The cap
and the floor run whatever ``ENABLE`` is.

Acquisition and tracking
~~~~~~~~~~~~~~~~~~~~~~~~

After ``restart_i`` the loop starts from a cleared integrator with the phase
detector alone, which pulls in the initial phase and the offsets within its
own range. Its integral gain is lowered by KI_EXTRA until phase lock, because
with the start set the mean vote of a phase that slips has a bias, which at
full gain winds the integrator to a false frequency faster than the
rotational detector steps it back. The gain is halved at reset and not
quartered, because on a channel with an uncancelled first pre-cursor the
restoring flank of the vote on one side of the lock point is weak, and a
quarter gain leaves the integrator far enough from the offset for the phase
to slide over that flank. A rotation that lasts over a rotation span sets Rt, and
the fast span then steps the integrator toward the offset, with the integral
gain still lowered so that the phase detector's mean vote while the phase
slips cannot outrun the frequency steps. Where the fast spans stay in their
dead zone, each further rotation span that shows the rotation takes the step
instead. A span without rotation clears Rt, the steps stop, and the phase
detector removes the remaining frequency error, at full gain once phase lock
is set. The same holds after phase lock, so a rotation that starts while the
lane is locked, from a wound integrator or a phase walk, is stepped back as it
is found in manual mode (automatic mode restarts the lane), and phase
lock is lost while it lasts.

The phase detector alone cannot bring the integrator closer to the line than
its weak flank allows. Between that point and the slip rates that the
rotation spans resolve, the phase can slide slowly over the flank with the
vote sum balanced, and the lock then waits for a frequency step or for the
integral path to cross the gap. On the pre-cursor channels of the acquisition
tests this makes some manual acquisitions lock after more than 4,000 cycles
(README, known issues).

While ``settle_i`` is set the phase detector's integral path holds (its
increment is dropped, frequency steps still apply). The sequencer sets it in
the equalizer and estimate adaptation steps, where the adaptation moves the
eye centre by up to about half a UI. The proportional path follows that walk,
and the integrator keeps the offset it acquired, so the walk cannot wind it
to a frequency that is not on the line.

Enable, hold and step
---------------------

The loop runs in a cycle when ``enable_i`` is set, ``HOLD`` is clear and
``dp_rst_ni`` is high. In every other cycle D and I keep their values.

.. list-table::
   :header-rows: 1

   * - ``enable_i``
     - ``HOLD``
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

Here cmd is +1 when ``step_up_i`` is set and ``step_down_i`` is clear, -1 when
``step_down_i`` is set and ``step_up_i`` is clear, and 0 otherwise. A step
command therefore acts only while both ``enable_i`` and ``HOLD`` are set, and
two commands in one cycle give no step. Since D is held, the phase
accumulator moves with the code, and when the hold is released the loop
restarts from the stepped code. A hold never moves the code by itself, and the
loop's own step and a command step never fall in the same cycle, so the code
moves at most one step per cycle in every mode.

Registers
---------

The unit maps byte offsets 0x300 to 0x338 of the register map. Every other
address of the window 0x300 to 0x3FF is unmapped and answers ``pslverr_o``.
The registers are cleared by the hardware reset only. Access rules are those
of the APB port in the interface document, and a write to a read-only
register answers ``pslverr_o`` and has no effect.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x300
     - ``CDR_CFG``
     - RW
     - 0x0000_0F07 (large), 0x0000_1008 (small)
   * - 0x304
     - ``CDR_LOCK_CFG``
     - RW
     - 0x0823_2008
   * - 0x308
     - ``CDR_STATUS``
     - RO
     - 0x0000_0000
   * - 0x30C
     - ``CDR_INTEG``
     - RO
     - 0x0000_0000
   * - 0x310
     - ``CDR_PHASE``
     - RO
     - 0x0000_0000
   * - 0x314
     - ``CDR_ACQ_CFG``
     - RW
     - 0x0116_0323 (large), 0x0115_0324 (small)
   * - 0x318
     - ``CDR_LIMIT_CFG``
     - RW
     - 0x0000_20F8
   * - 0x31C
     - ``CDR_EYE_CFG``
     - RW
     - 0x0000_6017
   * - 0x320
     - ``CDR_EYE_COUNT``
     - RO
     - 0x0000_0000
   * - 0x324
     - ``CDR_FD_COUNT``
     - RO
     - 0x0000_0000
   * - 0x328
     - ``CDR_ROT_CFG``
     - RW
     - 0x0D95_0C82 (large), 0x0D8B_0CA8 (small)
   * - 0x32C
     - ``CDR_ROT_SUM``
     - RO
     - 0x0000_0000
   * - 0x330
     - ``CDR_MAG_CFG``
     - RW
     - 0x0001_0421
   * - 0x334
     - ``CDR_MAG_SUM``
     - RO
     - 0x0000_0000
   * - 0x338
     - ``CDR_MAG_FLOOR``
     - RO
     - 0x0000_0000

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CDR_CFG``
     - 4:0
     - ``KP_SHIFT``
     - Proportional gain exponent.
   * - ``CDR_CFG``
     - 12:8
     - ``KI_SHIFT``
     - Integral gain exponent.
   * - ``CDR_CFG``
     - 16
     - ``HOLD``
     - Holds the loop and lets ``CMD`` step the code.
   * - ``CDR_LOCK_CFG``
     - 3:0
     - ``WINDOW_LOG2``
     - Lock window W of 2^WINDOW_LOG2 cycles.
   * - ``CDR_LOCK_CFG``
     - 15:8
     - ``THRESHOLD``
     - Balance and drift threshold T.
   * - ``CDR_LOCK_CFG``
     - 19:16
     - ``LOCK_WINDOWS``
     - Consecutive passing windows that set a lock flag.
   * - ``CDR_LOCK_CFG``
     - 23:20
     - ``UNLOCK_WINDOWS``
     - Consecutive failing windows that clear a lock flag.
   * - ``CDR_LOCK_CFG``
     - 31:24
     - ``SAT_MAX``
     - Saturated cycles allowed in a passing window.
   * - ``CDR_STATUS``
     - 5:0
     - ``CODE``
     - Interpolator code C.
   * - ``CDR_STATUS``
     - 8
     - ``LOCK``
     - Phase lock.
   * - ``CDR_STATUS``
     - 9
     - ``EYE_LOCK``
     - Eye lock.
   * - ``CDR_STATUS``
     - 10
     - ``ACQUIRE``
     - The rotational detector may step the integrator in this cycle (the
       loop runs, ``FD_EN`` and Rt are set and ``restart_i`` is clear).
   * - ``CDR_STATUS``
     - 11
     - ``ROTATION``
     - Rt, the last decided rotation span showed a rotation.
   * - ``CDR_INTEG``
     - 31:0
     - ``INTEG``
     - I sign-extended to 32 bits, 2^-24 step per cycle per LSB.
   * - ``CDR_PHASE``
     - 31:0
     - ``PHASE``
     - P in bits 29:0 (integer step in 29:24, fraction in 23:0), bits 31:30
       zero.
   * - ``CDR_ACQ_CFG``
     - 2:0
     - ``WINDOW_LOG2``
     - Half-window H of the rotational detector, 2^min(WINDOW_LOG2, 4)
       cycles.
   * - ``CDR_ACQ_CFG``
     - 5:4
     - ``FAST_LOG2``
     - Fast span of 2^FAST_LOG2 products.
   * - ``CDR_ACQ_CFG``
     - 12:8
     - ``STEP_SHIFT``
     - Frequency step of 2^-STEP_SHIFT step per cycle.
   * - ``CDR_ACQ_CFG``
     - 18:16
     - ``ROT_LOG2``
     - Rotation span of 2^ROT_LOG2 products.
   * - ``CDR_ACQ_CFG``
     - 21:20
     - ``KI_EXTRA``
     - Extra integral gain shift X while phase lock is clear or Rt is set.
   * - ``CDR_ACQ_CFG``
     - 24
     - ``FD_EN``
     - Lets the rotational detector step the integrator. The rotation flag
       and its lock test work with ``FD_EN`` clear.
   * - ``CDR_LIMIT_CFG``
     - 7:0
     - ``INTEG_LIMIT``
     - Largest integrator magnitude of a passing window, in 1/256 step per
       cycle.
   * - ``CDR_LIMIT_CFG``
     - 15:8
     - ``WRAP_MIN``
     - Integrator magnitude above which wraps are judged, in 2^-10 step per
       cycle.
   * - ``CDR_EYE_CFG``
     - 5:0
     - ``FRACTION``
     - Eye threshold in 1/64 of the inner level spacing.
   * - ``CDR_EYE_CFG``
     - 15:8
     - ``EYE_LIMIT``
     - Largest share of counted errors in a passing window, in 1/1024.
   * - ``CDR_EYE_COUNT``
     - 22:0
     - ``COUNT``
     - E1 of the last completed lock window.
   * - ``CDR_FD_COUNT``
     - 15:0
     - ``COUNT``
     - Frequency steps since the data-path reset or ``restart_i``.
   * - ``CDR_ROT_CFG``
     - 7:0
     - ``FAST_MANT``
     - ``FAST_DEAD`` = FAST_MANT * 2^FAST_EXP.
   * - ``CDR_ROT_CFG``
     - 12:8
     - ``FAST_EXP``
     - See ``FAST_MANT``.
   * - ``CDR_ROT_CFG``
     - 23:16
     - ``ROT_MANT``
     - ``ROT_DEAD`` = ROT_MANT * 2^ROT_EXP. The reset dead zones hold for
       the reset WINDOW_LOG2, FAST_LOG2 and ROT_LOG2. With other values they
       must be set anew, and the lock claims of Lock detection hold only
       then.
   * - ``CDR_ROT_CFG``
     - 28:24
     - ``ROT_EXP``
     - See ``ROT_MANT``.
   * - ``CDR_ROT_SUM``
     - 31:0
     - ``SUM``
     - SR1 of the last completed rotation span, clamped to 32 bits signed.
   * - ``CDR_MAG_CFG``
     - 2:0
     - ``MARGIN``
     - A passing window's magnitude sum is at most L + (L >> MARGIN).
   * - ``CDR_MAG_CFG``
     - 6:4
     - ``RISE``
     - A passing window's magnitude sum is at most Um + (Um >> RISE), Um
       the smaller sum of the two windows before it.
   * - ``CDR_MAG_CFG``
     - 10:8
     - ``CREEP``
     - The floor rises by at most L >> CREEP per window.
   * - ``CDR_MAG_CFG``
     - 16
     - ``ENABLE``
     - Enables the magnitude term of phase lock.
   * - ``CDR_MAG_SUM``
     - 31:0
     - ``SUM``
     - U1 of the last completed lock window.
   * - ``CDR_MAG_FLOOR``
     - 31:0
     - ``FLOOR``
     - The magnitude floor L, 0 while empty.

At reset the loop runs with KP_SHIFT 7 and KI_SHIFT 15 (large) or 8 and 16
(small), lock windows of 256
cycles with T = 32, 3 windows to lock and 2 to unlock, at most 8 saturated
cycles per window, an integrator limit of 248/256 step per cycle (0.969 of the
slew limit), wraps judged above 32/1024 step per cycle (3.0 ppm large,
6.1 ppm small), half-windows of 8 (large) or 16 (small) cycles, fast spans of
4 products, rotation spans of 64 (large) or 32 (small) products, the integral
gain divided by 2 while phase lock is clear or Rt is set, steps of 1/8 step
per cycle (12.2 ppm large, 24.4 ppm small), ``FAST_DEAD`` of 130 * 2^12
(large) or 168 * 2^12 (small) and ``ROT_DEAD`` of 149 * 2^13 (large) or
139 * 2^13 (small), an eye threshold of 23/64 of the level spacing with a share limit of
96/1024, and a magnitude term with a margin of 1/2 over the floor, a rise of
at most 1/4 per window and a floor that rises by at most 1/16 per window.

A positive integrator moves the code up over time. It corresponds to a
received symbol rate below the local one, and I / 2^24 / (64 N) * 10^6 is the
offset in ppm.

Timing
------

Take the ADC word on ``adc_i`` in cycle j.

.. list-table::
   :header-rows: 1

   * - Value
     - Seen in cycle
   * - ``slice_i`` word
     - j+5
   * - ``error_i`` word, ``pd_sum``
     - j+6
   * - ``mag``
     - j+7
   * - ``eye_sample_i`` word
     - j+4+L_TC (j+10 large, j+11 small)
   * - ``eye_count``
     - j+6+L_TC (j+12 large, j+13 small)
   * - D and I
     - j+7
   * - C on ``code_o``
     - j+8

The code on ``code_o`` in cycle j+8 sets the phase of the ADC word of cycle
j+9, so the loop delay is 9 cycles. A frequency step F seen in cycle t changes
I in cycle t+1.

A register written at edge t holds the new value from cycle t, and every field
acts on the update of the cycle in which it is seen. ``CMD`` pulses and
``enable_i`` act likewise.

.. list-table::
   :header-rows: 1

   * - Write or command in cycle t
     - First effect
   * - ``KP_SHIFT``, ``KI_SHIFT``, ``STEP_SHIFT``
     - D and I of cycle t+1, the code of cycle t+2
   * - ``CDR_EN`` or ``HOLD`` stops the loop
     - C, D and I of cycle t+1 equal those of cycle t
   * - ``CDR_EN`` or ``HOLD`` restarts the loop
     - C, D and I of cycle t+1, lock windows and half-windows start in cycle t
   * - ``CDR_STEP_UP`` or ``CDR_STEP_DOWN``
     - the code of cycle t+1
   * - ``CDR_LOCK_CFG``, ``CDR_LIMIT_CFG``, ``EYE_LIMIT``, ``CDR_MAG_CFG``
     - a lock window that ends in cycle t or later, and through
       ``WINDOW_LOG2`` the cap on ``mag`` in cycle t
   * - ``CDR_ACQ_CFG`` other than ``STEP_SHIFT``, ``CDR_ROT_CFG``
     - the rotational detector update of cycle t
   * - ``settle_i``
     - I of cycle t+1
   * - ``FRACTION``
     - ``eye_threshold`` of cycle t+1, ``eye_count`` of cycle t+3

A read in cycle t returns the status values seen in cycle t.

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
   * - Offset D, integrator I
     - 0
     - 0
   * - ``pd_sum``, ``mag``, ``eye_count``, ``eye_threshold``, previous symbol
     - 0
     - 0
   * - Registered decisions of ``mag``
     - 0
     - 0
   * - Delayed decisions, kept decision and b of the eye count
     - 0
     - 0
   * - Rotational detector, F, ``FD_COUNT`` and ``ROT_SUM``
     - 0 (Z 1)
     - 0 (Z 1)
   * - Lock detector, the two lock flags, ``EYE_COUNT``, ``MAG_SUM`` and
       ``MAG_FLOOR``
     - 0 (Up and L empty)
     - 0 (Up and L empty)
   * - Registers
     - reset values
     - hold

After a data-path reset D is 0, so the phase accumulator restarts at the held
code. The previous-symbol register resets to level index 0 with ``err_pos``
0, and pair 0 of the first word after reset uses it. While ``dp_rst_ni`` is low
the loop does not run and step commands are ignored, so the code cannot move,
and status reads return the reset values of the data-path state.

Checks
------

The RTL carries concurrent assertions that the code moves by at most one step
per cycle modulo 64 outside the hardware reset, that D stays within ±DMAX and
D - step within half a step, that I stays within ±IMAX, that I does not change
in a cycle in which the limiter is saturated or the loop does not run, unless
``restart_i`` is set, that I is 0 after a cycle with ``restart_i``, that F is
set only in a cycle that follows one with Rt and ``FD_EN`` set, that phase
lock never rises at a window end that sees Rt set, Rd clear or a failing
magnitude term, that phase lock is clear in every cycle after one that sees
Rt set, that the floor never exceeds the magnitude sum of the last completed
window, that the code moves only while the loop runs or a step command acts, that eye lock is never set without phase
lock.
