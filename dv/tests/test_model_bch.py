import os
import sys
from itertools import combinations
from pathlib import Path

import numpy as np
import pytest

# galois compiles with numba, one thread keeps it off the other jobs
os.environ.setdefault("NUMBA_NUM_THREADS", "1")

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import bch  # noqa: E402

SEED = 20260101


@pytest.fixture(scope="module")
def galois_code():
    return bch.galois_code()


def all_double_positions():
    return np.array(list(combinations(range(bch.N), 2)), dtype=np.int64)


def with_errors(word, positions):
    words = np.tile(word, (len(positions), 1))
    rows = np.arange(len(positions))
    for column in range(positions.shape[1]):
        words[rows, positions[:, column]] ^= 1
    return words


def test_field_and_generator(galois_code):
    assert galois_code.field.degree == 1
    assert int(galois_code.extension_field.irreducible_poly) == bch.PRIM_POLY
    assert int(galois_code.generator_poly) == bch.GEN_POLY
    assert len(set(bch.EXP[:bch.GF_ORDER].tolist())) == bch.GF_ORDER
    for a in range(1, 256):
        assert bch.gf_mul(a, bch.gf_inv(a)) == 1


def test_encoder_against_galois():
    rng = np.random.default_rng(SEED)
    data = rng.integers(0, 2, (200, bch.K), dtype=np.uint8)
    data[0] = 0
    data[1] = 1
    data[2:2 + bch.K] = np.eye(bch.K, dtype=np.uint8)[:198]
    mine = bch.encode(data)
    theirs = bch.galois_encode(data)
    assert np.array_equal(mine, theirs)
    assert np.all(bch.syndrome(mine) == 0)


def test_lfsr_matches_matrix_encoder():
    rng = np.random.default_rng(SEED + 1)
    for _ in range(20):
        data = rng.integers(0, 2, bch.K, dtype=np.uint8)
        assert np.array_equal(bch.lfsr_parity(data), bch.encode(data)[bch.K:])


def test_shortened_code_is_a_subcode():
    # a shortened codeword padded with 95 leading zeros is a full-length one
    rng = np.random.default_rng(SEED + 2)
    word = bch.encode(rng.integers(0, 2, bch.K, dtype=np.uint8))
    poly = 0
    for bit in word:
        poly = (poly << 1) | int(bit)
    assert bch.poly2_mod(poly, bch.GEN_POLY) == 0


def test_closed_form_matches_table_on_every_syndrome():
    synd = np.arange(1 << 16)
    kind, first, second = bch.decode_closed_form(synd)
    assert np.array_equal(kind, bch.TABLE_KIND)
    assert np.array_equal(first, bch.TABLE_FIRST)
    assert np.array_equal(second, bch.TABLE_SECOND)
    counts = np.bincount(kind, minlength=4)
    assert counts.tolist() == [1, 160, 12720, 65536 - 12881]


def test_every_single_error():
    rng = np.random.default_rng(SEED + 3)
    word = bch.encode(rng.integers(0, 2, bch.K, dtype=np.uint8))
    positions = np.arange(bch.N)[:, None]
    fixed, kind = bch.hard_decode(with_errors(word, positions))
    assert np.all(kind == bch.DEC_ONE)
    assert np.all(fixed == word)


def test_every_double_error():
    rng = np.random.default_rng(SEED + 4)
    word = bch.encode(rng.integers(0, 2, bch.K, dtype=np.uint8))
    positions = all_double_positions()
    assert len(positions) == 12720
    received = with_errors(word, positions)
    fixed, kind = bch.hard_decode(received)
    assert np.all(kind == bch.DEC_TWO)
    assert np.all(fixed == word)
    closed_kind, first, second = bch.decode_closed_form(bch.syndrome(received))
    assert np.all(closed_kind == bch.DEC_TWO)
    assert np.array_equal(first, positions[:, 0])
    assert np.array_equal(second, positions[:, 1])


def test_decoder_against_galois():
    rng = np.random.default_rng(SEED + 5)
    word = bch.encode(rng.integers(0, 2, bch.K, dtype=np.uint8))
    doubles = all_double_positions()
    doubles = doubles[rng.choice(len(doubles), 400, replace=False)]
    triples = np.array([rng.choice(bch.N, 3, replace=False)
                        for _ in range(400)])
    singles = np.arange(bch.N)[:, None]
    for positions in (singles, doubles, triples):
        received = with_errors(word, positions)
        mine, kind = bch.hard_decode(received)
        theirs, errors = bch.galois_decode(received)
        assert np.array_equal(kind == bch.DEC_FAIL, errors < 0)
        ok = errors >= 0
        assert np.array_equal(mine[ok], theirs[ok])


def test_three_errors_never_decode_silently_wrong():
    rng = np.random.default_rng(SEED + 6)
    word = bch.encode(rng.integers(0, 2, bch.K, dtype=np.uint8))
    triples = np.array([rng.choice(bch.N, 3, replace=False)
                        for _ in range(5000)])
    received = with_errors(word, triples)
    fixed, kind = bch.hard_decode(received)
    decoded = kind != bch.DEC_FAIL
    assert np.all(kind[decoded] == bch.DEC_TWO)
    assert np.all(bch.syndrome(fixed[decoded]) == 0)
    assert np.all(np.abs(fixed[decoded].astype(int) - word).sum(axis=1) >= 5)


def test_weight_five_codewords():
    # exponents 0, 1, 2, 62 and 96 form a codeword
    positions = [bch.N - 1 - e for e in (0, 1, 2, 62, 96)]
    assert bch.syndrome_of_positions(positions) == 0
    found = bch.codewords_of_weight(5, limit=50)
    assert len(found) == 50
    for support in found:
        assert len(set(support)) == 5
        assert bch.syndrome_of_positions(support) == 0


def test_random_words_decode_at_sphere_fraction():
    # 200,000 words, the bound is five standard deviations
    rng = np.random.default_rng(SEED + 7)
    words = rng.integers(0, 2, (200_000, bch.N), dtype=np.uint8)
    _, kind = bch.hard_decode(words)
    rate = np.mean(kind != bch.DEC_FAIL)
    expected = bch.decodable_fraction()
    assert expected == pytest.approx(12881 / 65536)
    sigma = np.sqrt(expected * (1 - expected) / len(words))
    assert abs(rate - expected) < 5 * sigma
