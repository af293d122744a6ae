"""Shortened BCH(160, 144) code, t = 2. Packed syndromes hold S1 in bits 7:0
and S3 in bits 15:8."""

from itertools import combinations

import numpy as np

PRIM_POLY = 0x11D
GF_ORDER = 255
N = 160
K = 144
PARITY = N - K
FULL_N = 255
T = 2

# result kinds of the hard decoder
DEC_NONE = 0
DEC_ONE = 1
DEC_TWO = 2
DEC_FAIL = 3


# gf(2^8) tables
def _make_tables():
    exp = np.zeros(2 * GF_ORDER, dtype=np.int64)
    log = np.full(256, -1, dtype=np.int64)
    value = 1
    for power in range(GF_ORDER):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= PRIM_POLY
    exp[GF_ORDER:] = exp[:GF_ORDER]
    return exp, log


EXP, LOG = _make_tables()


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return int(EXP[LOG[a] + LOG[b]])


def gf_inv(a):
    if a == 0:
        raise ZeroDivisionError("inverse of zero in GF(2^8)")
    return int(EXP[(GF_ORDER - LOG[a]) % GF_ORDER])


def gf_pow(a, e):
    if a == 0:
        return 0 if e else 1
    return int(EXP[(LOG[a] * e) % GF_ORDER])


def gf_mul_vec(a, b):
    a = np.asarray(a, dtype=np.int64)
    b = np.asarray(b, dtype=np.int64)
    out = EXP[(LOG[a] + LOG[b]) % GF_ORDER]
    return np.where((a == 0) | (b == 0), 0, out)


# polynomials over gf(2), bit i of an int is the coefficient of x^i
def poly2_mul(a, b):
    out = 0
    while b:
        if b & 1:
            out ^= a
        a <<= 1
        b >>= 1
    return out


def poly2_mod(a, m):
    deg_m = m.bit_length() - 1
    while a.bit_length() - 1 >= deg_m:
        a ^= m << (a.bit_length() - 1 - deg_m)
    return a


def minimal_poly(power):
    # product of (x + alpha^(power 2^j)) over the cyclotomic coset
    coset = []
    e = power % GF_ORDER
    while e not in coset:
        coset.append(e)
        e = (2 * e) % GF_ORDER
    poly = [1]
    for e in coset:
        root = int(EXP[e])
        nxt = [0] * (len(poly) + 1)
        for i, c in enumerate(poly):
            nxt[i + 1] ^= c
            nxt[i] ^= gf_mul(c, root)
        poly = nxt
    assert all(c in (0, 1) for c in poly)
    return sum(c << i for i, c in enumerate(poly))


GEN_POLY = poly2_mul(minimal_poly(1), minimal_poly(3))
assert GEN_POLY.bit_length() - 1 == PARITY


# lfsr encoder
def lfsr_parity(data):
    """Parity of 144 data bits, shifted in bit 0 first through the divider."""
    state = 0
    feedback = GEN_POLY & ((1 << PARITY) - 1)
    for bit in data:
        top = ((state >> (PARITY - 1)) & 1) ^ int(bit)
        state = (state << 1) & ((1 << PARITY) - 1)
        if top:
            state ^= feedback
    # register bit 15 is the coefficient of x^15, which is codeword bit 144
    return np.array([(state >> (PARITY - 1 - i)) & 1 for i in range(PARITY)],
                    dtype=np.uint8)


def _parity_matrix():
    rows = np.zeros((K, PARITY), dtype=np.uint8)
    for i in range(K):
        unit = np.zeros(K, dtype=np.uint8)
        unit[i] = 1
        rows[i] = lfsr_parity(unit)
    return rows


PARITY_MATRIX = _parity_matrix()


def encode(data):
    """Systematic codewords from data bits, shape (..., 144) -> (..., 160)."""
    data = np.asarray(data, dtype=np.uint8)
    parity = (data.astype(np.int64) @ PARITY_MATRIX) & 1
    return np.concatenate([data, parity.astype(np.uint8)], axis=-1)


# syndromes
EXPONENT = np.arange(N - 1, -1, -1)
S1_TERM = EXP[EXPONENT % GF_ORDER]
S3_TERM = EXP[(3 * EXPONENT) % GF_ORDER]
SYND_TERM = (S1_TERM | (S3_TERM << 8)).astype(np.int64)
_SYND_BITS = ((SYND_TERM[:, None] >> np.arange(16)) & 1).astype(np.int64)


def syndrome(bits):
    """Packed syndrome of words of shape (..., 160)."""
    bits = np.asarray(bits, dtype=np.int64)
    planes = (bits @ _SYND_BITS) & 1
    return planes @ (1 << np.arange(16))


def split_syndrome(synd):
    synd = np.asarray(synd)
    return synd & 0xFF, (synd >> 8) & 0xFF


def syndrome_of_positions(positions):
    out = 0
    for p in positions:
        out ^= int(SYND_TERM[p])
    return out


# bounded-distance decoder by table: every syndrome of weight <= 2 inside the
# 160 positions is distinct because the designed distance is 5
def _decode_table():
    kind = np.full(1 << 16, DEC_FAIL, dtype=np.int8)
    first = np.full(1 << 16, -1, dtype=np.int16)
    second = np.full(1 << 16, -1, dtype=np.int16)
    kind[0] = DEC_NONE
    for p in range(N):
        s = int(SYND_TERM[p])
        assert kind[s] == DEC_FAIL
        kind[s] = DEC_ONE
        first[s] = p
    pos = np.array(list(combinations(range(N), 2)), dtype=np.int64)
    s = SYND_TERM[pos[:, 0]] ^ SYND_TERM[pos[:, 1]]
    assert len(np.unique(s)) == len(s)
    assert np.all(kind[s] == DEC_FAIL)
    kind[s] = DEC_TWO
    first[s] = pos[:, 0]
    second[s] = pos[:, 1]
    return kind, first, second


TABLE_KIND, TABLE_FIRST, TABLE_SECOND = _decode_table()


def decode_syndrome(synd):
    """Kind and error positions for packed syndromes (vectorized table)."""
    synd = np.asarray(synd, dtype=np.int64)
    return TABLE_KIND[synd], TABLE_FIRST[synd], TABLE_SECOND[synd]


# closed-form decoder from s1 and s3
def decode_closed_form(synd):
    """Kind and error positions of packed syndromes by the t = 2 closed form.

    With errors at x1 = alpha^e1 and x2 = alpha^e2, s1 = x1 + x2 and
    s3 + s1^3 = s1 x1 x2, so the locator x^2 + s1 x + (s3 + s1^3) / s1 has the
    two error values as roots. A root outside the 160 shortened positions, or
    fewer than two distinct roots, is a failure.
    """
    synd = np.atleast_1d(np.asarray(synd, dtype=np.int64))
    s1 = synd & 0xFF
    s3 = (synd >> 8) & 0xFF
    s1_cubed = gf_mul_vec(gf_mul_vec(s1, s1), s1)
    s1_safe = np.where(s1 == 0, 1, s1)
    s1_inv = EXP[(GF_ORDER - LOG[s1_safe]) % GF_ORDER]
    product = gf_mul_vec(s3 ^ s1_cubed, s1_inv)

    # evaluate the locator at every element of the full code
    x = EXP[:GF_ORDER][None, :]
    value = gf_mul_vec(x, x) ^ gf_mul_vec(s1[:, None], x) ^ product[:, None]
    is_root = value == 0
    root_count = is_root.sum(axis=1)
    inside = is_root[:, :N].sum(axis=1)
    high = N - 1 - np.argmax(is_root[:, :N], axis=1)
    low = np.argmax(is_root[:, N - 1::-1], axis=1)

    kind = np.full(synd.shape, DEC_FAIL, dtype=np.int8)
    first = np.full(synd.shape, -1, dtype=np.int16)
    second = np.full(synd.shape, -1, dtype=np.int16)

    # no error
    kind[(s1 == 0) & (s3 == 0)] = DEC_NONE

    # one error, s3 = s1^3
    single = (s1 != 0) & (s3 == s1_cubed) & (LOG[s1_safe] < N)
    kind[single] = DEC_ONE
    first[single] = N - 1 - LOG[s1_safe][single]

    # two errors, both roots inside the shortened code
    double = (s1 != 0) & (s3 != s1_cubed) & (root_count == 2) & (inside == 2)
    kind[double] = DEC_TWO
    first[double] = low[double]
    second[double] = high[double]
    return kind, first, second


def hard_decode(bits):
    """Hard decode words (..., 160): corrected words, kind per word."""
    bits = np.array(bits, dtype=np.uint8)
    synd = syndrome(bits)
    kind, first, second = decode_syndrome(synd)
    flat = bits.reshape(-1, N)
    kind_f = np.atleast_1d(kind).ravel()
    first_f = np.atleast_1d(first).ravel()
    second_f = np.atleast_1d(second).ravel()
    rows = np.arange(flat.shape[0])
    one = (kind_f == DEC_ONE) | (kind_f == DEC_TWO)
    flat[rows[one], first_f[one]] ^= 1
    two = kind_f == DEC_TWO
    flat[rows[two], second_f[two]] ^= 1
    return flat.reshape(bits.shape), kind


def codewords_of_weight(weight, limit=None):
    """Codewords of a small weight, found from the weight-(weight-2) patterns.

    Every weight-w codeword is a (w - 2)-pattern plus the double error that
    cancels its syndrome, so it is found once per choice of its last two bits.
    """
    found = set()
    for head in combinations(range(N), weight - 2):
        s = syndrome_of_positions(head)
        kind, pos1, pos2 = TABLE_KIND[s], TABLE_FIRST[s], TABLE_SECOND[s]
        if kind != DEC_TWO or pos1 <= head[-1]:
            continue
        found.add(head + (int(pos1), int(pos2)))
        if limit is not None and len(found) >= limit:
            break
    return sorted(found)


def decodable_fraction():
    """Fraction of random words within distance t of a codeword.

    The sum over l <= t of C(n, l) p^l (1 - p)^(n - l) at p = 1/2, times the
    2^k codewords, so the sphere volume over 2^(n - k).
    """
    volume = sum(_binom(N, weight) for weight in range(T + 1))
    return volume / float(1 << PARITY)


def _binom(n, r):
    out = 1
    for i in range(r):
        out = out * (n - i) // (i + 1)
    return out


# independent check with the galois package
def galois_code():
    import galois
    return galois.BCH(FULL_N, FULL_N - PARITY)


def galois_encode(data):
    code = galois_code()
    gf2 = code.field
    return np.asarray(code.encode(gf2(np.asarray(data, dtype=np.int64))),
                      dtype=np.uint8)


def galois_decode(words):
    code = galois_code()
    gf2 = code.field
    out, errors = code.decode(gf2(np.asarray(words, dtype=np.int64)),
                              output="codeword", errors=True)
    return np.asarray(out, dtype=np.uint8), np.asarray(errors)
