"""Transmit framing of the lane: payload bits to PAM4 level indices."""

import numpy as np

from . import bch

PAIR_SYMS = 160
CW_SYMS = 80
LEVELS = 4

# coset patterns, parity bit 144 + i in bit i
COSET_A = 0x25A8
COSET_B = 0xDA57

# bit pair value 2 b1 + b0 to level index and back (the map is its own inverse)
GRAY = np.array([0, 1, 3, 2], dtype=np.int64)
GRAY_INV = GRAY

# prbs polynomials x^m + x^a + 1 as (m, a)
PRBS_TAPS = {7: (7, 6), 15: (15, 14), 31: (31, 28)}


def coset_bits(pattern):
    return np.array([(pattern >> i) & 1 for i in range(bch.PARITY)],
                    dtype=np.uint8)


def make_codewords(data, pattern):
    """Codewords with the coset pattern added to the parity, (..., 144)."""
    words = bch.encode(data)
    words[..., bch.K:] ^= coset_bits(pattern)
    return words


def remove_coset(words, pattern):
    words = np.array(words, dtype=np.uint8)
    words[..., bch.K:] ^= coset_bits(pattern)
    return words


def codeword_symbols(words):
    """Gray level index of codeword symbol i from bits 2i and 2i + 1."""
    words = np.asarray(words, dtype=np.int64)
    pairs = words.reshape(words.shape[:-1] + (CW_SYMS, 2))
    return GRAY[2 * pairs[..., 0] + pairs[..., 1]]


def symbols_to_bits(levels):
    """Bits 2i and 2i + 1 of a codeword from its 80 Gray level indices."""
    value = GRAY_INV[np.asarray(levels, dtype=np.int64)]
    bits = np.stack([(value >> 1) & 1, value & 1], axis=-1)
    return bits.reshape(bits.shape[:-2] + (2 * bits.shape[-2],)).astype(
        np.uint8)


def interleave(symbols_a, symbols_b):
    symbols_a = np.asarray(symbols_a)
    out = np.empty(symbols_a.shape[:-1] + (PAIR_SYMS,), dtype=np.int64)
    out[..., 0::2] = symbols_a
    out[..., 1::2] = symbols_b
    return out


def deinterleave(pair):
    pair = np.asarray(pair)
    return pair[..., 0::2], pair[..., 1::2]


def precode(gray, previous=0):
    """P(n) = (G(n) - P(n - 1)) mod 4 over a stream, from P(-1) = previous.

    (-1)^n P(n) is a running sum of (-1)^n G(n), so one cumsum does it.
    """
    gray = np.asarray(gray, dtype=np.int64)
    sign = 1 - 2 * (np.arange(len(gray)) & 1)
    alternating = np.cumsum(sign * gray) - previous
    return (sign * alternating) % LEVELS


def unprecode(levels, previous=0):
    """G(n) = (P(n) + P(n - 1)) mod 4 from P(-1) = previous."""
    levels = np.asarray(levels, dtype=np.int64)
    before = np.concatenate([[previous], levels[:-1]])
    return (levels + before) % LEVELS


def prbs_bits(order, count, state=None):
    """PRBS bits b(n) = b(n - m) xor b(n - a) and the state after them.

    The state is the last m bits, oldest first, all ones by default.
    """
    m, a = PRBS_TAPS[order]
    history = np.ones(m, dtype=np.uint8) if state is None else np.asarray(
        state, dtype=np.uint8)
    out = np.concatenate([history, np.zeros(count, dtype=np.uint8)])
    step = m - a
    for start in range(m, m + count, step):
        stop = min(start + step, m + count)
        out[start:stop] = out[start - m:stop - m] ^ out[start - a:stop - a]
    return out[m:], out[-m:].copy()


class PayloadSource:
    """Data bits of successive codewords in lane order (A, then B)."""

    def __init__(self, kind="random", seed=0):
        self.kind = kind
        self.rng = np.random.default_rng(seed)
        self.prbs_state = None
        if kind.startswith("prbs"):
            self.order = int(kind[4:])
            if self.order not in PRBS_TAPS:
                raise ValueError(f"unknown payload {kind}")
        elif kind not in ("random", "zeros", "ones"):
            raise ValueError(f"unknown payload {kind}")

    def take(self, count):
        """Data of count codewords, shape (count, 144)."""
        size = count * bch.K
        if self.kind == "random":
            flat = self.rng.integers(0, 2, size, dtype=np.uint8)
        elif self.kind == "zeros":
            flat = np.zeros(size, dtype=np.uint8)
        elif self.kind == "ones":
            flat = np.ones(size, dtype=np.uint8)
        else:
            flat, self.prbs_state = prbs_bits(self.order, size,
                                              self.prbs_state)
        return flat.reshape(count, bch.K)


def frame_pairs(data, coset_a, coset_b):
    """Codewords and Gray symbols of pairs, data of shape (pairs, 2, 144)."""
    data = np.asarray(data, dtype=np.uint8)
    words_a = make_codewords(data[:, 0], coset_a)
    words_b = make_codewords(data[:, 1], coset_b)
    gray = interleave(codeword_symbols(words_a), codeword_symbols(words_b))
    return words_a, words_b, gray


class TxStream:
    """Level indices of the transmitted stream, indexed by ADC symbol.

    Pairs start at ADC symbol index offset + 160 m. The symbols ahead of the
    first full pair are the tail of one more pair, so the framing never
    breaks. Every framed pair is kept in the sent lists with its start index.
    """

    def __init__(self, coset_a=None, coset_b=None, payload="random",
                 offset=0, precode_enable=False, seed=0, previous=0):
        if not 0 <= offset < PAIR_SYMS:
            raise ValueError("pair offset must be 0 to 159")
        self.coset_a = COSET_A if coset_a is None else coset_a
        self.coset_b = COSET_B if coset_b is None else coset_b
        if self.coset_a is None or self.coset_b is None:
            raise ValueError("coset patterns are not set")
        self.source = PayloadSource(payload, seed)
        self.offset = offset
        self.precode_enable = precode_enable
        self.previous = previous
        self.next_start = offset - PAIR_SYMS if offset else 0
        self.position = 0
        self.pending = np.zeros(0, dtype=np.int64)
        self.sent_start = []
        self.sent_data = []
        self.sent_words = []

    def _frame(self, pairs):
        data = self.source.take(2 * pairs).reshape(pairs, 2, bch.K)
        words_a, words_b, gray = frame_pairs(data, self.coset_a, self.coset_b)
        for i in range(pairs):
            self.sent_start.append(self.next_start + i * PAIR_SYMS)
            self.sent_data.append(data[i])
            self.sent_words.append(np.stack([words_a[i], words_b[i]]))
        self.next_start += pairs * PAIR_SYMS
        return gray.reshape(-1)

    def gray(self, count):
        """The next count Gray level indices, before precoding."""
        while len(self.pending) < count:
            need = count - len(self.pending)
            pairs = -(-need // PAIR_SYMS)
            fresh = self._frame(pairs)
            if self.position == 0 and len(self.pending) == 0 and self.offset:
                fresh = fresh[PAIR_SYMS - self.offset:]
            self.pending = np.concatenate([self.pending, fresh])
        out = self.pending[:count]
        self.pending = self.pending[count:]
        self.position += count
        return out

    def levels(self, count):
        """The next count transmitted level indices."""
        gray = self.gray(count)
        if not self.precode_enable:
            return gray
        out = precode(gray, self.previous)
        self.previous = int(out[-1])
        return out

    def sent_pairs(self):
        """Start index, data (2, 144) and codewords (2, 160) of each pair."""
        return list(zip(self.sent_start, self.sent_data, self.sent_words))


def receive_pairs(levels, offset, coset_a, coset_b, precode_enable=False,
                  previous=0):
    """Split a received level stream at a pair offset into coset-free words.

    Returns the start index of each full pair and its words, (pairs, 2, 160).
    """
    levels = np.asarray(levels, dtype=np.int64)
    gray = unprecode(levels, previous) if precode_enable else levels
    count = (len(gray) - offset) // PAIR_SYMS
    pairs = gray[offset:offset + count * PAIR_SYMS].reshape(count, PAIR_SYMS)
    symbols_a, symbols_b = deinterleave(pairs)
    words = np.stack([remove_coset(symbols_to_bits(symbols_a), coset_a),
                      remove_coset(symbols_to_bits(symbols_b), coset_b)],
                     axis=1)
    starts = offset + PAIR_SYMS * np.arange(count)
    return starts, words


def false_offset_syndromes(coset_a, coset_b, payload):
    """Syndromes of A and B at every offset 1 to 159 of a constant payload.

    The stream repeats every pair, so the candidate pair at offset o is the
    true pair rotated by o symbols. Returns an array (159, 2) of packed
    syndromes after the coset patterns are removed.
    """
    data = np.zeros((1, 2, bch.K), dtype=np.uint8)
    if payload == "ones":
        data[:] = 1
    elif payload != "zeros":
        raise ValueError("payload must be zeros or ones")
    _, _, gray = frame_pairs(data, coset_a, coset_b)
    stream = np.tile(gray[0], 2)
    out = np.zeros((PAIR_SYMS - 1, 2), dtype=np.int64)
    for offset in range(1, PAIR_SYMS):
        symbols_a, symbols_b = deinterleave(stream[offset:offset + PAIR_SYMS])
        out[offset - 1, 0] = bch.syndrome(
            remove_coset(symbols_to_bits(symbols_a), coset_a))
        out[offset - 1, 1] = bch.syndrome(
            remove_coset(symbols_to_bits(symbols_b), coset_b))
    return out
