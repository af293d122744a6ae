import numpy as np
import pytest

from dv.model import timing_corr as tc

TAPS = np.array([1, -4, 10, -29, 0, 29, -10, 4, -1])


def reference(words, decisions, errors, gain, build):
    """Corrected words from whole streams, the window taken as the 2B + 1
    blocks around each block of the block stream."""
    n = words.shape[1]
    blocks = n // tc.BLOCK
    y = words.reshape(-1)
    padded = np.concatenate([np.zeros(4, dtype=np.int64), y, np.zeros(4, dtype=np.int64)])
    derivative = np.array([int(np.dot(TAPS, padded[k:k + 9])) for k in range(len(y))])
    level = 2 * decisions.reshape(-1) - 3
    clipped = np.clip(errors.reshape(-1), -7, 7)
    level_before = np.concatenate([[-3], level[:-1]])
    clipped_before = np.concatenate([[0], clipped[:-1]])
    votes = clipped * level_before - clipped_before * level
    sums = votes.reshape(-1, tc.BLOCK).sum(axis=1)
    padded_sums = np.concatenate([np.zeros(blocks, dtype=np.int64), sums, np.zeros(blocks, dtype=np.int64)])
    window = np.array([padded_sums[b:b + 2 * blocks + 1].sum() for b in range(len(sums))])
    shift = tc.TAU_SHIFT[build]
    tau = np.clip((window + (1 << (shift - 1))) >> shift, -64, 63)
    gd = np.clip((gain * derivative + 2048) >> 12, -512, 511)
    out = np.clip(y + ((np.repeat(tau, tc.BLOCK) * gd + 128) >> 8), -128, 127)
    return out.reshape(words.shape)


def run_model(words, decisions, errors, configs, build):
    model = tc.TimingCorrModel(build)
    n = words.shape[1]
    zero = np.zeros(n, dtype=np.int64)
    outputs = []
    for t in range(len(words) + 6):
        eq = words[t] if t < len(words) else zero
        dec = decisions[t - 1] if 1 <= t <= len(words) else zero
        err = errors[t - 2] if 2 <= t < len(words) + 2 else zero
        outputs.append(model.step(eq, dec, err, configs(t)))
    return outputs


@pytest.mark.parametrize("build", ["large", "small"])
def test_correction_against_stream_form(build):
    rng = np.random.default_rng(7)
    n = 160 if build == "large" else 80
    count = 12
    words = rng.integers(-128, 128, (count, n))
    decisions = rng.integers(0, 4, (count, n))
    errors = rng.integers(-12, 13, (count, n))
    # a biased stretch saturates some block estimates
    errors[4:6] = np.abs(errors[4:6]) * np.where(decisions[4:6] >= 2, 1, -1)
    outputs = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=True, gain=200), build)
    expected = reference(words, decisions, errors, 200, build)
    # word X leaves five cycles after it entered; the last word lacks its successor
    for x in range(count - 1):
        assert np.array_equal(outputs[x + tc.LATENCY], expected[x]), f"word {x}"
    assert any(np.abs(outputs[x + tc.LATENCY] - words[x]).max() > 0 for x in range(count - 1))


def test_bypass_keeps_latency_and_enable_timing():
    rng = np.random.default_rng(8)
    words = rng.integers(-128, 128, (10, 80))
    decisions = rng.integers(0, 4, (10, 80))
    errors = rng.integers(-7, 8, (10, 80))
    # the enable of cycle t acts on the word that leaves in cycle t + 3, as the gain does
    outputs = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=t >= 8, gain=255), "small")
    expected = reference(words, decisions, errors, 255, "small")
    for x in range(9):
        leaves = x + tc.LATENCY
        want = expected[x] if leaves - 3 >= 8 else words[x]
        assert np.array_equal(outputs[leaves], want), f"word {x}"


def test_gain_timing():
    # the gain of cycle t applies to the words that entered in cycle t - 2 and later
    rng = np.random.default_rng(9)
    words = rng.integers(-128, 128, (10, 80))
    decisions = rng.integers(0, 4, (10, 80))
    errors = np.full((10, 80), 7) * np.where(decisions >= 2, 1, -1)
    outputs = run_model(words, decisions, errors, lambda t: tc.TcConfig(enable=True, gain=0 if t < 6 else 255),
                        "small")
    low = reference(words, decisions, errors, 0, "small")
    high = reference(words, decisions, errors, 255, "small")
    for x in range(9):
        want = high[x] if x + 2 >= 6 else low[x]
        assert np.array_equal(outputs[x + tc.LATENCY], want), f"word {x}"


def test_slice_error():
    model = tc.SliceErrorModel("small")
    rng = np.random.default_rng(10)
    table = rng.integers(-300, 300, (4, 4))
    eq = [rng.integers(-128, 128, 80) for _ in range(4)]
    dec = [rng.integers(0, 4, 80) for _ in range(4)]
    shown = [model.step(eq[c], dec[c], table) for c in range(4)]
    assert not shown[0].any() and not shown[1].any()
    # the error of slicer word c (for eq of cycle c - 1) is seen in cycle c + 1
    for c in (1, 2):
        previous = np.concatenate([[dec[c - 1][-1]], dec[c][:-1]])
        want = np.clip(eq[c - 1] - table[dec[c], previous], -512, 511)
        assert np.array_equal(shown[c + 1], want)


def test_registers():
    regs = tc.TcRegisters()
    assert regs.read(tc.ADDR_CFG, {}) == (0x8801, False)
    assert regs.kind(0xA04) is None
    regs.step((tc.ADDR_CFG, 0xFFFF_FFFF, 0x0000_FF00))
    assert regs.read(tc.ADDR_CFG, {}) == (0xFF01, False)
    cfg = regs.config()
    assert cfg.enable and cfg.gain == 255
