import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from cdr_ref import ONE_STEP, CdrConfig, CdrModel, integ_max

SYMBOLS = {"large": 160, "small": 80}[os.environ["AVR_BUILD"]]
IMAX = integ_max(SYMBOLS)


def to_signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) else value


def random_word(rng, previous, bias):
    """Random decisions whose error sign follows the previous decision's sign with
    probability |bias|, so the mean vote has the sign of bias."""
    word = []
    prev_dec = previous[0]
    for _ in range(SYMBOLS):
        dec = rng.randrange(4)
        if rng.random() < abs(bias):
            err = int((prev_dec >= 2) == (bias > 0))
        else:
            err = rng.randrange(2)
        word.append((dec, err))
        prev_dec = dec
    return word


def pack_word(word):
    value = 0
    for i, (dec, err) in enumerate(word):
        value |= ((dec << 1) | err) << (3 * i)
    return value


class Bench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = CdrModel(SYMBOLS)
        self.cfg = CdrConfig()
        self.last_word = [(0, 0)] * SYMBOLS
        self.cycle = 0
        self.trace = []

    def observe(self):
        status = self.dut.status_o.value.to_unsigned()
        return {
            "code": self.dut.code_o.value.to_unsigned(),
            "status_code": status >> 65,
            "locked": (status >> 64) & 1,
            "integ": to_signed((status >> 32) & 0xFFFF_FFFF, 32),
            "phase": status & 0xFFFF_FFFF,
        }

    def expect(self):
        model = self.model
        return {
            "code": model.code,
            "status_code": model.code,
            "locked": model.locked,
            "integ": model.integ,
            "phase": model.phase(),
        }

    async def start(self):
        Clock(self.dut.clk_i, 3012, unit="ps").start()
        self.dut.rst_ni.value = 0
        self.dut.dp_rst_ni.value = 0
        self.dut.slice_i.value = 0
        self.dut.cfg_i.value = self.cfg.pack()
        for _ in range(3):
            await self.step(rst_n=0, dp_rst_n=0)
        await self.step(rst_n=1, dp_rst_n=0)

    async def step(self, word=None, rst_n=1, dp_rst_n=1, pulse_up=0, pulse_down=0):
        """One cycle: check the state seen in this cycle, then drive its inputs."""
        await FallingEdge(self.dut.clk_i)
        seen = self.observe()
        wanted = self.expect()
        assert seen == wanted, f"cycle {self.cycle}: seen {seen}, expected {wanted}"
        self.trace.append(seen)

        if word is None:
            word = self.last_word
        cfg = CdrConfig(**{**self.cfg.__dict__, "step_up": pulse_up, "step_down": pulse_down})
        self.dut.slice_i.value = pack_word(word)
        self.dut.cfg_i.value = cfg.pack()
        self.dut.rst_ni.value = rst_n
        self.dut.dp_rst_ni.value = dp_rst_n
        self.model.step(word, cfg, rst_n, dp_rst_n)
        self.last_word = word
        self.cycle += 1
        return seen

    async def traffic(self, cycles, bias, **kwargs):
        seen = []
        for _ in range(cycles):
            word = random_word(self.rng, self.last_word[-1], bias)
            seen.append(await self.step(word, **kwargs))
        return seen


def code_moves(trace):
    return [((b["code"] - a["code"] + 32) % 64) - 32 for a, b in zip(trace, trace[1:])]


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_vote_direction(dut):
    """A vote sum of known sign moves the code in its direction."""
    bench = Bench(dut, 11)
    await bench.start()
    bench.cfg.enable = 1
    bench.cfg.kp_shift = 8

    for bias, direction in ((0.9, +1), (-0.9, -1)):
        await bench.step(dp_rst_n=0)
        seen = await bench.traffic(400, bias)
        moves = code_moves(seen[12:])
        assert all(move * direction >= 0 for move in moves), f"code moved against bias {bias}"
        assert sum(moves) * direction > 100, f"code moved {sum(moves)} steps for bias {bias}"
        assert all(abs(move) <= 1 for move in moves)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_slew_saturation(dut):
    """Commanded far past one step per cycle, the code steps every cycle and never
    runs backwards, through the proportional path and through the integrator."""
    bench = Bench(dut, 12)
    await bench.start()
    bench.cfg.enable = 1

    # proportional path, 64 steps per vote
    bench.cfg.kp_shift = 0
    bench.cfg.ki_shift = 31
    for direction in (+1, -1, +1):
        seen = await bench.traffic(300, 0.9 * direction)
        moves = code_moves(seen[4:])
        assert moves == [direction] * len(moves), f"proportional, direction {direction}"

    # integrator at its 300 ppm clamp, proportional path negligible; the
    # integrator holds while saturated, so each direction starts from a reset
    bench.cfg.kp_shift = 31
    bench.cfg.ki_shift = 0
    for direction in (+1, -1):
        await bench.step(dp_rst_n=0)
        seen = await bench.traffic(600, 0.9 * direction)
        assert any(s["integ"] == direction * IMAX for s in seen), "integrator never reached its clamp"
        assert all(abs(s["integ"]) <= IMAX for s in seen)
        moves = code_moves(seen[4:])
        assert moves == [direction] * len(moves), f"integrator, direction {direction}"


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_hold_and_step(dut):
    """Hold freezes the loop, step commands move the code by one, both together and
    commands without hold or enable do nothing."""
    bench = Bench(dut, 13)
    await bench.start()
    bench.cfg.enable = 1
    bench.cfg.kp_shift = 7
    bench.cfg.ki_shift = 10
    await bench.traffic(200, 0.5)

    bench.cfg.hold = 1
    frozen = await bench.traffic(40, -0.9)
    assert all(s == frozen[1] for s in frozen[1:]), "state moved during hold"
    base = frozen[-1]

    pulses = [(1, 0)] * 70 + [(0, 1)] * 5 + [(1, 1)] * 4 + [(0, 0)] * 2
    code = base["code"]
    for up, down in pulses:
        seen = await bench.step(pulse_up=up, pulse_down=down)
        assert seen["code"] == code, f"step sequence: seen {seen['code']}, expected {code}"
        assert seen["integ"] == base["integ"]
        code = (code + up - down) % 64

    bench.cfg.enable = 0
    for _ in range(4):
        seen = await bench.step(pulse_up=1)
        assert seen["code"] == code, "step acted with the loop disabled"

    bench.cfg.enable = 1
    bench.cfg.hold = 0
    seen = await bench.traffic(60, 0.0, pulse_down=1)
    bench.cfg.hold = 1
    await bench.step(pulse_down=1)
    await bench.step()
    await bench.traffic(100, 0.3)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_resets(dut):
    """A data-path reset clears the loop and holds the code, the hardware reset
    clears the code, and commands right after a reset act."""
    bench = Bench(dut, 14)
    await bench.start()
    bench.cfg.enable = 1
    bench.cfg.kp_shift = 5
    await bench.traffic(100, 0.9)

    seen = await bench.traffic(6, 0.9, dp_rst_n=0)
    held = seen[0]["code"]
    after = await bench.traffic(2, 0.9)
    for s in seen[1:] + after[:1]:
        assert s["code"] == held and s["integ"] == 0 and s["phase"] == held * ONE_STEP
        assert s["locked"] == 0
    await bench.traffic(60, -0.9)

    bench.cfg.hold = 1
    seen = await bench.step(dp_rst_n=0, pulse_up=1)
    code = seen["code"]
    for _ in range(2):
        await bench.step(dp_rst_n=0, pulse_up=1)
    seen = await bench.step(pulse_up=1)
    assert seen["code"] == code, "step acted during the data-path reset"
    seen = await bench.step()
    assert seen["code"] == (code + 1) % 64, "step in the first cycle after reset was lost"

    bench.cfg.hold = 0
    await bench.traffic(40, 0.9)
    await bench.step(rst_n=0, dp_rst_n=0)
    seen = await bench.step(rst_n=1, dp_rst_n=0)
    assert seen["code"] == 0
    await bench.step()
    await bench.traffic(80, 0.9)


@cocotb.test(timeout_time=200, timeout_unit="us")
async def test_lock_detector(dut):
    """Balanced votes lock, a steady bias unlocks, hold clears the lock."""
    bench = Bench(dut, 15)
    await bench.start()
    bench.cfg.enable = 1
    bench.cfg.lock_window_log2 = 4
    bench.cfg.lock_threshold = 16

    seen = await bench.traffic(200, 0.0)
    assert seen[-1]["locked"] == 1, "no lock on balanced votes"
    seen = await bench.traffic(200, 0.9)
    assert seen[-1]["locked"] == 0, "lock held under a steady bias"
    seen = await bench.traffic(200, 0.0)
    assert seen[-1]["locked"] == 1
    bench.cfg.hold = 1
    seen = await bench.traffic(3, 0.0)
    assert seen[-1]["locked"] == 0, "lock held while the loop was held"

    # integrator past the slew limit, then balanced votes with the integrator frozen
    bench.cfg.hold = 0
    bench.cfg.kp_shift = 31
    bench.cfg.ki_shift = 0
    await bench.step(dp_rst_n=0)
    await bench.traffic(40, 0.9)
    bench.cfg.ki_shift = 31
    seen = await bench.traffic(200, 0.0)
    assert all(s["integ"] > ONE_STEP for s in seen), "integrator did not stay past the slew limit"
    assert all(s["locked"] == 0 for s in seen[-100:]), "lock reported while the limiter was saturated"


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def test_random_against_model(dut):
    """Random traffic, gains, modes, commands and resets, checked every cycle."""
    bench = Bench(dut, 16)
    await bench.start()
    rng = bench.rng
    bench.cfg.enable = 1
    events = {"wrap": 0, "clamp": 0, "locked": 0, "unlocked": 0}

    for _ in range(60):
        bench.cfg.kp_shift = rng.choice([0, 2, 5, 6, 8, 10, 20, 25, 31])
        bench.cfg.ki_shift = rng.choice([0, 4, 10, 14, 18, 24, 26, 31])
        bench.cfg.lock_window_log2 = rng.randrange(0, 6)
        bench.cfg.lock_threshold = rng.randrange(256)
        bench.cfg.enable = int(rng.random() < 0.9)
        bench.cfg.hold = int(rng.random() < 0.15)
        bias = rng.choice([-0.9, -0.3, -0.05, 0.0, 0.05, 0.3, 0.9])
        for _ in range(rng.randrange(20, 120)):
            word = random_word(rng, bench.last_word[-1], bias)
            roll = rng.random()
            dp_rst_n = int(roll > 0.01)
            rst_n = int(roll > 0.002)
            seen = await bench.step(word, rst_n=rst_n, dp_rst_n=dp_rst_n and rst_n,
                                    pulse_up=int(rng.random() < 0.2),
                                    pulse_down=int(rng.random() < 0.2))
            events["clamp"] += abs(seen["integ"]) == IMAX
            events["locked"] += seen["locked"]
            events["unlocked"] += not seen["locked"]
        events["wrap"] += sum(1 for a, b in zip(bench.trace, bench.trace[1:])
                              if {a["code"], b["code"]} == {0, 63})

    assert all(count > 0 for count in events.values()), f"stimulus missed a case: {events}"
