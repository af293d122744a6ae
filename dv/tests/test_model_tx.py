import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import bch, tx  # noqa: E402

SEED = 20260102

# a pair of test patterns, used where the framing does not depend on them
TEST_COSET_A = 0x2C4B
TEST_COSET_B = 0xD1A6


def project_cosets():
    if tx.COSET_A is None or tx.COSET_B is None:
        pytest.fail("coset patterns are not set in dv.model.tx")
    return tx.COSET_A, tx.COSET_B


def test_gray_map():
    # (b1, b0) 00 -> 0, 01 -> 1, 11 -> 2, 10 -> 3
    word = np.zeros(bch.N, dtype=np.uint8)
    word[0:8] = [0, 0, 0, 1, 1, 1, 1, 0]
    assert tx.codeword_symbols(word)[:4].tolist() == [0, 1, 2, 3]
    levels = np.arange(4)
    neighbours = tx.GRAY_INV[levels[1:]] ^ tx.GRAY_INV[levels[:-1]]
    assert all(bin(int(v)).count("1") == 1 for v in neighbours)


def test_symbol_bits_round_trip():
    rng = np.random.default_rng(SEED)
    words = rng.integers(0, 2, (50, bch.N), dtype=np.uint8)
    assert np.array_equal(tx.symbols_to_bits(tx.codeword_symbols(words)), words)


def test_interleave_order():
    symbols_a = np.arange(80)
    symbols_b = 100 + np.arange(80)
    pair = tx.interleave(symbols_a, symbols_b)
    assert pair[0] == 0 and pair[1] == 100 and pair[158] == 79
    assert pair[159] == 179


def test_precoding_inverse():
    rng = np.random.default_rng(SEED + 1)
    gray = rng.integers(0, 4, 5000)
    for previous in range(4):
        sent = tx.precode(gray, previous)
        expected = np.zeros_like(gray)
        state = previous
        for n, g in enumerate(gray):
            state = (g - state) % 4
            expected[n] = state
        assert np.array_equal(sent, expected)
        assert np.array_equal(tx.unprecode(sent, previous), gray)


def test_coset_changes_parity_only():
    rng = np.random.default_rng(SEED + 2)
    data = rng.integers(0, 2, (10, bch.K), dtype=np.uint8)
    words = tx.make_codewords(data, TEST_COSET_A)
    assert np.array_equal(words[:, :bch.K], data)
    assert np.all(bch.syndrome(tx.remove_coset(words, TEST_COSET_A)) == 0)
    flipped = words[:, bch.K:] ^ bch.encode(data)[:, bch.K:]
    assert np.array_equal(flipped[0], tx.coset_bits(TEST_COSET_A))
    assert tx.coset_bits(0x8001).tolist() == [1] + [0] * 14 + [1]


@pytest.mark.parametrize("payload", ["random", "zeros", "ones", "prbs7",
                                     "prbs15", "prbs31"])
@pytest.mark.parametrize("precode_enable", [False, True])
def test_stream_decodes_back(payload, precode_enable):
    rng = np.random.default_rng(SEED + 3)
    for offset in (0, 1, 79, 80, 148, 159, int(rng.integers(0, 160))):
        stream = tx.TxStream(TEST_COSET_A, TEST_COSET_B, payload=payload,
                             offset=offset, precode_enable=precode_enable,
                             seed=7)
        levels = np.concatenate([stream.levels(80) for _ in range(30)])
        starts, words = tx.receive_pairs(levels, offset, TEST_COSET_A,
                                         TEST_COSET_B, precode_enable)
        assert len(starts) >= 13
        assert np.all(bch.syndrome(words) == 0)
        sent = {start: data for start, data, _ in stream.sent_pairs()}
        for start, pair in zip(starts, words):
            assert np.array_equal(pair[:, :bch.K], sent[int(start)])
        if payload == "zeros":
            assert not words[:, :, :bch.K].any()
        if payload == "ones":
            assert words[:, :, :bch.K].all()


def test_stream_is_continuous_across_calls():
    one = tx.TxStream(TEST_COSET_A, TEST_COSET_B, offset=37, seed=3,
                      precode_enable=True)
    two = tx.TxStream(TEST_COSET_A, TEST_COSET_B, offset=37, seed=3,
                      precode_enable=True)
    joined = np.concatenate([one.levels(n) for n in (1, 159, 80, 7, 553)])
    assert np.array_equal(joined, two.levels(800))


def test_prbs_sequences():
    for order, (m, a) in tx.PRBS_TAPS.items():
        bits, _ = tx.prbs_bits(order, 3000)
        history = np.ones(m, dtype=np.uint8)
        full = np.concatenate([history, bits])
        n = np.arange(m, len(full))
        assert np.array_equal(full[n], full[n - m] ^ full[n - a])
        # the period is 2^m - 1, and a maximal sequence is balanced
        if order == 7:
            long_run, _ = tx.prbs_bits(7, 3 * 127)
            assert np.array_equal(long_run[:127], long_run[127:254])
            assert int(long_run[:127].sum()) == 64
            for shift in range(1, 127):
                assert not np.array_equal(long_run[:127],
                                          np.roll(long_run[:127], shift))
        split, state = tx.prbs_bits(order, 1000)
        rest, _ = tx.prbs_bits(order, 2000, state)
        assert np.array_equal(np.concatenate([split, rest]), bits)


def test_false_offset_check_finds_hits():
    # without a coset an all-zero stream is a codeword pair at every offset
    synd = tx.false_offset_syndromes(0, 0, "zeros")
    assert np.all(synd == 0)

    # with one pattern, offsets 1 and 159 hand one lane a true codeword
    for payload in ("zeros", "ones"):
        synd = tx.false_offset_syndromes(TEST_COSET_A, TEST_COSET_A, payload)
        one_lane = np.flatnonzero((synd == 0).any(axis=1)) + 1
        assert one_lane.tolist() == [1, 159]


def test_project_cosets_reject_every_false_offset():
    coset_a, coset_b = project_cosets()
    assert coset_a != coset_b
    for payload in ("zeros", "ones"):
        synd = tx.false_offset_syndromes(coset_a, coset_b, payload)
        hits = np.flatnonzero((synd[:, 0] == 0) & (synd[:, 1] == 0)) + 1
        assert hits.size == 0, f"{payload}: false hits at offsets {hits}"


def test_coset_counts_and_choice():
    # the syndromes are affine in the pattern bits, so every candidate
    # A (with B = A xor 0xFFFF) is evaluated from 17 framings
    expected_correctable = {"zeros": [16, 20], "ones": [24, 25]}
    passing = np.ones(1 << 16, dtype=bool)
    correctable = np.zeros(1 << 16, dtype=np.int64)
    for payload in ("zeros", "ones"):
        synd = tx.false_offset_syndromes(tx.COSET_A, tx.COSET_B, payload)
        kind = bch.TABLE_KIND[synd]
        assert np.all(synd != 0)
        counts = ((kind == bch.DEC_ONE) | (kind == bch.DEC_TWO)).sum(axis=0)
        assert counts.tolist() == expected_correctable[payload]

        base = tx.false_offset_syndromes(0, 0xFFFF, payload).astype(np.uint16)
        table = base[None]
        for bit in range(16):
            pattern = 1 << bit
            step = tx.false_offset_syndromes(pattern, pattern ^ 0xFFFF,
                                             payload).astype(np.uint16)
            table = np.concatenate([table, table ^ (step ^ base)[None]])
        assert np.array_equal(table[tx.COSET_A], synd)
        passing &= np.all(table != 0, axis=(1, 2))
        kind = bch.TABLE_KIND[table]
        correctable += ((kind == bch.DEC_ONE) | (kind == bch.DEC_TWO)).sum(
            axis=(1, 2))

    passing[[0, 0xFFFF]] = False
    assert int(passing.sum()) == 65228
    candidates = np.flatnonzero(passing)
    best = candidates[np.argmin(correctable[candidates])]
    assert (int(best), int(best) ^ 0xFFFF) == (tx.COSET_A, tx.COSET_B)


def test_all_one_parity():
    parity = bch.encode(np.ones(bch.K, dtype=np.uint8))[bch.K:]
    assert sum(int(bit) << i for i, bit in enumerate(parity)) == 0x54B8
    assert not bch.encode(np.zeros(bch.K, dtype=np.uint8)).any()
