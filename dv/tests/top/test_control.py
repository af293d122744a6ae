import cocotb
import numpy as np

from bench import (BUILD, SUB_ADCS, SYMS, TAPS, Bench, BenchCheckError, access_cycle, bench_check, load_channel,
                   model_check, read_seq)
from dv.model import adapt
from dv.model import frontend as fe
from dv.model import seq

MAIN_TAP = fe.MAIN_TAP
PRE_TAP = adapt.PRE_CURSOR_TAP


def check_model(bench, limit=8):
    bench_check(model_check(bench, limit=limit, detector=False))


async def read_taps(bench, bank):
    base = fe.ADDR_FFE_ACTIVE if bank == "active" else fe.ADDR_FFE_SHADOW
    return [await bench.read(base + 4 * t) for t in range(TAPS)]


async def write_shadow(bench, taps):
    for t, coef in enumerate(taps):
        await bench.write(fe.ADDR_FFE_SHADOW + 4 * t, coef & 0xFF)


async def read_values(bench):
    """Target, levels, trims and active taps as register words."""
    return {"target": await bench.read(fe.ADDR_DET_TARGET), "levels": await bench.read(fe.ADDR_DET_LEVELS),
            "trims": [await bench.read(fe.ADDR_TRIM + 4 * k) for k in range(SUB_ADCS)],
            "taps": await read_taps(bench, "active")}


def tap_set(rng):
    """Distinct taps, main tap included, as register bytes."""
    return [int(v) & 0xFF for v in rng.integers(-40, 41, TAPS)]


def trim_set(rng):
    return [int(g) << 16 | (int(o) & 0xFF) for o, g in zip(rng.integers(-60, 61, SUB_ADCS),
                                                           rng.integers(200, 320, SUB_ADCS))]


async def write_start_set(bench, taps, target, levels, trims):
    for t, coef in enumerate(taps):
        await bench.write(adapt.ADDR_START_TAP + 4 * t, coef)
    await bench.write(adapt.ADDR_START_TARGET, target)
    await bench.write(adapt.ADDR_START_LEVELS, levels)
    for k, word in enumerate(trims):
        await bench.write(adapt.ADDR_START_TRIM + 4 * k, word)


def compare_values(name, seen, expected):
    """expected holds only the groups to check; returns failure strings."""
    wrong = []
    for key, value in expected.items():
        if seen[key] != value:
            shown = value if isinstance(value, list) else f"{value:#010x}"
            got = seen[key] if isinstance(seen[key], list) else f"{seen[key]:#010x}"
            wrong.append(f"{name}: {key} reads {got}, expected {shown}")
    return wrong


async def wait_restart(bench, before, limit=2000):
    """Polls SEQ_RESTARTS_C until the CDR_TIMEOUT count passes before."""
    start = len(bench.records)
    while len(bench.records) < start + limit:
        count = await bench.read(seq.ADDR_SEQ_RESTARTS + 8) & 0xFFFF
        if count > before:
            return count
    return None


# start-set load against freeze and bank swap (adapt.rst, Start set and Requests that meet)
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def control_start_set(dut):
    _, channel = load_channel(0.5, seed=500)
    bench = Bench(dut, channel=channel, max_cycles=40000, seed=500)
    # a zero input keeps the loss-of-signal flag set, so in automatic mode
    # the lane stays in CDR acquire and nothing adapts
    bench.force_input("zero", 10 ** 9)
    await bench.reset()
    rng = np.random.default_rng(500)
    failures = []

    # manual load with the estimates frozen
    start_taps = tap_set(rng)
    start_target = 0x1030
    start_levels = 0x4418_E8BC
    start_trims = trim_set(rng)
    await write_start_set(bench, start_taps, start_target, start_levels, start_trims)
    first_shadow = tap_set(rng)
    await write_shadow(bench, first_shadow)
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.ESTIMATES << 8)
    await bench.write(fe.ADDR_DET_TARGET, 0x0C38)
    bank = await bench.read(fe.ADDR_STATUS) >> 3 & 1
    await bench.write(fe.ADDR_CMD, fe.CMD_START_LOAD)
    seen = await read_values(bench)
    failures += compare_values("load, estimates frozen", seen,
                               {"target": 0x0C38, "levels": start_levels, "trims": start_trims, "taps": start_taps})
    if await read_taps(bench, "shadow") != first_shadow or (await bench.read(fe.ADDR_STATUS) >> 3 & 1) != bank:
        failures.append("load, estimates frozen: the load touched the shadow bank or swapped")

    # load and swap in one write, no group frozen: the banks swap, and the
    # start taps land in the bank that is active after the swap
    await bench.write(adapt.ADDR_ADAPT_CTRL, 0)
    second = tap_set(rng)
    await write_shadow(bench, second)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    third = tap_set(rng)
    await write_shadow(bench, third)
    await bench.write(fe.ADDR_DET_TARGET, 0x0C38)
    await write_start_set(bench, start_taps[::-1], 0x0E3A, 0x4016_EAC0, start_trims[::-1])
    bank = await bench.read(fe.ADDR_STATUS) >> 3 & 1
    await bench.write(fe.ADDR_CMD, fe.CMD_START_LOAD | fe.CMD_FFE_SWAP)
    both = access_cycle(bench, fe.ADDR_CMD, fe.CMD_START_LOAD | fe.CMD_FFE_SWAP)
    seen = await read_values(bench)
    failures += compare_values("load and swap", seen, {"target": 0x0E3A, "levels": 0x4016_EAC0,
                                                       "trims": start_trims[::-1], "taps": start_taps[::-1]})
    shadow = await read_taps(bench, "shadow")
    if shadow != second:
        failures.append(f"load and swap: shadow bank {shadow}, expected the bank active before the swap {second}")
    if (await bench.read(fe.ADDR_STATUS) >> 3 & 1) == bank:
        failures.append("load and swap: STATUS.FFE_BANK did not change")

    # the same with the taps frozen: the swap alone acts on the banks
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.TAPS << 8)
    await bench.write(fe.ADDR_CMD, fe.CMD_START_LOAD | fe.CMD_FFE_SWAP)
    frozen_both = access_cycle(bench, fe.ADDR_CMD, fe.CMD_START_LOAD | fe.CMD_FFE_SWAP)
    if await read_taps(bench, "active") != second or await read_taps(bench, "shadow") != start_taps[::-1]:
        failures.append("load and swap, taps frozen: the banks are not the swapped pair")
    await bench.write(adapt.ADDR_ADAPT_CTRL, 0)

    # automatic mode: the first entry into CDR acquire after the hardware reset loads the start set
    await bench.reset()
    reset_seen = await read_values(bench)
    reset_taps = [0x40 if t == MAIN_TAP else 0 for t in range(TAPS)]
    failures += compare_values("after the hardware reset", reset_seen,
                               {"target": adapt.TARGET_RESET, "levels": adapt.LEVELS_RESET,
                                "trims": [adapt.TRIM_RESET] * SUB_ADCS, "taps": reset_taps})
    start_reset = [int(adapt.START_TAP_RESET.get(t, 0)) & 0xFF for t in range(TAPS)]
    await bench.write(seq.ADDR_SEQ_CDR_TIMEOUT, 8)
    await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
    status = await read_seq(bench)
    seen = await read_values(bench)
    failures += compare_values("first entry after the hardware reset", seen,
                               {"target": adapt.START_TARGET_RESET, "levels": adapt.LEVELS_RESET,
                                "trims": [adapt.TRIM_RESET] * SUB_ADCS, "taps": start_reset})
    if status["step"] != seq.CDR_ACQUIRE:
        failures.append(f"automatic mode with zero input: step {seq.STEP_NAMES[status['step']]}")

    # a frozen group is not loaded on a re-entry, an unfrozen one is
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.ESTIMATES << 8)
    await bench.write(fe.ADDR_DET_TARGET, 0x0C38)
    await bench.write(fe.ADDR_DET_LEVELS, 0x3010_F0D0, error=True)
    await bench.write(adapt.ADDR_START_LEVELS, 0x4418_E8BC)
    await bench.write(adapt.ADDR_START_TARGET, 0x1030)
    count = await bench.read(seq.ADDR_SEQ_RESTARTS + 8) & 0xFFFF
    count = await wait_restart(bench, count)
    seen = await read_values(bench)
    failures += compare_values("re-entry, estimates frozen", seen, {"target": 0x0C38, "levels": 0x4418_E8BC})
    await bench.write(adapt.ADDR_ADAPT_CTRL, 0)
    count = await wait_restart(bench, count or 0)
    seen = await read_values(bench)
    failures += compare_values("re-entry, nothing frozen", seen, {"target": 0x1030})
    if count is None:
        failures.append("no CDR_TIMEOUT restart within 2,000 cycles at a timeout of 128 cycles")

    # the first entry after a data-path reset in automatic mode
    await bench.write(adapt.ADDR_START_TARGET, 0x1838)
    await bench.write(fe.ADDR_CTRL, 1)
    await bench.cycles(10)
    await bench.write(fe.ADDR_CTRL, 0)
    await bench.cycles(4)
    status = await read_seq(bench)
    seen = await read_values(bench)
    failures += compare_values("first entry after the data-path reset", seen, {"target": 0x1838})
    if status["step"] != seq.CDR_ACQUIRE or status["restarts"][seq.CAUSE_CDR_TIMEOUT] > 1:
        failures.append(f"after the data-path reset: {status}")

    check_model(bench)
    # the command pulse follows the access phase; both requests must reach the units in one cycle
    for name, index in (("load and swap", both), ("load and swap, taps frozen", frozen_both)):
        window = bench.model_out[index:index + 3]
        if not any(out["swap"] and out["control"].start_load for out in window):
            raise BenchCheckError(f"{name}: the model never sees the swap and the load in one cycle, so the case "
                                  f"was not reached ({[(out['swap'], out['control'].start_load) for out in window]})")
    assert not failures, "\n".join(failures)


# every adapted value stays inside its register range
CLAMP_POLLS = 200


def edges_of(value_bits, signed):
    return (-(1 << (value_bits - 1)), (1 << (value_bits - 1)) - 1) if signed else (0, (1 << value_bits) - 1)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def control_clamps(dut):
    """Manual adaptation of every group with step exponent 1 on random
    input, from values at the ends of their ranges. The RTL must match the
    model, which clamps as adapt.rst gives, and no value may wrap: one poll
    takes 14 cycles, so at most one update falls between two reads of a
    register, and an update moves a value by at most N/2 LSB while a wrap
    moves it by at least 256 - N/2."""
    bench = Bench(dut, channel=None, max_cycles=40000, seed=510)
    await bench.reset()
    rng = np.random.default_rng(510)
    edge_taps = [(127 if t % 2 else -128) if t != MAIN_TAP else 64 for t in range(TAPS)]
    await write_shadow(bench, edge_taps)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    await bench.write(fe.ADDR_DET_TARGET, (-95 & 0xFF) << 8 | 127)
    await bench.write(fe.ADDR_DET_LEVELS, 0x7F0A_F680)
    for k in range(SUB_ADCS):
        await bench.write(fe.ADDR_TRIM + 4 * k, (511 if k % 2 else 1) << 16 | ((127 if k % 2 else -128) & 0xFF))
    await bench.write(adapt.ADDR_ADAPT_STEP, 0x1111)
    await bench.write(adapt.ADDR_ADAPT_CTRL, 0xF)
    await bench.write(fe.ADDR_ENABLE, 0xF << fe.ENABLE_ADAPT_SHIFT)

    watched = [(fe.ADDR_DET_TARGET, [(0, 8, True), (8, 8, True)]),
               (fe.ADDR_DET_LEVELS, [(8 * l, 8, True) for l in range(4)])]
    taps = [int(t) for t in rng.choice([t for t in range(TAPS) if t != MAIN_TAP], 3, replace=False)]
    subs = [int(k) for k in rng.choice(SUB_ADCS, 2, replace=False)]
    watched += [(fe.ADDR_FFE_ACTIVE + 4 * t, [(0, 8, True)]) for t in taps]
    watched += [(fe.ADDR_TRIM + 4 * k, [(0, 8, True), (16, 9, False)]) for k in subs]
    history = {(addr, shift): [] for addr, fields in watched for shift, _, _ in fields}
    for _ in range(CLAMP_POLLS):
        for addr, fields in watched:
            word = await bench.read(addr)
            for shift, bits, is_signed in fields:
                raw = word >> shift & ((1 << bits) - 1)
                history[(addr, shift)].append(fe.signed(raw, bits) if is_signed else raw)
    updates = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
    await bench.write(fe.ADDR_ENABLE, 0)

    check_model(bench)
    failures = []
    limit = SYMS // 2
    at_edge = {}
    for addr, fields in watched:
        for shift, bits, is_signed in fields:
            values = history[(addr, shift)]
            low, high = edges_of(bits, is_signed)
            jumps = [(a, b) for a, b in zip(values, values[1:]) if abs(b - a) > limit]
            if jumps:
                failures.append(f"{addr:#05x} bits {shift}+: moved by more than {limit} between two reads, "
                                f"a wrap: {jumps[:3]}")
            at_edge[f"{addr:#05x}[{shift}]"] = sum(v in (low, high) for v in values)
    dut._log.info(f"{updates} updates; reads at a range end per field: {at_edge}")
    if updates < CLAMP_POLLS // 4:
        raise BenchCheckError(f"only {updates} updates, so the clamps were not exercised")
    if not all(at_edge[f"{addr:#05x}[{shift}]"] for addr, fields in watched[2:] for shift, _, _ in fields[:1]):
        raise BenchCheckError(f"a watched tap or trim offset never read at a range end: {at_edge}")
    assert not failures, "\n".join(failures)
