Equalizer, target and slicer
============================

``avr_ffe`` is a block-parallel FIR equalizer over the whole word with two
coefficient banks, followed by a one-tap speculative decision-feedback slicer.
``avr_target`` computes the sixteen expected values of the two-tap target,
which the sequence detector (``avr_mlsd``) uses, and from them the decision
thresholds that the slicer uses.

Both the equalizer and the slicer are built from groups of 16 symbols
(``avr_ffe_group`` and ``avr_ffe_slicer_group``), 10 groups in the large build
and 5 in the small one.

N is the number of symbols per word (160 or 80) and T the number of taps
(24 or 12). Tap 4 is the main tap, taps 0 to 3 are pre-cursor taps.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Port
     - Dir
     - Type
     - Description
   * - ``avr_target``
     - ``rst_ni``
     - in
     - logic
     - Data-path reset.
   * - ``avr_target``
     - ``cfg_i``
     - in
     - ``det_cfg_t``
     - ``H0``, ``H1`` and the four levels.
   * - ``avr_target``
     - ``target_o``
     - out
     - ``target_t``
     - Expected values and slicer thresholds.
   * - ``avr_ffe``
     - ``rst_ni``
     - in
     - logic
     - Hardware reset, clears the banks.
   * - ``avr_ffe``
     - ``dp_rst_ni``
     - in
     - logic
     - Data-path reset, clears the pipeline and the slicer.
   * - ``avr_ffe``
     - ``sample_i``
     - in
     - ``sample_t [N-1:0]``
     - Corrected samples from ``avr_adc_cap``.
   * - ``avr_ffe``
     - ``ctl_i``
     - in
     - ``ffe_ctl_t``
     - Shadow write and bank swap.
   * - ``avr_ffe``
     - ``target_i``
     - in
     - ``target_t``
     - Slicer thresholds. The expected values are not read.
   * - ``avr_ffe``
     - ``eq_o``
     - out
     - ``sample_t [N-1:0]``
     - Equalized samples.
   * - ``avr_ffe``
     - ``slice_o``
     - out
     - ``slice_t [N-1:0]``
     - Slicer decision and error sign per symbol.
   * - ``avr_ffe``
     - ``status_o``
     - out
     - ``ffe_status_t``
     - Active bank index and the contents of both banks.

Both units also take ``clk_i``. The level index 0 to 3 stands for -3, -1, +1
and +3.

Target
------

From ``H0``, ``H1`` (signed 8-bit, 64 is 1.0) and ``LEVEL[0..3]`` (signed
8-bit) the unit computes, for the current level index c and the previous
level index p,

.. code-block:: none

   s          = H0 * LEVEL[c] + H1 * LEVEL[p] + 32
   E[c][p]    = min(max(s >>> 6, -512), 511)

where ``>>>`` is an arithmetic shift (floor). The table is registered and is
``target_o.expected[c][p]``.

The slicer thresholds are computed from the same table in the same cycle and
registered with it. Samples are 8-bit, so every threshold is limited to the
range -128 to 128, and a threshold of 128 is never reached. The level
thresholds are

.. code-block:: none

   level_threshold[c][p] = min(max(E[c][p], -128), 128)

The pairs k = 0 to 5 are the level pairs (a, b) = (0, 1), (0, 2), (0, 3),
(1, 2), (1, 3) and (2, 3). With A = E[a][p] and B = E[b][p],

.. code-block:: none

   pair_descending[k][p] = 1 if A > B, else 0
   pair_threshold[k][p]  = 128                                       if A == B
                           min(max((A + B + 2 - pair_descending[k][p]) >>> 1,
                                   -128), 128)                       otherwise

For every sample y, level b is strictly closer to y than level a exactly when
(y >= ``pair_threshold[k][p]``) differs from ``pair_descending[k][p]``.

A value seen on ``cfg_i`` in cycle t gives the new table and thresholds on
``target_o`` in cycle t+1. While ``rst_ni`` is low ``target_o`` holds the
values of an all-zero table (every expected value, level threshold and
descending bit zero, every pair threshold 128). The first values computed from
``cfg_i`` are on ``target_o`` in cycle r+1, where r is the first cycle with
``rst_ni`` high.

Equalizer arithmetic
--------------------

Let x be the stream of corrected samples, with x[jN + i] the sample at
position i of the ``sample_i`` word of ADC word j, and c[t] the coefficient
of tap t (signed 8-bit, 64 is unity) in the bank in use. For symbol n,

.. code-block:: none

   acc  = sum over t = 0 .. T-1 of c[t] * x[n + 4 - t]
   y[n] = min(max((acc + 32) >>> 6, -128), 127)

The sum is exact (21 bits suffice). The shift is a floor, so ties round up.

The output word is shifted by four symbols, so that every sample it needs is
already present. Position i of the ``eq_o`` word of ADC word j holds y[n] for
n = jN + i - 4. The samples x[jN - T + 1] to x[jN - 1] come from the
previous input word, of which the unit keeps the last T-1 samples.

Equalizer timing
~~~~~~~~~~~~~~~~

Each stage below is one register. The products of a word are computed in the
cycle its ``sample_i`` word is present, from the bank that is active in that
cycle, and their sum is registered one cycle later.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
   * - ADC word j on ``adc_i``
     - j
   * - ``sample_i`` word, products computed
     - j+2
   * - Products registered
     - j+3
   * - ``eq_o`` word (sum, round, saturate registered)
     - j+4
   * - ``slice_o`` word for the same symbols
     - j+5

Coefficient banks
-----------------

The unit holds two banks of T coefficients and the index of the active bank.
The equalizer reads only the active bank. The other bank is the shadow bank.

* ``ctl_i.wr_valid`` writes ``ctl_i.wr_data`` into tap ``ctl_i.wr_tap`` of
  the shadow bank. A tap index of T or more is ignored.
* ``ctl_i.swap`` exchanges the roles of the banks by inverting the active
  index. The coefficients themselves do not move.
* When a write and a swap are seen in the same cycle, the swap is applied
  first and the write goes to the new shadow bank, which is the bank that was
  active. This cannot happen over APB.
* Both take effect at the edge that ends the cycle in which they are seen.
  The unit acts on them in every cycle outside the hardware reset, whether or
  not the data-path reset is asserted.

The whole word is multiplied in one cycle, so every output word uses exactly
one bank for all of its products, including those of the kept samples of the
previous word. A swap seen on ``ctl_i`` in cycle t is first used for the
``sample_i`` word of cycle t+1, which is ADC word t-1. The ``eq_o`` word of
cycle t+3 is therefore the first computed entirely with the new bank, and the
word of cycle t+2 is the last computed with the old one. A shadow write does
not affect the equalizer until the bank is made active.

``status_o`` shows the active index and the contents of both banks as they
are after the last edge, so a write or swap seen in cycle t shows in cycle
t+1. Entries for taps T to 23 (small build) are zero.

Slicer
------

The slicer works on the ``eq_o`` word y[0..N-1] and the table E of the same
cycle. For every position i and every possible previous decision p it finds
the speculative decision

.. code-block:: none

   D[i][p] = the c in 0..3 that minimizes |y[i] - E[c][p]|,
             the lowest such c when two or more distances are equal
   P[i][p] = 1 if y[i] >= E[D[i][p]][p], else 0

with exact integer distances. The decisions are then chained across the word,
starting from the carry q, which is the decision of the last position of the
previous ``slice_o`` word,

.. code-block:: none

   d[-1]       = q
   d[i]        = D[i][d[i-1]]
   dec[i]      = d[i]
   err_pos[i]  = P[i][d[i-1]]

and the result is registered as ``slice_o``. In hardware the chain is resolved
by a parallel prefix that composes the 4-entry maps D[i] over the word in
log2(N) levels, and only the last step depends on the carry. The result is
exactly that of the sequential chain above.

The slicer reads only the thresholds of ``target_i``. Each sample is compared
with the 40 registered thresholds. The pair comparisons give D[i][p] and the
level comparisons give P[i][p], so no arithmetic on E is left in the cycle of
the slicer. With thresholds computed from E as described under Target, the
result is the rule above, ties included. A testbench that drives ``target_i``
directly must fill in the thresholds in the same way. The carry register is
kept as one copy per group, and all copies hold the same value.

``slice_o`` in cycle c is computed from ``eq_o`` and ``target_i`` of cycle
c-1, so position i of the ``slice_o`` word of cycle j+5 belongs to symbol
jN + i - 4, like the ``eq_o`` word of cycle j+4. A ``DET_TARGET`` or
``DET_LEVELS`` value seen by ``avr_target`` in cycle t is used by the slicer
for the ``slice_o`` word of cycle t+2.

Reset
-----

.. list-table::
   :header-rows: 1

   * - State
     - Hardware reset (``rst_ni``)
     - Data-path reset (``dp_rst_ni``)
   * - Banks
     - tap 4 = 64, other taps 0, in both banks
     - kept
   * - Active index
     - 0
     - kept
   * - Kept samples, products, ``eq_o``
     - zero (the data-path reset is also asserted)
     - zero
   * - ``slice_o`` and the slicer carry
     - zero (the data-path reset is also asserted)
     - zero

At the top level the hardware reset also asserts the data-path reset, and the
data-path reset is released two cycles after the synchronized hardware
reset.

A bit-exact model can treat every register of the pipeline as zero while
``dp_rst_ni`` is low and then step the stages as described, with no special
first word. Let cycle r be the first cycle in which ``dp_rst_ni`` is high.
The stages first capture at edge r+1, so the following holds.

* The kept samples are zero for the ``sample_i`` word of cycle r, so its
  first products use zero for the previous word.
* ``eq_o`` is zero up to cycle r+1 and carries the sum of the products of the
  ``sample_i`` word of cycle r in cycle r+2.
* ``slice_o`` is zero up to cycle r, and in cycle r+1 it is the slice of an
  all-zero ``eq_o`` word against the table of cycle r, with carry 0. The
  carry after reset is therefore level index 0.

Assertions
----------

``avr_ffe`` checks that the active bank keeps its contents in every cycle
without a swap, that a swap makes the former shadow bank active, and that a
shadow write changes only its own tap of the shadow bank. The slicer checks
that every ``slice_o`` word follows the sequential chain from the registered
speculative decisions and the previous carry, and that every carry copy
equals the last decision of the word. ``avr_target`` checks that an equal
pair never makes the upper level closer. Every unit checks that its outputs
are known outside reset.
