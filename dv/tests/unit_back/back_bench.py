import os
import sys
from collections import deque
from pathlib import Path

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge

ROOT = Path(os.environ["AVR_ROOT"])
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(Path(__file__).parent))

from back_ref import CONFIRM, HUNT, LOCKED, BackModel  # noqa: E402
from model import bch, tx  # noqa: E402
from model.cwlock import CwLockModel  # noqa: E402

BUILD = os.environ["AVR_BUILD"]
SYMS = 160 if BUILD == "large" else 80
LANES = 2 if BUILD == "large" else 1
CW_WIDTH = 1 + 2 + 1 + 160 + 640
RESULT_WIDTH = 1 + 2 + 144 + 3
DECODER_LATENCY = 9


def to_bits(value, width):
    raw = np.frombuffer(value.to_bytes((width + 7) // 8, "little"), dtype=np.uint8)
    return np.unpackbits(raw, bitorder="little")[:width]


def field(bits, low, width):
    return int((bits[low:low + width].astype(np.int64) << np.arange(width)).sum())


class Bench:
    """Drives det_i from a framed stream and closes the decoder loop in Python."""

    def __init__(self, dut, levels, seed):
        self.dut = dut
        self.levels = levels
        self.rng = np.random.default_rng(seed)
        self.model = BackModel(BUILD)
        self.project_model = CwLockModel(BUILD)
        self.hook = None
        self.pending = deque([[self.idle_result()] * LANES] * DECODER_LATENCY)
        self.cycle = 0
        self.precode = 0
        self.chase = 0
        self.hunt_enable = 1
        self.restart = 0
        self.mismatches = []

    def next_results(self):
        return self.pending.popleft()

    def drive_results(self, results):
        packed = 0
        for lane in range(LANES - 1, -1, -1):
            packed = packed << RESULT_WIDTH | self.pack_result(results[lane])
        self.dut.result_i.value = packed

    @staticmethod
    def idle_result():
        return {"valid": 0, "epoch": 0, "syndrome_zero": 0, "uncorrectable": 0,
                "corrected": 0, "data": np.zeros(bch.K, dtype=np.uint8)}

    def det_word(self, cycle):
        index = (cycle - 23) * SYMS + np.arange(SYMS) - 12
        inside = (index >= 0) & (index < len(self.levels))
        symbols = np.where(inside, self.levels[np.clip(index, 0, len(self.levels) - 1)], 0)
        rel = self.rng.integers(0, 16, (SYMS, 2))
        return symbols.astype(np.int64), rel

    def read_codewords(self):
        raw = to_bits(self.dut.cw_o.value.to_unsigned(), CW_WIDTH * LANES)
        out = []
        for lane in range(LANES):
            bits = raw[lane * CW_WIDTH:(lane + 1) * CW_WIDTH]
            rel = bits[:640].reshape(160, 4).astype(np.int64) @ (1 << np.arange(4))
            out.append({"valid": int(bits[803]), "epoch": field(bits, 801, 2),
                        "chase_enable": int(bits[800]), "bits": bits[640:800].copy(),
                        "rel": rel})
        return out

    def decode(self, codeword):
        if not codeword["valid"]:
            return self.idle_result()
        fixed, kind = bch.hard_decode(codeword["bits"])
        kind = int(kind)
        return {"valid": 1, "epoch": codeword["epoch"], "chase_enable": codeword["chase_enable"],
                "syndrome_zero": int(kind == bch.DEC_NONE),
                "uncorrectable": int(kind == bch.DEC_FAIL),
                "corrected": int(kind in (bch.DEC_ONE, bch.DEC_TWO)),
                "data": fixed[:bch.K]}

    @staticmethod
    def pack_result(result):
        value = int(result["valid"]) << 149 | int(result["epoch"]) << 147
        value |= int(np.packbits(result["data"][::-1]).tobytes().hex() or "0", 16) << 3
        value |= int(result["syndrome_zero"]) << 2 | int(result["corrected"]) << 1
        return value | int(result["uncorrectable"])

    def check(self, expected, project):
        dut = self.dut
        problems = []
        project_status = project["status"]
        for key, name in (("state", "state"), ("offset", "offset"), ("epoch", "epoch"),
                          ("moves", "move_count"), ("losses", "loss_count")):
            if project_status[name] != expected[key]:
                problems.append(f"reference models differ on {key}")
        for lane, (mine, theirs) in enumerate(zip(expected["cw"], project["cw"])):
            if mine["valid"] != theirs["valid"] or (
                    mine["valid"] and not np.array_equal(mine["bits"], theirs["bits"])):
                problems.append(f"reference models differ on lane {lane}")
        bits_o = to_bits(dut.bits_o.value.to_unsigned(), 10 * SYMS).reshape(SYMS, 10)
        weights = 1 << np.arange(4)
        seen_bits = np.stack([bits_o[:, 9], bits_o[:, 8]], axis=1)
        seen_rel = np.stack([bits_o[:, 4:8] @ weights, bits_o[:, 0:4] @ weights], axis=1)
        if not np.array_equal(seen_bits, expected["bits"]):
            problems.append("bits_o bits")
        if not np.array_equal(seen_rel, expected["bit_rel"]):
            problems.append("bits_o reliabilities")

        status = to_bits(dut.status_o.value.to_unsigned(), 44)
        seen = {"state": field(status, 42, 2), "offset": field(status, 34, 8),
                "epoch": field(status, 32, 2), "moves": field(status, 16, 16),
                "losses": field(status, 0, 16), "locked": int(dut.locked_o.value)}
        for key, value in seen.items():
            if value != expected[key]:
                problems.append(f"{key} {value} expected {expected[key]}")
        if int(dut.pair_offset_o.value) != expected["offset"]:
            problems.append("pair_offset_o")
        if int(dut.epoch_o.value) != expected["epoch"]:
            problems.append("epoch_o")

        codewords = self.read_codewords()
        for lane, (got, want) in enumerate(zip(codewords, expected["cw"])):
            if got["valid"] != want["valid"]:
                problems.append(f"lane {lane} valid {got['valid']} expected {want['valid']}")
            elif want["valid"]:
                for key in ("epoch", "chase_enable"):
                    if got[key] != want[key]:
                        problems.append(f"lane {lane} {key}")
                if not np.array_equal(got["bits"], want["bits"]):
                    problems.append(f"lane {lane} bits")
                if not np.array_equal(got["rel"], want["rel"]):
                    problems.append(f"lane {lane} reliabilities")
        if problems:
            self.mismatches.append((self.cycle, problems))
        return codewords

    async def reset(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.det_i.value = 0
        self.drive_results([self.idle_result()] * LANES)
        for name in ("precode_enable_i", "chase_enable_i", "hunt_enable_i", "hunt_restart_i"):
            getattr(dut, name).value = 0
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    async def run(self, cycles, until=None):
        """Runs cycles, each checked against the model; stops early when until() holds."""
        dut = self.dut
        for _ in range(cycles):
            symbols, rel = self.det_word(self.cycle)
            results = [dict(result) for result in self.next_results()]
            if self.hook is not None:
                self.hook(results, self.model)
            expected = self.model.step(symbols, rel, self.precode, self.chase,
                                       self.hunt_enable, self.restart, results)
            word = np.concatenate([expected["bits"], expected["bit_rel"]], axis=1)
            cfg = {"chase_enable": self.chase, "hunt_enable": self.hunt_enable,
                   "hunt_restart": self.restart}
            project = self.project_model.step(word, cfg, results)
            codewords = self.check(expected, project)
            self.pending.append([self.decode(cw) for cw in codewords])

            word = 0
            for i in range(SYMS - 1, -1, -1):
                word = word << 10 | int(symbols[i]) << 8 | int(rel[i, 0]) << 4 | int(rel[i, 1])
            dut.det_i.value = word
            self.drive_results(results)
            dut.precode_enable_i.value = self.precode
            dut.chase_enable_i.value = self.chase
            dut.hunt_enable_i.value = self.hunt_enable
            dut.hunt_restart_i.value = self.restart
            self.restart = 0
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            if until is not None and until(expected):
                return True
        return False

    def assert_clean(self):
        assert not self.mismatches, f"model mismatches, first {self.mismatches[:3]}"


def make_levels(offset, payload="random", precode=False, seed=0, cycles=3000):
    stream = tx.TxStream(payload=payload, offset=offset, precode_enable=precode, seed=seed)
    return stream.levels(cycles * SYMS)


async def start(dut, levels, seed, clock=True, kind=None):
    if clock:
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    bench = (kind or Bench)(dut, levels, seed)
    await bench.reset()
    return bench


def sweep_bound():
    # one sweep of candidates, the pipeline, and 32 codewords
    return (2 if BUILD == "small" else 1) * PAIR_CYCLES + 80


PAIR_CYCLES = 160 + 40


class Forcer:
    """Forces decoder flags on chosen counted codewords, as a decoder could report them."""

    def __init__(self, states, flag, value, positions):
        self.states = states
        self.flag = flag
        self.value = value
        self.positions = set(positions)
        self.count = 0
        self.active = False

    def __call__(self, results, model):
        if not self.active or model.state not in self.states:
            return
        for result in results:
            if result["valid"] and result["epoch"] == model.epoch:
                if self.count in self.positions:
                    result[self.flag] = self.value
                self.count += 1
