"""Cycle model of avr_chase, one codeword per cycle, 9 cycles deep."""

from collections import deque

import numpy as np

from . import bch

LATENCY = 9
TEST_BITS = 3
PATTERNS = 1 << TEST_BITS
REL_MAX = 15
WEIGHT_NONE = np.iinfo(np.int64).max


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
    others_masked = np.where(others >= 0, others, WEIGHT_NONE)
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

    The words in the pipeline are decoded in one batch when the oldest of
    them reaches the head, which gives the results of decoding each word on
    its own, since decode_words treats every row independently. head() is
    result_o of the current cycle without stepping.
    """

    def __init__(self):
        self.pipe = deque()
        self.reset()

    def reset(self):
        self.pipe = deque(empty_result() for _ in range(LATENCY))
        self.waiting = []

    def _settle(self):
        bits = np.stack([item[1] for item in self.waiting])
        rel = np.stack([item[2] for item in self.waiting])
        enable = np.array([item[3] for item in self.waiting], dtype=bool)
        decoded = decode_words(bits, rel, enable)
        for row, item in enumerate(self.waiting):
            _fill(item[0], {name: value[row] for name, value in decoded.items()})
        self.waiting = []

    def head(self):
        if self.waiting and self.pipe[0] is self.waiting[0][0]:
            self._settle()
        return self.pipe[0]

    def step(self, valid, epoch, chase_enable, bits, rel, decoded=None):
        """One cycle. decoded may carry row i of decode_words() for this
        word, computed ahead in a batch."""
        out = self.head()
        self.pipe.popleft()
        entry = {"valid": int(bool(valid)), "epoch": int(epoch)}
        if decoded is None:
            # copies, since the caller may reuse its arrays before the batch is decoded
            self.waiting.append((entry, np.array(bits, dtype=np.uint8), np.array(rel, dtype=np.int64),
                                 bool(chase_enable)))
        else:
            _fill(entry, decoded)
        self.pipe.append(entry)
        return out


def _fill(entry, decoded):
    valid = entry["valid"]
    entry.update({
        "data": np.array(decoded["data"], dtype=np.uint8),
        "syndrome_zero": int(valid and decoded["syndrome_zero"]),
        "corrected": int(valid and decoded["corrected"]),
        "uncorrectable": int(valid and decoded["uncorrectable"]),
        "change_count": int(decoded["change_count"]) if valid else 0,
    })
