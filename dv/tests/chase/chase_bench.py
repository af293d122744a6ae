import os
import sys
from pathlib import Path

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer, with_timeout

ROOT = Path(__file__).resolve().parents[3]
sys.path[:0] = [str(ROOT), str(Path(__file__).resolve().parent)]

from dv.model import bch, chase  # noqa: E402

PERIOD_PS = 3012
DRAIN = chase.LATENCY + 2
SEED = int(os.environ.get("AVR_SEED", "20260104"))

# codeword_t and dec_result_t, first field at the top
CW_WIDTH = 1 + 2 + 1 + bch.N + 4 * bch.N
RESULT_WIDTH = 1 + 2 + bch.K + 3 + 3
HEX = np.array(list("0123456789abcdef"))


def nibbles_to_int(values):
    """Integers from rows of 4-bit values, element 0 least significant."""
    values = np.asarray(values, dtype=np.int64)
    chars = HEX[values[:, ::-1]]
    return [int("".join(row), 16) for row in chars]


def bits_to_int(bits):
    bits = np.asarray(bits, dtype=np.int64)
    groups = bits.reshape(bits.shape[0], -1, 4)
    return nibbles_to_int((groups * (1 << np.arange(4))).sum(axis=2))


def pack_codewords(valid, epoch, chase_enable, bits, rel):
    bit_ints = bits_to_int(bits)
    rel_ints = nibbles_to_int(rel)
    out = []
    for i in range(len(bit_ints)):
        out.append((int(valid[i]) << (CW_WIDTH - 1))
                   | (int(epoch[i]) << (CW_WIDTH - 3))
                   | (int(chase_enable[i]) << (CW_WIDTH - 4))
                   | (bit_ints[i] << (4 * bch.N)) | rel_ints[i])
    return out


def unpack_result(value):
    return {
        "valid": value >> (RESULT_WIDTH - 1) & 1,
        "epoch": value >> (RESULT_WIDTH - 3) & 3,
        "data": value >> 6 & ((1 << bch.K) - 1),
        "syndrome_zero": value >> 5 & 1,
        "corrected": value >> 4 & 1,
        "uncorrectable": value >> 3 & 1,
        "change_count": value & 7,
    }


def data_bits(value):
    return np.array([(value >> b) & 1 for b in range(bch.K)], dtype=np.uint8)


class Stimulus:
    """Per-cycle cw_i fields and the reset level driven in each cycle."""

    def __init__(self, bits, rel, chase_enable, valid=None, epoch=None,
                 rst_n=None):
        count = len(bits)
        self.bits = np.asarray(bits, dtype=np.uint8)
        self.rel = np.asarray(rel, dtype=np.int64)
        self.chase_enable = np.broadcast_to(np.asarray(chase_enable, dtype=int),
                                            (count,)).copy()
        self.valid = np.ones(count, dtype=int) if valid is None else np.asarray(
            valid, dtype=int)
        self.epoch = (np.arange(count) & 3) if epoch is None else np.asarray(
            epoch, dtype=int)
        self.rst_n = np.ones(count, dtype=int) if rst_n is None else np.asarray(
            rst_n, dtype=int)

    def with_drain(self):
        # invalid all-zero words after the traffic, so every result leaves
        pad = DRAIN
        return Stimulus(
            np.concatenate([self.bits, np.zeros((pad, bch.N), np.uint8)]),
            np.concatenate([self.rel, np.zeros((pad, bch.N), np.int64)]),
            np.concatenate([self.chase_enable, np.zeros(pad, int)]),
            np.concatenate([self.valid, np.zeros(pad, int)]),
            np.concatenate([self.epoch, np.zeros(pad, int)]),
            np.concatenate([self.rst_n, np.ones(pad, int)]))

    def __len__(self):
        return len(self.bits)


async def start(dut):
    assert len(dut.cw_i) == CW_WIDTH, f"cw_i is {len(dut.cw_i)} bits"
    assert len(dut.result_o) == RESULT_WIDTH, (
        f"result_o is {len(dut.result_o)} bits")
    # reset is low before the first clock edge, so no assertion sees the
    # random initial state
    dut.cw_i.value = 0
    dut.rst_ni.value = 0
    await Timer(PERIOD_PS, "ps")
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def _drive(dut, stimulus, packed):
    seen = []
    for cycle in range(len(stimulus)):
        await FallingEdge(dut.clk_i)
        seen.append(dut.result_o.value.to_unsigned())
        dut.rst_ni.value = int(stimulus.rst_n[cycle])
        dut.cw_i.value = packed[cycle]
    return seen


async def run(dut, stimulus, slack_cycles=100):
    """Drive one word per cycle and return the result seen in every cycle.

    The result of cycle k is sampled at its falling edge, before the inputs
    of cycle k are driven. The watchdog fails the test if the run takes
    longer than the stimulus plus the slack.
    """
    stimulus = stimulus.with_drain()
    packed = pack_codewords(stimulus.valid, stimulus.epoch,
                            stimulus.chase_enable, stimulus.bits, stimulus.rel)
    seen = await with_timeout(_drive(dut, stimulus, packed),
                              (len(stimulus) + slack_cycles) * PERIOD_PS, "ps")
    return stimulus, [unpack_result(value) for value in seen]


def expected_results(stimulus):
    """The model's result_o for every cycle of a run.

    A reset driven low in cycle a holds the pipeline from the next cycle
    until the cycle in which it is driven high again, whose word is the
    first one taken.
    """
    model = chase.ChaseModel()
    batch = chase.decode_words(stimulus.bits, stimulus.rel,
                               stimulus.chase_enable.astype(bool))
    reset_out = chase.empty_result()
    out = []
    in_reset = False
    for cycle in range(len(stimulus)):
        rst_n = stimulus.rst_n[cycle]
        word = (stimulus.valid[cycle], stimulus.epoch[cycle],
                stimulus.chase_enable[cycle], stimulus.bits[cycle],
                stimulus.rel[cycle])
        decoded = {name: value[cycle] for name, value in batch.items()}
        if in_reset:
            out.append(dict(reset_out))
            model.reset()
            if rst_n:
                model.step(*word, decoded=decoded)
        else:
            out.append(model.step(*word, decoded=decoded))
            if not rst_n:
                model.reset()
        in_reset = not rst_n
    return out


def compare(dut, stimulus, seen, limit=10):
    """Every field of every cycle against the model, returns mismatch count."""
    expected = expected_results(stimulus)
    mismatches = 0
    for cycle, (want, got) in enumerate(zip(expected, seen)):
        bad = [name for name in ("valid", "epoch", "syndrome_zero",
                                 "corrected", "uncorrectable", "change_count")
               if int(want[name]) != got[name]]
        if want["data"] is not None:
            want_int = bits_to_int(np.asarray(want["data"])[None, :])[0]
            if want_int != got["data"]:
                bad.append("data")
        if bad:
            mismatches += 1
            if mismatches <= limit:
                source = cycle - chase.LATENCY
                dut._log.error(
                    "cycle %d (word of cycle %d): %s differ, model %s, rtl %s",
                    cycle, source, ",".join(bad),
                    {k: want[k] for k in bad if k != "data"},
                    {k: got[k] for k in bad if k != "data"})
    return mismatches


def results_by_word(stimulus, seen):
    """The result of each input word, for runs without a reset."""
    assert np.all(stimulus.rst_n == 1)
    return seen[chase.LATENCY:chase.LATENCY + len(stimulus) - DRAIN]
