import cocotb
import numpy as np

from dv import cover
from dv.model import mlsd
from dv.model import viterbi as vit
from mlsd_bench import (LEVELS, Stimulus, channel_targets, run_and_compare, two_tap_words, width)


def random_target(rng, low=mlsd.EXPECT_MIN, high=mlsd.EXPECT_MAX):
    return rng.integers(low, high + 1, (4, 4))


@cocotb.test()
async def random_samples(dut):
    rng = np.random.default_rng(101)
    fixed = Stimulus(rng.integers(-128, 128, (120, width())), random_target(rng, -200, 200), 2)
    moving = Stimulus(rng.integers(-128, 128, (120, width())), rng.integers(-300, 301, (120, 4, 4)),
                      rng.integers(0, 16, 120))
    await run_and_compare(dut, Stimulus.concat([fixed, moving]), "random samples")


@cocotb.test()
async def channel_samples(dut):
    rng = np.random.default_rng(102)
    parts = []
    for h1 in [0.3, 0.5, 0.7]:
        expect = mlsd.target_from_taps(1.0, h1, LEVELS)
        for sigma in [2.0, 6.0, 9.0, 14.0]:
            _, samples = two_tap_words(rng, h1, sigma, 30)
            parts.append(Stimulus(samples, expect, 2))
    for channel in channel_targets():
        expect = mlsd.target_from_taps(channel["h0"], channel["h1"], channel["levels"])
        _, samples = two_tap_words(rng, channel["h1"], 7.0, 30, channel["h0"], channel["levels"])
        parts.append(Stimulus(samples, expect, 3))
    await run_and_compare(dut, Stimulus.concat(parts), "channel samples")


def event_centres():
    """Input positions whose left edge is a block, input word or output word boundary, with the kind of edge."""
    count = width()
    centres = [(16 * block + 8, "block") for block in range(count // 16 - 1)]
    centres += [(count - 8, "output word"), (0, "input word")]
    return centres


@cocotb.test()
async def error_events_at_boundaries(dut):
    rng = np.random.default_rng(103)
    patterns = [[1], [1, -1], [1, -1, 1], [1, -1, 1, -1], [1, 1], [-1, 1, -1, 1]]
    cycles = 60
    parts = []
    sent_all = []
    wrong_all = []
    placed = []
    offset = 0
    for h1, bias in [(0.7, 0.15), (0.5, 0.15), (0.95, 0.1), (0.7, 0.0), (0.3, -0.1)]:
        symbols = rng.integers(0, 4, cycles * width())
        wrong = symbols.copy()
        for cycle in range(2, cycles - 2):
            for centre, kind in event_centres():
                pattern = np.array(patterns[rng.integers(len(patterns))])
                start = cycle * width() + centre - rng.integers(0, len(pattern) + 1)
                span = slice(start, start + len(pattern))
                changed = symbols[span] + pattern
                flip = (changed < 0) | (changed > 3)
                changed[flip] = symbols[span][flip] - pattern[flip]
                wrong[span] = changed
                if bias > 0:
                    straddles = start < cycle * width() + centre < start + len(pattern)
                    placed.append((offset + start, len(pattern), kind, straddles))
        sent = vit.two_tap_samples(symbols, 1.0, h1, LEVELS, previous=0)
        other = vit.two_tap_samples(wrong, 1.0, h1, LEVELS, previous=0)
        samples = vit.quantize(0.5 * (sent + other) + bias * (other - sent))
        parts.append(Stimulus(samples.reshape(cycles, width()), mlsd.target_from_taps(1.0, h1, LEVELS), 2))
        sent_all.append(symbols)
        wrong_all.append(wrong)
        offset += cycles * width()
    stimulus = Stimulus.concat(parts)
    seen, _, _ = await run_and_compare(dut, stimulus, "error events at boundaries")

    # most placed events are decided, and decided events straddle every kind of edge
    decided = seen.reshape(-1)[mlsd.LATENCY * width() + mlsd.SHIFT:]
    sent_all = np.concatenate(sent_all)
    wrong_all = np.concatenate(wrong_all)
    assert np.any(decided != sent_all[:decided.size])
    placed = [event for event in placed if event[0] + event[1] < decided.size]
    shown = [np.array_equal(decided[start:start + length], wrong_all[start:start + length])
             for start, length, _, _ in placed]
    assert len(shown) > 100
    assert np.mean(shown) > 0.5, f"only {np.mean(shown):.2f} of the placed events were decided"
    for edge in ["block", "input word", "output word"]:
        across = [hit for hit, (_, _, kind, straddles) in zip(shown, placed) if kind == edge and straddles]
        dut._log.info(f"{edge} edges: {sum(across)} of {len(across)} straddling events decided as placed")
        if sum(across):
            cover.hit("tb_event_across_" + edge.replace(" ", "_"))
        assert sum(across) >= 20, f"only {sum(across)} decided error events straddle a {edge} edge"


@cocotb.test()
async def tie_cases(dut):
    rng = np.random.default_rng(104)
    parts = []

    # samples exactly between expected values
    expect = mlsd.target_from_taps(1.0, 0.5, LEVELS)
    values = np.unique(expect)
    middles = (values[:-1] + values[1:]) // 2
    parts.append(Stimulus(rng.choice(middles, (40, width())), expect, 0))
    parts.append(Stimulus(rng.choice(np.concatenate([middles, values]), (40, width())), expect, 1))

    # identical expected values
    no_post = mlsd.target_from_taps(1.0, 0.0, LEVELS)
    _, samples = two_tap_words(rng, 0.0, 5.0, 30)
    parts.append(Stimulus(samples, no_post, 2))
    no_main = mlsd.target_from_taps(0.0, 1.0, LEVELS)
    parts.append(Stimulus(rng.integers(-70, 71, (30, width())), no_main, 2))
    flat = np.full((4, 4), 7)
    parts.append(Stimulus(rng.integers(0, 15, (30, width())), flat, 0))
    parts.append(Stimulus(np.full((10, width()), 7), flat, 3))

    # small alphabets, so path metrics meet often
    parts.append(Stimulus(rng.integers(-2, 3, (60, width())), rng.integers(-2, 3, (60, 4, 4)),
                          rng.integers(0, 3, 60)))
    parts.append(Stimulus(rng.choice([-4, 4], (40, width())), rng.choice([-4, 0, 4], (4, 4)), 0))
    await run_and_compare(dut, Stimulus.concat(parts), "tie cases")


@cocotb.test()
async def saturated_inputs(dut):
    rng = np.random.default_rng(105)
    parts = []
    parts.append(Stimulus(rng.choice([-128, 127], (40, width())), mlsd.target_from_taps(1.0, 0.7, LEVELS), 2))
    parts.append(Stimulus(rng.choice([-128, 127], (40, width())), rng.choice([-512, 511], (40, 4, 4)),
                          rng.integers(0, 16, 40)))
    extreme = np.array([[-512, 511, -512, 511], [511, -512, 511, -512], [0, 0, -512, 511], [511, 511, 511, -512]])
    parts.append(Stimulus(rng.integers(-128, 128, (40, width())), extreme, 0))
    _, loud = two_tap_words(rng, 0.7, 4.0, 30, 1.6)
    parts.append(Stimulus(loud, mlsd.target_from_taps(1.6, 1.12, LEVELS), 2))
    parts.append(Stimulus(np.full((10, width()), -128), extreme, 15))
    await run_and_compare(dut, Stimulus.concat(parts), "saturated inputs")


@cocotb.test()
async def target_changes_under_traffic(dut):
    rng = np.random.default_rng(106)
    cycles = 240
    _, samples = two_tap_words(rng, 0.5, 6.0, cycles)
    targets = [mlsd.target_from_taps(1.0, a, LEVELS) for a in [0.3, 0.5, 0.7]]
    expect = np.empty((cycles, 4, 4), dtype=np.int64)
    shift = np.empty(cycles, dtype=np.int64)
    cycle = 0
    for hold in [1, 1, 2, 1, 3, 5, 1, 17, 2, 1, 40] * 8:
        expect[cycle:cycle + hold] = targets[rng.integers(3)]
        shift[cycle:cycle + hold] = rng.integers(0, 16)
        cycle += hold
        if cycle >= cycles:
            break
    expect[cycle:] = targets[1]
    shift[cycle:] = 2
    await run_and_compare(dut, Stimulus(samples, expect, shift), "target changes under traffic")


@cocotb.test()
async def reset_in_mid_traffic(dut):
    rng = np.random.default_rng(107)
    cycles = 200
    _, samples = two_tap_words(rng, 0.7, 6.0, cycles)
    rst_n = np.ones(cycles, dtype=np.int64)
    rst_n[45] = 0
    rst_n[70:73] = 0
    rst_n[80] = 0
    rst_n[150:152] = 0
    stimulus = Stimulus(samples, mlsd.target_from_taps(1.0, 0.7, LEVELS), 2, rst_n)
    seen, _, _ = await run_and_compare(dut, stimulus, "reset in mid traffic")
    assert np.all(seen[46:46 + mlsd.LATENCY] == 0)
    assert np.any(seen[152 + mlsd.LATENCY] != 0)
