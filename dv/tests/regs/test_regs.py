import os
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, with_timeout
from cocotbext.apb import ApbBus, ApbMaster

ROOT = Path(os.environ["AVR_ROOT"])
BUILD = os.environ["AVR_BUILD"]
SIZES = {"large": (160, 32, 24, 2), "small": (80, 16, 12, 1)}
SYMBOLS, SUB_ADCS, TAPS, LANES = SIZES[BUILD]

APB_SIGNALS = {
    "psel": "psel_i",
    "penable": "penable_i",
    "pwrite": "pwrite_i",
    "paddr": "paddr_i",
    "pwdata": "pwdata_i",
    "pstrb": "pstrb_i",
    "pprot": "pprot_i",
    "prdata": "prdata_o",
    "pready": "pready_o",
    "pslverr": "pslverr_o",
}


def parse_header():
    text = (ROOT / "sw" / "avr_rxdsp_regs.h").read_text()
    macros = {}
    for name, value in re.findall(r"^#define\s+(AVR_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", text, re.M):
        macros[name] = int(value, 0)
    for name, value in re.findall(r"^#define\s+(AVR_\w+)\s+\(1u << (\d+)\)\s*$", text, re.M):
        macros[name] = 1 << int(value)
    for name, base in re.findall(r"^#define\s+(AVR_\w+)\(\w\)\s+\((0x[0-9A-Fa-f]+)u \+ 4u", text, re.M):
        macros[name + "(0)"] = int(base, 16)
    return macros


HDR = parse_header()

READ_WRITE = {
    "AVR_CTRL": HDR["AVR_CTRL_RESET"],
    "AVR_ENABLE": HDR["AVR_ENABLE_RESET"],
    "AVR_DEC_CFG": HDR["AVR_DEC_CFG_RESET"],
    "AVR_CAP_STAT_CFG": HDR["AVR_CAP_STAT_CFG_RESET"],
    "AVR_CDR_CFG": HDR["AVR_CDR_CFG_RESET"],
    "AVR_CDR_LOCK_CFG": HDR["AVR_CDR_LOCK_CFG_RESET"],
    "AVR_DET_TARGET": HDR["AVR_DET_TARGET_RESET"],
    "AVR_DET_LEVELS": HDR["AVR_DET_LEVELS_RESET"],
    "AVR_DET_CFG": HDR["AVR_DET_CFG_RESET"],
}

WRITABLE_MASK = {
    "AVR_CTRL": HDR["AVR_CTRL_DP_RESET"],
    "AVR_ENABLE": 0x7,
    "AVR_DEC_CFG": 0x3,
    "AVR_CAP_STAT_CFG": HDR["AVR_CAP_STAT_CFG_WINDOW_MASK"] | HDR["AVR_CAP_STAT_CFG_SELECT_MASK"],
    "AVR_CDR_CFG": HDR["AVR_CDR_CFG_KP_SHIFT_MASK"] | HDR["AVR_CDR_CFG_KI_SHIFT_MASK"] | HDR["AVR_CDR_CFG_HOLD"],
    "AVR_CDR_LOCK_CFG": HDR["AVR_CDR_LOCK_CFG_WINDOW_MASK"] | HDR["AVR_CDR_LOCK_CFG_THRESHOLD_MASK"],
    "AVR_DET_TARGET": HDR["AVR_DET_TARGET_H0_MASK"] | HDR["AVR_DET_TARGET_H1_MASK"],
    "AVR_DET_LEVELS": 0xFFFFFFFF,
    "AVR_DET_CFG": HDR["AVR_DET_CFG_REL_SHIFT_MASK"],
}

READ_ONLY = [
    "AVR_ID", "AVR_BUILD", "AVR_STATUS", "AVR_CAP_STAT_SUM", "AVR_CAP_STAT_MAG",
    "AVR_CDR_STATUS", "AVR_CDR_INTEG", "AVR_CDR_PHASE", "AVR_CW_STATUS", "AVR_CW_COUNT",
    "AVR_CW_COSET",
]


class Env:
    def __init__(self, dut):
        self.dut = dut
        bus = ApbBus(dut, None, signals=APB_SIGNALS, optional_signals={})
        self.apb = ApbMaster(bus, dut.clk_i)
        self.apb.return_int = True

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, 3012, unit="ps").start())
        for name in ["cap_status_i", "ffe_status_i", "cdr_status_i", "cw_status_i",
                     "dp_reset_active_i"]:
            getattr(self.dut, name).value = 0
        self.dut.psel_i.value = 0
        self.dut.penable_i.value = 0
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, 3)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await RisingEdge(self.dut.clk_i)

    async def read(self, addr, error=False):
        return await with_timeout(self.apb.read(addr, error_expected=error), 200, "ns")

    async def write(self, addr, data, strb=-1, error=False):
        await with_timeout(self.apb.write(addr, data, strb=strb, error_expected=error), 200, "ns")


def mapped_addresses():
    addrs = {HDR[name] for name in list(READ_WRITE) + READ_ONLY + ["AVR_CMD"]}
    addrs |= {HDR["AVR_TRIM(0)"] + 4 * k for k in range(SUB_ADCS)}
    addrs |= {HDR["AVR_FFE_SHADOW(0)"] + 4 * t for t in range(TAPS)}
    addrs |= {HDR["AVR_FFE_ACTIVE(0)"] + 4 * t for t in range(TAPS)}
    return addrs


@cocotb.test()
async def header_reset_values(dut):
    env = Env(dut)
    await env.start()
    assert await env.read(HDR["AVR_ID"]) == HDR["AVR_ID_VALUE"]
    build = await env.read(HDR["AVR_BUILD"])
    assert (build & HDR["AVR_BUILD_SYMBOLS_MASK"]) >> HDR["AVR_BUILD_SYMBOLS_SHIFT"] == SYMBOLS
    assert (build & HDR["AVR_BUILD_SUB_ADCS_MASK"]) >> HDR["AVR_BUILD_SUB_ADCS_SHIFT"] == SUB_ADCS
    assert (build & HDR["AVR_BUILD_TAPS_MASK"]) >> HDR["AVR_BUILD_TAPS_SHIFT"] == TAPS
    assert (build & HDR["AVR_BUILD_LANES_MASK"]) >> HDR["AVR_BUILD_LANES_SHIFT"] == LANES
    for name, reset in READ_WRITE.items():
        value = await env.read(HDR[name])
        assert value == reset, f"{name}: read {value:#x}, header says {reset:#x}"
    for k in range(SUB_ADCS):
        assert await env.read(HDR["AVR_TRIM(0)"] + 4 * k) == HDR["AVR_TRIM_RESET"]
    assert await env.read(HDR["AVR_CMD"]) == 0


@cocotb.test()
async def read_write_and_strobes(dut):
    env = Env(dut)
    await env.start()
    rng = random.Random(7)
    for name, mask in WRITABLE_MASK.items():
        if name == "AVR_CTRL":
            continue
        for _ in range(4):
            value = rng.getrandbits(32)
            await env.write(HDR[name], value)
            assert await env.read(HDR[name]) == value & mask, name
        before = await env.read(HDR[name])
        value = rng.getrandbits(32)
        await env.write(HDR[name], value, strb=0b0101)
        expect = ((value & 0x00FF00FF) | (before & 0xFF00FF00)) & mask
        assert await env.read(HDR[name]) == expect, f"{name} with strobes"
    trim_mask = HDR["AVR_TRIM_OFFSET_MASK"] | HDR["AVR_TRIM_GAIN_MASK"]
    values = [rng.getrandbits(32) for _ in range(SUB_ADCS)]
    for k, value in enumerate(values):
        await env.write(HDR["AVR_TRIM(0)"] + 4 * k, value)
    for k, value in enumerate(values):
        assert await env.read(HDR["AVR_TRIM(0)"] + 4 * k) == value & trim_mask


@cocotb.test()
async def errors(dut):
    env = Env(dut)
    await env.start()
    for name in READ_ONLY:
        before = await env.read(HDR[name])
        await env.write(HDR[name], 0xFFFFFFFF, error=True)
        assert await env.read(HDR[name]) == before, name
    for t in range(TAPS):
        await env.write(HDR["AVR_FFE_ACTIVE(0)"] + 4 * t, 0x55, error=True)
    mapped = mapped_addresses()
    unmapped = [addr for addr in range(0, 0x1000, 4) if addr not in mapped]
    rng = random.Random(3)
    sample = rng.sample(unmapped, 64)
    if BUILD == "small":
        sample += [HDR["AVR_TRIM(0)"] + 4 * k for k in range(SUB_ADCS, 32)]
        sample += [HDR["AVR_FFE_SHADOW(0)"] + 4 * t for t in range(TAPS, 24)]
    for addr in sample:
        assert await env.read(addr, error=True) == 0
        await env.write(addr, 0xFFFFFFFF, error=True)
    for name, reset in READ_WRITE.items():
        assert await env.read(HDR[name]) == reset, f"{name} changed by an erroring write"


@cocotb.test()
async def command_pulses(dut):
    env = Env(dut)
    await env.start()
    seen = []

    async def watch():
        while True:
            await RisingEdge(dut.clk_i)
            seen.append(int(dut.ffe_ctl_o.value))

    cocotb.start_soon(watch())
    await env.write(HDR["AVR_CMD"], HDR["AVR_CMD_FFE_SWAP"])
    await ClockCycles(dut.clk_i, 3)
    swaps = [value & 1 for value in seen]
    assert sum(swaps) == 1, f"swap pulse seen {sum(swaps)} times"
    seen.clear()
    await env.write(HDR["AVR_FFE_SHADOW(0)"] + 4 * 3, 0xA5)
    await ClockCycles(dut.clk_i, 3)
    writes = [value for value in seen if (value >> 14) & 1]
    assert len(writes) == 1, "one coefficient write strobe"
    assert (writes[0] >> 1) & 0xFF == 0xA5
    assert (writes[0] >> 9) & 0x1F == 3


@cocotb.test()
async def access_during_and_after_reset(dut):
    env = Env(dut)
    cocotb.start_soon(Clock(dut.clk_i, 3012, unit="ps").start())
    for name in ["cap_status_i", "ffe_status_i", "cdr_status_i", "cw_status_i",
                 "dp_reset_active_i"]:
        getattr(dut, name).value = 0
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 2)
    write = cocotb.start_soon(env.apb.write(HDR["AVR_DET_CFG"], 0x9))
    await ClockCycles(dut.clk_i, 5)
    assert not write.done(), "a transfer completed while the block was in reset"
    assert int(dut.pready_o.value) == 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await with_timeout(write, 200, "ns")
    assert await env.read(HDR["AVR_DET_CFG"]) == 0x9
    await env.write(HDR["AVR_ENABLE"], 0x5)
    assert await env.read(HDR["AVR_ENABLE"]) == 0x5
