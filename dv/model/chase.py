"""Cycle model of avr_chase, one codeword per cycle, 9 cycles deep."""

from collections import deque

import numpy as np

from . import bch

LATENCY = 9
TEST_BITS = 3
PATTERNS = 1 << TEST_BITS
REL_MAX = 15


def least_reliable(rel, count=TEST_BITS):
    """Indices of the count least reliable bits, lowest index among equals."""
    rel = np.asarray(rel, dtype=np.int64)
    return np.argsort(rel, axis=-1, kind="stable")[..., :count]


def decode_words(bits, rel, chase_enable):
    """Decode words of shape (M, 160) as the decoder does.

    Returns a dict of arrays: the output codeword (M, 160), data (M, 144),
    syndrome_zero, corrected, uncorrectable, the number of codeword bits
    changed (change_count), the selected pattern (-1 when
    none), the weights (M, 8, -1 where a pattern fails) and a flag for a
    selection among equal weights of different candidates.
    """
    bits = np.atleast_2d(np.asarray(bits, dtype=np.uint8))
    rel = np.atleast_2d(np.asarray(rel, dtype=np.int64))
    chase_enable = np.broadcast_to(np.asarray(chase_enable, dtype=bool),
                                   (bits.shape[0],))
    count = bits.shape[0]
    rows = np.arange(count)

    # syndromes and least reliable bits
    synd = bch.syndrome(bits)
    lrb = least_reliable(rel)

    # decode every test pattern
    weights = np.full((count, PATTERNS), -1, dtype=np.int64)
    masks = np.zeros((count, PATTERNS, bch.N), dtype=np.uint8)
    for pattern in range(PATTERNS):
        flips = [lrb[:, j] for j in range(TEST_BITS) if pattern >> j & 1]
        pattern_synd = synd.copy()
        mask = np.zeros((count, bch.N), dtype=np.uint8)
        for flip in flips:
            pattern_synd ^= bch.SYND_TERM[flip]
            mask[rows, flip] ^= 1
        kind, first, second = bch.decode_syndrome(pattern_synd)
        one = (kind == bch.DEC_ONE) | (kind == bch.DEC_TWO)
        mask[rows[one], first[one]] ^= 1
        two = kind == bch.DEC_TWO
        mask[rows[two], second[two]] ^= 1
        decodes = kind != bch.DEC_FAIL
        weight = (mask.astype(np.int64) * rel).sum(axis=1)
        weights[:, pattern] = np.where(decodes, weight, -1)
        masks[:, pattern] = mask

    # selection, pattern 0 first
    selected = np.full(count, -1, dtype=np.int64)
    tie = np.zeros(count, dtype=bool)
    zero_decodes = weights[:, 0] >= 0
    selected[zero_decodes] = 0
    others = weights[:, 1:]
    others_masked = np.where(others >= 0, others, np.iinfo(np.int64).max)
    best = np.argmin(others_masked, axis=1) + 1
    any_other = (others >= 0).any(axis=1)
    use_other = ~zero_decodes & chase_enable & any_other
    selected[use_other] = best[use_other]
    lowest = others_masked.min(axis=1)
    for row in np.flatnonzero(use_other):
        equal = np.flatnonzero(others_masked[row] == lowest[row]) + 1
        candidates = {masks[row, p].tobytes() for p in equal}
        tie[row] = len(candidates) > 1

    # output and flags
    chosen = np.zeros((count, bch.N), dtype=np.uint8)
    has = selected >= 0
    chosen[has] = masks[rows[has], selected[has]]
    words = bits ^ chosen
    return {
        "word": words,
        "data": words[:, :bch.K],
        "syndrome_zero": synd == 0,
        "corrected": has & chosen.any(axis=1),
        "uncorrectable": ~has,
        "change_count": chosen.sum(axis=1).astype(np.int64),
        "selected": selected,
        "weights": weights,
        "tie": tie,
    }


def empty_result():
    return {
        "valid": 0,
        "epoch": 0,
        "data": None,
        "syndrome_zero": 0,
        "corrected": 0,
        "uncorrectable": 0,
        "change_count": 0,
    }


class ChaseModel:
    """avr_chase as seen at its ports.

    step() takes the cw_i fields of one cycle and returns result_o of that
    cycle. data is None where the decoder leaves it undefined (the first nine
    results after reset).
    """

    def __init__(self):
        self.pipe = deque()
        self.reset()

    def reset(self):
        self.pipe = deque(empty_result() for _ in range(LATENCY))

    def step(self, valid, epoch, chase_enable, bits, rel, decoded=None):
        """One cycle. decoded may carry row i of decode_words() for this
        word, computed ahead in a batch."""
        out = self.pipe.popleft()
        if decoded is None:
            decoded = decode_words(bits, rel, bool(chase_enable))
            decoded = {name: value[0] for name, value in decoded.items()}
        valid = int(bool(valid))
        self.pipe.append({
            "valid": valid,
            "epoch": int(epoch),
            "data": np.array(decoded["data"], dtype=np.uint8),
            "syndrome_zero": int(valid and decoded["syndrome_zero"]),
            "corrected": int(valid and decoded["corrected"]),
            "uncorrectable": int(valid and decoded["uncorrectable"]),
            "change_count": int(decoded["change_count"]) if valid else 0,
        })
        return out
