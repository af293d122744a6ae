"""Independent reference for the avr_chase smoke test.

Syndromes are evaluated by Horner's rule and the hard decoder is a lookup of
every error pattern of weight two or less, so nothing here follows the RTL's
closed-form locator or its position match.
"""

from itertools import combinations

CW_BITS = 160
DATA_BITS = 144
TEST_BITS = 3
FIELD_POLY = 0x11D


def _gf_mul(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        if a & 0x100:
            a ^= FIELD_POLY
        b >>= 1
    return product


ALPHA = 2
ALPHA3 = _gf_mul(_gf_mul(ALPHA, ALPHA), ALPHA)


def syndrome(bits):
    """(S1, S3) of a word, bit b being the coefficient of x^(159-b)."""
    s1 = 0
    s3 = 0
    for b in range(CW_BITS):
        s1 = _gf_mul(s1, ALPHA) ^ bits[b]
        s3 = _gf_mul(s3, ALPHA3) ^ bits[b]
    return s1, s3


def _unit_syndromes():
    table = []
    for b in range(CW_BITS):
        word = [0] * CW_BITS
        word[b] = 1
        table.append(syndrome(word))
    return table


UNIT = _unit_syndromes()


def _error_table():
    table = {(0, 0): ()}
    for b in range(CW_BITS):
        table[UNIT[b]] = (b,)
    for first, second in combinations(range(CW_BITS), 2):
        key = (UNIT[first][0] ^ UNIT[second][0], UNIT[first][1] ^ UNIT[second][1])
        table[key] = (first, second)
    return table


ERRORS = _error_table()


def least_reliable(rel):
    return sorted(range(CW_BITS), key=lambda b: (rel[b], b))[:TEST_BITS]


def decode(bits, rel, chase_enable):
    """Returns (data, syndrome_zero, corrected, uncorrectable, pattern, weights)."""
    s1, s3 = syndrome(bits)
    lrb = least_reliable(rel)
    weights = {}
    changes = {}
    for pattern in range(1 << TEST_BITS):
        flipped = {lrb[j] for j in range(TEST_BITS) if pattern >> j & 1}
        p1, p3 = s1, s3
        for b in flipped:
            p1 ^= UNIT[b][0]
            p3 ^= UNIT[b][1]
        errors = ERRORS.get((p1, p3))
        if errors is None:
            continue
        change = flipped.symmetric_difference(errors)
        changes[pattern] = change
        weights[pattern] = sum(rel[b] for b in change)

    if 0 in weights:
        chosen = 0
    elif chase_enable and weights:
        chosen = min(weights, key=lambda p: (weights[p], p))
    else:
        chosen = None

    out = list(bits)
    if chosen is not None:
        for b in changes[chosen]:
            out[b] ^= 1
    corrected = chosen is not None and len(changes[chosen]) > 0
    return (out[:DATA_BITS], (s1, s3) == (0, 0), corrected, chosen is None, chosen, weights)


def encode(data):
    """Systematic encoder by long division, g(x) = 0x16F63."""
    generator = 0x16F63
    remainder = 0
    for b in range(DATA_BITS):
        if data[b]:
            remainder |= 1 << (CW_BITS - 1 - b)
    for degree in range(CW_BITS - 1, 15, -1):
        if remainder >> degree & 1:
            remainder ^= generator << (degree - 16)
    return list(data) + [remainder >> (15 - i) & 1 for i in range(16)]
