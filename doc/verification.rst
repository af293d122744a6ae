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
