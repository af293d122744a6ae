import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from front_ref import PAIRS, pack_det_cfg, pack_target, target_table, unpack_target


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def target_random(dut):
    rng = random.Random(7)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    dut.cfg_i.value = 0
    expected = [[0] * 4 for _ in range(4)]
    clipped = 0
    kinds = {-1: 0, 0: 0, 1: 0}
    for cycle in range(400):
        await FallingEdge(dut.clk_i)
        word = int(dut.target_o.value)
        seen = unpack_target(word)
        assert seen == expected, f"cycle {cycle}: {seen} expected {expected}"
        assert word == pack_target(expected), f"cycle {cycle}: slicer thresholds differ"
        clipped += sum(1 for row in seen for value in row if value == 511)
        for previous in range(4):
            for lower, upper in PAIRS:
                low, high = seen[lower][previous], seen[upper][previous]
                kinds[(low > high) - (low < high)] += 1

        in_reset = cycle < 3 or cycle == 200
        if cycle % 50 == 0:
            h0, h1 = -128, -128
            levels = [-128, -128, 127, 127]
        else:
            h0, h1 = rng.randint(-128, 127), rng.randint(-128, 127)
            levels = [rng.randint(-128, 127) for _ in range(4)]
        dut.rst_ni.value = 0 if in_reset else 1
        dut.cfg_i.value = pack_det_cfg(h0, h1, levels, rng.randint(0, 15))
        expected = [[0] * 4 for _ in range(4)] if in_reset else target_table(h0, h1, levels)
    dut._log.info("pairs ascending %d, equal %d, descending %d", kinds[-1], kinds[0], kinds[1])
    assert clipped > 0 and min(kinds.values()) > 0
