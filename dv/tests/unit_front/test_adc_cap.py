import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

from front_ref import SUB_ADCS, MAX_SUB_ADCS, SYMBOLS, CapModel, pack, pack_cap_cfg, signed, trim


def test_trim_examples():
    assert trim(5, 0, 256) == 10
    assert trim(-64, 0, 256) == -128
    assert trim(63, 127, 511) == 127
    assert trim(-64, -128, 511) == -128
    # p = -512 rounds up to 0, p = -1536 to -1
    assert trim(0, -1, 512) == 0
    assert trim(0, -3, 512) == -1


@cocotb.test(timeout_time=5, timeout_unit="ms")
async def cap_random_traffic(dut):
    test_trim_examples()
    rng = random.Random(11)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())

    model = CapModel()
    trims = [(0, 256)] * MAX_SUB_ADCS
    window_log2 = 1
    select = 0
    applied_select = 0
    in_reset = True
    dut.rst_ni.value = 0
    dut.adc_i.value = 0
    dut.cfg_i.value = pack_cap_cfg(trims, window_log2, select)

    checked_windows = 0
    saturated = 0
    cycles = 1500
    for cycle in range(cycles):
        await FallingEdge(dut.clk_i)

        # outputs after the last edge
        got = [signed(int(dut.sample_o.value) >> (8 * k), 8) for k in range(SYMBOLS)]
        assert got == model.sample, f"cycle {cycle}: sample_o differs"
        status = int(dut.status_o.value)
        seen = (signed(status >> 32, 32), status & 0xFFFFFFFF)
        expected = model.status(applied_select)
        assert seen == expected, f"cycle {cycle}: status {seen}, expected {expected}"
        if seen != (0, 0):
            checked_windows += 1
        saturated += sum(1 for value in got if value in (-128, 127))

        # stimulus for this cycle
        in_reset = cycle < 4 or 700 <= cycle < 703
        if cycle % 97 == 0:
            if rng.random() < 0.3:
                trims = [(0, 256)] * MAX_SUB_ADCS
            else:
                trims = [(rng.randint(-128, 127), rng.randint(0, 511)) for _ in range(MAX_SUB_ADCS)]
        elif rng.random() < 0.05:
            index = rng.randrange(SUB_ADCS)
            trims = list(trims)
            trims[index] = (rng.randint(-128, 127), rng.randint(0, 511))
        if rng.random() < 0.03:
            window_log2 = rng.randint(0, 4)
        if rng.random() < 0.1:
            select = rng.randrange(MAX_SUB_ADCS)
        adc = [rng.randint(-64, 63) for _ in range(SYMBOLS)]

        dut.rst_ni.value = 0 if in_reset else 1
        dut.adc_i.value = pack(adc, 7)
        dut.cfg_i.value = pack_cap_cfg(trims, window_log2, select)
        applied_select = select
        if in_reset:
            model.reset()
        else:
            model.edge(adc, trims, window_log2)

    dut._log.info("%d cycles, %d with nonzero statistics, %d saturated samples", cycles,
                  checked_windows, saturated)
    assert checked_windows > 100
    assert saturated > 0
