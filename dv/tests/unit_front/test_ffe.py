import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from front_ref import (SYMBOLS, TAPS, FfeModel, pack, pack_ctl, pack_target, signed,
                       target_table)


def random_table(rng):
    choice = rng.random()
    if choice < 0.4:
        levels = [-60, -20, 20, 60]
        return target_table(64, rng.randint(16, 48), levels)
    if choice < 0.7:
        # narrow random table, so that equal distances are common
        return [[rng.randint(-12, 12) for _ in range(4)] for _ in range(4)]
    return [[rng.randint(-512, 511) for _ in range(4)] for _ in range(4)]


def random_samples(rng, narrow):
    if narrow:
        return [rng.randint(-16, 16) for _ in range(SYMBOLS)]
    return [rng.choice((-128, 127)) if rng.random() < 0.05 else rng.randint(-128, 127)
            for _ in range(SYMBOLS)]


def ties_in_chain(eq, table, carry):
    ties = 0
    previous = carry
    for y in eq:
        distances = [abs(y - table[c][previous]) for c in range(4)]
        if distances.count(min(distances)) > 1:
            ties += 1
        previous = distances.index(min(distances))
    return ties


@cocotb.test(timeout_time=10, timeout_unit="ms")
async def ffe_random_traffic(dut):
    rng = random.Random(5)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())

    model = FfeModel()
    table = random_table(rng)
    packed_table = pack_target(table)
    dut.rst_ni.value = 0
    dut.dp_rst_ni.value = 0
    dut.sample_i.value = 0
    dut.ctl_i.value = 0
    dut.target_i.value = packed_table

    ties = swaps = saturated = 0
    narrow = False
    cycles = 2500
    for cycle in range(cycles):
        await FallingEdge(dut.clk_i)

        # outputs after the last edge
        eq = [signed(int(dut.eq_o.value) >> (8 * i), 8) for i in range(SYMBOLS)]
        assert eq == model.eq, f"cycle {cycle}: eq_o differs"
        raw = int(dut.slice_o.value)
        decisions = [(raw >> (3 * i + 1)) & 3 for i in range(SYMBOLS)]
        err_pos = [(raw >> (3 * i)) & 1 for i in range(SYMBOLS)]
        assert decisions == model.dec, f"cycle {cycle}: slice_o decisions differ"
        assert err_pos == model.err, f"cycle {cycle}: slice_o error signs differ"
        assert int(dut.status_o.value) == model.status(), f"cycle {cycle}: status_o differs"
        saturated += sum(1 for value in eq if value in (-128, 127))

        # stimulus for this cycle
        hw_reset = cycle < 3 or 1800 <= cycle < 1802
        dp_reset = hw_reset or 900 <= cycle < 904
        if cycle % 60 == 0:
            table = random_table(rng)
            packed_table = pack_target(table)
            narrow = rng.random() < 0.3
        sample = random_samples(rng, narrow)
        wr_valid = rng.random() < 0.3
        wr_tap = rng.randrange(32) if rng.random() < 0.1 else rng.randrange(TAPS)
        small = rng.random() < 0.8
        wr_data = rng.randint(-24, 24) if small else rng.randint(-128, 127)
        swap = rng.random() < 0.04
        ctl = (int(wr_valid), wr_tap, wr_data, int(swap))

        ties += ties_in_chain(model.eq, table, model.dec[-1])
        swaps += swap

        dut.rst_ni.value = 0 if hw_reset else 1
        dut.dp_rst_ni.value = 0 if dp_reset else 1
        dut.sample_i.value = pack(sample, 8)
        dut.target_i.value = packed_table
        dut.ctl_i.value = pack_ctl(*ctl)
        if hw_reset:
            model.hw_reset()
        elif dp_reset:
            model.dp_reset()
            model.edge(sample, table, ctl, dp_in_reset=True)
        else:
            model.edge(sample, table, ctl, dp_in_reset=False)

    dut._log.info("%d cycles, %d swaps, %d ties, %d saturated outputs", cycles, swaps, ties,
                  saturated)
    assert ties > 0 and swaps > 10 and saturated > 0
