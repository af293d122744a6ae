Codeword lock
=============

``avr_cwlock`` finds the codeword pairs in the demapped symbol stream and
hands them to the decoders. It has three parts.

* The pair aligner (``avr_cwlock_align``) rotates every demapped word to the
  current offset in two registered steps, keeps the last few rotated words
  and cuts out the pair, splits it into codewords A and B, removes the coset
  patterns from the parity and stamps each codeword with the alignment epoch.
  Every offset leaves at the same cycle.
* The hunt unit (``avr_cwlock_hunt``) has its own window and syndrome units.
  While hunting it tests one candidate offset per pair and reports a hit when
  both codewords of the candidate pair have a zero syndrome.
* The lock state machine (``avr_cwlock_fsm``) moves the aligner on a hit,
  confirms the new offset from the decoder flags, and drops lock when the
  flags show that the offset is lost.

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
   * - ``bits_i``
     - in
     - ``bit_pair_t [N-1:0]``
     - Demapped word from ``avr_demap``. Position i is ADC symbol
       ``jN + i - 12`` in cycle j+30 (large) or j+31 (small).
   * - ``cfg_i``
     - in
     - ``dec_cfg_t``
     - ``HUNT_EN`` and the ``HUNT_RESTART`` pulse are used.
   * - ``chase_mode_i``
     - in
     - 1
     - Applied Chase mode from the demapper (``chase_mode_o``), which comes
       with the word on ``bits_i``.
   * - ``result_i``
     - in
     - ``dec_result_t [L-1:0]``
     - Decoder results, 9 cycles after the codeword on ``cw_o``.
   * - ``cw_o``
     - out
     - ``codeword_t [L-1:0]``
     - Aligned codewords with the coset removed.
   * - ``pair_offset_o``
     - out
     - ``offset_t``
     - Current pair offset, 0 to 159. The demapper places its mode changes
       with it.
   * - ``locked_o``
     - out
     - 1
     - The state is ``LOCKED``.
   * - ``epoch_o``
     - out
     - ``epoch_t``
     - Current alignment epoch.
   * - ``status_o``
     - out
     - ``cw_status_t``
     - State, offset, epoch and the two event counters.

N is ``syms_per_word(BUILD)`` (160 or 80), L is ``lane_count(BUILD)`` (2 or
1) and K is the number of demapped words that a pair window spans (3 or 4,
``align_window_words(BUILD)`` in ``avr_pkg``). The aligner's latency
``align_cycles(BUILD)`` is K + 1 (4 or 5), one cycle for the register inside
the rotation, and the top's delay line is derived from it. All outputs are
driven from registers.

Offsets and words
-----------------

The stream is counted in ADC symbol index. Pair m at offset o covers ADC
symbols ``160m + o`` to ``160m + o + 159``. Pair symbol p belongs to codeword
A when p is even and to codeword B when p is odd, and codeword symbol i is
pair symbol 2i (A) or 2i+1 (B).

Cycles and words are counted from the first cycle in which ``rst_ni`` is high,
which is cycle 0. ADC word j is the word on ``adc_i`` in cycle j, and it
reaches ``bits_i`` in cycle j+D shifted by 12 symbols, as the port table
shows. D is 30 in the large build and 31 in the small build. The pair that starts in ADC word j at offset o begins at ADC symbol
``jN + (o mod N)``. In the large build every word starts one pair. In the
small build a pair at offset o starts in the words j with
j mod 2 = floor(o / 80), so o and o + 80 are told apart by the word parity.

Pair symbol p of that pair is at window index ``x = (o mod N) + 12 + p``, that
is, at position ``x mod N`` of demapped word ``j + floor(x / N)``. The window
therefore spans the words j to j+K-1. Only positions 0 to 10 of the last word
are ever used, for pair symbols 149 and up, and only when
``(o mod N) + 12 + 159`` reaches ``(K-1) N``. This happens for offsets 149 to
159 in the large build and for offsets with o mod 80 of 69 or more in the
small build.

Pair aligner
------------

Codeword assembly
~~~~~~~~~~~~~~~~~

Every word on ``bits_i`` is rotated by ``r = (o + 12) mod N`` with the offset
o of the cycle in which it arrives, in two steps with a register between
them.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
   * - arrival
     - Rotation by whole 16-symbol blocks, by ``16 floor(r / 16)``. The
       result is registered together with ``r mod 16``, positions 0 to 10 of
       the word as it arrived, and the offset, epoch, move flag, Chase mode
       and word parity of the arrival cycle.
   * - arrival + 1
     - Rotation by the remaining ``r mod 16`` symbols. The result enters the
       K-1 kept rotated words at the next edge. In the same cycle the pair
       is assembled and the codewords are formed from the registered values
       of the cycle before, and they are registered onto ``cw_o``.

After both steps, position p of a rotated word holds position
``(p + r) mod N`` of the word as it arrived. Each step shifts by one power
of two per level. The block step has only N/16 choices per position, the
symbol step reaches at most 15 positions further, and the register between
them splits the rotation's logic. The earlier rotation over every offset in
one cycle crossed the word many times, and the unit's layout with it did not
finish detailed routing.

In cycle j+D-1+K the last word of the window of pair j is on ``bits_i``. In
cycle j+D+K the aligner assembles the pair from the rotated words j to
j+K-2 and from positions 0 to 10 of word j+K-1 as it arrived, selected with
the offset of cycle j+D-1+K, and registers it at the following edge. When the
offset is the same in all of the cycles j+D to j+D-1+K, the result is exactly
pair j at that offset.

Codeword A of the pair is formed as follows, and B likewise from the odd pair
symbols.

.. list-table::
   :header-rows: 1

   * - ``cw_o`` field
     - Value
   * - ``bits[2i]``
     - ``msb`` of pair symbol 2i, for i = 0 to 79
   * - ``bits[2i+1]``
     - ``lsb`` of pair symbol 2i
   * - ``rel[2i]``, ``rel[2i+1]``
     - ``rel_msb`` and ``rel_lsb`` of pair symbol 2i
   * - ``bits[144+k]``
     - additionally XORed with bit k of the lane's coset pattern, k = 0 to 15
   * - ``valid``
     - 1 unless the pair was assembled across a move (below)
   * - ``epoch``
     - alignment epoch in cycle j+D-1+K
   * - ``chase_enable``
     - ``chase_mode_i`` that came with the window word holding pair symbol 0

``bits[b]`` is codeword bit b, the coefficient of x^(159-b). The reliabilities
are not changed by the coset removal. The aligner keeps ``chase_mode_i`` of
each kept word beside it. Pair symbol 0 is in window word 0 when
``(o mod N) + 12`` is below N and in window word 1 otherwise, and that word
arrived on ``bits_i`` together with the modes that the demapper applied at
the pair's boundary. A and B of a pair are therefore decoded in the Chase
mode that the demapper applied together with the precoding mode of the same
pair.

Output timing
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Build
     - Codeword A
     - Codeword B
   * - Large
     - ``cw_o[0]`` in cycle j+34
     - ``cw_o[1]`` in cycle j+34
   * - Small
     - ``cw_o[0]`` in cycle j+36
     - ``cw_o[0]`` in cycle j+37

In the large build every cycle carries one pair. In the small build codeword
A goes out in the cycles e with e mod 2 = floor(o / 80), where o is the
offset of cycle e-2, and B is held in a register and goes out in the next
cycle. When the offset changes across the 80 boundary this schedule shifts by
one cycle. Two A slots in a row drop the held B, which belongs to the old
epoch. Two B slots in a row send the held B twice, and the second copy has
``valid`` low.

Moves
~~~~~

A move is a change of offset and epoch made by the lock state machine at a
clock edge t, visible from cycle t. Words rotated before the move and words
rotated after it do not fit together, so a pair that leaves the aligner in
cycle e has ``valid`` low when a move became visible in any of the cycles e-K
to e-2. Its bits are a mix of the two offsets and are not specified. The
reset counts as a move visible in cycle 0, so ``valid`` is low in cycles 0 to
K.

After a move visible in cycle t the first pair at the new offset leaves in
cycle t+K+1 (large) or in the first A slot from cycle t+K+1 on (small), and
it carries the new epoch.

Hunt
----

Launch
~~~~~~

The hunt unit stores the hard bits of the last words itself and tests the
same window as the aligner. A test is launched in cycle c when all of the
following hold.

* The state is ``HUNT`` in cycle c and in cycle c-1, and there was no
  ``HUNT_RESTART`` in cycle c-1. The first cycle of a hunting period launches
  nothing. A period begins at reset, at every entry into ``HUNT`` and at every
  restart.
* ``cfg_i.hunt_enable`` is set and ``cfg_i.hunt_restart`` is clear in cycle c.
* Small build only. ADC word c-34 starts a pair at the candidate offset h,
  which is when c mod 2 = floor(h / 80).

The launched test takes the pair that starts in ADC word c-D+1-K at the
candidate offset h, which is the candidate register H of cycle c. H then
advances to (h + 1) mod 160, so the candidates sweep the offsets in
increasing order, one per pair. H is 0 after reset and is loaded with
(offset + 1) mod 160 at every entry into ``HUNT`` and at every restart. While
``HUNT_EN`` is clear, H keeps its value and the sweep later resumes from it.

Hit
~~~

In cycle c+1 the candidate pair is split into A and B, the coset patterns are
removed exactly as in the aligner, and S1 and S3 are computed for each. The
test is a hit when all four are zero, the state is still ``HUNT``,
``HUNT_EN`` is still set and there is no restart in cycle c+1. A hit makes the
move at edge c+2, and the following changes are seen from cycle c+2.

* The offset becomes h and the epoch increments by one modulo 4.
* The state becomes ``CONFIRM`` and ``MOVES`` increments.

A hit at the current offset is still a move, and the epoch increments.

Confirmation and lock
---------------------

A result on ``result_i[l]`` in cycle d is counted when ``valid`` is set, its
``epoch`` equals the current epoch, the state is ``CONFIRM`` or ``LOCKED`` and
there is no restart in cycle d. Counted results are applied at edge d+1 one
after the other in lane order, lane 0 (A) before lane 1 (B). A transition
caused by lane 0 applies to lane 1 in the same cycle. After a transition to
``HUNT`` the remaining result of the cycle is not counted, and after a
transition to ``LOCKED`` it is counted under the ``LOCKED`` rules.

The state machine keeps three counts, which are all cleared at every state
change and at every move.

.. list-table::
   :header-rows: 1

   * - Count
     - Range
     - Meaning
   * - confirm count
     - 0 to 31
     - Counted codewords in ``CONFIRM`` so far, none uncorrectable.
   * - uncorrectable window
     - 64 flags, sum 0 to 7
     - ``uncorrectable`` of the last 64 counted codewords in ``LOCKED``.
       Before 64 have been counted the older flags are 0.
   * - syndrome run
     - 0 to 63
     - Counted codewords in ``LOCKED`` since the last one with
       ``syndrome_zero`` set.

.. list-table::
   :header-rows: 1

   * - State
     - Event
     - Next state and effect
   * - ``HUNT``
     - hit
     - ``CONFIRM``, move to the candidate offset
   * - ``CONFIRM``
     - counted codeword with ``uncorrectable`` set
     - ``HUNT``, H = (offset + 1) mod 160
   * - ``CONFIRM``
     - counted codeword without ``uncorrectable`` that is the 32nd
     - ``LOCKED``
   * - ``LOCKED``
     - counted codeword that brings the window sum to 8
     - ``HUNT``, ``LOSSES`` increments, H = (offset + 1) mod 160
   * - ``LOCKED``
     - counted codeword that brings the syndrome run to 64
     - ``HUNT``, ``LOSSES`` increments, H = (offset + 1) mod 160
   * - any
     - ``HUNT_RESTART``
     - ``HUNT``, H = (offset + 1) mod 160

In ``LOCKED`` each counted codeword first enters the window and the syndrome
run, and then both rules are checked. A codeword that triggers both causes one
loss. A return to ``HUNT`` does not move the aligner. It keeps the offset and
the epoch until the next hit, and results of that epoch are not counted in
``HUNT``.

The syndrome-run rule catches a false lock on a payload that decodes as
correctable at a wrong offset (for example, an idle pattern), where the
uncorrectable rule would never fire.

Control
-------

.. list-table::
   :header-rows: 1

   * - Input
     - Effect
   * - ``HUNT_EN`` clear
     - No test is launched and no hit is taken. ``CONFIRM`` and ``LOCKED``
       continue under their rules, so the state reaches ``HUNT`` only through
       them and then stays there at its offset. H holds.
   * - ``HUNT_EN`` set
     - Launches resume in the next cycle that meets the launch rule, at the
       candidate H.
   * - ``HUNT_RESTART`` in cycle c
     - State ``HUNT`` from cycle c+1 with H = (offset + 1) mod 160, counts
       cleared. A hit, a launch and the counted results of cycle c are
       dropped, and ``LOSSES`` is not changed. The offset and the epoch stay.
   * - data-path reset
     - State ``HUNT``, offset 0, epoch 0, H = 0, counts and both counters 0,
       every ``cw_o`` field 0.

Status
------

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``status_o.state``
     - ``CW_HUNT``, ``CW_CONFIRM`` or ``CW_LOCKED``.
   * - ``status_o.offset``
     - Current offset, the same as ``pair_offset_o``.
   * - ``status_o.epoch``
     - Current epoch, the same as ``epoch_o``.
   * - ``status_o.move_count``
     - Moves since reset, saturating at 65535.
   * - ``status_o.loss_count``
     - Transitions from ``LOCKED`` to ``HUNT`` by the two loss rules, saturating
       at 65535. Restarts are not counted.

Every field changes at the edge of the event that it records and is seen from
the next cycle.

Epochs
------

The 2-bit epoch must not alias. Old-epoch codewords are still in flight
after a move. The last valid pair of an epoch leaves the aligner no later than
one cycle after the move that ends it (two cycles after it for the held B of
the small build), and its result returns 9 cycles after that, so 11 cycles
at most. Two moves are at least 4 cycles apart, because a launch needs two
cycles in ``HUNT`` and the hit takes two more. An epoch value therefore
returns only after four moves, at least 12 cycles later, when none of its
earlier codewords is left in the decoders.

Coset patterns
--------------

Codeword A and codeword B carry different coset patterns on their 16 parity
bits. With one pattern, a stream in which A equals B (an all-zero or all-one
payload) would show two valid codewords at the offset one symbol later, where
A and B trade places, and would lock there. The aligner and the hunt unit
remove the constants ``CosetA`` and ``CosetB`` of ``avr_bch_pkg``. Their
values and the check that chose them are given in the code document.

Assertions
----------

The unit carries concurrent assertions that check the following.

* The state is one of the three encodings, and only the transitions of the
  table above occur. A move happens only from ``HUNT``.
* The confirm count stays below 32, the window sum below 8 and equal to the
  number of set flags, and the syndrome run below 64.
* Two moves are at least 4 cycles apart, and no counted result belongs to a
  pair that left the aligner before the last move (checked against a wider
  move count that travels with each codeword in simulation).
* Every result on ``result_i`` arrives exactly 9 cycles after its codeword,
  with the same ``valid``.
* Symbol 0 of every word after both rotation steps is the symbol at the
  rotation amount of the word as it arrived, and a move clears ``valid``
  of the pair that leaves two cycles later.
* The offset and the candidate stay below 160 and the outputs are known.
