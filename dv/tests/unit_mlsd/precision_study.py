"""Symbol error rate of the block detector against a whole-sequence detector.

Runs the numpy study behind the metric arithmetic of avr_mlsd. Each target is
a two-tap channel with levels -60, -20, 20, 60, unit main cursor and the given
post-cursor. The noise is set where the floating-point detector of
dv/model/viterbi.py reaches a symbol error rate of 1e-3 on 8-bit samples, as
in the target 4 test of the detector testbench. A fresh record at that noise
then goes to the floating-point detector (exact expected values) and to a
one-step Viterbi over the 32-step blocks of avr_mlsd (rounded expected
values) with the metric arithmetic under test.
"""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3]))
from dv.model import viterbi as vit  # noqa: E402

LEVELS = np.array([-60.0, -20.0, 20.0, 60.0])
WARMUP = 8
BLOCK = 16
LOOKAHEAD = 8
STEPS = WARMUP + BLOCK + LOOKAHEAD


class Arithmetic:
    """Branch metric of one candidate arithmetic.

    The distance is clipped at clip and squared, fraction_bits are dropped,
    and with common set the smallest metric of the step is taken from all
    sixteen before the result is clipped at ceiling.
    """

    def __init__(self, name, clip, fraction_bits, common=False, ceiling=None):
        self.name = name
        self.clip = clip
        self.fraction_bits = fraction_bits
        self.common = common
        self.ceiling = ceiling

    def branch(self, samples, expect):
        distance = np.minimum(np.abs(samples[..., None, None] - expect), self.clip)
        metric = (distance * distance) >> self.fraction_bits
        if self.common:
            metric = metric - metric.min(axis=(-2, -1), keepdims=True)
        if self.ceiling is not None:
            metric = np.minimum(metric, self.ceiling)
        return metric


CANDIDATES = [
    Arithmetic("unclipped, exact", 1 << 12, 0),
    Arithmetic("first build, clip 127, drop 4", 127, 4),
    Arithmetic("clip 63, drop 4", 63, 4),
    Arithmetic("clip 39, drop 4", 39, 4),
    Arithmetic("clip 39, drop 5 (avr_mlsd)", 39, 5),
    Arithmetic("clip 39, drop 6", 39, 6),
    Arithmetic("clip 31, drop 4", 31, 4),
    Arithmetic("clip 27, drop 4", 27, 4),
    Arithmetic("clip 63, drop 4, common, ceiling 63", 63, 4, True, 63),
    Arithmetic("clip 63, drop 4, common, ceiling 31", 63, 4, True, 31),
]


def block_decisions(samples, expect, arithmetic, chunk=20000):
    """Decisions of the block detector on one record, -1 where no block decides."""
    length = samples.size
    starts = np.arange(WARMUP, length - BLOCK - LOOKAHEAD + 1, BLOCK)
    decided = np.full(length, -1, dtype=np.int64)
    for first in range(0, starts.size, chunk):
        block_starts = starts[first:first + chunk]
        windows = samples[block_starts[:, None] - WARMUP + np.arange(STEPS)[None, :]]
        count = windows.shape[0]
        rows = np.arange(count)[:, None]
        metric = np.zeros((count, 4), dtype=np.int64)
        path = np.zeros((count, 4, STEPS), dtype=np.int8)
        for step in range(STEPS):
            branch = arithmetic.branch(windows[:, step], expect)
            total = metric[:, None, :] + branch
            previous = np.argmin(total, axis=2)
            metric = np.take_along_axis(total, previous[:, :, None], axis=2)[:, :, 0]
            path = path[rows, previous]
            path[:, :, step] = np.arange(4)[None, :]
        best = np.argmin(metric, axis=1)
        kept = path[np.arange(count), best][:, WARMUP:WARMUP + BLOCK]
        positions = block_starts[:, None] + np.arange(BLOCK)[None, :]
        decided[positions.reshape(-1)] = kept.reshape(-1)
    return decided


def study(post, symbols_per_target, search, batches, seed):
    snr = vit.snr_for_ser(1.0, post, 1e-3, search, seed=seed, levels=LEVELS, quantized=True)
    sigma = float(vit.sigma_for_snr(1.0, snr, LEVELS))
    rng = np.random.default_rng(seed + 1)
    symbols = rng.integers(0, 4, symbols_per_target)
    clean = vit.two_tap_samples(symbols, 1.0, post, LEVELS, previous=rng.integers(0, 4))
    samples = vit.quantize(clean + sigma * rng.standard_normal(symbols.size))
    exact = vit.expected_values(1.0, post, LEVELS)
    rounded = (np.sign(exact) * np.floor(np.abs(exact) + 0.5)).astype(np.int64)

    reference = vit.viterbi(samples.astype(float), exact)
    judged = np.zeros(symbols.size, dtype=bool)
    judged[WARMUP:symbols.size - BLOCK - LOOKAHEAD] = True
    reference_wrong = (reference != symbols) & judged
    rows = []
    for arithmetic in CANDIDATES:
        decided = block_decisions(samples, rounded, arithmetic)
        assert np.all(decided[judged] >= 0)
        wrong = (decided != symbols) & judged
        ratio, low, high = vit.ratio_interval(
            [part.sum() for part in np.array_split(wrong, batches)],
            [part.sum() for part in np.array_split(reference_wrong, batches)])
        rows.append((arithmetic.name, wrong.mean(), ratio, low, high))
    return snr, reference_wrong.mean(), rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--post", type=float, nargs="+", default=[0.3, 0.5, 0.7, 0.75])
    parser.add_argument("--symbols", type=int, default=2_000_000)
    parser.add_argument("--search", type=int, default=400_000)
    parser.add_argument("--batches", type=int, default=100)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    for index, post in enumerate(args.post):
        snr, reference, rows = study(post, args.symbols, args.search, args.batches, args.seed + 10 * index)
        print(f"post-cursor {post}, SNR {snr:.2f} dB, floating-point SER {reference:.3e}")
        for name, rate, ratio, low, high in rows:
            print(f"  {name:40s} SER {rate:.3e}  ratio {ratio:.3f} ({low:.3f} to {high:.3f})")
        sys.stdout.flush()


if __name__ == "__main__":
    main()
