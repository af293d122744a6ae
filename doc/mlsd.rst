Sequence detector
=================

``avr_mlsd`` is a four-state Viterbi detector for the two-tap target that the
equalizer leaves, main cursor plus first post-cursor. The state is the
previous symbol. Each equalized word is cut into sliding blocks of 16 decided
symbols, and every block runs its own 32-step trellis with register-exchange
survivors and a soft-output update that gives a 4-bit reliability to each of
the two Gray bits of every decided symbol. There is no stall and no traceback.
The latency is 19 cycles.

This document gives the arithmetic exactly. A model that follows it
reproduces ``det_o`` bit for bit.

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
     - 1
     - Clock.
   * - ``rst_ni``
     - in
     - 1
     - Data-path reset, asynchronous, active low.
   * - ``eq_i``
     - in
     - ``sample_t [N-1:0]``
     - Equalized word, position i is ADC symbol ``jN + i - 4`` in cycle j+9.
   * - ``target_i``
     - in
     - ``target_t``
     - Expected values ``E[c][p]``, 10-bit signed, in equalized-sample units.
   * - ``rel_shift_i``
     - in
     - 4
     - ``DET_CFG.REL_SHIFT``, the reliability scaling.
   * - ``det_o``
     - out
     - ``det_sym_t [N-1:0]``
     - Decided symbols, position i is ADC symbol ``jN + i - 12`` in cycle
       j+28.

N is ``syms_per_word(BUILD)``, 160 in the large build and 80 in the small
one. The parameter ``BUILD`` also sets the number of blocks B, which is
``det_block_count(BUILD)``, 10 or 5. Level index 0 to 3 stands for the levels
-3, -1, +1 and +3. ``target_i.expected[c][p]`` is the expected sample when the
current symbol has level index c and the previous symbol has level index p.

Word timing
-----------

An equalized word is the word on ``eq_i`` in one cycle, called its entry
cycle. The detector uses ``target_i`` and ``rel_shift_i`` from the entry
cycle for the whole word, including the samples it takes from the previous
word. Both inputs may change in any cycle, and a new value applies from the
word entering in the same cycle.

The decided word leaves on ``det_o`` 19 cycles after the entry cycle. Its
position i holds the symbol of ``eq_i`` position i - 8, so the output is
shifted by 8 symbols against the input. Positions 0 to 7 of a decided word
are therefore positions N-8 to N-1 of the previous equalized word.

.. list-table::
   :header-rows: 1

   * - Cycle after entry
     - Step
   * - 0
     - branch metrics of pair 0
   * - 1
     - two-step metrics of pair 0
   * - 2 to 17
     - trellis stages of pairs 0 to 15
   * - 18
     - best state and output register

The pipeline is skewed so that the branch metrics of pair k are computed k
cycles after entry, just ahead of the trellis stage that consumes them. The
samples and the entry-cycle ``target_i`` and ``rel_shift_i`` travel with the
word, so the skew is invisible at the ports.

Blocks
------

Let Y[q] be ``eq_i`` position q of the word, for q from 0 to N-1, and let
Y[q] for q from -16 to -1 be position N+q of the previous word. Block b, for
b from 0 to B-1, runs 32 trellis steps k = 0 to 31 on the samples

    y[k] = Y[16b - 16 + k]

Steps 0 to 7 are warm-up, steps 8 to 23 are decided, steps 24 to 31 are
look-ahead. The symbol decided at step 8 + i goes to ``det_o`` position
16b + i. Block 0 is the only block that reads the previous word. Every block
starts from equal path metrics and knows nothing of its neighbours.

The steps are taken in pairs. Pair n, for n from 0 to 15, covers step 2n
(its first step) and step 2n + 1 (its second step).

Branch metrics
--------------

For step k, current level index c and previous level index p:

    d = y[k] - E[c][p]

    a = min(abs(d), 127)

    BM[k][c][p] = floor(a * a / 16)

d is exact (11 bits signed), a is 7 bits, and BM lies in 0 to 1,008
(10 bits unsigned). The clip at 127 and the drop of four fraction bits cost
nothing measurable against a floating-point detector at a symbol error rate
of 1e-3 (see Performance).

Two-step metrics
----------------

For pair n, start state p (the symbol of step 2n - 1), middle state m (the
symbol of step 2n) and end state c (the symbol of step 2n + 1):

    S[p][m][c] = BM[2n][m][p] + BM[2n+1][c][m]

S lies in 0 to 2,016 (11 bits). For every p and c, the four values over m are
ranked from smallest to largest, and equal values rank by m, lower m first.
The first in rank is the middle decision ``mid[p][c]``, the second is
``alt[p][c]``.

    M[p][c] = S[p][mid][c]

    Dmid[p][c] = S[p][alt][c] - S[p][mid][c]

Dmid is never negative.

Reliability scale
-----------------

A metric difference D becomes a reliability through

    rel(D) = min(15, floor(D / 2^s))

where s is ``rel_shift_i`` of the entry cycle (0 to 15). The function is
monotonic, so taking it before or after a minimum gives the same result. The
reset value of s is 2. One branch-metric unit is 1/16 of a squared sample
unit.

Gray bits
---------

The two bits of a level index x are

    g1(x) = x[1]

    g0(x) = x[1] xor x[0]

so index 0, 1, 2, 3 carries Gray bits 00, 01, 11, 10 (g1 g0). ``rel_msb``
belongs to g1 and ``rel_lsb`` to g0.

Middle reliability
------------------

For every p and c the middle symbol gets a first reliability per Gray bit t:

    rmid[p][c][t] = rel(Dmid[p][c])  if gt(mid[p][c]) != gt(alt[p][c])

    rmid[p][c][t] = 15               otherwise

Trellis
-------

Path metrics PM[x] for the four states start at 0 before pair 0. Pair n
turns the metrics after pair n - 1 into new ones. For every end state c the
four candidates

    C[p] = PM[p] + M[p][c]

are ranked from smallest to largest, and equal candidates rank by p, lower p
first. The first in rank is the winner w, the second is the best competitor
v, and

    PMnew[c] = C[w]

    D = C[v] - C[w]

The hardware keeps path metrics modulo 2^13 and compares two candidates by
the sign of their 13-bit difference. After every pair all four path metrics
lie within 2,016 of each other, so any two candidates lie within 4,032, and
the 13-bit difference always equals the true difference. A model may use
plain integers.

The path metrics, and with them the hard decisions, equal those of a one-step
Viterbi detector on the same branch metrics. Only the order of ties can
differ.

Survivors
---------

Each state keeps a survivor path, a symbol and two 4-bit reliabilities for
each decided step 8 to 23 that the path has reached. The warm-up and
look-ahead symbols are not kept. Paths are exchanged in place, and there is
no traceback.

For pair n and end state c, with w and v as above, the new survivor of c is
the survivor of w followed by ``mid[w][c]`` at step 2n and by c at step
2n + 1. The reliabilities are formed as follows, for each Gray bit t.

1. A kept step k below 2n takes the symbol and reliability of the survivor of
   w. If gt differs between the survivors of w and v at step k, the
   reliability becomes the lower of its old value and rel(D).
2. Step 2n, if kept, starts from ``rmid[w][c][t]``. If gt differs between
   ``mid[w][c]`` and ``mid[v][c]``, it becomes the lower of that and rel(D).
3. Step 2n + 1, if kept, has symbol c and reliability 15 on both bits.

Pairs 0 to 3 keep nothing and pairs 12 to 15 add nothing, but pairs 12 to 15
still exchange the paths and still lower reliabilities by rule 1.

Output
------

After pair 15 the state with the lowest path metric is chosen, the lowest
index winning among equals, in the same modulo compare. Its survivor gives,
for i from 0 to 15:

.. list-table::
   :header-rows: 1

   * - Field of ``det_o[16b + i]``
     - Value
   * - ``sym``
     - symbol of step 8 + i
   * - ``rel_msb``
     - reliability of g1 at step 8 + i
   * - ``rel_lsb``
     - reliability of g0 at step 8 + i

The choice of the final state does not lower any reliability.

Reset
-----

``rst_ni`` clears every register in the unit. The first word taken after
release is the word on ``eq_i`` in the cycle that ends with the first rising
edge at which ``rst_ni`` is high. It leaves 19 cycles after that cycle as the
first decided word, and until then ``det_o`` is all zero (level index 0 with
reliability 0 on both bits). Its block 0 sees a previous word of zero
samples, because the held samples are cleared.

Performance
-----------

The metric precision was chosen with the numpy study in
``dv/tests/unit_mlsd/precision_study.py``. It runs the block detector on a
two-tap channel with levels -60, -20, 20, 60, unit main cursor and
post-cursor a, against a floating-point maximum-likelihood detector over the
whole sequence on the same 8-bit samples, with 400 sequences of 960 decided
symbols per point.

.. list-table::
   :header-rows: 1

   * - Post-cursor a
     - Noise deviation
     - Reference symbol error rate
     - Ratio, this detector
     - Ratio, unclipped and unscaled
   * - 0.3
     - 7
     - 2.53e-3
     - 0.99
     - 1.00
   * - 0.5
     - 7
     - 1.68e-3
     - 1.00
     - 1.00
   * - 0.7
     - 7
     - 1.37e-3
     - 1.00
     - 1.02
   * - 0.7
     - 8
     - 6.65e-3
     - 1.00
     - 1.01
   * - 0.85
     - 7
     - 1.35e-3
     - 1.16
     - 1.19
   * - 0.95
     - 7
     - 1.00e-3
     - 1.30
     - 1.30

The clip and the four dropped fraction bits cost nothing measurable. The
loss that grows with the post-cursor comes from the block window of 8
warm-up and 8 look-ahead symbols, which is too short for the long error
events of a target close to 1 + D. An equalized post-cursor above about 0.8
therefore misses the ratio of 1.25 whatever the metric precision.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``avr_mlsd``
     - shared sample skew, entry-cycle configuration pipeline, blocks
   * - ``avr_mlsd_skew``
     - sample delay lines feeding every pair of every block
   * - ``avr_mlsd_block``
     - one block, 16 pair units, 16 trellis stages, output register
   * - ``avr_mlsd_pair``
     - branch metrics and two-step metrics of one pair, two registers
   * - ``avr_mlsd_stage``
     - one trellis stage, add, compare, select and soft update for the four
       end states, path metrics and survivors
   * - ``avr_mlsd_pkg``
     - widths, types and the ranking functions

Each trellis stage is one 13-bit add, the six pairwise 13-bit differences of
the candidates, a ranking from their signs and the selection of survivors and
reliabilities. The reliability of every difference is formed in parallel
with the ranking, so only a 4-bit minimum follows the selection.
