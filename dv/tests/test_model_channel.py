import json

import numpy as np
import pytest

from dv.model import gen_channels
from dv.model.channel import PHASES, Channel, ChannelConfig, Pulse, pack_word, unpack_word


def impulse_pulse(pre=2, post=3):
    # a triangle of one UI half-width around the main cursor
    x = np.arange((pre + post + 1) * PHASES + 1) / PHASES - pre
    return Pulse(table=np.maximum(0.0, 1.0 - np.abs(x)), pre=pre, post=post)


def make_channel(n=16, sub_adcs=4, **kwargs):
    cfg = ChannelConfig(pulse=impulse_pulse(), amplitude=10.0, **kwargs)
    return Channel(cfg, n, sub_adcs)


def test_reference_phase_gives_symbols():
    ch = make_channel()
    word = ch.word(0)
    sent = ch.transmitted(0, 16)
    assert np.array_equal(word, (10 * np.array([-3, -1, 1, 3])[sent]).astype(int))


def test_code_moves_sampling_later():
    ch = make_channel()
    ch.word(0)
    ch.word(1)
    times = ch.last_times.copy()
    assert times[0] == pytest.approx(16 + 1 / PHASES)
    ch.word(0)
    assert ch.last_times[0] == pytest.approx(32)


def test_half_ui_mixes_neighbours():
    ch = make_channel(initial_phase_ui=0.5)
    word = ch.word(0)
    sent = np.array([-3, -1, 1, 3])[ch.transmitted(0, 17)]
    expect = np.rint(10 * 0.5 * (sent[:-1] + sent[1:])).astype(int)
    assert np.array_equal(word, expect)


def test_unwrap_keeps_every_symbol_through_wraps():
    # a code that follows a fast receiver exactly wraps several times
    n = 16
    ppm = 900.0
    ch = make_channel(n=n, ppm=ppm)
    code = 0
    drift = 0.0
    slips = set()
    wraps = 0
    for cycle in range(2000):
        ch.word(code)
        slips.add(ch.slip())
        drift += ppm * 1e-6 * n * PHASES
        if drift >= 1.0:
            drift -= 1.0
            code = (code + 1) % PHASES
            wraps += code == 0
    assert wraps >= 1
    assert slips == {0}
    assert ch.slew_violations == 0


def test_without_tracking_a_fast_receiver_slips():
    ch = make_channel(ppm=1000.0)
    for _ in range(4000):
        ch.word(0)
    assert ch.slip() < 0


def test_slew_violation_counted():
    ch = make_channel()
    ch.word(0)
    ch.word(2)
    assert ch.slew_violations == 1


def test_sub_adc_mismatch_and_saturation():
    ch = make_channel(sub_adc_offset=np.array([0.0, 2.0, 0.0, -2.0]),
                      sub_adc_gain=np.array([1.0, 1.0, 3.0, 1.0]))
    word = ch.word(0)
    ideal = 10 * np.array([-3, -1, 1, 3])[ch.transmitted(0, 16)]
    expect = ideal * np.tile([1.0, 1.0, 3.0, 1.0], 4) + np.tile([0.0, 2.0, 0.0, -2.0], 4)
    assert np.array_equal(word, np.clip(expect, -64, 63).astype(int))


def test_jitter_amplitude():
    ch = make_channel(sj_amplitude_ui=0.2, sj_frequency=1 / 200)
    deviation = []
    for cycle in range(50):
        ch.word(0)
        deviation.append(ch.last_times - (cycle * 16 + np.arange(16)))
    deviation = np.concatenate(deviation)
    assert deviation.max() == pytest.approx(0.1, abs=1e-3)
    assert deviation.min() == pytest.approx(-0.1, abs=1e-3)


def test_noise_rms():
    ch = make_channel(n=160, noise_rms=2.0, seed=5)
    errors = []
    for _ in range(100):
        word = ch.word(0)
        ideal = 10 * np.array([-3, -1, 1, 3])[ch.transmitted((ch.cycle - 1) * 160, 160)]
        errors.append(word - ideal)
    rms = np.std(np.concatenate(errors))
    assert rms == pytest.approx(np.sqrt(4.0 + 1 / 12), rel=0.05)


def test_pack_roundtrip():
    samples = np.array([-64, -1, 0, 63, 5])
    value = pack_word(samples)
    assert np.array_equal(unpack_word(value, 5, width=7), samples)


@pytest.mark.parametrize("ratio", gen_channels.POST_CURSORS)
def test_generated_channels(ratio):
    case = gen_channels.load_case(ratio)
    pulse = gen_channels.pulse_of(case)
    cursors = pulse.cursors(0.0)
    assert cursors[pulse.pre + 1] / cursors[pulse.pre] == pytest.approx(ratio, abs=0.01)
    assert np.argmax(pulse.table) == pulse.pre * PHASES
    for build, taps in gen_channels.TAP_COUNTS.items():
        setting = case["builds"][build]
        assert len(setting["ffe"]) == taps
        assert all(-128 <= c <= 127 for c in setting["ffe"])
        # the quantized equalizer reaches its two-tap target within the residual
        sampled = 2 * case["amplitude"] * cursors
        response = np.convolve(sampled, np.array(setting["ffe"]) / 64)
        main = pulse.pre + 4
        levels = np.array(setting["det_levels"])
        unit = (levels[3] - levels[0]) / 6
        assert response[main] == pytest.approx(unit, rel=0.05)
        assert 64 * response[main + 1] / response[main] == pytest.approx(setting["det_h1"], abs=0.6)
        assert setting["residual_isi"] < 0.1


# The generator's floating-point fields differ in the last digits between
# processors and maths libraries, so they are compared to this relative
# tolerance. Integer fields (taps, H1, levels) must match exactly.
FLOAT_RELATIVE = 1e-9


def assert_same_case(fresh, stored, where="builds"):
    if isinstance(stored, dict):
        assert isinstance(fresh, dict) and sorted(fresh) == sorted(stored), where
        for key in stored:
            assert_same_case(fresh[key], stored[key], f"{where}.{key}")
    elif isinstance(stored, list):
        assert isinstance(fresh, list) and len(fresh) == len(stored), where
        for index, (new, old) in enumerate(zip(fresh, stored)):
            assert_same_case(new, old, f"{where}[{index}]")
    elif isinstance(stored, float):
        assert isinstance(fresh, float), where
        assert fresh == pytest.approx(stored, rel=FLOAT_RELATIVE, abs=0.0), where
    else:
        assert type(fresh) is type(stored) and fresh == stored, where


def test_generated_files_are_current():
    for ratio in gen_channels.POST_CURSORS:
        fresh = gen_channels.channel_case(ratio)
        stored = gen_channels.load_case(ratio)
        assert_same_case(fresh["builds"], stored["builds"])
        assert np.allclose(fresh["pulse"], stored["pulse"], atol=1e-8)


def test_case_comparison_tolerates_float_digits_only():
    stored = gen_channels.load_case(0.5)["builds"]
    nudged = json.loads(json.dumps(stored))
    nudged["small"]["residual_isi"] *= 1 + 1e-14
    assert_same_case(nudged, stored)
    for field, value in (("residual_isi", stored["small"]["residual_isi"] * (1 + 1e-6)),
                         ("det_h1", stored["small"]["det_h1"] + 1),
                         ("det_h1", float(stored["small"]["det_h1"]))):
        changed = json.loads(json.dumps(stored))
        changed["small"][field] = value
        with pytest.raises(AssertionError):
            assert_same_case(changed, stored)
    changed = json.loads(json.dumps(stored))
    changed["large"]["ffe"][4] += 1
    with pytest.raises(AssertionError):
        assert_same_case(changed, stored)


def test_ppm_change_is_continuous():
    ch = make_channel(ppm=500.0)
    for _ in range(10):
        ch.word(0)
    before = ch.last_times[-1]
    ch.set_ppm(-500.0)
    ch.word(0)
    assert ch.last_times[0] - before == pytest.approx(1 - 500e-6)
    assert ch.last_times[1] - ch.last_times[0] == pytest.approx(1 + 500e-6)
