from itertools import combinations

import numpy as np

from dv.model import bch, chase

REL_MAX = 15


def double_positions():
    return np.array(list(combinations(range(bch.N), 2)), dtype=np.int64)


def random_codewords(rng, count):
    return bch.encode(rng.integers(0, 2, (count, bch.K), dtype=np.uint8))


def flip(words, positions):
    words = np.array(words, dtype=np.uint8)
    rows = np.arange(len(words))
    for column in range(positions.shape[1]):
        words[rows, positions[:, column]] ^= 1
    return words


def completing_triples(pairs, rng):
    """For each error pair, three bits that complete a weight-5 codeword.

    Returns (count, 3) positions, or -1 in rows where no triple exists.
    The third bit is tried in a random order and the first that leaves a
    double error outside the pair is taken.
    """
    out = np.full((len(pairs), 3), -1, dtype=np.int64)
    pair_synd = bch.SYND_TERM[pairs[:, 0]] ^ bch.SYND_TERM[pairs[:, 1]]
    for row, (first, second) in enumerate(pairs):
        thirds = rng.permutation(bch.N)
        thirds = thirds[(thirds != first) & (thirds != second)]
        rest = pair_synd[row] ^ bch.SYND_TERM[thirds]
        kind = bch.TABLE_KIND[rest]
        one = bch.TABLE_FIRST[rest]
        two = bch.TABLE_SECOND[rest]
        ok = (kind == bch.DEC_TWO) & (one != first) & (one != second) \
            & (two != first) & (two != second) & (one != thirds) \
            & (two != thirds)
        hits = np.flatnonzero(ok)
        if hits.size:
            k = hits[0]
            out[row] = (thirds[k], one[k], two[k])
    return out


def double_error_set(rng, adversarial):
    """All 12,720 double errors, each on its own random codeword.

    Plain: random reliabilities. Adversarial: the error bits at 15, three
    bits that complete a weight-5 codeword with them at 0 and the rest at 1
    to 14, so pattern 7 reaches a wrong codeword at weight 0.
    """
    pairs = double_positions()
    sent = random_codewords(rng, len(pairs))
    received = flip(sent, pairs)
    if not adversarial:
        rel = rng.integers(0, REL_MAX + 1, received.shape)
        return sent, received, rel, pairs, None
    rel = rng.integers(1, REL_MAX, received.shape)
    rows = np.arange(len(pairs))
    rel[rows, pairs[:, 0]] = REL_MAX
    rel[rows, pairs[:, 1]] = REL_MAX
    triples = completing_triples(pairs, rng)
    has = triples[:, 0] >= 0
    for column in range(3):
        rel[rows[has], triples[has, column]] = 0
    return sent, received, rel, pairs, triples


def weight_five_review_case():
    """Errors at exponents 62 and 96, exponents 0, 1 and 2 least reliable."""
    sent = np.zeros(bch.N, dtype=np.uint8)
    received = sent.copy()
    rel = np.full(bch.N, 8, dtype=np.int64)
    for e in (62, 96):
        received[bch.N - 1 - e] ^= 1
        rel[bch.N - 1 - e] = REL_MAX
    for e in (0, 1, 2):
        rel[bch.N - 1 - e] = 0
    return sent, received, rel


def tie_cases(rng, count):
    """Words where two different candidates tie at the lowest weight.

    A weight-5 codeword w = {l0, l1, l2, x, m} is found, the bits l0 < l1 <
    l2 get reliability 0 and every other bit at least 1. The received word
    is c + {lj, x, y} for one of the three, so flipping lj leaves the double
    error {x, y} and gives c, while flipping the other two leaves {y, m}
    and gives c + w. With r(x) = r(m) both weigh r(x) + r(y).

    Returns sent, received, rel, the expected output codeword and the two
    tying patterns (lower first).
    """
    sent_all, received_all, rel_all, expect_all, tied = [], [], [], [], []
    while len(sent_all) < count:
        triple = np.sort(rng.choice(bch.N, 3, replace=False))
        s = bch.syndrome_of_positions(triple)
        if bch.TABLE_KIND[s] != bch.DEC_TWO:
            continue
        x, m = int(bch.TABLE_FIRST[s]), int(bch.TABLE_SECOND[s])
        if rng.integers(2):
            x, m = m, x
        if x in triple or m in triple:
            continue
        others = np.setdiff1d(np.arange(bch.N), np.concatenate([triple, [x, m]]))
        y = int(rng.choice(others))
        j = int(rng.integers(3))
        sent = random_codewords(rng, 1)[0]
        received = sent.copy()
        for p in (triple[j], x, y):
            received[p] ^= 1
        rel = rng.integers(1, REL_MAX + 1, bch.N)
        rel[triple] = 0
        rel[m] = rel[x]

        # pattern that flips only l_j, and the one that flips the other two
        single = 1 << j
        double = 7 ^ single
        weights = chase.decode_words(received, rel, True)["weights"][0]
        tie_weight = int(rel[x] + rel[y])
        if weights[0] >= 0 or weights[single] != tie_weight \
                or weights[double] != tie_weight:
            continue
        others = np.ones(len(weights), dtype=bool)
        others[[single, double]] = False
        if np.any((weights >= 0) & (weights <= tie_weight) & others):
            continue
        wrong = sent.copy()
        for p in (*triple, x, m):
            wrong[p] ^= 1
        expect = sent if single < double else wrong
        sent_all.append(sent)
        received_all.append(received)
        rel_all.append(rel)
        expect_all.append(expect)
        tied.append((min(single, double), max(single, double)))
    return (np.array(sent_all), np.array(received_all), np.array(rel_all),
            np.array(expect_all), np.array(tied))


def error_set(rng, count, errors):
    """Random codewords with a fixed number of random errors."""
    sent = random_codewords(rng, count)
    positions = np.array([rng.choice(bch.N, errors, replace=False)
                          for _ in range(count)])
    received = flip(sent, positions)
    rel = rng.integers(0, REL_MAX + 1, received.shape)
    return sent, received, rel


def binomial_error_set(rng, count, ber):
    sent = random_codewords(rng, count)
    errors = (rng.random(sent.shape) < ber).astype(np.uint8)
    rel = rng.integers(0, REL_MAX + 1, sent.shape)
    return sent, sent ^ errors, rel


def miscorrection_rate(ber):
    """Codeword miscorrection rate at a bit error rate, hard decoding.

    The binomial sum of the probability of more than t errors in n bits,
    weighted by the fraction of syndromes that decode.
    """
    n, t = bch.N, bch.T
    terms = [_binom(n, k) * ber ** k * (1 - ber) ** (n - k)
             for k in range(t + 1)]
    return (1 - sum(terms)) * bch.decodable_fraction()


def _binom(n, r):
    out = 1
    for i in range(r):
        out = out * (n - i) // (i + 1)
    return out
