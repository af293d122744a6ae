"""Symbol error rate of the block detector against a whole-sequence detector.

Runs the numpy study behind the metric precision of avr_mlsd: a two-tap
channel, 8-bit samples, one-step Viterbi over 32-symbol blocks with the
clip and scaling under test, and a floating-point Viterbi with traceback over
the whole sequence as the reference.
"""
import argparse

import numpy as np

LEVELS = np.array([-60.0, -20.0, 20.0, 60.0])
WARMUP = 8
BLOCK = 16
LOOKAHEAD = 8


def two_tap_samples(rng, post, sigma, sequences, length):
    symbols = rng.integers(0, 4, (sequences, length + 1))
    clean = LEVELS[symbols[:, 1:]] + post * LEVELS[symbols[:, :-1]]
    noisy = np.round(clean + rng.normal(0.0, sigma, clean.shape))
    return symbols[:, 1:], np.clip(noisy, -128, 127).astype(np.int64)


def full_viterbi(samples, expect):
    count, length = samples.shape
    metric = np.zeros((count, 4))
    back = np.zeros((count, length, 4), dtype=np.int8)
    for step in range(length):
        total = metric[:, None, :] + (samples[:, step, None, None] - expect[None]) ** 2
        back[:, step] = np.argmin(total, axis=2)
        metric = np.min(total, axis=2)
    state = np.argmin(metric, axis=1)
    path = np.zeros((count, length), dtype=np.int64)
    rows = np.arange(count)
    for step in range(length - 1, -1, -1):
        path[:, step] = state
        state = back[rows, step, state]
    return path


def block_viterbi(samples, expect, clip, shift):
    count, length = samples.shape
    decided = np.full((count, length), -1)
    rows = np.arange(count)
    for start in range(WARMUP, length - BLOCK - LOOKAHEAD + 1, BLOCK):
        window = samples[:, start - WARMUP:start + BLOCK + LOOKAHEAD]
        metric = np.zeros((count, 4), dtype=np.int64)
        path = np.zeros((count, 4, 0), dtype=np.int64)
        for step in range(window.shape[1]):
            distance = np.minimum(np.abs(window[:, step, None, None] - expect[None]), clip)
            total = metric[:, None, :] + ((distance * distance) >> shift)
            previous = np.argmin(total, axis=2)
            metric = np.min(total, axis=2)
            path = np.concatenate([path[rows[:, None], previous],
                                   np.broadcast_to(np.arange(4), (count, 4))[:, :, None]], axis=2)
        best = np.argmin(metric, axis=1)
        decided[:, start:start + BLOCK] = path[rows, best][:, WARMUP:WARMUP + BLOCK]
    return decided


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--post", type=float, nargs="+", default=[0.3, 0.5, 0.7])
    parser.add_argument("--sigma", type=float, nargs="+", default=[7.0, 8.0])
    parser.add_argument("--sequences", type=int, default=400)
    parser.add_argument("--blocks", type=int, default=60)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()

    settings = [(1000, 0), (127, 2), (127, 4), (127, 5), (63, 2), (95, 4)]
    print("post sigma reference " + " ".join(f"clip{clip}/shift{shift}" for clip, shift in settings))
    for post in args.post:
        for sigma in args.sigma:
            rng = np.random.default_rng(args.seed)
            length = WARMUP + BLOCK * args.blocks + LOOKAHEAD
            symbols, samples = two_tap_samples(rng, post, sigma, args.sequences, length)
            expect = np.round(LEVELS[:, None] + post * LEVELS[None, :])
            judged = np.zeros(symbols.shape, dtype=bool)
            judged[:, WARMUP:WARMUP + BLOCK * args.blocks] = True
            reference = np.mean(full_viterbi(samples, expect)[judged] != symbols[judged])
            ratios = []
            for clip, shift in settings:
                decided = block_viterbi(samples, expect.astype(np.int64), clip, shift)
                ratios.append(np.mean(decided[judged] != symbols[judged]) / reference)
            print(f"{post} {sigma} {reference:.2e} " + " ".join(f"{ratio:.3f}" for ratio in ratios))


if __name__ == "__main__":
    main()
