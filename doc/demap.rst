Demapper
========

``avr_demap`` turns each decided PAM4 symbol of the detector into its two
codeword bits and their reliabilities. It is one pipeline stage. With
precoding off it is a plain Gray decoder. With precoding on it first undoes
the transmitter's 1/(1+D) mod 4 precoder, using the previous symbol of the
stream, which for the first symbol of a word is the last symbol of the word
before. The precoding mode changes only at a codeword pair boundary, so that
no pair is decoded half in one mode and half in the other.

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
   * - ``det_i``
     - in
     - ``det_sym_t [N-1:0]``
     - Decided symbols from ``avr_mlsd``. Position i is ADC symbol
       ``jN + i - 12`` in cycle j+29 (large) or j+30 (small).
   * - ``precode_enable_i``
     - in
     - 1
     - ``DEC_CFG.PRECODE_EN``.
   * - ``chase_enable_i``
     - in
     - 1
     - ``DEC_CFG.CHASE_EN``.
   * - ``pair_offset_i``
     - in
     - ``offset_t``
     - Current pair offset of the aligner (``avr_cwlock``), 0 to 159.
   * - ``bits_o``
     - out
     - ``bit_pair_t [N-1:0]``
     - Demapped bits. Position i is ADC symbol ``jN + i - 12`` in cycle j+30
       (large) or j+31 (small).
   * - ``precode_mode_o``
     - out
     - 1
     - Applied precoding mode M (``DEC_STATUS.PRECODE``).
   * - ``chase_mode_o``
     - out
     - 1
     - Applied Chase mode C. It travels with ``bits_o`` to the aligner and is
       shown in ``DEC_STATUS.CHASE``.

N is ``syms_per_word(BUILD)``, 160 in the large build and 80 in the small
build. The word on ``det_i`` in cycle c is registered at edge c+1 and is seen
on ``bits_o`` in cycle c+1, so the demapper adds one cycle in both modes.

Arithmetic
----------

For stream symbol n, let P(n) be the detected level index (``det_i.sym``) and
r(n) = min(``rel_msb``, ``rel_lsb``) its symbol reliability. The decoded index
G(n) and the reliabilities depend on the mode m(n) that applies to the
symbol.

.. list-table::
   :header-rows: 1

   * - Mode
     - G(n)
     - ``rel_msb``
     - ``rel_lsb``
   * - precoding off
     - P(n)
     - ``rel_msb`` of symbol n
     - ``rel_lsb`` of symbol n
   * - precoding on
     - (P(n) + P(n-1)) mod 4
     - min(r(n), r(n-1))
     - min(r(n), r(n-1))

The Gray decoding of G(n) gives ``msb`` = b1 and ``lsb`` = b0.

.. list-table::
   :header-rows: 1

   * - G(n)
     - b1
     - b0
   * - 0
     - 0
     - 0
   * - 1
     - 0
     - 1
   * - 2
     - 1
     - 1
   * - 3
     - 1
     - 0

For position 0 of a word, symbol n-1 is position N-1 of the word that was on
``det_i`` in the previous cycle. The demapper keeps that symbol's P and r in a
register that is loaded in every cycle, whatever the mode. After reset the
register holds P = 0 and r = 0.

Mode changes
------------

The applied modes are held in two registers, M for precoding and C for
Chase decoding, which are cleared by reset. ``DEC_CFG`` is their shadow copy.
The inputs ``precode_enable_i`` and ``chase_enable_i`` reach M and C only at
a pair boundary of the offset on ``pair_offset_i``, and both are taken in the
same cycle, so one write of ``DEC_CFG`` changes both modes from the same
pair. Pair boundaries are the ADC symbol indices s with s mod 160 equal to
the offset.

Take the word on ``det_i`` in cycle c, with the offset o = ``pair_offset_i``
and the mode requests e = ``precode_enable_i`` and h = ``chase_enable_i`` of
the same cycle. Position i of the word is ADC symbol ``wN + i - 12``, where
w = c - 29 (large) or c - 30 (small) counts words from the first cycle after
reset (cycle 0 is the first cycle in which ``rst_ni`` is high). The word contains a boundary at position b when some position b in
0 to N-1 has ``(wN + b - 12) mod 160 = o``. In the large build this is
b = (o + 12) mod 160 in every word. In the small build it is
b = (o + 12 - 80 (w mod 2)) mod 160, which lies in the word only when it is
below 80, so only every other word has a boundary.

* Without a boundary in the word, every symbol of the word uses M, and M and
  C are kept.
* With a boundary at b, positions 0 to b-1 use M and positions b to N-1 use
  e. M takes the value e and C the value h at edge c+1.

``precode_mode_o`` and ``chase_mode_o`` show M and C. In cycle c+1 they are
therefore the modes of the pair that starts in the word on ``bits_o``, or,
when no pair starts in that word, the modes of the last pair that started.
The aligner takes the Chase mode of a pair from the word that holds the
pair's first symbol (``cwlock.rst``).

A write of ``DEC_CFG`` at edge t therefore takes effect at the first pair
boundary whose word is on ``det_i`` in cycle t or later, and a pair is always
demapped and decoded in one pair of modes. The first symbol decoded with
precoding after a switch uses P(n-1) of the last symbol before the boundary,
as in steady operation.

While the aligner moves, ``pair_offset_i`` changes with it. The boundary of a
word is always taken from the offset of the cycle in which that word is on
``det_i``.

Reset
-----

The data-path reset clears ``bits_o``, the mode registers M and C, the
carried symbol and the word parity that the small build uses to place
boundaries.

Assertions
----------

The unit checks that the inputs and outputs are known outside reset, that
``pair_offset_i`` stays below 160 and that M and C change only in a cycle
whose word contains a boundary.
