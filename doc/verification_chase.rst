Chase decoder verification
==========================

``avr_chase`` has a testbench of its own in ``dv/tests/chase``. It drives a
new codeword into ``cw_i`` in every cycle and compares ``result_o`` in every
cycle with the cycle model ``dv/model/chase.py``, field by field (``valid``,
``epoch``, the three flags and, wherever the decoder defines it, ``data``).
The model and the stimulus are written from ``chase.rst`` and ``code.rst``.
The code itself is modelled in ``dv/model/bch.py``: a shift-register encoder
("A BCH Error Detecting and Correcting System", section 2.2.1) and a
bounded-distance decoder built from the code definition, both checked against
the ``galois`` package's BCH(255, 239) code shortened to 160 bits.

Where a check does not depend on the model, it is made against the sent
codeword or against ``bch.py`` directly. The port shows only the 144 data
bits, so the rule that a corrected codeword has a zero syndrome is checked
from outside by re-encoding the output data with ``bch.py`` and requiring the
resulting codeword to lie within 2 bits (Chase off) or 5 bits (Chase on) of
the hard decision. The decoder's own assertion checks the syndrome over all
160 bits in every cycle of every test.

``avr_chase`` has no build parameter, so one Verilator build serves both
shipped builds. It is built once under ``build/`` and shared by the three test
modules.

.. code-block:: sh

   python dv/tests/chase/run.py --build large --jobs 3

Results
-------

The run below used Verilator 5.052 with ``--assert``, fixed seeds, random
initial values and a cycle watchdog on every test. All 12 tests passed in
about two minutes of simulation at three jobs, after a build of about two
minutes. ``miscorrection_rate`` (``test_chase_rate``) has since moved to the
long set and runs with ``--long`` only.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Checked
     - Result
   * - ``double_errors_chase_off``, ``double_errors_chase_on``
     - All 12,720 double-error position pairs, each on its own random
       codeword with random reliabilities.
     - Every word comes back as sent and flagged corrected, every cycle
       matches the model.
     - Pass
   * - ``double_errors_adversarial_chase_on``, ``..._chase_off``
     - The same 12,720 pairs with both error bits at reliability 15 and
       three bits that complete a weight-5 codeword at reliability 0 (such
       a triple exists for every pair), so that pattern 7 reaches a wrong
       codeword at weight 0.
     - As above.
     - Pass
   * - ``review_weight_five_case``
     - Errors at exponents 62 and 96 (reliability 15), exponents 0, 1 and 2
       at reliability 0.
     - The sent all-zero codeword is the output.
     - Pass
   * - ``single_errors``
     - A single error at each of the 160 positions, Chase on and off.
     - Exact output, corrected set, syndrome-zero clear.
     - Pass
   * - ``clean_words``
     - 200 codewords without errors, including all-zero and all-one data.
     - Output equal to input, only syndrome-zero set.
     - Pass
   * - ``equal_weight_ties``
     - 300 words in which pattern 0 fails and two patterns reach different
       codewords at the same lowest weight (built from weight-5
       codewords).
     - The lower pattern index wins. 197 of the ties resolve to the sent
       codeword and 103 to the other one, as constructed.
     - Pass
   * - ``three_and_more_errors``
     - 1,500 words each with 3, 4, 5 and 8 random errors, Chase on or off
       per word.
     - Corrected and uncorrectable never both set, an uncorrectable word
       carries the hard decision, a corrected word re-encodes within the
       distance limit. 3,005 corrected (2,992 of them to a wrong codeword),
       2,995 uncorrectable.
     - Pass
   * - ``miscorrection_rate``
     - 20,000 uniform random words, then 20,000 codewords at a bit error
       rate of 0.015, Chase off.
     - Decoded fraction 0.2001 against 12,881 / 65,536 = 0.1965, and
       miscorrection rate 0.0848 against 0.0847 from the binomial sum of
       "A BCH Error Detecting and Correcting System", chapter III,
       equations 3.2 and 3.3, weighted by that fraction. Both must lie
       within five standard deviations of the formula.
     - Pass
   * - ``valid_epoch_and_flags``
     - 3,000 words with random ``valid``, ``epoch`` and ``chase_enable``.
     - ``valid`` and ``epoch`` carried, flags low without ``valid``.
     - Pass
   * - ``reset_in_traffic``
     - ``rst_ni`` pulled low for one to five cycles at six points of a
       traffic run, two of them five cycles apart.
     - No valid result or flag for nine cycles after a release, and the
       word of the release cycle leaves exactly nine cycles later.
     - Pass

The model itself is checked by ``dv/tests/test_model_bch.py``,
``test_model_tx.py`` and ``test_model_chase.py`` (53 pytest cases, all
passing). They cover the encoder against ``galois``, every single and double
error, the closed-form decoder against the bounded-distance table on all
65,536 syndromes, the division-free locator of ``chase.rst`` on all
syndromes, the decoder against ``galois`` on a sample of 960 words, the coset
patterns against the choice rule of ``code.rst`` (all 65,534 candidates),
transmit framing with and without precoding, and the codeword lock model in
closed loop with the decoder model.

The bench runs from random initial values (``+verilator+rand+reset+2`` with
``+verilator+seed+5``, and ``test_chase_cases`` with seeds 11 and 23 as well
in ``make test``). With seed 11 the assertion ``a_corrected_syndrome`` once
fired in Verilator's evaluation at time 0, before the first clock edge and
before the testbench could hold ``rst_ni`` low, from the random state ahead
of any reset. The assertion macros of ``rtl/common/avr_assert.svh`` are
therefore disabled at time 0.
