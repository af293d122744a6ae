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
     - Equalized word, position i is ADC symbol ``jN + i - 4`` in cycle j+10
       (large) or j+11 (small).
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
       j+29 (large) or j+30 (small).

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

    a = min(abs(d), 39)

    BM[k][c][p] = floor(a * a / 32)

d is exact, a is 6 bits, and BM lies in 0 to 47 (6 bits unsigned). One
branch-metric unit is 1/32 of a squared sample unit. The clip at 39 is about
one level spacing at the reset levels (40 between neighbouring levels), so
every branch whose sample lies further than that from its expected value gets
the same metric. Each path crosses exactly one branch per step, so the branch
metrics are used as they are and nothing common to a step is subtracted.

An expected value beyond +-167 gives a clipped distance for every sample, so
the hardware clamps the expected values to +-167 before the branch metrics.
The clamp changes no metric.

Two-step metrics
----------------

For pair n, start state p (the symbol of step 2n - 1), middle state m (the
symbol of step 2n) and end state c (the symbol of step 2n + 1):

    S[p][m][c] = BM[2n][m][p] + BM[2n+1][c][m]

S lies in 0 to 94 (7 bits). For every p and c, the four values over m are
ranked from smallest to largest, and equal values rank by m, lower m first.
The first in rank is the middle decision ``mid[p][c]``, the second is
``alt[p][c]``.

    M[p][c] = S[p][mid][c]

    Dmid[p][c] = S[p][alt][c] - S[p][mid][c]

Dmid is never negative.

Reliability scale
-----------------

A metric difference D becomes a reliability through

    rel(D) = min(15, floor(2 * D / 2^s))

where s is ``rel_shift_i`` of the entry cycle (0 to 15). The factor 2 makes
the reliability unit 1/16 of a squared sample unit. The reset value of s is 2.
Every difference that is scaled is at most 188, so a shift of 9 or more gives
0.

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

The hardware keeps path metrics modulo 2^9 and compares two candidates by
the sign of their 9-bit difference. After every pair all four path metrics
lie within 94 of each other, so any two candidates lie within 188, and the
9-bit difference always equals the true difference. D is at most 188. A
model may use plain integers.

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

The metric arithmetic was chosen with the numpy study in
``dv/tests/unit_mlsd/precision_study.py``. For each two-tap target with
levels -60, -20, 20, 60, unit main cursor and post-cursor a, the study finds
the SNR at which the floating-point detector of ``dv/model/viterbi.py``
reaches a symbol error rate of 1e-3 on 8-bit samples. A fresh record of 2e6
symbols at that SNR then goes to the floating-point detector with the exact
expected values and to a one-step Viterbi detector over the 32-step blocks of
this unit with the rounded ones. The 95% interval of the ratio comes from 100
paired batches.

.. list-table::
   :header-rows: 1

   * - Post-cursor a
     - SNR (dB)
     - Reference symbol error rate
     - Ratio, this detector
     - Ratio, unclipped and unscaled
   * - 0.3
     - 16.79
     - 1.03e-3
     - 1.018 (1.003 to 1.032)
     - 1.000
   * - 0.5
     - 16.50
     - 9.64e-4
     - 1.000 (0.985 to 1.015)
     - 1.000
   * - 0.7
     - 16.25
     - 1.02e-3
     - 1.015 (0.985 to 1.045)
     - 1.001
   * - 0.75
     - 16.22
     - 1.09e-3
     - 1.031 (0.998 to 1.063)
     - 1.034

With a division by 16, the clip at 39 gives the same error counts as clips
at 63 and 127 on every record of the study. Dividing by 32 instead costs up
to 2 %, and dividing by 64 up to 6 %. A clip at 31 costs up to 7 %
(1.069 at 0.75), and a clip at 27 gives 1.39 at 0.7, so the clip should stay
near one level spacing. Subtracting the smallest branch metric of each step
and clipping the result at 31 gives ratios of 2.1 to 3.3. Clipped at 63 it
is within 2.5 % of the unclipped detector, but it needs a 16-way minimum in
every step and narrows the metrics by no more than the clip at 39 does.

The loss at 0.75 that remains without any clip comes from the block window
of 8 warm-up and 8 look-ahead symbols, which grows too short as the target
approaches 1 + D. For this reason the lane limits the post-cursor estimate
to a programmable fraction of the main estimate, 0.75 at reset.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``avr_mlsd``
     - shared sample skew, clamp and pipeline of the entry-cycle
       configuration, blocks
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

Each trellis stage is one 9-bit add per candidate, the six pairwise 9-bit
differences of the candidates, a ranking from their signs and the selection
of the winner and its competitor. Only their difference is then subtracted
and scaled, once per end state, and a 4-bit minimum per survivor bit
follows. The pair unit scales likewise one difference per start and end
state, after the middle decision.
