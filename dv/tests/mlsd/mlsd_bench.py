import json
import os
from pathlib import Path

import numpy as np
import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, with_timeout

from dv.model import frontend as fe
from dv.model import mlsd
from dv.model import viterbi as vit
from dv.model.channel import ADC_MAX, ADC_MIN, Pulse

ROOT = Path(__file__).resolve().parents[3]
CASES = ROOT / "dv" / "tests" / "cases"
PERIOD_NS = 4
LEVELS = np.array([-60.0, -20.0, 20.0, 60.0])
SAMPLE_BITS = 8
EXPECT_BITS = 10
SYMBOL_BITS = 10


def build_name():
    return os.environ.get("AVR_BUILD", "large")


def width():
    return mlsd.BUILDS[build_name()]


def block_count():
    return width() // mlsd.BLOCK_SYMS


def pack_samples(word):
    return int.from_bytes((np.asarray(word, dtype=np.int64) & 0xFF).astype(np.uint8).tobytes(), "little")


def pack_target(expect):
    value = 0
    for current in range(4):
        for previous in range(4):
            field = int(expect[current][previous]) & ((1 << EXPECT_BITS) - 1)
            value |= field << ((current * 4 + previous) * EXPECT_BITS)
    return value


def unpack_det(values, count):
    """det_o integers to symbols (T, N) and reliabilities (T, N, 2), msb first."""
    raw = b"".join(value.to_bytes(count * SYMBOL_BITS // 8, "little") for value in values)
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little")
    bits = bits.reshape(len(values), count, SYMBOL_BITS).astype(np.int64)
    weights = 1 << np.arange(4)
    rel_lsb = bits[:, :, 0:4] @ weights
    rel_msb = bits[:, :, 4:8] @ weights
    symbol = bits[:, :, 8] + 2 * bits[:, :, 9]
    return symbol, np.stack([rel_msb, rel_lsb], axis=-1)


class Stimulus:
    """Port values per cycle: eq (T, N), expect (T, 4, 4), shift (T,), rst_n (T,)."""

    def __init__(self, eq, expect, shift, rst_n=None):
        self.eq = np.asarray(eq, dtype=np.int64)
        cycles = self.eq.shape[0]
        self.expect = np.broadcast_to(np.asarray(expect, dtype=np.int64), (cycles, 4, 4)).copy()
        self.shift = np.broadcast_to(np.asarray(shift, dtype=np.int64), (cycles,)).copy()
        self.rst_n = np.ones(cycles, dtype=np.int64) if rst_n is None else np.asarray(rst_n, dtype=np.int64)
        assert self.eq.min() >= mlsd.SAMPLE_MIN and self.eq.max() <= mlsd.SAMPLE_MAX
        assert self.expect.min() >= mlsd.EXPECT_MIN and self.expect.max() <= mlsd.EXPECT_MAX

    def __len__(self):
        return self.eq.shape[0]

    @staticmethod
    def concat(parts):
        return Stimulus(np.concatenate([p.eq for p in parts]), np.concatenate([p.expect for p in parts]),
                        np.concatenate([p.shift for p in parts]), np.concatenate([p.rst_n for p in parts]))


async def reset_dut(dut, cycles=3):
    dut.rst_ni.value = 0
    dut.eq_i.value = 0
    dut.target_i.value = 0
    dut.rel_shift_i.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)


async def drive(dut, stimulus):
    """Drive one cycle of stimulus per falling edge and record det_o of every cycle.

    det_o is read at the falling edge before the new inputs go on, so entry t
    of the record is the output of the cycle whose inputs are stimulus t.
    """
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_NS, unit="ns").start())
    await reset_dut(dut)
    packed_eq = [pack_samples(word) for word in stimulus.eq]
    packed_target = {}
    seen = []
    for cycle in range(len(stimulus)):
        await FallingEdge(dut.clk_i)
        seen.append(dut.det_o.value.to_unsigned())
        key = stimulus.expect[cycle].tobytes()
        if key not in packed_target:
            packed_target[key] = pack_target(stimulus.expect[cycle])
        dut.eq_i.value = packed_eq[cycle]
        dut.target_i.value = packed_target[key]
        dut.rel_shift_i.value = int(stimulus.shift[cycle])
        dut.rst_ni.value = int(stimulus.rst_n[cycle])
    return unpack_det(seen, stimulus.eq.shape[1])


async def run_and_compare(dut, stimulus, name):
    """Drive, then compare every recorded det_o word with the cycle model."""
    cycles = len(stimulus)
    watchdog = (cycles + 40) * PERIOD_NS
    seen_symbol, seen_rel = await with_timeout(drive(dut, stimulus), watchdog, "ns")
    want_symbol, want_rel = mlsd.run_cycles(
        stimulus.eq, stimulus.expect, stimulus.shift, stimulus.rst_n, block_count())
    bad = np.nonzero((seen_symbol != want_symbol).any(axis=1) | (seen_rel != want_rel).any(axis=(1, 2)))[0]
    if bad.size:
        cycle = int(bad[0])
        where = np.nonzero((seen_symbol[cycle] != want_symbol[cycle]) | (seen_rel[cycle] != want_rel[cycle]).any(axis=1))[0]
        shown = ", ".join(
            f"pos {p}: sym {want_symbol[cycle, p]}/{seen_symbol[cycle, p]} "
            f"rel {tuple(want_rel[cycle, p])}/{tuple(seen_rel[cycle, p])}" for p in where[:6])
        dut._log.error(f"{name}: {bad.size} of {cycles} words differ, first in cycle {cycle} "
                       f"({where.size} positions; model/rtl) {shown}")
    save_mismatch(name, bad.size, cycles)
    assert bad.size == 0, f"{name}: {bad.size} words differ from the model"
    return seen_symbol, seen_rel, want_symbol


def save_mismatch(name, count, cycles):
    folder = Path(os.environ.get("AVR_RESULTS", "."))
    with open(folder / "compare.log", "a") as handle:
        handle.write(f"{build_name()} {name} cycles={cycles} differing_words={count}\n")


def two_tap_words(rng, h1, sigma, cycles, h0=1.0, levels=LEVELS):
    symbols = rng.integers(0, 4, cycles * width())
    clean = vit.two_tap_samples(symbols, h0, h1, levels, previous=rng.integers(0, 4))
    samples = vit.quantize(clean + sigma * rng.standard_normal(symbols.size))
    return symbols.reshape(cycles, width()), samples.reshape(cycles, width())


def channel_targets():
    """The three committed channel models with their equalizer and target, then plain 0.3, 0.5 and 0.7 targets."""
    found = []
    for name in ["channel_post03.json", "channel_post05.json", "channel_post07.json"]:
        model = json.loads((CASES / name).read_text())
        setting = model["builds"][build_name()]
        cursors = Pulse(table=np.asarray(model["pulse"]), pre=model["pre"], post=model["post"]).cursors(0.0)
        found.append({
            "name": name.split(".")[0],
            "post_cursor": model["post_cursor"],
            "h0": setting["det_h0"] / 64.0,
            "h1": setting["det_h1"] / 64.0,
            "levels": np.array(setting["det_levels"], dtype=float),
            "cursors": model["amplitude"] * cursors,
            "pre": model["pre"],
            "ffe": np.array(setting["ffe"], dtype=np.int64),
        })
    found += [{"name": f"two_tap_0{round(10 * a)}", "post_cursor": a, "h0": 1.0, "h1": a, "levels": LEVELS}
              for a in [0.3, 0.5, 0.7]]
    return found


def noise_reference(channel):
    """Main cursor times the levels where the noise is added (ADC input, or detector input for a plain target)."""
    if "cursors" in channel:
        return channel["cursors"][channel["pre"]], vit.LEVELS
    return channel["h0"], channel["levels"]


def channel_record(channel, symbols, noise, first=0):
    """Equalized 8-bit samples of a symbol record.

    A plain target adds noise to the two-tap samples. A channel model adds it
    to the pulse response at the ADC input, then rounds and saturates to the
    7-bit ADC, doubles as the capture trim does at unity gain, and runs the
    FFE of the case with its rounding and saturation. first is a level index
    sent before the record.
    """
    if "cursors" not in channel:
        clean = vit.two_tap_samples(symbols, channel["h0"], channel["h1"], channel["levels"], previous=first)
        return vit.quantize(clean + noise)
    cursors, pre, coef = channel["cursors"], channel["pre"], channel["ffe"]
    levels = vit.LEVELS[symbols]
    analog = np.convolve(levels, cursors)[pre:pre + symbols.size]
    adc = vit.quantize(analog + noise, ADC_MIN, ADC_MAX)
    trimmed = fe.trim_samples(adc, 0, fe.GAIN_ONE)
    total = np.convolve(trimmed, coef)[fe.PRE_TAPS:fe.PRE_TAPS + symbols.size]
    return fe.saturate((total + 32) >> 6, mlsd.SAMPLE_MIN, mlsd.SAMPLE_MAX)
