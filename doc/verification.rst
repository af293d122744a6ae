Verification
============

The lane is verified against one Python transaction model in ``dv/model``,
written from these documents without reference to the RTL. Each unit model is
a cycle model that returns what the unit's ports show in every cycle, so the
models compose into the whole-lane model (``rxdsp.py``). The channel model
(``channel.py``) gives the ADC words from a pulse response at 64 phases per
UI, with noise, sinusoidal jitter, a frequency offset and the interpolator
code applied to the next word. The code, and therefore the BCH encoder and
hard decoder in ``bch.py``, are checked independently against the ``galois``
package.

Benches
-------

All benches run cocotb 2.1 on Verilator with assertions on, fixed seeds and a
cycle watchdog. ``dv/run_tests.py`` builds each configuration once, runs the
benches in parallel and prints one summary line.

.. list-table::
   :header-rows: 1

   * - Bench
     - Top
     - What it checks
   * - ``model``
     - none (pytest)
     - Self-checks of the channel, code, framing, detector and decoder models.
   * - ``regs``
     - ``avr_regs``
     - The C header against the register block, errors, strobes, commands,
       access during and after reset.
   * - ``mlsd``
     - ``avr_mlsd``
     - Bit-exact detector output against the model, target 4
       (``verification_mlsd.rst``).
   * - ``chase``
     - ``avr_chase``
     - Bit-exact decoder output, the double-error sweep, Chase ties and the
       miscorrection rate (``verification_chase.rst``).
   * - ``top``
     - ``avr_rxdsp``
     - Registers and resets, closed-loop clock recovery, latency, lock and
       the whole chain against the model.

In the closed-loop tests only the channel runs inside the simulation loop.
Every ADC word, code, register access and output is recorded, and the lane
model then runs over the record and is compared with every word.

Clock recovery and timing correction
------------------------------------

The clock-recovery and timing-correction tests close the loop through the
channel model in every cycle and compare every code, register read, slicer
error word, corrected word, flag and payload word with the lane model. Runs
longer than a few thousand cycles are compared in pieces of 5,000 cycles
against one model that keeps its state, so their length is not limited by
memory. While a loop test runs, ``STATUS`` is read back to back, so the RTL's
phase-lock flag is read in about every second cycle and each read is compared
with the model.

The quantities below are taken from the model's per-cycle state once the run
has matched the RTL.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Definition
   * - Lock time
     - Cycles from the write that sets ``CDR_EN`` to the first cycle with
       phase lock.
   * - Slip
     - A change of the channel model's transmit symbol index minus ADC symbol
       index at the first sample of a word.
   * - Settled integrator
     - Mean of ``CDR_INTEG`` over the last 1,000 cycles of the run, in ppm.
       It must lie within the larger of 5 % of the offset and 1 ppm of the
       channel's offset.
   * - Slew limit
     - One code step per cycle, 10^6 / (64 N) ppm: 97.66 ppm (large) and
       195.31 ppm (small).

.. list-table::
   :header-rows: 1

   * - Test
     - Set
     - Cases
     - Pass condition
   * - ``cdr_acquire_grid``
     - CI
     - +0.9, 0 and -0.9 of the slew limit, one channel each, rotated between
       the builds, one initial phase each
     - Lock within 4,000 cycles, then no drop of phase lock and no slip for
       the rest of the 6,000 cycles, integrator settled
   * - ``cdr_acquire_grid_post03_long``, ``_post05_long``, ``_post07_long``
     - long
     - 0, +-0.3, +-0.6 and +-0.9 of the slew limit, from the eight initial
       phases -0.5 to +0.375 UI in steps of 1/8 UI, one channel each
     - As above
   * - ``cdr_lock_at_wrap``, ``cdr_lock_at_wrap_long``
     - CI, long
     - 0 ppm, initial phase chosen from a model run so that the lock point is
       code 63.5, one channel in CI (0.3 large, 0.7 small), every channel in
       the long set
     - As above, and the code crosses between 63 and 0 at least four times
       each way in the last 2,000 cycles
   * - ``cdr_jitter_lock``, ``cdr_jitter_lock_long``
     - CI, long
     - 0.2 UI peak-to-peak sinusoidal jitter at 1/2000 of the symbol rate,
       channel 0.7 in CI, every channel in the long set
     - As the grid
   * - ``cdr_beyond_limit``, ``cdr_beyond_limit_valid``
     - CI
     - 1.001 times the slew limit both ways, +300 and -300 ppm, codeword hunt
       and output enabled, 3,000 cycles each
     - Phase lock never 1 in the model or in any ``STATUS`` read (first test),
       ``payload_valid_o`` never high (second test)
   * - ``cdr_beyond_limit_long``, ``cdr_beyond_limit_valid_long``
     - long
     - The same cases over 200,000 cycles each
     - As above
   * - ``timing_chain_jitter``
     - CI
     - Whole chain under the jitter above, correction on, channel 0.7, Chase
       and precoding on, a late pair offset
     - Every word equal to the model, codeword lock, every valid codeword
       equal to the data sent 48 cycles earlier, at most 1 % of them
       misdecoded with a flag. The loop acquires with ``CDR_EN`` alone, and
       the hunt and the output are enabled once ``STATUS.CDR_LOCK`` reads 1,
       as the sequencer orders them
   * - ``timing_chain_bypass``
     - CI
     - Whole chain, correction in bypass, channel 0.3
     - As above
   * - ``timing_target3_long``
     - long
     - Target 3 in the lane model on every channel, then an RTL run at the
       same noise under jitter (12,000 cycles large, 20,000 small)
     - Ratio at most 2, phase lock held, RTL run equal to the model

The noise search and the paired measurement of target 3 follow the jitter
study. The noise is the level at which the lane model, correction on and no
jitter, reaches a symbol error rate of 1e-3 (400,000 symbols per grid point,
log-linear interpolation). At that noise 3e6 symbols are run without and with
jitter, with the same symbols and noise samples, and the decisions of the
bit-exact detector model on the corrected words are compared with the
transmitted symbols. The 95 % interval of the ratio comes from 60 paired
batches.

Deliberate faults
-----------------

``dv/mutants/mutants.tsv`` holds 30 deliberate one-line faults, drawn with
``shuf`` by ``scripts/mutants.py draw`` (half in control logic). They are test
bugs only: ``scripts/mutants.py run`` applies each to a copy of ``rtl/`` and
runs the test named in its row, which must fail. A fault that fails to build
does not count as caught.

Planned tests
-------------

The following cases belong to units that are not built yet and have no test
yet.

.. list-table::
   :header-rows: 1

   * - Case
     - Unit
   * - Convergence from reset and from random coefficients, with an inverted
       main tap, on all three channels, through the start set.
     - ``avr_adapt``, ``avr_seq``
   * - A dead-input episode long enough to close the eye while CDR lock stays,
       then re-acquisition within the stated bound through the lock-step
       timeout count.
     - ``avr_seq``
   * - A bank swap between two adaptation updates, with the new coefficients
       still in the bank after the next update.
     - ``avr_adapt``
   * - A long all-zero-payload run with trim adaptation on, the trims staying
       within their stated bound.
     - ``avr_adapt``
   * - A long steady-traffic run, the estimates and levels staying within
       their stated bounds.
     - ``avr_adapt``
   * - Statistical re-acquisition after loss of signal, of CDR lock and of
       codeword lock.
     - ``avr_seq``
   * - Level histograms, the disagreement count, FEC counters and the PRBS
       checker.
     - ``avr_mon``
