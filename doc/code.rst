Inner code
==========

Every codeword is a binary BCH code word of 160 bits, 144 data bits followed
by 16 parity bits. The code is the double-error-correcting BCH code of length
255 over GF(2^8), shortened by 95 bits. Shortening leaves the 95 highest-degree
information positions at zero, so they are neither sent nor decoded, and the
minimum distance stays 5 (see "A BCH Error Detecting and Correcting System",
chapter III, for shortened codes).

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Length, data bits, parity bits
     - 160, 144, 16
   * - Designed distance, correctable errors
     - 5, 2
   * - Field
     - GF(2^8), p(x) = x^8 + x^4 + x^3 + x^2 + 1 (``FieldPoly`` = 0x11D)
   * - Primitive element
     - alpha, a root of p(x) (the value 0x02)
   * - Generator polynomial
     - g(x) = m1(x) m3(x) (``GenPoly`` = 0x16F63)

Field elements are written as 8-bit values in which bit k is the coefficient
of alpha^k. The minimal polynomials are m1(x) = x^8 + x^4 + x^3 + x^2 + 1 and
m3(x) = x^8 + x^6 + x^5 + x^4 + x^2 + x + 1, so

   g(x) = x^16 + x^14 + x^13 + x^11 + x^10 + x^9 + x^8 + x^6 + x^5 + x + 1.

Bit order
---------

Codeword bit b (0 to 159) is the coefficient of x^(159-b) in the code
polynomial, and its exponent is e = 159 - b. Bits 0 to 143 are data and bits
144 to 159 are parity, so parity bit 144+i is the coefficient of x^(15-i).
Where the parity is written as a 16-bit value (the coset patterns, the
``CW_COSET`` register), parity bit 144+i is bit i of the value.

Encoding
--------

The code is systematic. With d(x) the data polynomial (data bit b as the
coefficient of x^(143-b)), the parity polynomial is the remainder of
d(x) x^16 divided by g(x). This is the division that the shift-register
encoder of "A BCH Error Detecting and Correcting System", section 2.2.1,
performs one bit at a time. An all-zero payload has all-zero parity. An
all-one payload has the parity value 0x54B8.

Syndromes
---------

The decoder and the codeword lock use the two syndromes of a received word r,

   S1 = r(alpha),   S3 = r(alpha^3),

which are both zero exactly when r is a codeword. Each is the sum of the
contributions of the bits that are set, alpha^e to S1 and alpha^(3e) to S3.
The contributions of all 160 positions are the constant tables
``PositionAlpha`` and ``PositionAlphaCube`` of ``avr_bch_pkg``, and
``PositionAlphaSquare`` holds alpha^(2e) for the decoder's position match.
``avr_bch_syndrome`` computes S1 and S3 of a span of codeword bits as parity
trees over those tables. Its parameters ``FirstBit`` and ``NumBits`` give the
span, so partial syndromes of a codeword that arrives in pieces can be summed.

Of the 65,536 syndrome values, 12,881 belong to an error pattern of at most two
bits inside the 160 positions (1 + 160 + 12,720). A word with three or more
errors therefore decodes to a wrong codeword with a probability close to
12,881 / 65,536 = 0.197, and is flagged uncorrectable otherwise. The codeword
miscorrection rate at a given bit error rate follows from the binomial sum of
"A BCH Error Detecting and Correcting System", chapter III, equations 3.2 and
3.3, with n = 160 and t = 2, weighted by that fraction.

Coset patterns
--------------

The transmitter adds a fixed 16-bit pattern to the parity of every codeword,
``CosetA`` to codeword A and ``CosetB`` to codeword B. The aligner removes
them again before the decoder, so the decoder sees plain codewords. The
patterns exist to stop the hunt from finding a zero syndrome at a false pair
offset, most of all when A equals B.

.. list-table::
   :header-rows: 1

   * - Constant
     - Value
     - Parity bits set (144+i)
   * - ``CosetA``
     - 0x25A8
     - 147, 149, 151, 152, 154, 157
   * - ``CosetB``
     - 0xDA57
     - 144, 145, 146, 148, 150, 153, 155, 156, 158, 159

Choice of the patterns
~~~~~~~~~~~~~~~~~~~~~~

``scripts/gen_bch_tables.py`` chooses the patterns and writes
``rtl/chase/avr_bch_pkg.sv``. It first checks its generator polynomial and
64 encoded words against ``galois.BCH(255, 239)`` and stops if they differ.

Two payloads are tested, a stream of all-zero-payload pairs and a stream of
all-one-payload pairs, each with the coset patterns added. Every pair of the
stream is the same, so the symbols are periodic in 160. At false offset k
(1 to 159) the receiver's pair is stream symbols k to k+159, pair symbol 2i
goes to codeword A and 2i+1 to codeword B, symbol i of a codeword carries its
bits 2i and 2i+1, and the receiver's own pattern is removed from each. Gray
mapping and precoding do not change which bits a symbol carries, so they are
left out.

The candidates are A = 0x0001 to 0xFFFE with B = A XOR 0xFFFF. A candidate
passes when the syndrome (S1, S3) is nonzero in both lanes at every false
offset for both payloads. Among the passing candidates the script takes the
one with the fewest correctable false offsets, summed over both lanes and
both payloads, and among equal counts the lowest A. A correctable false offset
is one whose syndrome belongs to an error pattern of at most two bits. It
matters because that many bit errors would make the syndrome zero there. The
search is exhaustive over its candidates and deterministic.

Generator report
~~~~~~~~~~~~~~~~

65,228 of the 65,534 candidates pass. The chosen pair gives the following
counts over the 159 false offsets. The script recomputes them directly from
the sent words, apart from the linear search, and stops if any false offset
shows a zero syndrome.

.. list-table::
   :header-rows: 1

   * - Payload
     - Lane
     - Zero syndrome
     - Correctable
   * - all-zero
     - A
     - 0
     - 16
   * - all-zero
     - B
     - 0
     - 20
   * - all-one
     - A
     - 0
     - 24
   * - all-one
     - B
     - 0
     - 25

Running the generator
---------------------

The script needs Python 3 with ``numpy`` and ``galois`` and takes about half a
minute. It rewrites the package and prints the report above.

.. code-block:: sh

   python3 scripts/gen_bch_tables.py
