Sequencer
=========

``avr_seq`` brings the lane up from reset and back up after a loss. In
automatic mode it steps through CDR acquire, equalizer adapt, detector
estimates, codeword lock and data valid, drives every enable of the lane and
restarts from the right step when the signal, the phase lock, the eye lock or
the codeword lock is lost. In manual mode it passes the enables of the
``ENABLE`` register through unchanged. The adaptation engine that it drives is
specified in ``adapt.rst``.

Ownership
---------

Every enable has one owner at a time. The sequencer owns the enables while
``SEQ_CTRL.AUTO`` is set, and a write to ``ENABLE`` is then refused with
``pslverr_o`` and has no effect. While ``AUTO`` is clear the registers own
them and the sequencer rests in ``IDLE``. An adapted value is owned by
``avr_adapt`` while its group is unfrozen and by the registers otherwise.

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
     - Hardware reset. Clears the registers of the window.
   * - ``dp_rst_ni``
     - in
     - logic
     - Data-path reset. Clears the step, the timers, the counters and the
       status.
   * - ``reg_req_i``, ``reg_rsp_o``
     - in, out
     - ``reg_req_t``, ``reg_rsp_t``
     - Register window 0x800 to 0x8FF.
   * - ``manual_i``
     - in
     - ``seq_manual_t``
     - The enables of ``ENABLE`` and the ``CMD.START_LOAD`` pulse.
   * - ``phase_lock_i``
     - in
     - logic
     - Phase lock of the clock recovery.
   * - ``eye_lock_i``
     - in
     - logic
     - Eye lock of the clock recovery.
   * - ``cw_locked_i``
     - in
     - logic
     - The codeword lock is in state ``LOCKED``.
   * - ``los_i``
     - in
     - ``los_status_t``
     - Loss-of-signal flag and statistic from ``avr_adc_cap``.
   * - ``los_cfg_o``
     - out
     - ``los_cfg_t``
     - Loss-of-signal window and threshold, to ``avr_adc_cap``.
   * - ``auto_mode_o``
     - out
     - logic
     - ``SEQ_CTRL.AUTO``.
   * - ``status_o``
     - out
     - ``seq_status_t``
     - Step and loss-of-signal flag for the ``STATUS`` register.
   * - ``cdr_enable_o``
     - out
     - logic
     - Closes the CDR loop.
   * - ``cdr_restart_o``
     - out
     - logic
     - Pulse. The clock recovery re-enters frequency acquisition and clears
       its lock state.
   * - ``eye_arm_o``
     - out
     - logic
     - Eye lock is armed.
   * - ``settle_o``
     - out
     - logic
     - Holds the integral path of the CDR loop while the equalizer and the
       estimates adapt.
   * - ``adapt_run_o``
     - out
     - ``adapt_groups_t``
     - Adaptation groups that may update.
   * - ``start_load_o``
     - out
     - logic
     - Pulse. Loads the start set into the adapted values.
   * - ``hunt_enable_o``
     - out
     - logic
     - Lets the codeword lock hunt. Also selects the tap step
       ``ADAPT_STEP.TAPS_LOCK`` of the adaptation unit (``adapt.rst``).
   * - ``hunt_restart_o``
     - out
     - logic
     - Pulse. Sends the codeword lock back to hunting. The top level ORs it
       with ``CMD.HUNT_RESTART``.
   * - ``output_enable_o``
     - out
     - logic
     - Allows ``payload_valid_o``.

The outputs are decoded from the state and the register fields of the same
cycle, as the table under "Outputs" gives.

Steps
-----

.. list-table::
   :header-rows: 1

   * - Code
     - Step
     - Exit
     - Timeout
   * - 0
     - ``IDLE``
     - ``AUTO`` set
     - none
   * - 1
     - ``CDR_ACQUIRE``
     - phase lock and no loss of signal
     - ``CDR_TIMEOUT``, repeats CDR acquire
   * - 2
     - ``EQ_ADAPT``
     - dwell ``EQ_DWELL`` elapsed
     - none, the dwell bounds the step
   * - 3
     - ``EST_ADAPT``
     - dwell ``EST_DWELL`` elapsed, and eye lock when ``EYE_GATE`` is set
     - ``EST_TIMEOUT``, restarts from CDR acquire
   * - 4
     - ``CW_LOCK``
     - codeword lock
     - ``LOCK_TIMEOUT``, repeats the hunt or, at the limit, restarts from CDR
       acquire
   * - 5
     - ``DATA_VALID``
     - none
     - none

The equalizer step has a fixed length. Its exit is the dwell, which also
bounds it, because the adaptation has no measure of its own that could stall
the step. The estimates step can wait for the eye lock of the clock recovery
(``SEQ_CTRL.EYE_GATE``) and then needs its timeout.

State
~~~~~

.. list-table::
   :header-rows: 1

   * - Value
     - Width
     - Reset
     - Meaning
   * - S
     - 3 bits
     - ``IDLE``
     - Current step.
   * - T
     - 20 bits
     - 0
     - Cycles since the step was entered, saturating at 2^20 - 1.
   * - K
     - 4 bits
     - 0
     - Consecutive codeword-lock timeouts, saturating at 15.
   * - E
     - 1 bit
     - 0
     - Eye lock has been seen since eye lock was armed.
   * - F
     - 1 bit
     - 0
     - An eye-loss restart has repeated the equalizer step in this attempt.
   * - R
     - 1 bit
     - 0
     - Entry pulse of CDR acquire.
   * - H
     - 1 bit
     - 0
     - Entry pulse of codeword lock.
   * - cause
     - 4 bits
     - 0
     - Cause of the last restart.
   * - restart counters
     - 8 of 16 bits
     - 0
     - One per cause, saturating at 65535.

All of them are cleared by either reset.

Transitions
~~~~~~~~~~~

Timeouts and dwells are 16-bit register fields F in units of 16 cycles. A
limit is reached in a cycle in which T >= 16 F. A timeout field of 0 disables
the timeout. A dwell of 0 is reached at once.

In every cycle c the sequencer takes the values of cycle c (the register
fields, S, T, K, E, the inputs and the outputs of the table below) and applies
the first rule of the following list that matches. Its effect is seen from
cycle c+1. L is the loss-of-signal flag ``los_i.signal_low``, P is
``phase_lock_i``, Y is ``eye_lock_i`` and W is ``cw_locked_i``. A is the eye
arm of the sequencer, which is ``eye_arm_o`` of cycle c outside ``IDLE`` and 0
in ``IDLE``.

.. list-table::
   :header-rows: 1

   * - Rule
     - Condition in cycle c
     - Action
   * - 1
     - ``AUTO`` clear and S is not ``IDLE``
     - go to ``IDLE``
   * - 2
     - ``AUTO`` set and S is ``IDLE``
     - enter ``CDR_ACQUIRE``
   * - 3
     - S is ``EQ_ADAPT``, ``EST_ADAPT``, ``CW_LOCK`` or ``DATA_VALID``, and L
     - restart, enter ``CDR_ACQUIRE``, cause ``LOS``
   * - 4
     - the same steps, and not P
     - restart, enter ``CDR_ACQUIRE``, cause ``PHASE_LOSS``
   * - 5
     - A and E and not Y
     - restart, enter ``EQ_ADAPT`` (``CDR_ACQUIRE`` when F is set), cause
       ``EYE_LOSS``, F = 1
   * - 6
     - S is ``DATA_VALID`` and not W
     - restart, enter ``CW_LOCK``, cause ``CW_LOSS``
   * - 7
     - S is ``CDR_ACQUIRE``, T >= 1, P and not L
     - enter ``EQ_ADAPT``
   * - 8
     - S is ``CDR_ACQUIRE``, T >= 1, ``CDR_TIMEOUT`` reached
     - restart, enter ``CDR_ACQUIRE``, cause ``CDR_TIMEOUT``
   * - 9
     - S is ``EQ_ADAPT``, T >= 1, ``EQ_DWELL`` reached
     - enter ``EST_ADAPT``
   * - 10
     - S is ``EST_ADAPT``, T >= 1, ``EST_DWELL`` reached, and Y or
       ``EYE_GATE`` clear
     - enter ``CW_LOCK``
   * - 11
     - S is ``EST_ADAPT``, T >= 1, ``EST_TIMEOUT`` reached
     - restart, enter ``CDR_ACQUIRE``, cause ``EST_TIMEOUT``
   * - 12
     - S is ``CW_LOCK``, T >= 1 and W
     - enter ``DATA_VALID``
   * - 13
     - S is ``CW_LOCK``, T >= 1, ``LOCK_TIMEOUT`` reached, and K + 1 >=
       ``LOCK_LIMIT``
     - restart, enter ``CDR_ACQUIRE``, cause ``LOCK_LIMIT``
   * - 14
     - S is ``CW_LOCK``, T >= 1, ``LOCK_TIMEOUT`` reached
     - restart, enter ``CW_LOCK``, cause ``LOCK_TIMEOUT``, K = min(K + 1, 15)
   * - 15
     - none of the above
     - T = min(T + 1, 2^20 - 1)

Entering a step X sets S to X and T to 0 at edge c+1, whether X is the
current step or another. In addition:

* Entering ``CDR_ACQUIRE`` sets R for cycle c+1 and clears K.
* Entering ``CW_LOCK`` sets H for cycle c+1. K changes only as rule 14 says.
* Entering ``DATA_VALID`` clears K.
* Going to ``IDLE`` clears T and K.
* Entering ``CDR_ACQUIRE``, ``DATA_VALID`` or ``IDLE`` clears F, also when
  rule 5 enters ``CDR_ACQUIRE``.
* A restart writes its cause to ``SEQ_STATUS.CAUSE`` and increments the
  counter of that cause. Rules 1 and 2 change neither.

An eye-loss restart keeps the adapted values and K, so the equalizer and
estimates steps run again from where they were. A value that adaptation
cannot repair, such as an inverted main tap, is only replaced by the start
set, so the second eye loss of an attempt restarts from CDR acquire. Without
F a lane whose eye lock comes and goes in every lock step would repeat the
equalizer step forever and never reach ``LOCK_LIMIT``.

R and H are high in exactly one cycle, the first cycle of the step (T = 0).
E is updated in every cycle as E' = A and (E or Y), so it clears in every
cycle in which eye lock is not armed. Rule 3 and rule 4 do not apply in
``CDR_ACQUIRE``, where loss of signal only holds the step (rule 7) and phase
lock is what the step waits for.

A silent line raises the error magnitude, so the magnitude term of phase lock
(``cdr.rst``, Lock detection) can clear phase lock at a lock window end
before the loss-of-signal flag is set. Rule 4 then restarts the lane with the
cause ``PHASE_LOSS``, and loss of signal only holds the new attempt in
``CDR_ACQUIRE``.

The exit rules need T >= 1, so no exit is taken in the first cycle of a step.
A lock flag that was high before the entry is cleared by the entry pulse
(below) before it is looked at.

Outputs
~~~~~~~

.. list-table::
   :header-rows: 1

   * - S
     - ``cdr_enable_o``
     - ``eye_arm_o``
     - ``settle_o``
     - ``adapt_run_o``
     - ``hunt_enable_o``
     - ``output_enable_o``
   * - ``IDLE``
     - ``CDR_EN``
     - ``EYE_ARM``
     - 0
     - ``ADAPT_*`` bits
     - ``HUNT_EN``
     - ``OUTPUT_EN`` and not ``AUTO``
   * - ``CDR_ACQUIRE``
     - not R
     - 0
     - 0
     - none
     - 0
     - 0
   * - ``EQ_ADAPT``
     - 1
     - 0
     - 1
     - taps
     - 0
     - 0
   * - ``EST_ADAPT``
     - 1
     - ``EYE_GATE`` and ``EST_DWELL`` reached
     - 1
     - taps, estimates, levels
     - 0
     - 0
   * - ``CW_LOCK``
     - 1
     - 1
     - 0
     - all five
     - 1
     - 0
   * - ``DATA_VALID``
     - 1
     - 1
     - 0
     - all five
     - 1
     - ``AUTO``

The pulses follow R and H:

.. list-table::
   :header-rows: 1

   * - Output
     - In ``IDLE``
     - Otherwise
   * - ``cdr_restart_o``
     - 0
     - R
   * - ``start_load_o``
     - ``CMD.START_LOAD`` pulse
     - R
   * - ``hunt_restart_o``
     - 0
     - H

``settle_o`` holds the integrator of the CDR loop while adaptation moves the
eye centre, so that the phase walk is followed by the proportional path and
is never integrated into a frequency (``cdr.rst``, Acquisition and tracking).

The CDR loop is opened for the first cycle of CDR acquire, and ``cdr_restart_o``
in that cycle clears the loop's integrator and its lock detector
(``cdr.rst``). The phase offset D and the code hold, so the code never jumps,
the lock flags are 0 from the second cycle of the step, and phase lock must
be found afresh from a zero frequency estimate.

``auto_mode_o`` is ``SEQ_CTRL.AUTO`` of the same cycle. It tells
``avr_regs`` to refuse writes of ``ENABLE``. The step changes one cycle after
``AUTO``, so ``output_enable_o`` also looks at ``AUTO`` itself. In the cycle
after ``AUTO`` is cleared the step is still the old one and the output is not
enabled, and in the cycle after it is set the step is still ``IDLE`` and
``OUTPUT_EN`` is ignored. The output is therefore enabled in automatic mode
only in ``DATA_VALID``, and in manual mode only by ``OUTPUT_EN``.

Loss of signal
--------------

``avr_adc_cap`` sums the magnitudes of all N samples of every corrected word
over a window of 2^W words, W being ``SEQ_LOS_CFG.WINDOW_LOG2`` (0 to 15). The
magnitude of -128 is 128. The flag is set when the mean magnitude of the
window is below ``SEQ_LOS_CFG.THRESHOLD``, in exact integer form

.. code-block:: none

   M            = sum over the window of |sample|            (30 bits)
   signal_low   = M < THRESHOLD * N * 2^W

A ``THRESHOLD`` of 0 never flags. The window runs on the corrected words of
``sample_o`` independently of the per-sub-ADC statistics, with its own word
count, and without gaps or overlap.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - Word on ``sample_o``
     - c
   * - Word enters the window sum
     - c+3
   * - Window end, if the word is the 2^W-th of the window (W of cycle c+3)
     - c+3
   * - M on ``los_i.magnitude`` and in ``SEQ_LOS_STAT``
     - c+4
   * - ``signal_low`` for that M, with THRESHOLD and W of cycle c+3
     - c+5 until the next window's value

A word ends the window when the count n of words already in it satisfies
n >= 2^W - 1, so a change of W behaves as for the per-sub-ADC statistics (see
``adc_cap.rst``). The first window starts with the ``sample_o`` word of cycle
r+2, where r is the first cycle after the data-path reset. The flag and M are
0 until the first window ends.

Registers
---------

The unit answers the window 0x800 to 0x8FF. Configuration registers are
cleared by the hardware reset only. Status registers are cleared by both
resets, and read 0 while the data path is in reset. A write at edge t is seen
by the rules from cycle t. Counters never clear on read, and a read returns
the value of the cycle of the access, before that cycle's increment.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
   * - 0x800
     - ``SEQ_CTRL``
     - RW
     - 0x0000_0400
   * - 0x804
     - ``SEQ_CDR_TIMEOUT``
     - RW
     - 0x0000_0200
   * - 0x808
     - ``SEQ_EQ_DWELL``
     - RW
     - 0x0000_0020
   * - 0x80C
     - ``SEQ_EST_DWELL``
     - RW
     - 0x0000_0200
   * - 0x810
     - ``SEQ_EST_TIMEOUT``
     - RW
     - 0x0000_0400
   * - 0x814
     - ``SEQ_LOCK_TIMEOUT``
     - RW
     - 0x0000_0080
   * - 0x818
     - ``SEQ_LOS_CFG``
     - RW
     - 0x0000_0806
   * - 0x81C
     - ``SEQ_STATUS``
     - RO
     - 0x0000_0000
   * - 0x820
     - ``SEQ_LOS_STAT``
     - RO
     - 0x0000_0000
   * - 0x824
     - ``SEQ_RESTARTS_A``
     - RO
     - 0x0000_0000
   * - 0x828
     - ``SEQ_RESTARTS_B``
     - RO
     - 0x0000_0000
   * - 0x82C
     - ``SEQ_RESTARTS_C``
     - RO
     - 0x0000_0000
   * - 0x830
     - ``SEQ_RESTARTS_D``
     - RO
     - 0x0000_0000

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``SEQ_CTRL``
     - 0
     - ``AUTO``
     - Automatic mode.
   * - ``SEQ_CTRL``
     - 1
     - ``EYE_GATE``
     - The estimates step also waits for eye lock.
   * - ``SEQ_CTRL``
     - 11:8
     - ``LOCK_LIMIT``
     - Consecutive codeword-lock timeouts that restart from CDR acquire. 0
       and 1 both restart at the first timeout.
   * - ``SEQ_CDR_TIMEOUT``
     - 15:0
     - ``TIMEOUT``
     - CDR acquire timeout in units of 16 cycles, 0 is none.
   * - ``SEQ_EQ_DWELL``
     - 15:0
     - ``DWELL``
     - Length of the equalizer step in units of 16 cycles.
   * - ``SEQ_EST_DWELL``
     - 15:0
     - ``DWELL``
     - Dwell of the estimates step in units of 16 cycles.
   * - ``SEQ_EST_TIMEOUT``
     - 15:0
     - ``TIMEOUT``
     - Estimates step timeout in units of 16 cycles, 0 is none.
   * - ``SEQ_LOCK_TIMEOUT``
     - 15:0
     - ``TIMEOUT``
     - Codeword-lock timeout in units of 16 cycles, 0 is none.
   * - ``SEQ_LOS_CFG``
     - 3:0
     - ``WINDOW_LOG2``
     - Loss-of-signal window of 2^WINDOW_LOG2 words.
   * - ``SEQ_LOS_CFG``
     - 15:8
     - ``THRESHOLD``
     - Mean sample magnitude below which the signal counts as lost.
   * - ``SEQ_STATUS``
     - 2:0
     - ``STEP``
     - S.
   * - ``SEQ_STATUS``
     - 7:4
     - ``CAUSE``
     - Cause of the last restart.
   * - ``SEQ_STATUS``
     - 11:8
     - ``LOCK_TIMEOUTS``
     - K.
   * - ``SEQ_STATUS``
     - 12
     - ``SIGNAL_LOW``
     - The loss-of-signal flag.
   * - ``SEQ_STATUS``
     - 13
     - ``EYE_ARM``
     - ``eye_arm_o`` outside ``IDLE``, 0 in ``IDLE``.
   * - ``SEQ_LOS_STAT``
     - 29:0
     - ``MAGNITUDE``
     - M of the last completed loss-of-signal window.
   * - ``SEQ_RESTARTS_A``
     - 15:0, 31:16
     - ``LOS``, ``PHASE_LOSS``
     - Restarts by cause, saturating.
   * - ``SEQ_RESTARTS_B``
     - 15:0, 31:16
     - ``EYE_LOSS``, ``CW_LOSS``
     - Restarts by cause, saturating.
   * - ``SEQ_RESTARTS_C``
     - 15:0, 31:16
     - ``CDR_TIMEOUT``, ``EST_TIMEOUT``
     - Restarts by cause, saturating.
   * - ``SEQ_RESTARTS_D``
     - 15:0, 31:16
     - ``LOCK_TIMEOUT``, ``LOCK_LIMIT``
     - Restarts by cause, saturating.

The cause codes are 0 none, 1 ``LOS``, 2 ``PHASE_LOSS``, 3 ``EYE_LOSS``,
4 ``CW_LOSS``, 5 ``CDR_TIMEOUT``, 6 ``EST_TIMEOUT``, 7 ``LOCK_TIMEOUT`` and
8 ``LOCK_LIMIT``. Every restart increments exactly one counter, so the
timeout that reaches the limit counts as ``LOCK_LIMIT`` and not as
``LOCK_TIMEOUT``.

The ``ENABLE`` register (0x014) keeps ``CDR_EN`` (bit 0), ``HUNT_EN`` (1) and
``OUTPUT_EN`` (2) and adds ``EYE_ARM`` (3) and the manual adaptation enables
``ADAPT_TAPS`` (4), ``ADAPT_ESTIMATES`` (5), ``ADAPT_LEVELS`` (6),
``ADAPT_TRIMS`` (7) and ``ADAPT_SLOPES`` (8). ``CMD`` adds ``START_LOAD`` (bit
4). ``STATUS`` (0x010) adds ``AUTO`` (bit 4), ``SIGNAL_LOW`` (bit 5) and
``STEP`` (bits 10:8).

Resets
------

There is one clock, so each reset is a reset of the same domain.

.. list-table::
   :header-rows: 1

   * - Reset
     - Effect on the sequencer
   * - Hardware reset
     - Every register of the window returns to its reset value, so ``AUTO``
       is clear and the lane starts in manual mode. The state is cleared as
       well, because the data-path reset is asserted with it.
   * - Data-path reset (``CTRL.DP_RESET``)
     - The state of the table above is cleared and S is ``IDLE``. The
       registers keep their values, so ``AUTO`` stays as programmed.

Let cycle r be the first cycle after the data-path reset is released. With
``AUTO`` set, rule 2 applies in cycle r, and cycle r+1 is the first cycle of
CDR acquire with ``cdr_restart_o`` and ``start_load_o`` high. Writing
``AUTO`` from 0 to 1 at edge t does the same from cycle t+1. While the data
path is in reset the unit stays in ``IDLE`` and takes no step, and its outputs
are those of ``IDLE``. Every unit that they drive is held in reset at the same
time, so nothing acts on them. The register window answers throughout,
because it runs on the hardware reset, which also blocks every access while it
is asserted.

Payload valid
-------------

``payload_valid_o`` of a lane is high in cycle k only when, in cycle k-1, the
codeword lock was ``LOCKED`` and ``output_enable_o`` was high (see the latency
rule in ``interface.rst``). The top level carries assertions that valid never
rises without codeword lock, and never without ``DATA_VALID`` in automatic
mode or ``OUTPUT_EN`` in manual mode.

Re-acquisition bound
--------------------

An attempt starts with an entry into CDR acquire and succeeds when the step
reaches ``DATA_VALID``. Write C, D, G and X for the fields ``CDR_TIMEOUT``,
``EQ_DWELL``, ``EST_DWELL`` (or ``EST_TIMEOUT`` when ``EYE_GATE`` is set) and
``LOCK_TIMEOUT``, all nonzero, and M for ``max(LOCK_LIMIT, 1)``. Each step
lasts at most one cycle longer than its limit. K is kept across an eye-loss
restart, so the lock steps of one attempt take at most M (16 X + 1) cycles in
all. An attempt without an eye-loss restart therefore reaches ``DATA_VALID``
within

.. code-block:: none

   B = 16 (C + D + G + M X) + 3 + M       cycles

of the entry, and a failing attempt ends in a new entry into CDR acquire
within the same bound. With the reset values, B = 16 (512 + 32 + 512 +
4 * 128) + 7 = 25,095 cycles, 75.6 us. ``EST_DWELL`` gives the estimates
8,192 cycles. With 4,096 cycles a lock step timed out in 11 of 50 bring-up
runs of the lane model on the small build's 0.3 channel without jitter,
against none with 8,192 (``jitter_study.rst``, Bring-up under jitter).

Rule 5 allows one eye-loss restart per attempt. It cuts short the estimates
step or a lock step that does not count in K (at most 16 X + 1 cycles) and
runs the equalizer and estimates steps again, so it adds at most

.. code-block:: none

   E = 16 (D + G + X) + 3                 cycles

and an attempt that contains one ends within B + E (35,850 cycles with the
reset values). A second eye loss ends the attempt at once. B alone does not
bound an attempt, because rule 5 returns to the equalizer step without
passing CDR acquire.

A loss of codeword lock alone does not leave the lock step unless M lock
steps time out, so CDR acquire (or ``DATA_VALID`` again) follows within
M (16 X + 1) cycles of leaving ``DATA_VALID``. When eye lock is lost as well
while the hunt runs, the eye-loss restart adds E, and the bound is
M (16 X + 1) + E (18,951 cycles with the reset values). The test
``seq_inverted_main_tap`` takes this path, because the inverted main tap
closes the eye without losing phase lock.

Within one lock step the hunt visits the true offset once per sweep of P
cycles (160 in the large build, 320 in the small build), starting within the
first sweep. A visit at the true offset succeeds when the candidate pair holds
no symbol error and none of the 32 confirmation codewords is uncorrectable,
and then lock follows within 64 cycles. A lock step of 16 X cycles therefore
holds at least v = floor((16 X - 64) / P) visits. With independent symbol
errors at rate s after the precoding inverse, each a single bit error, a
visit fails with probability

.. code-block:: none

   p = 1 - (1 - s)^160 * (1 - u)^32
   u = probability of three or more errors among 80 symbols (hard decoding)

At s = 1e-3, p = 0.150. A lock step then times out with probability at most
p^v, and an attempt needs another attempt, through ``LOCK_LIMIT``, with
probability at most p^(v M), given that phase lock and the equalizer
converged. With the reset values v is 12 (large) and 6 (small), so a lock step
times out with probability at most 1.3e-10 (large) and 1.1e-5 (small). With
one sweep per lock step (``LOCK_TIMEOUT`` set to P/16 + 4) the timeout rate
approaches p itself, which is how the test measures it. False hits at other
offsets are ignored here. Their rate is 2^-32 per candidate for a random
payload, and the coset patterns exclude them for idle payloads.

The bring-up runs of the lane model (``jitter_study.rst``, Bring-up under
jitter) run at the noise of the 1e-3 point. There the detector's error rate is
1e-3 without the target 3 jitter and at most 2e-3 with it, which target 3
allows. The probability that a run needs another lock step, and the one-sided
95 % binomial limit on the number of such runs among 50, follow from the
formula above.

.. list-table::
   :header-rows: 1

   * - Build
     - Jitter
     - s
     - p per visit
     - v
     - p^v per lock step
     - Limit in 50 runs
   * - large
     - no
     - 1e-3
     - 0.150
     - 12
     - 1.3e-10
     - 0
   * - large
     - yes
     - 2e-3
     - 0.288
     - 12
     - 3.2e-7
     - 0
   * - small
     - no
     - 1e-3
     - 0.150
     - 6
     - 1.1e-5
     - 0
   * - small
     - yes
     - 2e-3
     - 0.288
     - 6
     - 5.7e-4
     - 0
