import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from bench import BUILD, SUB_ADCS, TAPS, Bench, BenchCheckError, bench_check, load_channel, model_check, slew_problems
from dv.model import adapt
from dv.model import cdr
from dv.model import frontend as fe
from dv.model import seq, tx

WATCHDOG_US = 400


def reset_values():
    """Register reset values from the interface specification."""
    values = {
        fe.ADDR_ID: 0x4156_5258,
        fe.ADDR_BUILD: {"large": 0x0218_20A0, "small": 0x010C_1050}[BUILD],
        fe.ADDR_CTRL: 0, fe.ADDR_CMD: 0, fe.ADDR_STATUS: 0, fe.ADDR_ENABLE: 0, fe.ADDR_DEC_CFG: 0,
        fe.ADDR_CAP_STAT_CFG: 0x0000_000A, fe.ADDR_CAP_STAT_SUM: 0, fe.ADDR_CAP_STAT_MAG: 0,
        fe.ADDR_CDR_CFG: {"large": 0x0000_0F07, "small": 0x0000_1008}[BUILD],
        fe.ADDR_CDR_LOCK_CFG: 0x0823_2008,
        fe.ADDR_CDR_STATUS: 0, fe.ADDR_CDR_INTEG: 0, fe.ADDR_CDR_PHASE: 0,
        cdr.ADDR_ACQ_CFG: cdr.ACQ_RESET[BUILD],
        cdr.ADDR_LIMIT_CFG: 0x0000_20F8, cdr.ADDR_EYE_CFG: 0x0000_6017,
        cdr.ADDR_EYE_COUNT: 0, cdr.ADDR_FD_COUNT: 0,
        cdr.ADDR_ROT_CFG: cdr.ROT_CFG_RESET[BUILD], cdr.ADDR_ROT_SUM: 0,
        cdr.ADDR_MAG_CFG: 0x0001_0421, cdr.ADDR_MAG_SUM: 0, cdr.ADDR_MAG_FLOOR: 0,
        fe.ADDR_DET_TARGET: 0x0000_2040, fe.ADDR_DET_LEVELS: 0x3C14_ECC4, fe.ADDR_DET_CFG: 2,
        fe.ADDR_CW_STATUS: 0, fe.ADDR_CW_COUNT: 0,
        fe.ADDR_CW_COSET: tx.COSET_B << 16 | tx.COSET_A,
    }
    for k in range(SUB_ADCS):
        values[fe.ADDR_TRIM + 4 * k] = 0x0100_0000
    for t in range(TAPS):
        values[fe.ADDR_FFE_SHADOW + 4 * t] = 0x40 if t == 4 else 0
        values[fe.ADDR_FFE_ACTIVE + 4 * t] = 0x40 if t == 4 else 0
        values[adapt.ADDR_START_TAP + 4 * t] = int(adapt.START_TAP_RESET.get(t, 0)) & 0xFF
    for k in range(SUB_ADCS):
        values[adapt.ADDR_START_TRIM + 4 * k] = 0x0100_0000
    values.update({adapt.ADDR_ADAPT_CTRL: 0, adapt.ADDR_ADAPT_STEP: adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][1],
                   adapt.ADDR_ADAPT_CFG: 0x0040_6005, adapt.ADDR_ADAPT_STATUS: 0,
                   adapt.ADDR_START_TARGET: adapt.START_TARGET_RESET, adapt.ADDR_START_LEVELS: 0x3C14_ECC4})
    values.update({addr: reset for addr, (_, reset) in seq.SEQ_REGISTERS.items()})
    # the loss-of-signal window completes within the first cycles of traffic,
    # so SEQ_LOS_STAT is left to the model comparison
    values.update({addr: 0 for addr in seq.SEQ_READ_ONLY if addr != seq.ADDR_SEQ_LOS_STAT})
    return values


RW_FIELDS = {
    fe.ADDR_CTRL: 0x0000_0001, fe.ADDR_ENABLE: 0x0000_01FF, fe.ADDR_DEC_CFG: 0x0000_0003,
    fe.ADDR_CAP_STAT_CFG: 0x0000_1F0F, fe.ADDR_CDR_CFG: 0x0001_1F1F,
    fe.ADDR_CDR_LOCK_CFG: 0xFFFF_FF0F, cdr.ADDR_ACQ_CFG: 0x0137_1F37, cdr.ADDR_ROT_CFG: 0x1FFF_1FFF,
    cdr.ADDR_LIMIT_CFG: 0x0000_FFFF, cdr.ADDR_EYE_CFG: 0x0000_FF3F, cdr.ADDR_MAG_CFG: 0x0001_0777,
    fe.ADDR_DET_TARGET: 0x0000_FFFF,
    fe.ADDR_DET_LEVELS: 0xFFFF_FFFF, fe.ADDR_DET_CFG: 0x0000_000F,
    adapt.ADDR_ADAPT_STEP: adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][0],
    adapt.ADDR_START_TARGET: 0x0000_FFFF, adapt.ADDR_START_LEVELS: 0xFFFF_FFFF,
}
# SEQ_CTRL and ADAPT_CTRL change the ownership of other registers and are
# written in the tests that check it; ADAPT_CFG holds the ratio checked there too
for _addr in (seq.ADDR_SEQ_CDR_TIMEOUT, seq.ADDR_SEQ_EQ_DWELL, seq.ADDR_SEQ_EST_DWELL,
              seq.ADDR_SEQ_EST_TIMEOUT, seq.ADDR_SEQ_LOCK_TIMEOUT, seq.ADDR_SEQ_LOS_CFG):
    RW_FIELDS[_addr] = seq.SEQ_REGISTERS[_addr][0]


def check_model(bench):
    bench_check(model_check(bench, detector=False))


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def apb_access_during_hw_reset(dut):
    bench = Bench(dut, max_cycles=4000, seed=5)
    await bench.reset()
    await bench.write(fe.ADDR_DET_CFG, 0x9)

    # a write and a read started while the hardware reset is asserted
    bench.rst_n = 0
    await bench.cycles(3)
    bench.apb.write_nowait(fe.ADDR_DET_TARGET, 0x1234)
    bench.apb.read_nowait(fe.ADDR_DET_TARGET)
    await bench.cycles(6)
    release = bench.cycle + 1
    bench.rst_n = 1
    await bench.apb.wait()
    await bench.cycles(2)
    assert await bench.read(fe.ADDR_DET_TARGET) == 0x1234
    assert await bench.read(fe.ADDR_DET_CFG) == 2, "hardware reset kept DET_CFG"

    records = {r["cycle"]: r for r in bench.records}
    first_out = release + 2
    waited = [c for c in range(release - 6, first_out) if "apb" in records[c] and records[c]["apb"]["penable"]]
    if not waited:
        raise BenchCheckError("no access phase was held during reset")
    assert all(records[c]["apb"]["pready"] == 0 for c in waited), "pready high during hardware reset"
    completed = records[first_out].get("apb")
    assert completed and completed["penable"] and completed["pready"], \
        f"the held write did not complete in cycle {first_out}, the first cycle out of reset"
    check_model(bench)


async def start_closed_loop(bench, case):
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_ENABLE, 1)


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def apb_dp_reset_mid_traffic(dut):
    case, channel = load_channel(0.5, noise_rms=0.5, initial_phase_ui=0.2, seed=6)
    bench = Bench(dut, channel=channel, max_cycles=8000, seed=6)
    await bench.reset()
    await bench.write(fe.ADDR_TRIM + 4, 0x0102_0003)
    await start_closed_loop(bench, case)
    await bench.cycles(600)
    configured = {a: await bench.read(a) for a in RW_FIELDS}
    active = [await bench.read(fe.ADDR_FFE_ACTIVE + 4 * t) for t in range(TAPS)]

    await bench.write(fe.ADDR_CTRL, 1)
    held = await bench.read(fe.ADDR_CDR_STATUS)
    status = await bench.read(fe.ADDR_STATUS)
    assert status & 1, "STATUS.DP_RESET_ACTIVE is clear during the data-path reset"
    assert await bench.read(fe.ADDR_CDR_INTEG) == 0
    for _ in range(50):
        await bench.cycles(1)
        assert int(dut.payload_o.value) == 0, f"payload_o not zero in cycle {bench.cycle} of the data-path reset"
    assert (await bench.read(fe.ADDR_CDR_STATUS)) & 0x3F == held & 0x3F, "code moved during the data-path reset"
    assert await bench.read(fe.ADDR_TRIM + 4) == 0x0102_0003
    assert [await bench.read(fe.ADDR_FFE_ACTIVE + 4 * t) for t in range(TAPS)] == active

    # release, then an access in the first cycle with the data path out of reset
    await bench.write(fe.ADDR_CTRL, 0)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    released_at = bench.cycle + 1
    bench.apb.read_nowait(fe.ADDR_STATUS)
    await bench.apb.wait()
    await bench.cycles(600)
    for addr, value in configured.items():
        if addr != fe.ADDR_CTRL:
            assert await bench.read(addr) == value, f"{addr:#05x} changed across the data-path reset"
    check_model(bench)
    first = next(i for i, out in enumerate(bench.model_out)
                 if bench.records[i]["cycle"] > released_at - 4 and out["dp_rst_n"])
    access = bench.records[first].get("apb")
    if not (access and access["penable"] and not access["pwrite"]):
        raise BenchCheckError(f"no access in cycle {bench.records[first]['cycle']}, the first cycle out of "
                              f"data-path reset")
    assert access["prdata"] & 1 == 0
    bench_check(slew_problems(bench))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def apb_short_dp_reset(dut):
    """Data-path resets of two and three cycles, from back-to-back CTRL writes, in traffic."""
    case, channel = load_channel(0.5, noise_rms=0.5, initial_phase_ui=0.1, seed=8)
    bench = Bench(dut, channel=channel, max_cycles=8000, seed=8)
    await bench.reset()
    await start_closed_loop(bench, case)
    await bench.cycles(600)
    for idle in (0, 1):
        await bench.write(fe.ADDR_CTRL, 1)
        await bench.cycles(idle)
        await bench.write(fe.ADDR_CTRL, 0)
        await bench.cycles(400)
    check_model(bench)
    resets = [len(run) for run in "".join("0" if out["dp_rst_n"] else "1" for out in bench.model_out).split("0")
              if run]
    # the register pulses of two and three cycles, each held two cycles more by the release synchronizer
    assert resets[1:] == [4, 5], f"data-path reset lengths {resets[1:]} after the hardware reset, expected [4, 5]"
    bench_check(slew_problems(bench))


@cocotb.test(timeout_time=2000, timeout_unit="us")
async def apb_hw_reset_mid_traffic(dut):
    case, channel = load_channel(0.3, noise_rms=0.5, initial_phase_ui=-0.3, seed=7)
    bench = Bench(dut, channel=channel, max_cycles=8000, seed=7)
    await bench.reset()
    await bench.write(fe.ADDR_TRIM, 0x00F0_00FE)
    await start_closed_loop(bench, case)
    await bench.cycles(400)
    bench.apb.write_nowait(fe.ADDR_DEC_CFG, 3)
    await bench.cycles(1)
    bench.rst_n = 0
    await bench.cycles(5)
    bench.rst_n = 1
    await bench.apb.wait()
    await bench.cycles(4)
    values = reset_values()
    for addr in [fe.ADDR_TRIM, fe.ADDR_ENABLE, fe.ADDR_DET_TARGET, fe.ADDR_DET_LEVELS, fe.ADDR_CDR_STATUS,
                 fe.ADDR_CDR_INTEG, fe.ADDR_STATUS] + [fe.ADDR_FFE_ACTIVE + 4 * t for t in range(TAPS)]:
        value = await bench.read(addr)
        assert value == values[addr], f"{addr:#05x} = {value:#010x} after hardware reset, expected {values[addr]:#010x}"
    check_model(bench)
    bench_check(slew_problems(bench))


@cocotb.test(timeout_time=1000, timeout_unit="us")
async def apb_cap_statistics(dut):
    case, channel = load_channel(0.5, noise_rms=1.0, initial_phase_ui=0.1, seed=8,
                                 sub_adc_offset=np.linspace(-2.0, 2.0, SUB_ADCS),
                                 sub_adc_gain=np.linspace(0.95, 1.05, SUB_ADCS))
    bench = Bench(dut, channel=channel, max_cycles=3000, seed=8)
    await bench.reset()
    rng = np.random.default_rng(8)
    for k in range(SUB_ADCS):
        gain = int(rng.integers(200, 320))
        offset = int(rng.integers(-128, 128))
        await bench.write(fe.ADDR_TRIM + 4 * k, gain << 16 | (offset & 0xFF))
    sums = set()
    for window, select in ((3, 0), (3, SUB_ADCS - 1), (0, 7), (5, 31), (2, 3)):
        await bench.write(fe.ADDR_CAP_STAT_CFG, select << 8 | window)
        for _ in range(6):
            sums.add(await bench.read(fe.ADDR_CAP_STAT_SUM))
            await bench.read(fe.ADDR_CAP_STAT_MAG)
            await bench.cycles(int(rng.integers(1, 9)))
    assert len(sums) > 5, "the statistics did not change under traffic"
    check_model(bench)
