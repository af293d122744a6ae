Chase decoder
=============

``avr_chase`` decodes one codeword of the inner BCH code (see ``code.rst``)
per cycle with a Chase-II search over its three least reliable bits. Every
test pattern is decoded by the closed-form double-error solution, and the
error positions are found by testing all 160 positions at once. There is one
decoder per payload lane. It never stalls and its latency is exactly
``ChaseLatency`` = 9 cycles.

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
   * - ``cw_i``
     - in
     - ``codeword_t``
     - Codeword from the aligner, coset pattern already removed.
   * - ``result_o``
     - out
     - ``dec_result_t``
     - Decoded codeword and flags.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``cw_i.valid``
     - The codeword belongs to the stream. It is carried to ``result_o.valid``.
   * - ``cw_i.epoch``
     - Alignment epoch, carried to ``result_o.epoch``.
   * - ``cw_i.chase_enable``
     - Chase search for this codeword. When clear only pattern 0 is used.
   * - ``cw_i.bits[b]``
     - Hard decision h(b) of codeword bit b.
   * - ``cw_i.rel[b]``
     - Reliability r(b) of bit b, 0 (least reliable) to 15.
   * - ``result_o.data[b]``
     - Output codeword bit b, b = 0 to 143.
   * - ``result_o.syndrome_zero``
     - The hard decision is a codeword.
   * - ``result_o.corrected``
     - The output codeword differs from the hard decision.
   * - ``result_o.uncorrectable``
     - No test pattern decoded. ``data`` is the hard decision.
   * - ``result_o.change_count``
     - Number of codeword bits the decoder changed, 0 to 5 (3 bits).

The module parameter ``TestBits`` (1 to 3, default 3) sets the number of least
reliable bits and so the 2^TestBits test patterns. ``SolvedPatterns`` (2 to
2^TestBits, default 2^TestBits) sets how many patterns have their own locator,
position match and error search. A smaller value serves only the layout of a
reduced lane. Pattern 0 and the highest SolvedPatterns - 1 patterns are then
solved, and every other pattern takes the error positions of a solved one, so
the decoder does not decode correctly (``synthesis.rst``). Only the defaults
are used in the shipped builds, and the rest of this document assumes them.

Decoding
--------

The decoder computes the following for every codeword, whether ``valid`` is
set or not. Field arithmetic is that of ``code.rst``, and X(b) = alpha^(159-b)
is the locator of bit b.

Syndromes
~~~~~~~~~

S1 and S3 are the syndromes of the hard decision h. ``syndrome_zero`` is set
when both are zero.

Least reliable bits
~~~~~~~~~~~~~~~~~~~

The 160 bits are ordered by reliability, lowest first, and among equal
reliabilities by index, lowest first. The first three in this order are
L0, L1 and L2. They are always three different bits, even when more bits share
the lowest reliabilities.

Test patterns
~~~~~~~~~~~~~

Pattern p (0 to 7) flips bit Lj of h when bit j of p is set. Pattern 0 flips
nothing, pattern 1 flips L0, pattern 2 flips L1, pattern 4 flips L2 and
pattern 7 flips all three. F(p) is the set of flipped bits. The syndromes of
the flipped word are

   S1(p) = S1 + sum of X(b) over b in F(p),

   S3(p) = S3 + sum of X(b)^3 over b in F(p).

Locator
~~~~~~~

For each pattern the decoder forms the determinant of the 2 x 2 syndrome
matrix (see "A BCH Error Detecting and Correcting System", section 2.3.1,
Property 1 and Table 2-1),

   D(p) = S1(p)^3 + S3(p),

and the division-free error locator

   Lambda(X) = S1(p) X^2 + S1(p)^2 X + D(p).

.. list-table::
   :header-rows: 1

   * - S1(p)
     - D(p)
     - Case
     - Decodes when
   * - 0
     - 0
     - no error (then S3(p) = 0 too)
     - always, with no error positions
   * - 0
     - nonzero
     - three or more errors
     - never
   * - nonzero
     - 0
     - one error
     - exactly one position b has Lambda(X(b)) = 0
   * - nonzero
     - nonzero
     - two errors
     - exactly two positions b have Lambda(X(b)) = 0

The error positions E(p) are the positions b in 0 to 159 with
Lambda(X(b)) = 0, tested for all 160 positions. A root of Lambda that is not
the locator of one of the 160 positions (an exponent from 160 to 254, or a
quadratic without roots in the field) leaves the count short, and the pattern
fails. With S1(p) nonzero and D(p) = 0 the roots are 0 and S1(p), so the
single error is at the position whose locator is S1(p).

Candidates and weights
~~~~~~~~~~~~~~~~~~~~~~

A pattern that decodes gives the candidate codeword h + F(p) + E(p). It differs
from h in the bits of the symmetric difference of F(p) and E(p) (an error
position that is also a flipped bit is flipped back). The weight W(p) is the
sum of r(b) over those bits, at most 75.

Selection
~~~~~~~~~

* If pattern 0 decodes, its candidate is the output, whatever the weights of
  the other patterns.
* Otherwise, with ``chase_enable`` set, the decoding pattern of lowest W(p)
  among patterns 1 to 7 is the output. Among equal weights the lowest pattern
  index wins.
* Otherwise (pattern 0 fails, and ``chase_enable`` is clear or no other pattern
  decodes) the codeword is uncorrectable, and ``data`` is h(0) to h(143).

Pattern 0 has priority because a word with at most two errors always decodes
under pattern 0 to the transmitted codeword, while another pattern can reach a
different codeword at a lower weight (two confident errors beside three
unreliable correct bits that complete a weight-5 codeword). The priority keeps
every codeword with at most two errors exact, with or without Chase.

``chase_enable`` = 0 changes nothing but the selection, so the latency is the
same.

Flags
~~~~~

.. list-table::
   :header-rows: 1

   * - Flag
     - Set when
   * - ``syndrome_zero``
     - ``valid`` and S1 = S3 = 0.
   * - ``corrected``
     - ``valid``, not uncorrectable, and the selected candidate differs from h
       in at least one of the 160 bits (parity bits included).
   * - ``uncorrectable``
     - ``valid`` and no pattern is selected.

``change_count`` is the number of the 160 bits (data and parity) in which the
selected candidate differs from h, that is, the size of the symmetric
difference of F(p) and E(p) for the selected pattern p. It is 0 when ``valid``
is low or the codeword is uncorrectable, 0 for a pattern 0 decode without
errors, and from 1 to 5 otherwise. It is nonzero exactly when ``corrected`` is
set. The monitor's ``FEC_BITS`` counters add it up (``mon.rst``).

All three flags are low when ``valid`` is low. ``corrected`` and
``uncorrectable`` are never both set. A selected pattern other than 0 always
sets ``corrected``, because its candidate would otherwise be h, which pattern 0
would have decoded. A corrected codeword has a zero syndrome over all 160
bits.

Timing
------

A codeword on ``cw_i`` in cycle t gives its result on ``result_o`` in cycle
t+9. A new codeword is taken every cycle. The stages are the following.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - S1 and S3. First four merge levels of the least-reliable-bit tree
       (160 sorted lists of one bit into 10 lists of three).
   * - 2
     - Last four merge levels (10 lists into L0, L1, L2).
   * - 3
     - Test-pattern syndromes S1(p), S3(p).
   * - 4
     - S1(p)^2, S1(p)^3 (GF(2^8) multiplier) and D(p).
   * - 5
     - Locator case of every pattern.
   * - 6
     - Position match, 8 patterns by 160 positions.
   * - 7
     - Error positions and their reliabilities, weights, decode flags.
   * - 8
     - Selection.
   * - 9
     - Correction, flags, change count and output register.

The tree merges neighbouring lists, so every left list holds lower indices
than its right neighbour, and the merge lets the left entry go first among
equal reliabilities. That gives the lowest-index rule without comparing
indices. The position match uses two constant multipliers per position and
pattern (S1(p) times X(b)^2 and S1(p)^2 times X(b)). The only variable
multiplier is the cube. Nothing is searched sequentially and no table is
read at run time apart from the constant per-position contributions of the
three least reliable bits.

Reset
-----

``rst_ni`` clears ``valid``, ``epoch`` and ``chase_enable`` in every stage
and the whole output register, so the first nine results after reset have
``valid`` and all flags low. The codeword
bits, reliabilities and intermediate values are not reset, and ``data`` is
undefined until the first codeword has passed through.

Assertions
----------

The unit carries concurrent assertions that check the following.

* L0, L1 and L2 are in strictly increasing (reliability, index) order, and no
  other bit comes before L2 in that order.
* No pattern matches more than two positions.
* When pattern 0 decodes it is selected, and with ``chase_enable`` clear no
  other pattern is selected.
* A codeword flagged corrected has S1 = S3 = 0 over its 160 output bits.
* ``corrected`` and ``uncorrectable`` are never both set and are low without
  ``valid``, and an uncorrectable codeword carries the hard decision.
* ``change_count`` equals the number of bits in which ``data`` and parity
  differ from h, and is 0 without ``valid``.
* ``valid``, the flags and ``change_count`` are known.

Cover points record a correction by a pattern other than 0, a selection among
equal weights, a pattern 0 win over a lighter candidate, and an uncorrectable
codeword.

Results
-------

The decoder bench and its results are described in ``verification_chase.rst``.

One decoder lane at the product size is synthesized on ASAP7 and timed
before placement (``make -f syn/Makefile synth-chase``). ``make pnr`` lays out
a reduced lane with ``TestBits`` = 3 and ``SolvedPatterns`` = 2 (unit
``chase``). ``synthesis.rst`` gives the cells and slack of both.
