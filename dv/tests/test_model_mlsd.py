import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2]))

from dv.model import mlsd  # noqa: E402
from dv.model import viterbi as vit  # noqa: E402

LEVELS = np.array([-60.0, -20.0, 20.0, 60.0])


def block_metrics(samples, expect):
    distance = np.minimum(np.abs(samples[:, None, None] - expect[None]), 39)
    return (distance * distance) >> 5


def one_step_viterbi(samples, expect):
    """Plain one-step trellis with traceback, and whether a tie lies on the decided path.

    When no compare along the traced path ties (the predecessor of every
    symbol after the first, and the final state), that path is the only one
    of least metric, so any detector with the same branch metrics must decide
    it whatever its tie rules.
    """
    branch = block_metrics(samples, expect)
    metric = np.zeros(4, dtype=np.int64)
    back = np.zeros((len(samples), 4), dtype=np.int64)
    split = np.zeros((len(samples), 4), dtype=bool)
    for step in range(len(samples)):
        total = metric[None, :] + branch[step]
        ordered = np.sort(total, axis=1)
        split[step] = ordered[:, 0] == ordered[:, 1]
        back[step] = total.argmin(axis=1)
        metric = total.min(axis=1)
    ordered = np.sort(metric)
    tied = bool(ordered[0] == ordered[1])
    path = np.zeros(len(samples), dtype=np.int64)
    state = int(metric.argmin())
    for step in range(len(samples) - 1, -1, -1):
        path[step] = state
        tied |= step > 0 and bool(split[step, state])
        state = back[step, state]
    return path, tied


def bit_gaps(samples, expect):
    """Max-log metric gap of every bit against the best path with that bit flipped."""
    branch = block_metrics(samples, expect)
    steps = len(samples)
    forward = np.zeros((steps, 4), dtype=np.int64)
    metric = np.zeros(4, dtype=np.int64)
    for step in range(steps):
        metric = (metric[None, :] + branch[step]).min(axis=1)
        forward[step] = metric
    backward = np.zeros((steps, 4), dtype=np.int64)
    metric = np.zeros(4, dtype=np.int64)
    for step in range(steps - 1, -1, -1):
        backward[step] = metric
        metric = (metric[:, None] + branch[step]).min(axis=0)
    through = forward + backward
    best = through.min(axis=1)
    decided = through.argmin(axis=1)
    gaps = np.zeros((steps, 2), dtype=np.int64)
    bits = mlsd.gray_bits(np.arange(4))
    for step in range(steps):
        for bit in range(2):
            flipped = bits[:, bit] != bits[decided[step], bit]
            gaps[step, bit] = through[step, flipped].min() - best[step]
    return decided, gaps


def noisy_block(rng, h1, sigma):
    symbols = rng.integers(0, 4, mlsd.STEPS + 1)
    clean = vit.two_tap_samples(symbols[1:], 1.0, h1, LEVELS, previous=symbols[0])
    return symbols[1:], vit.quantize(clean + sigma * rng.standard_normal(mlsd.STEPS))


@pytest.mark.parametrize("h1", [0.3, 0.5, 0.7])
def test_noise_free_words_decode_exactly(h1):
    rng = np.random.default_rng(3)
    symbols = rng.integers(0, 4, 40 * 160)
    samples = vit.quantize(vit.two_tap_samples(symbols, 1.0, h1, LEVELS, previous=0))
    decided, reliability = mlsd.decide_stream(
        samples.reshape(40, 160), mlsd.target_from_taps(1.0, h1, LEVELS), 2, 10)
    assert np.array_equal(decided.reshape(-1)[mlsd.SHIFT:], symbols[:-mlsd.SHIFT])
    assert reliability.shape == (40, 160, 2)
    assert np.all((reliability >= 0) & (reliability <= 15))


def test_decisions_match_one_step_trellis():
    rng = np.random.default_rng(7)
    compared = 0
    for trial in range(300):
        h1 = [0.3, 0.5, 0.7][trial % 3]
        _, samples = noisy_block(rng, h1, 14.0)
        expect = mlsd.target_from_taps(1.0, h1, LEVELS)
        symbol, _ = mlsd.decide_blocks(samples[None], expect[None], np.array([2]))
        path, tied = one_step_viterbi(samples, expect)
        if tied:
            continue
        compared += 1
        assert np.array_equal(symbol[0], path[8:24])
    assert compared > 100


@pytest.mark.parametrize("shift", [0, 2, 5])
def test_reliability_never_below_max_log_gap(shift):
    rng = np.random.default_rng(13 + shift)
    lowered = 0
    for trial in range(200):
        h1 = [0.3, 0.5, 0.7][trial % 3]
        _, samples = noisy_block(rng, h1, 12.0)
        expect = mlsd.target_from_taps(1.0, h1, LEVELS)
        symbol, reliability = mlsd.decide_blocks(samples[None], expect[None], np.array([shift]))
        decided, gaps = bit_gaps(samples, expect)
        if not np.array_equal(symbol[0], decided[8:24]):
            continue
        floor = np.minimum(15, (2 * gaps[8:24]) >> shift)
        assert np.all(reliability[0] >= floor)
        lowered += np.count_nonzero(reliability[0] < 15)
    assert lowered > 0


def test_all_metrics_equal():
    # every path ties, the lowest index wins and only its runner-up (index 1) lowers
    expect = np.full((4, 4), 5, dtype=np.int64)
    samples = np.full((1, mlsd.STEPS), 5, dtype=np.int64)
    symbol, reliability = mlsd.decide_blocks(samples, expect[None], np.array([0]))
    assert np.all(symbol == 0)
    assert np.all(reliability[..., 0] == 15)
    assert np.all(reliability[..., 1] == 0)


def test_cycle_model_latency_shift_and_reset():
    rng = np.random.default_rng(17)
    model = mlsd.Mlsd("small")
    expect = mlsd.target_from_taps(1.0, 0.5, LEVELS)
    symbols = rng.integers(0, 4, (60, 80))
    samples = vit.quantize(vit.two_tap_samples(symbols.reshape(-1), 1.0, 0.5, LEVELS, previous=0))
    samples = samples.reshape(60, 80)
    outputs = [model.step(samples[cycle], expect, 2) for cycle in range(60)]
    for cycle in range(mlsd.LATENCY):
        assert np.all(outputs[cycle][0] == 0) and np.all(outputs[cycle][1] == 0)
    for cycle in range(mlsd.LATENCY + 1, 60):
        entry = cycle - mlsd.LATENCY
        assert np.array_equal(outputs[cycle][0][8:], symbols[entry, :-8])
        assert np.array_equal(outputs[cycle][0][:8], symbols[entry - 1, -8:])
    shown = model.step(samples[0], expect, 2, rst_n=0)
    assert np.array_equal(shown[0][8:], symbols[60 - mlsd.LATENCY, :-8])
    after = [model.step(samples[cycle], expect, 2) for cycle in range(25)]
    assert np.all(after[mlsd.LATENCY - 1][0] == 0)
    first, _ = mlsd.decide_stream(samples[:1], expect, 2, 5)
    assert np.array_equal(after[mlsd.LATENCY][0], first[0])


def test_ratio_to_floating_point_detector():
    rng = np.random.default_rng(23)
    for h1 in [0.3, 0.5, 0.7]:
        symbols = rng.integers(0, 4, 1000 * 160)
        clean = vit.two_tap_samples(symbols, 1.0, h1, LEVELS, previous=0)
        samples = vit.quantize(clean + 7.0 * rng.standard_normal(symbols.size))
        decided, _ = mlsd.decide_stream(
            samples.reshape(1000, 160), mlsd.target_from_taps(1.0, h1, LEVELS), 2, 10)
        block = np.count_nonzero(decided.reshape(-1)[mlsd.SHIFT + 16:] != symbols[16:-mlsd.SHIFT])
        reference = vit.viterbi(samples.astype(float), vit.expected_values(1.0, h1, LEVELS))
        floating = np.count_nonzero(reference[16:-mlsd.SHIFT] != symbols[16:-mlsd.SHIFT])
        assert floating > 100
        assert block <= 1.25 * floating


def test_batch_run_matches_cycle_model():
    rng = np.random.default_rng(29)
    cycles = 120
    eq = rng.integers(-128, 128, (cycles, 80))
    expect = rng.integers(-200, 200, (cycles, 4, 4))
    shift = rng.integers(0, 16, cycles)
    rst_n = np.ones(cycles, dtype=int)
    rst_n[[40, 41, 42, 70, 95]] = 0
    model = mlsd.Mlsd("small")
    stepped = [model.step(eq[cycle], expect[cycle], shift[cycle], rst_n[cycle]) for cycle in range(cycles)]
    symbol, reliability = mlsd.run_cycles(eq, expect, shift, rst_n, 5)
    for cycle in range(cycles):
        assert np.array_equal(stepped[cycle][0], symbol[cycle])
        assert np.array_equal(stepped[cycle][1], reliability[cycle])
    assert np.any(symbol[40] != 0) and np.all(symbol[41:62] == 0) and np.any(symbol[62] != 0)
