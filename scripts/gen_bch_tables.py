#!/usr/bin/env python3
"""Generate rtl/chase/avr_bch_pkg.sv, the constant tables of the inner BCH code.

The code is the binary BCH code of length 255, designed distance 5, over
GF(2^8) with p(x) = x^8 + x^4 + x^3 + x^2 + 1, shortened to 160 bits.
Codeword bit b is the coefficient of x^(159 - b).

The script also chooses the two coset patterns and prints the coset report
that doc/code.rst quotes. Run it from any directory; it needs numpy and galois.
"""

import argparse
import pathlib
import sys

import galois
import numpy as np

FIELD_POLY = 0x11D
FIELD_ORDER = 255
CW_BITS = 160
DATA_BITS = 144
PARITY_BITS = 16
PAIR_SYMS = 160
PATTERN_COUNT = 1 << PARITY_BITS

REPO = pathlib.Path(__file__).resolve().parent.parent
DEFAULT_OUTPUT = REPO / "rtl" / "chase" / "avr_bch_pkg.sv"


# field arithmetic

def build_field():
    exp = [0] * (2 * FIELD_ORDER)
    log = [0] * (FIELD_ORDER + 1)
    value = 1
    for power in range(FIELD_ORDER):
        exp[power] = value
        log[value] = power
        value <<= 1
        if value & 0x100:
            value ^= FIELD_POLY
    for power in range(FIELD_ORDER, 2 * FIELD_ORDER):
        exp[power] = exp[power - FIELD_ORDER]
    return exp, log


EXP, LOG = build_field()


def gf_mul(a, b):
    if a == 0 or b == 0:
        return 0
    return EXP[LOG[a] + LOG[b]]


def alpha(power):
    return EXP[power % FIELD_ORDER]


# generator polynomial, bit k is the coefficient of x^k

def minimal_poly(power):
    conjugates = []
    member = power % FIELD_ORDER
    while member not in conjugates:
        conjugates.append(member)
        member = (2 * member) % FIELD_ORDER
    coeffs = [1]
    for member in conjugates:
        root = alpha(member)
        shifted = [0] + coeffs
        scaled = [gf_mul(root, c) for c in coeffs] + [0]
        coeffs = [s ^ t for s, t in zip(shifted, scaled)]
    assert all(c in (0, 1) for c in coeffs)
    return sum(c << k for k, c in enumerate(coeffs))


def poly_mul_gf2(a, b):
    product = 0
    while b:
        if b & 1:
            product ^= a
        a <<= 1
        b >>= 1
    return product


GEN_POLY = poly_mul_gf2(minimal_poly(1), minimal_poly(3))


# encoder, the LFSR division written as polynomial arithmetic

def encode(data):
    remainder = 0
    for bit in range(DATA_BITS):
        if data[bit]:
            remainder |= 1 << (CW_BITS - 1 - bit)
    for degree in range(CW_BITS - 1, PARITY_BITS - 1, -1):
        if (remainder >> degree) & 1:
            remainder ^= GEN_POLY << (degree - PARITY_BITS)
    parity = [(remainder >> (PARITY_BITS - 1 - i)) & 1 for i in range(PARITY_BITS)]
    return list(data) + parity


# per-bit syndrome contributions, syndrome value = s1 | s3 << 8

POS_ALPHA = [alpha(CW_BITS - 1 - b) for b in range(CW_BITS)]
POS_ALPHA_SQUARE = [alpha(2 * (CW_BITS - 1 - b)) for b in range(CW_BITS)]
POS_ALPHA_CUBE = [alpha(3 * (CW_BITS - 1 - b)) for b in range(CW_BITS)]
POS_SYNDROME = [POS_ALPHA[b] | (POS_ALPHA_CUBE[b] << 8) for b in range(CW_BITS)]


def syndrome(bits):
    value = 0
    for b in range(CW_BITS):
        if bits[b]:
            value ^= POS_SYNDROME[b]
    return value


def correctable_syndromes():
    table = np.zeros(PATTERN_COUNT, dtype=bool)
    table[0] = True
    for first in range(CW_BITS):
        table[POS_SYNDROME[first]] = True
        for second in range(first + 1, CW_BITS):
            table[POS_SYNDROME[first] ^ POS_SYNDROME[second]] = True
    return table


# independent check against the galois package

def check_against_galois():
    code = galois.BCH(255, 239)
    if code.d != 5:
        sys.exit("galois BCH(255, 239) has designed distance %d, not 5" % code.d)
    if code.extension_field.irreducible_poly != galois.Poly.Int(FIELD_POLY):
        sys.exit("galois uses a different primitive polynomial")
    reference = int(code.generator_poly)
    if reference != GEN_POLY:
        sys.exit("generator polynomial 0x%x differs from galois 0x%x" % (GEN_POLY, reference))
    rng = np.random.default_rng(2031)
    for _ in range(64):
        data = rng.integers(0, 2, DATA_BITS)
        ours = encode(data.tolist())
        theirs = code.encode(galois.GF2(data)).tolist()
        if ours != theirs:
            sys.exit("encoder disagrees with galois")
        if syndrome(ours) != 0:
            sys.exit("encoded word has a nonzero syndrome")


# coset search

def pair_stream_word(word_a, word_b, offset, lane):
    """Codeword `lane` cut at pair offset `offset` from a stream of identical pairs."""
    bits = []
    for symbol in range(PAIR_SYMS // 2):
        position = (offset + 2 * symbol + lane) % PAIR_SYMS
        source = word_a if position % 2 == 0 else word_b
        index = position // 2
        bits += [source[2 * index], source[2 * index + 1]]
    return bits


def coset_word(pattern):
    return [0] * DATA_BITS + [(pattern >> i) & 1 for i in range(PARITY_BITS)]


def offset_syndromes():
    """Per payload, false offset and lane: base syndrome and the linear maps of both patterns.

    The syndrome seen at a false offset, after the lane's own pattern is removed,
    is base ^ map_a(coset_a) ^ map_b(coset_b), because every step is linear.
    """
    zero = [0] * CW_BITS
    payloads = {"all-zero": encode([0] * DATA_BITS), "all-one": encode([1] * DATA_BITS)}
    base = {}
    for name, word in payloads.items():
        for offset in range(1, PAIR_SYMS):
            for lane in (0, 1):
                base[name, offset, lane] = syndrome(pair_stream_word(word, word, offset, lane))
    map_a = {}
    map_b = {}
    for offset in range(1, PAIR_SYMS):
        for lane in (0, 1):
            columns_a = []
            columns_b = []
            for bit in range(PARITY_BITS):
                unit = coset_word(1 << bit)
                seen_a = pair_stream_word(unit, zero, offset, lane)
                seen_b = pair_stream_word(zero, unit, offset, lane)
                if lane == 0:
                    seen_a = [s ^ u for s, u in zip(seen_a, unit)]
                else:
                    seen_b = [s ^ u for s, u in zip(seen_b, unit)]
                columns_a.append(syndrome(seen_a))
                columns_b.append(syndrome(seen_b))
            map_a[offset, lane] = columns_a
            map_b[offset, lane] = columns_b
    return payloads, base, map_a, map_b


def apply_map(columns, patterns):
    result = np.zeros(patterns.shape, dtype=np.int64)
    for bit, column in enumerate(columns):
        result ^= np.where((patterns >> bit) & 1, column, 0)
    return result


def choose_cosets(correctable):
    """Try every A with B = ~A, keep those with a nonzero syndrome everywhere,
    and take the fewest correctable false offsets, then the lowest A."""
    payloads, base, map_a, map_b = offset_syndromes()
    pattern_a = np.arange(PATTERN_COUNT, dtype=np.int64)
    pattern_b = pattern_a ^ (PATTERN_COUNT - 1)
    passes = (pattern_a != 0) & (pattern_b != 0)
    total = np.zeros(PATTERN_COUNT, dtype=np.int64)
    for name in payloads:
        for offset in range(1, PAIR_SYMS):
            for lane in (0, 1):
                seen = (base[name, offset, lane] ^ apply_map(map_a[offset, lane], pattern_a)
                        ^ apply_map(map_b[offset, lane], pattern_b))
                passes &= seen != 0
                total += correctable[seen]
    candidates = np.nonzero(passes)[0]
    if candidates.size == 0:
        sys.exit("no coset pair passes")
    best = int(candidates[np.argmin(total[candidates])])
    return best, best ^ (PATTERN_COUNT - 1), int(candidates.size)


def coset_report(coset_a, coset_b, correctable):
    payloads, _, _, _ = offset_syndromes()
    rows = []
    for name, word in payloads.items():
        sent_a = [w ^ c for w, c in zip(word, coset_word(coset_a))]
        sent_b = [w ^ c for w, c in zip(word, coset_word(coset_b))]
        for lane, own in ((0, coset_a), (1, coset_b)):
            zero_count = 0
            correctable_count = 0
            for offset in range(1, PAIR_SYMS):
                seen = pair_stream_word(sent_a, sent_b, offset, lane)
                seen = [s ^ c for s, c in zip(seen, coset_word(own))]
                value = syndrome(seen)
                zero_count += value == 0
                correctable_count += bool(correctable[value])
            rows.append((name, "AB"[lane], zero_count, correctable_count))
    return rows


# package text

def table_text(name, values):
    lines = ["  localparam avr_pkg::gf_t %s[avr_pkg::CwBits] = '{" % name]
    lines += ["      8'h%02x," % v for v in values]
    lines[-1] = lines[-1].rstrip(",")
    lines.append("  };")
    return "\n".join(lines)


def package_text(coset_a, coset_b):
    return "\n".join([
        "// generated by scripts/gen_bch_tables.py, do not edit",
        "package avr_bch_pkg;",
        "",
        "  // several units share the tables and each reads only some of them",
        "  /* verilator lint_off UNUSEDPARAM */",
        "",
        "  // field and code",
        "  localparam logic [avr_pkg::GfWidth:0] FieldPoly = 9'h%03x;" % FIELD_POLY,
        "  localparam logic [avr_pkg::CwParityBits:0] GenPoly = 17'h%05x;" % GEN_POLY,
        "",
        "  // parity bit 144+i in bit i",
        "  localparam logic [avr_pkg::CwParityBits-1:0] CosetA = 16'h%04x;" % coset_a,
        "  localparam logic [avr_pkg::CwParityBits-1:0] CosetB = 16'h%04x;" % coset_b,
        "",
        "  // alpha^e, alpha^2e and alpha^3e of codeword bit b, e = 159 - b",
        table_text("PositionAlpha", POS_ALPHA),
        "",
        table_text("PositionAlphaSquare", POS_ALPHA_SQUARE),
        "",
        table_text("PositionAlphaCube", POS_ALPHA_CUBE),
        "",
        "  /* verilator lint_on UNUSEDPARAM */",
        "",
        "endpackage",
        "",
    ])


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", type=pathlib.Path, default=DEFAULT_OUTPUT)
    args = parser.parse_args()

    check_against_galois()
    correctable = correctable_syndromes()
    coset_a, coset_b, passing = choose_cosets(correctable)
    rows = coset_report(coset_a, coset_b, correctable)
    if any(zero_count for _, _, zero_count, _ in rows):
        sys.exit("chosen cosets leave a zero syndrome at a false offset")

    args.output.write_text(package_text(coset_a, coset_b))

    print("generator polynomial 0x%05x" % GEN_POLY)
    print("correctable syndromes %d of %d" % (int(correctable.sum()), PATTERN_COUNT))
    print("passing complement pairs %d" % passing)
    print("CosetA 0x%04x CosetB 0x%04x" % (coset_a, coset_b))
    print("payload   lane  zero  correctable (of 159 false offsets)")
    for name, lane, zero_count, correctable_count in rows:
        print("%-9s %-5s %-5d %d" % (name, lane, zero_count, correctable_count))


if __name__ == "__main__":
    main()
