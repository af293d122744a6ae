import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2]))

from dv.model import demap  # noqa: E402

GRAY = {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}


def run(model, symbols, reliabilities, enable, offset):
    """Feed words one per cycle and return bits_o aligned to the input words."""
    outputs = [model.step(symbols[c], reliabilities[c], enable[c], offset[c]) for c in range(len(symbols))]
    outputs.append(model.step(symbols[0], reliabilities[0], enable[-1], offset[-1]))
    return np.array([o[0] for o in outputs[1:]]), np.array([o[1] for o in outputs[1:]])


def stream_of_words(values, width):
    return values.reshape(-1, width)


@pytest.mark.parametrize("build", ["large", "small"])
def test_gray_decoding(build):
    rng = np.random.default_rng(1)
    model = demap.Demap(build)
    width = model.width
    bits = rng.integers(0, 2, (50 * width, 2))
    symbols = np.array([GRAY[tuple(pair)] for pair in bits])
    reliabilities = rng.integers(0, 16, (50 * width, 2))
    out_bits, out_rel = run(model, stream_of_words(symbols, width), reliabilities.reshape(50, width, 2),
                            np.zeros(50, dtype=int), np.zeros(50, dtype=int))
    assert np.array_equal(out_bits.reshape(-1, 2), bits)
    assert np.array_equal(out_rel.reshape(-1, 2), reliabilities)


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("offset", [0, 5, 67, 148, 159])
def test_precoding_inverse(build, offset):
    rng = np.random.default_rng(offset)
    model = demap.Demap(build)
    width = model.width
    words = 60
    bits = rng.integers(0, 2, (words * width, 2))
    gray_index = np.array([GRAY[tuple(pair)] for pair in bits])
    sent = demap.precode(gray_index, previous=0)
    reliabilities = rng.integers(0, 16, (words * width, 2))
    out_bits, out_rel = run(model, stream_of_words(sent, width), reliabilities.reshape(words, width, 2),
                            np.ones(words, dtype=int), np.full(words, offset))
    out_bits = out_bits.reshape(-1, 2)
    out_rel = out_rel.reshape(-1, 2)

    # stream position n is ADC symbol n - 12 - 23 N, the first boundary switches the mode on
    adc = np.arange(words * width) - demap.STREAM_SHIFT - demap.DETECTOR_DELAY * width
    first = int(np.nonzero(adc % demap.PAIR_SYMS == offset)[0][0])
    assert np.array_equal(out_bits[:first], np.array([[g >> 1, (g >> 1) ^ (g & 1)] for g in sent[:first]]).reshape(-1, 2))
    assert np.array_equal(out_bits[first:], bits[first:])
    symbol_rel = reliabilities.min(axis=1)
    before_rel = np.concatenate([[0], symbol_rel[:-1]])
    joint = np.minimum(symbol_rel, before_rel)[first:]
    assert np.array_equal(out_rel[first:], np.stack([joint, joint], axis=1))


@pytest.mark.parametrize("build", ["large", "small"])
def test_mode_switches_only_at_pair_boundaries(build):
    rng = np.random.default_rng(9)
    model = demap.Demap(build)
    width = model.width
    words = 80
    offset = 37
    gray_index = rng.integers(0, 4, words * width)
    sent = demap.precode(gray_index, previous=0)
    enable = np.zeros(words, dtype=int)
    enable[10:30] = 1
    enable[31] = 1
    enable[45:] = 1
    out_bits, _ = run(model, stream_of_words(sent, width), np.full((words, width, 2), 9),
                      enable, np.full(words, offset))
    out_bits = out_bits.reshape(-1, 2)
    plain = demap.gray_decode(sent)
    inverse = demap.gray_decode(gray_index)
    adc = np.arange(words * width) - demap.STREAM_SHIFT - demap.DETECTOR_DELAY * width
    starts = list(np.nonzero(adc % demap.PAIR_SYMS == offset)[0])
    modes = []
    for left, right in zip([0] + starts, starts + [words * width]):
        if right <= left:
            continue
        on = np.array_equal(out_bits[left:right], inverse[left:right])
        off = np.array_equal(out_bits[left:right], plain[left:right])
        assert on or off, f"pair at {left} is decoded in two modes"
        modes.append((left, on))

    # the mode of a pair is the request of the cycle in which its first symbol is on det_i
    for left, on in modes[1:]:
        assert on == bool(enable[left // width])


def test_reference_precoder_round_trip():
    rng = np.random.default_rng(4)
    gray_index = rng.integers(0, 4, 1000)
    sent = demap.precode(gray_index, previous=2)
    before = np.concatenate([[2], sent[:-1]])
    assert np.array_equal((sent + before) % 4, gray_index)
    assert np.array_equal(demap.gray_map(demap.gray_decode(np.arange(4))), np.arange(4))


def test_latency_and_reset():
    model = demap.Demap("small")
    symbols = np.full(80, 2)
    first = model.step(symbols, np.full((80, 2), 5), 0, 0)
    second = model.step(symbols, np.full((80, 2), 5), 0, 0)
    assert np.all(first[0] == 0) and np.all(first[1] == 0)
    assert np.all(second[0] == [1, 1]) and np.all(second[1] == 5)
    model.step(symbols, np.full((80, 2), 5), 0, 0, rst_n=0)
    cleared = model.step(symbols, np.full((80, 2), 5), 0, 0)
    assert np.all(cleared[0] == 0) and np.all(cleared[1] == 0)
