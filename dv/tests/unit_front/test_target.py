import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from front_ref import pack_det_cfg, target_table, unpack_target


@cocotb.test(timeout_time=1, timeout_unit="ms")
async def target_random(dut):
    rng = random.Random(7)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    dut.rst_ni.value = 0
    dut.cfg_i.value = 0
    expected = [[0] * 4 for _ in range(4)]
    clipped = 0
    for cycle in range(400):
        await FallingEdge(dut.clk_i)
        seen = unpack_target(int(dut.target_o.value))
        assert seen == expected, f"cycle {cycle}: {seen} expected {expected}"
        clipped += sum(1 for row in seen for value in row if value == 511)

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
    assert clipped > 0
