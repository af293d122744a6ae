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


def demapped_word(levels, cycle, syms, rel=15):
    """bits_i of the codeword lock in a cycle, from an ideal front end."""
    index = (cycle - 24) * syms + np.arange(syms) - 12
    level = np.where(index >= 0, levels[np.clip(index, 0, None)], 0)
    value = tx.GRAY_INV[level]
    return np.stack([(value >> 1) & 1, value & 1,
                     np.full(syms, rel), np.full(syms, rel)], axis=1)


def run_chain(build, levels, cycles, cfg_of=None):
    from dv.model import chase, cwlock
    lock = cwlock.CwLockModel(build)
    decoders = [chase.ChaseModel() for _ in range(lock.lanes)]
    trace = []
    for cycle in range(cycles):
        shown = lock.outputs()
        results = [decoders[lane].step(**{
            k: shown["cw"][lane][k]
            for k in ("valid", "epoch", "chase_enable", "bits", "rel")})
            for lane in range(lock.lanes)]
        cfg = {"chase_enable": 1, "hunt_enable": 1, "hunt_restart": 0}
        if cfg_of is not None:
            cfg.update(cfg_of(cycle))
        out = lock.step(demapped_word(levels, cycle, lock.syms), cfg, results)
        trace.append(out)
    return trace


def sent_by_cycle(stream, build):
    """Expected cw_o bits per (cycle, lane), coset removed."""
    syms = 160 if build == "large" else 80
    sent = {}
    for start, _, words in stream.sent_pairs():
        if start < 0:
            continue
        word = start // syms
        plain = [tx.remove_coset(words[0], tx.COSET_A),
                 tx.remove_coset(words[1], tx.COSET_B)]
        if build == "large":
            sent[(word + 28, 0)] = plain[0]
            sent[(word + 28, 1)] = plain[1]
        else:
            sent[(word + 29, 0)] = plain[0]
            sent[(word + 30, 0)] = plain[1]
    return sent


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("payload,offsets", [("random", (0, 80, 159)),
                                             ("zeros", (1, 149)),
                                             ("ones", (79, 158))])
def test_codeword_lock_model_locks_and_aligns(build, payload, offsets):
    from dv.model import cwlock
    syms = cwlock.BUILDS[build]["syms"]
    cycles = 400 if build == "large" else 700
    for offset in offsets:
        stream = tx.TxStream(payload=payload, offset=offset, seed=offset)
        levels = stream.levels((cycles + 4) * syms)
        trace = run_chain(build, levels, cycles)
        last = trace[-1]
        assert last["status"]["state"] == cwlock.LOCKED, (
            f"offset {offset} did not lock")
        assert last["pair_offset"] == offset
        assert last["status"]["move_count"] == 1
        assert last["status"]["loss_count"] == 0

        # every valid codeword of the new epoch is the sent one, at its cycle
        sent = sent_by_cycle(stream, build)
        checked = 0
        for cycle, out in enumerate(trace):
            for lane, cw in enumerate(out["cw"]):
                if cw["valid"] and cw["epoch"] == 1:
                    assert np.array_equal(cw["bits"], sent[(cycle, lane)])
                    checked += 1
        assert checked > 40


def test_codeword_lock_model_restart_and_loss():
    from dv.model import cwlock
    stream = tx.TxStream(offset=33, seed=5)
    levels = stream.levels(1300 * 160)

    # restart in cycle 300, relock after a full sweep
    trace = run_chain("large", levels, 700,
                      lambda cycle: {"hunt_restart": int(cycle == 300)})
    assert trace[300]["status"]["state"] == cwlock.LOCKED
    assert trace[301]["status"]["state"] == cwlock.HUNT
    assert trace[301]["pair_offset"] == 33
    assert trace[-1]["status"]["state"] == cwlock.LOCKED
    assert trace[-1]["status"]["move_count"] == 2
    assert trace[-1]["epoch"] == 2
    assert trace[-1]["status"]["loss_count"] == 0

    # the stream jumps to another offset, lock is lost and found again
    other = tx.TxStream(offset=90, seed=6).levels(len(levels))
    jump = 400 * 160
    moved = np.concatenate([levels[:jump], other[jump:]])
    trace = run_chain("large", moved, 800)
    states = [out["status"]["state"] for out in trace]
    assert states[380] == cwlock.LOCKED
    assert trace[-1]["status"]["loss_count"] == 1
    assert trace[-1]["pair_offset"] == 90
    assert states[-1] == cwlock.LOCKED


@pytest.mark.parametrize("build,move,first", [("large", 36, 40),
                                              ("small", 69, 75)])
def test_codeword_lock_model_hunt_timing(build, move, first):
    # offset 33: the large build launches h = c - 1 in cycle c, the small
    # build h = k in cycle 2k + 1, and the move is seen two cycles later
    from dv.model import cwlock
    syms = cwlock.BUILDS[build]["syms"]
    stream = tx.TxStream(offset=33, seed=9)
    trace = run_chain(build, stream.levels(200 * syms), 120)
    assert trace[move - 1]["pair_offset"] == 0
    assert trace[move - 1]["status"]["state"] == cwlock.HUNT
    assert trace[move]["pair_offset"] == 33
    assert trace[move]["status"]["state"] == cwlock.CONFIRM
    assert trace[move]["epoch"] == 1
    assert trace[move]["status"]["move_count"] == 1
    for cycle in range(move + 2, first):
        assert not any(cw["valid"] for cw in trace[cycle]["cw"])
    assert trace[first]["cw"][0]["valid"] and trace[first]["cw"][0]["epoch"] == 1

    # the last pair of the old epoch leaves in the cycle after the move
    assert trace[move + 1]["cw"][0]["valid"] and trace[move + 1]["cw"][0]["epoch"] == 0
