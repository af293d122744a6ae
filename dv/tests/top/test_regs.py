import logging
import random
import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from bench import (APB_OPTIONAL, APB_SIGNALS, BUILD, LANES, PERIOD_PS, SUB_ADCS, SYMS, TAPS, apb_cycle_by_hand,
                   release_bus)
from dv.model import adapt, cdr, tx
from dv.model.timing_corr import SLOPE_TAPS

ROOT = Path(__file__).resolve().parents[3]
WATCHDOG_US = 400
MAX_SUB_ADCS = 32
MAIN_TAP = 4
TRIM_FIELDS = 0x01FF_00FF
TAP_FIELDS = 0x0000_00FF
RATIO_RESET = 96

# group bits of ADAPT_CTRL, and the value register each group owns
GROUP_ESTIMATES = 1 << 1
GROUP_LEVELS = 1 << 2
GROUP_TRIMS = 1 << 3
GROUP_SLOPES = 1 << 4
ALL_GROUPS = 0x1F
SLOPE_FIELDS = 0x0000_00FF


def parse_header():
    text = (ROOT / "sw" / "avr_rxdsp_regs.h").read_text()
    macros = {}
    for name, value in re.findall(r"^#define\s+(AVR_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", text, re.M):
        macros[name] = int(value, 0)
    for name, value in re.findall(r"^#define\s+(AVR_\w+)\s+\(1u << (\d+)\)\s*$", text, re.M):
        macros[name] = 1 << int(value)
    for name, base, stride in re.findall(
            r"^#define\s+(AVR_\w+)\(\w\)\s+\((0x[0-9A-Fa-f]+)u \+ (4|0x10)u", text, re.M):
        macros[name + "(0)"] = int(base, 16)
        macros[name + "(stride)"] = int(stride, 0)
    return macros


HDR = parse_header()


def documented():
    """Registers from the documents: name -> (address, access, reset, fields).

    Access is RW, RO or W1P. Fields is the mask of the read-write bits. Arrays
    are expanded over the entries this build maps."""
    build_id = {"large": 0x0218_20A0, "small": 0x010C_1050}[BUILD]
    cdr_cfg = {"large": 0x0000_0F07, "small": 0x0000_1008}[BUILD]
    cdr_acq = cdr.ACQ_RESET[BUILD]
    cdr_rot = cdr.ROT_CFG_RESET[BUILD]
    table = {
        # interface.rst
        "ID": (0x000, "RO", 0x4156_5258, 0),
        "BUILD": (0x004, "RO", build_id, 0),
        "CTRL": (0x008, "RW", 0, 0x0000_0001),
        "CMD": (0x00C, "W1P", 0, 0),
        "STATUS": (0x010, "RO", 0, 0),
        "ENABLE": (0x014, "RW", 0, 0x0000_01FF),
        "DEC_CFG": (0x018, "RW", 0, 0x0000_0003),
        "DEC_STATUS": (0x01C, "RO", 0, 0),
        "CAP_STAT_CFG": (0x180, "RW", 0x0000_000A, 0x0000_1F0F),
        "CAP_STAT_SUM": (0x184, "RO", 0, 0),
        "CAP_STAT_MAG": (0x188, "RO", 0, 0),
        "DET_CFG": (0x408, "RW", 0x0000_0002, 0x0000_000F),
        "CW_STATUS": (0x500, "RO", 0, 0),
        "CW_COUNT": (0x504, "RO", 0, 0),
        "CW_COSET": (0x508, "RO", tx.COSET_B << 16 | tx.COSET_A, 0),
        "CW_PROGRESS": (0x50C, "RO", 0, 0),
        # cdr.rst
        "CDR_CFG": (0x300, "RW", cdr_cfg, 0x0001_1F1F),
        "CDR_LOCK_CFG": (0x304, "RW", 0x0823_2008, 0xFFFF_FF0F),
        "CDR_STATUS": (0x308, "RO", 0, 0),
        "CDR_INTEG": (0x30C, "RO", 0, 0),
        "CDR_PHASE": (0x310, "RO", 0, 0),
        "CDR_ACQ_CFG": (0x314, "RW", cdr_acq, 0x0137_1F37),
        "CDR_LIMIT_CFG": (0x318, "RW", 0x0000_20F8, 0x0000_FFFF),
        "CDR_EYE_CFG": (0x31C, "RW", 0x0000_6017, 0x0000_FF3F),
        "CDR_EYE_COUNT": (0x320, "RO", 0, 0),
        "CDR_FD_COUNT": (0x324, "RO", 0, 0),
        "CDR_ROT_CFG": (0x328, "RW", cdr_rot, 0x1FFF_1FFF),
        "CDR_ROT_SUM": (0x32C, "RO", 0, 0),
        "CDR_MAG_CFG": (0x330, "RW", 0x0001_0421, 0x0001_0777),
        "CDR_MAG_SUM": (0x334, "RO", 0, 0),
        "CDR_MAG_FLOOR": (0x338, "RO", 0, 0),
        # adapt.rst
        "DET_TARGET": (0x400, "RW", 0x0000_2040, 0x0000_FFFF),
        "DET_LEVELS": (0x404, "RW", 0x3C14_ECC4, 0xFFFF_FFFF),
        "ADAPT_CTRL": (0x600, "RW", 0, 0x0000_1F1F),
        "ADAPT_STEP": (0x604, "RW", *adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][::-1]),
        "ADAPT_CFG": (0x608, "RW", 0x0040_6005, 0x00FF_FF0F),
        "ADAPT_STATUS": (0x60C, "RO", 0, 0),
        "START_TARGET": (0x610, "RW", 0x0000_1428, 0x0000_FFFF),
        "START_LEVELS": (0x614, "RW", 0x3C14_ECC4, 0xFFFF_FFFF),
        # control.rst
        "SEQ_CTRL": (0x800, "RW", 0x0000_0400, 0x0000_0F03),
        "SEQ_CDR_TIMEOUT": (0x804, "RW", 0x0000_0200, 0x0000_FFFF),
        "SEQ_EQ_DWELL": (0x808, "RW", 0x0000_0020, 0x0000_FFFF),
        "SEQ_EST_DWELL": (0x80C, "RW", 0x0000_0200, 0x0000_FFFF),
        "SEQ_EST_TIMEOUT": (0x810, "RW", 0x0000_0400, 0x0000_FFFF),
        "SEQ_LOCK_TIMEOUT": (0x814, "RW", 0x0000_0080, 0x0000_FFFF),
        "SEQ_LOS_CFG": (0x818, "RW", 0x0000_0806, 0x0000_FF0F),
        "SEQ_STATUS": (0x81C, "RO", 0, 0),
        "SEQ_LOS_STAT": (0x820, "RO", 0, 0),
        "SEQ_RESTARTS_A": (0x824, "RO", 0, 0),
        "SEQ_RESTARTS_B": (0x828, "RO", 0, 0),
        "SEQ_RESTARTS_C": (0x82C, "RO", 0, 0),
        "SEQ_RESTARTS_D": (0x830, "RO", 0, 0),
        # mon.rst
        "MON_CFG": (0x900, "RW", 0, 0x07FF_F113),
        "MON_CMD": (0x904, "W1P", 0, 0),
        "MON_STATUS": (0x908, "RO", 0, 0),
        "MON_DISAGREE": (0x910, "RO", 0, 0),
        "MON_COMPARED": (0x914, "RO", 0, 0),
        "PRBS_ERRORS": (0x940, "RO", 0, 0),
        "PRBS_BITS": (0x944, "RO", 0, 0),
        "HIST_INDEX": (0x980, "RW", 0, 0x0000_007F),
        "HIST_DATA": (0x984, "RO", 0, 0),
        # timing_corr.rst
        "TC_CFG": (0xA00, "RW", 0x0000_8801, 0x0000_FF01),
    }
    for lane in range(LANES):
        for offset, name in enumerate(("CODEWORDS", "CORRECTED", "UNCORRECTABLE", "BITS")):
            table[f"FEC_{name}({lane})"] = (0x920 + 0x10 * lane + 4 * offset, "RO", 0, 0)
    for k in range(SUB_ADCS):
        table[f"TRIM({k})"] = (0x100 + 4 * k, "RW", 0x0100_0000, TRIM_FIELDS)
        table[f"START_TRIM({k})"] = (0x700 + 4 * k, "RW", 0x0100_0000, TRIM_FIELDS)
    for t in range(TAPS):
        coef = 0x40 if t == MAIN_TAP else 0
        table[f"FFE_SHADOW({t})"] = (0x200 + 4 * t, "RW", coef, TAP_FIELDS)
        table[f"FFE_ACTIVE({t})"] = (0x280 + 4 * t, "RO", coef, 0)
        start = {MAIN_TAP - 1: 0xF8, MAIN_TAP: 0x40, MAIN_TAP + 1: 0xE8}.get(t, 0)
        table[f"START_TAP({t})"] = (0x680 + 4 * t, "RW", start, TAP_FIELDS)
    for m in range(SLOPE_TAPS):
        table[f"START_SLOPE({m})"] = (0x640 + 4 * m, "RW", adapt.START_SLOPE_RESET[m] & 0xFF, SLOPE_FIELDS)
        table[f"SLOPE({m})"] = (0xA40 + 4 * m, "RW", adapt.SLOPE_RESET[m] & 0xFF, SLOPE_FIELDS)
    return table


DOC = documented()
ADDR = {name: entry[0] for name, entry in DOC.items()}
# written in the tests of their own rules, never at random
SPECIAL = {"CTRL", "ADAPT_CTRL", "SEQ_CTRL"}
RATIO_RULE = {"DET_TARGET", "START_TARGET"}


def array_holes():
    """Array entries past the ones this build maps, up to the end of each array's slot."""
    holes = [0x100 + 4 * k for k in range(SUB_ADCS, MAX_SUB_ADCS)]
    holes += [0x700 + 4 * k for k in range(SUB_ADCS, MAX_SUB_ADCS)]
    for base in (0x200, 0x280, 0x680):
        holes += [base + 4 * t for t in range(TAPS, MAX_SUB_ADCS)]
    holes += [0x920 + 0x10 * lane + 4 * offset for lane in range(LANES, 2) for offset in range(4)]
    # the slope taps take five words of sixteen in each of their slots
    holes += [base + 4 * m for base in (0x640, 0xA40) for m in range(SLOPE_TAPS, 16)]
    return holes


def header_entry(name):
    """Header address and reset macro of a documented register, None where missing."""
    array = re.match(r"(\w+)\((\d+)\)$", name)
    if array:
        base, index = array.group(1), int(array.group(2))
        address = HDR.get(f"AVR_{base}(0)")
        address = None if address is None else address + HDR[f"AVR_{base}(stride)"] * index
        if base == "START_TAP" and "AVR_FFE_MAIN_TAP" in HDR:
            names = {-1: "PRE", 0: "MAIN", 1: "POST"}
            offset = index - HDR["AVR_FFE_MAIN_TAP"]
            reset = HDR.get(f"AVR_START_TAP_{names[offset]}_RESET") if offset in names else 0
        elif base in ("FFE_SHADOW", "FFE_ACTIVE") and "AVR_FFE_MAIN_RESET" in HDR:
            reset = HDR["AVR_FFE_MAIN_RESET"] if index == HDR.get("AVR_FFE_MAIN_TAP") else 0
        elif f"AVR_{base}_RESET_{index}" in HDR:
            reset = HDR[f"AVR_{base}_RESET_{index}"]
        else:
            reset = HDR.get(f"AVR_{base}_RESET")
        return address, reset
    address = HDR.get(f"AVR_{name}")
    reset = HDR.get(f"AVR_{name}_RESET", HDR.get(f"AVR_{name}_RESET_{BUILD.upper()}"))
    if name == "ID":
        reset = HDR.get("AVR_ID_VALUE")
    return address, reset


def header_field_mask(name):
    """Union of the header's mask and bit macros of a register, None if it has none."""
    prefix = f"AVR_{name}_"
    longer = [f"AVR_{other}_" for other in DOC if other.startswith(name + "_")]
    found = [value for macro, value in HDR.items()
             if macro.startswith(prefix) and "(" not in macro
             and not any(macro.startswith(other) for other in longer)
             and not macro[len(prefix):].startswith("RESET") and not macro.endswith("_SHIFT")]
    if not found:
        return None
    mask = 0
    for value in found:
        mask |= value
    return mask


class Env:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        dut.rst_ni.value = 0
        dut.adc_i.value = 0
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        bus = ApbBus(dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=200)
        self.apb.return_int = True
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())

    async def reset(self):
        self.dut.rst_ni.value = 0
        await ClockCycles(self.dut.clk_i, 4)
        await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        await ClockCycles(self.dut.clk_i, 3)

    async def read(self, addr, error=False):
        return int(await self.apb.read(addr, error_expected=error))

    async def write(self, addr, data, strb=0xF, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)


def strobe_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_header(dut):
    """Every register of the documents against the C header."""
    env = Env(dut)
    await env.reset()
    wrong = []
    arrays = set()
    for name, (address, access, reset, _) in DOC.items():
        header_address, header_reset = header_entry(name)
        base = name.split("(")[0]
        if base in arrays:
            continue
        if base != name and (header_address != address or header_reset != reset):
            arrays.add(base)
        if header_address is None:
            wrong.append(f"{name}: no address in the header, documented {address:#05x}")
            continue
        if header_address != address:
            wrong.append(f"{name}: header address {header_address:#05x}, documented {address:#05x}")
        if header_reset is None:
            if access == "RW":
                wrong.append(f"{name}: no reset macro in the header, documented {reset:#010x}")
            else:
                dut._log.info(f"{name} ({access}): no reset macro in the header, documented {reset:#010x}")
        elif header_reset != reset:
            wrong.append(f"{name}: header reset {header_reset:#010x}, documented {reset:#010x}")

    # read-write fields of the header against the documented ones
    for name, (_, access, _, fields) in DOC.items():
        if access != "RW" or "(" in name:
            continue
        header_fields = header_field_mask(name)
        if header_fields is None:
            dut._log.info(f"{name}: no field macros of its own in the header")
        elif header_fields != fields:
            wrong.append(f"{name}: header fields {header_fields:#010x}, documented {fields:#010x}")
    shared = {"TRIM": HDR["AVR_TRIM_OFFSET_MASK"] | HDR["AVR_TRIM_GAIN_MASK"],
              "FFE_SHADOW": HDR["AVR_FFE_COEF_MASK"], "SEQ_CDR_TIMEOUT": HDR["AVR_SEQ_TIME_MASK"],
              "SLOPE": HDR.get("AVR_SLOPE_TAP_MASK"), "START_SLOPE": HDR.get("AVR_START_SLOPE_TAP_MASK")}
    for name, header_fields in shared.items():
        fields = DOC[name if name in DOC else f"{name}(0)"][3]
        if header_fields is None:
            wrong.append(f"{name}: no mask macro in the header, documented {fields:#010x}")
        elif header_fields != fields:
            wrong.append(f"{name}: header fields {header_fields:#010x}, documented {fields:#010x}")

    if HDR.get("AVR_TC_SLOPE_TAPS") != SLOPE_TAPS:
        wrong.append(f"header slope span {HDR.get('AVR_TC_SLOPE_TAPS')}, documented {SLOPE_TAPS}")

    # the build fields the header defines, against the BUILD register
    build = await env.read(ADDR["BUILD"])
    for field, expected in (("SYMBOLS", SYMS), ("SUB_ADCS", SUB_ADCS), ("TAPS", TAPS), ("LANES", LANES)):
        value = (build & HDR[f"AVR_BUILD_{field}_MASK"]) >> HDR[f"AVR_BUILD_{field}_SHIFT"]
        if value != expected:
            wrong.append(f"BUILD.{field} through the header reads {value}, expected {expected}")
    assert not wrong, "header differs from the documents:\n" + "\n".join(wrong)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_reset_values(dut):
    env = Env(dut)
    await env.reset()
    wrong = []
    # the loss-of-signal flag may set once the first window of zero input
    # ends, so the status registers are read first
    first = ["SEQ_STATUS", "STATUS", "SEQ_LOS_STAT"]
    order = first + [name for name, entry in DOC.items() if entry[1] != "RW" and name not in first]
    order += [name for name, entry in DOC.items() if entry[1] == "RW"]
    for name in order:
        address, _, reset, _ = DOC[name]
        value = await env.read(address)
        if value != reset:
            wrong.append(f"{name} at {address:#05x}: read {value:#010x}, documented {reset:#010x}")
    assert not wrong, "reset values differ:\n" + "\n".join(wrong)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_read_write_strobes(dut):
    env = Env(dut, seed=2)
    await env.reset()
    expected = {name: entry[2] for name, entry in DOC.items()}
    targets = [name for name, entry in DOC.items() if entry[1] == "RW" and name not in SPECIAL]
    refused = 0
    for rounds in range(4):
        for name in targets:
            address, _, _, fields = DOC[name]
            data = env.rng.getrandbits(32)
            strb = 0xF if rounds == 0 else env.rng.randrange(16)
            mask = strobe_mask(strb) & fields
            merged = (expected[name] & ~mask) | (data & mask)
            ratio = expected["ADAPT_CFG"] >> 8 & 0xFF
            error = name in RATIO_RULE and not adapt.ratio_holds(merged, ratio)
            refused += error
            await env.write(address, data, strb, error=error)
            if not error:
                expected[name] = merged
            value = await env.read(address)
            assert value == expected[name], \
                f"{name}: wrote {data:#010x} strobes {strb:#x}, read {value:#010x}, expected {expected[name]:#010x}"
    assert refused, "no target write broke the ratio rule"

    # CTRL takes its one bit, and the data-path reset keeps every register
    await env.write(ADDR["CTRL"], 0xFFFF_FFFF)
    assert await env.read(ADDR["CTRL"]) == 1
    await env.write(ADDR["CTRL"], 0xFFFF_FFFE)
    assert await env.read(ADDR["CTRL"]) == 0
    await ClockCycles(dut.clk_i, 4)
    for name in targets:
        value = await env.read(ADDR[name])
        assert value == expected[name], f"{name} changed across the data-path reset: {value:#010x}"

    # reads leave every register as it was
    for name in reversed(targets):
        value = await env.read(ADDR[name])
        assert value == expected[name], f"{name} changed after reads: {value:#010x}"

    # address bits 1:0 are ignored
    await env.write(ADDR["DET_CFG"] | 3, 0x5)
    assert await env.read(ADDR["DET_CFG"] | 1) == 0x5


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_read_only(dut):
    env = Env(dut, seed=3)
    await env.reset()
    # with the input at zero and every loop off, the status settles within
    # a loss-of-signal and a lock window at their reset lengths
    await ClockCycles(dut.clk_i, 600)
    before_rw = {name: await env.read(entry[0]) for name, entry in DOC.items() if entry[1] == "RW"}
    for name, (address, access, _, _) in DOC.items():
        if access != "RO":
            continue
        before = await env.read(address)
        await env.write(address, ~before & 0xFFFF_FFFF, error=True)
        await env.write(address, 0xFFFF_FFFF, strb=env.rng.randrange(1, 16), error=True)
        after = await env.read(address)
        assert after == before, f"{name}: read {before:#010x}, after refused writes {after:#010x}"
    after_rw = {name: await env.read(entry[0]) for name, entry in DOC.items() if entry[1] == "RW"}
    changed = {name: (f"{before_rw[name]:#010x}", f"{after_rw[name]:#010x}") for name in before_rw
               if before_rw[name] != after_rw[name]}
    assert not changed, f"refused writes to read-only registers changed registers: {changed}"

    # the command register takes its pulses and reads 0
    await env.write(ADDR["CMD"], 0)
    assert await env.read(ADDR["CMD"]) == 0


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_unmapped(dut):
    env = Env(dut, seed=4)
    await env.reset()
    mapped = {entry[0] for entry in DOC.values()}
    unmapped = [address for address in range(0, 0x1000, 4) if address not in mapped]
    # the word after every run of mapped words, and the first and last word of every window
    edges = {address + 4 for address in mapped if address + 4 < 0x1000 and address + 4 not in mapped}
    edges |= {window + end for window in range(0, 0x1000, 0x100) for end in (0, 0xFC)} - mapped
    sample = sorted(edges) + env.rng.sample(sorted(set(unmapped) - edges), 96) + array_holes()
    before = {name: await env.read(entry[0]) for name, entry in DOC.items() if entry[1] == "RW"}
    for address in sample:
        await env.read(address, error=True)
        await env.write(address, 0xFFFF_FFFF, error=True)
        await env.write(address | 2, 0x5A5A_5A5A, strb=env.rng.randrange(16), error=True)
    after = {name: await env.read(entry[0]) for name, entry in DOC.items() if entry[1] == "RW"}
    changed = {name: (f"{before[name]:#010x}", f"{after[name]:#010x}") for name in before
               if before[name] != after[name]}
    assert not changed, f"unmapped writes changed registers: {changed}"


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_ownership(dut):
    """Refused writes of owned values, of the post-cursor ratio and of ENABLE."""
    env = Env(dut, seed=5)
    await env.reset()
    values = {"TRIM(0)": (GROUP_TRIMS, 0x0123_0045), "DET_TARGET": (GROUP_ESTIMATES, 0x0000_1838),
              "DET_LEVELS": (GROUP_LEVELS, 0x4010_F0C0), "SLOPE(3)": (GROUP_SLOPES, 0x0000_00C5)}

    # one group at a time through MANUAL, then FREEZE gives it back
    for name, (group, data) in values.items():
        await env.write(ADDR["ADAPT_CTRL"], group)
        assert await env.read(ADDR["ADAPT_STATUS"]) & ALL_GROUPS == group
        before = await env.read(ADDR[name])
        await env.write(ADDR[name], data, error=True)
        assert await env.read(ADDR[name]) == before, f"{name} changed by a refused write"
        for other, (other_group, other_data) in values.items():
            if other_group != group:
                await env.write(ADDR[other], other_data)
                assert await env.read(ADDR[other]) == other_data
        await env.write(ADDR["ADAPT_CTRL"], group << 8 | group)
        assert await env.read(ADDR["ADAPT_STATUS"]) & ALL_GROUPS == 0
        await env.write(ADDR[name], data)
        assert await env.read(ADDR[name]) == data
    await env.write(ADDR["ADAPT_CTRL"], 0)

    # the ratio rule at its edges, with RATIO as it is in the cycle of the write
    for name in sorted(RATIO_RULE):
        await env.write(ADDR[name], 0x3040)
        assert await env.read(ADDR[name]) == 0x3040
        await env.write(ADDR[name], 0x3140, error=True)
        await env.write(ADDR[name], 0xD040)
        await env.write(ADDR[name], 0x6080)
        await env.write(ADDR[name], 0x6180, error=True)
        await env.write(ADDR[name], 0x7F00, strb=0b0010, error=True)
        assert await env.read(ADDR[name]) == 0x6080
        await env.write(ADDR["ADAPT_CFG"], 0x8005)
        await env.write(ADDR[name], 0x7F00, strb=0b0010)
        assert await env.read(ADDR[name]) == 0x7F80
        await env.write(ADDR[name], 0x7F7F)
        await env.write(ADDR["ADAPT_CFG"], RATIO_RESET << 8 | 0x05)
        assert await env.read(ADDR[name]) == 0x7F7F, "a write of RATIO changed an estimate"
        await env.write(ADDR[name], 0x7F7F, error=True)
        await env.write(ADDR[name], 0x2040)

    # automatic mode owns every value and refuses ENABLE
    await env.write(ADDR["ENABLE"], 0x04)
    await env.write(ADDR["SEQ_CTRL"], 0x0401)
    assert await env.read(ADDR["STATUS"]) >> 4 & 1 == 1
    await env.write(ADDR["ENABLE"], 0x03, error=True)
    assert await env.read(ADDR["ENABLE"]) == 0x04
    assert await env.read(ADDR["ADAPT_STATUS"]) & ALL_GROUPS == ALL_GROUPS
    for name, (_, data) in values.items():
        before = await env.read(ADDR[name])
        await env.write(ADDR[name], data ^ 0x0101, error=True)
        assert await env.read(ADDR[name]) == before, f"{name} took a write in automatic mode"
    await env.write(ADDR["START_TARGET"], 0x1838)
    assert await env.read(ADDR["START_TARGET"]) == 0x1838
    await env.write(ADDR["SEQ_CTRL"], 0x0400)
    assert await env.read(ADDR["STATUS"]) >> 4 & 1 == 0
    await env.write(ADDR["ENABLE"], 0x03)
    assert await env.read(ADDR["ENABLE"]) == 0x03


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_ffe_swap(dut):
    """One bank exchange per FFE_SWAP write, seen through the banks and STATUS."""
    env = Env(dut, seed=6)
    await env.reset()
    reset_bank = [0x40 if t == MAIN_TAP else 0 for t in range(TAPS)]
    shadow = [env.rng.getrandbits(8) for _ in range(TAPS)]
    for t, coef in enumerate(shadow):
        await env.write(ADDR[f"FFE_SHADOW({t})"], 0xA5A5_A500 | coef, strb=0b0001)
    for t in range(TAPS):
        assert await env.read(ADDR[f"FFE_SHADOW({t})"]) == shadow[t]
        assert await env.read(ADDR[f"FFE_ACTIVE({t})"]) == reset_bank[t]
    bank = await env.read(ADDR["STATUS"]) >> 3 & 1

    await env.write(ADDR["CMD"], HDR["AVR_CMD_FFE_SWAP"])
    assert await env.read(ADDR["CMD"]) == 0
    assert await env.read(ADDR["STATUS"]) >> 3 & 1 == bank ^ 1
    assert [await env.read(ADDR[f"FFE_ACTIVE({t})"]) for t in range(TAPS)] == shadow
    assert [await env.read(ADDR[f"FFE_SHADOW({t})"]) for t in range(TAPS)] == reset_bank

    await env.write(ADDR["CMD"], HDR["AVR_CMD_FFE_SWAP"])
    assert await env.read(ADDR["STATUS"]) >> 3 & 1 == bank
    assert [await env.read(ADDR[f"FFE_ACTIVE({t})"]) for t in range(TAPS)] == reset_bank
    assert [await env.read(ADDR[f"FFE_SHADOW({t})"]) for t in range(TAPS)] == shadow


async def sample_response(dut):
    await ReadOnly()
    return int(dut.pready_o.value), int(dut.pslverr_o.value), int(dut.prdata_o.value)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_hw_reset_access(dut):
    env = Env(dut, seed=7)
    await env.reset()
    await env.write(ADDR["DET_CFG"], 0x5)

    # a write started during the hardware reset waits in its access phase
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    await apb_cycle_by_hand(dut, ADDR["DET_CFG"], True, 0x9)
    for _ in range(5):
        pready, _, _ = await sample_response(dut)
        assert pready == 0, "pready high during the hardware reset"
        await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    pready, _, _ = await sample_response(dut)
    assert pready == 0, "pready high in the cycle after the first edge of the release"
    await RisingEdge(dut.clk_i)
    pready, pslverr, _ = await sample_response(dut)
    assert pready == 1 and pslverr == 0, "the held write did not complete in the first cycle out of reset"
    await RisingEdge(dut.clk_i)
    release_bus(dut)
    assert await env.read(ADDR["DET_CFG"]) == 0x9

    # a read whose setup phase is the first cycle out of reset
    await env.write(ADDR["DET_LEVELS"], 0x1122_3344)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    await apb_cycle_by_hand(dut, ADDR["DET_LEVELS"], False)
    pready, pslverr, prdata = await sample_response(dut)
    await RisingEdge(dut.clk_i)
    release_bus(dut)
    assert pready == 1 and pslverr == 0, "the first access after the release waited"
    assert prdata == DOC["DET_LEVELS"][2], f"DET_LEVELS read {prdata:#010x} after the hardware reset"
    assert await env.read(ADDR["DET_CFG"]) == DOC["DET_CFG"][2]


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
async def regs_idle_bus(dut):
    """Address, data and PWRITE may take any value while PSEL is low, and
    nothing may be written from them."""
    env = Env(dut, seed=11)
    await env.reset()
    idle = {"DET_CFG": 0x9, "DEC_CFG": 0x3, "CAP_STAT_CFG": 0x0000_1205, "SEQ_LOS_CFG": 0x1234}
    for name, data in idle.items():
        await FallingEdge(dut.clk_i)
        dut.paddr_i.value = ADDR[name]
        dut.pwrite_i.value = 1
        dut.pwdata_i.value = data
        dut.pstrb_i.value = 0xF
        dut.psel_i.value = 0
        dut.penable_i.value = 0
        await ClockCycles(dut.clk_i, 4)
    await FallingEdge(dut.clk_i)
    release_bus(dut)
    for name in idle:
        value = await env.read(ADDR[name])
        assert value == DOC[name][2], f"{name} read {value:#010x} after an idle bus carried a write"
