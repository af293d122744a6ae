import cocotb
import numpy as np

from bench import (BOUND, BUILD, SUB_ADCS, SYMS, TAPS, TRAFFIC, BenchCheckError, access_cycle, bench_check, bring_up,
                   lanes_flagged, link_for, model_check, payload_check, read_adapted, read_seq)
from dv.model import adapt
from dv.model import frontend as fe
from dv.model import seq

GROUPS = fe.BUILDS[BUILD]["syms"] // 16
PERIOD = 32
# one update with the reset tap step moves a tap from the middle of its LSB
# by at most N/64 LSB, so its value by at most these amounts
TAP_UP = int(np.floor(0.5 + SYMS / 64))
TAP_DOWN = int(np.ceil(SYMS / 64 - 0.5))
# bounds of the adaptation document (Convergence, Bounds)
OFFSET_RMS = 2.0
GAIN_RMS = 3.0
ESTIMATE_WANDER = 4
LEVEL_WANDER = 3


async def read_taps(bench):
    return np.array([fe.signed(await bench.read(fe.ADDR_FFE_ACTIVE + 4 * t), 8) for t in range(TAPS)])


async def read_estimates(bench):
    target = await bench.read(fe.ADDR_DET_TARGET)
    levels = await bench.read(fe.ADDR_DET_LEVELS)
    return (fe.signed(target, 8), fe.signed(target >> 8, 8)), tuple(fe.signed(levels >> (8 * l), 8) for l in range(4))


async def wait_update(bench, limit=4 * PERIOD):
    """Polls ADAPT_STATUS until UPDATES moves; returns the record index of
    the read that saw it, or None."""
    first = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
    start = len(bench.records)
    while len(bench.records) < start + limit:
        if (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16 != first:
            return len(bench.records) - 1
    return None


def tap_updates(bench, first, last):
    """Cycles (record indices) in which the model shows a taps update that
    was written at the edge before them."""
    return [i for i in range(first, min(last, len(bench.model_out)))
            if bench.model_out[i]["adapt"]["updated"] & adapt.TAPS]


async def up_and_running(dut, ratio, seed, extra, bench=None, **link_kwargs):
    """One bench per test: later cases start a new run on the same bench."""
    link = link_for(ratio, seed, **link_kwargs)
    bench, start, found = await bring_up(dut, bench, link, seed=seed, extra_cycles=extra)
    assert found is not None, f"channel {ratio}: no valid codeword after automatic mode"
    await bench.cycles(TRAFFIC)
    return bench, link, found


# 5. bank swap between two updates
@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def adapt_swap_between_updates(dut):
    bench, link, found = await up_and_running(dut, 0.5, 400, 4000)
    failures = []
    old = await read_taps(bench)
    software = old.copy()
    # a distinct set that still leaves the eye open: the outer taps moved by 6
    software[0] += 6
    software[TAPS - 1] -= 6
    for tap, coef in enumerate(software):
        await bench.write(fe.ADDR_FFE_SHADOW + 4 * tap, int(coef) & 0xFF)
    seen = await wait_update(bench)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    swap_write = access_cycle(bench, fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    # after the next update the taps are frozen, so the read sees one update
    next_seen = await wait_update(bench)
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.TAPS << 8)
    frozen = access_cycle(bench, adapt.ADDR_ADAPT_CTRL, adapt.TAPS << 8)
    await bench.cycles(3)
    after = await read_taps(bench)
    await bench.write(adapt.ADDR_ADAPT_CTRL, 0)
    await bench.cycles(TRAFFIC)

    bench_check(model_check(bench, limit=8))
    swap = next(i for i in range(swap_write, len(bench.model_out)) if bench.model_out[i]["swap"])
    before = tap_updates(bench, 0, swap + 1)
    between = tap_updates(bench, swap + 1, frozen + 2)
    dut._log.info(f"old taps {old.tolist()}, software {software.tolist()}, after {after.tolist()}, swap in "
                  f"record {swap}, update polls {seen} and {next_seen}, taps updates shown at {before[-2:]} "
                  f"then {between}, frozen from {frozen + 1}")
    if seen is None or next_seen is None:
        failures.append("ADAPT_STATUS.UPDATES did not move while the lane ran in DATA_VALID")
    # the update before the swap was written at the edge ending cycle before[-1] - 1,
    # the next one was due a period later, and the swap falls strictly between
    if not before or not before[-1] - 1 < swap < before[-1] - 1 + PERIOD:
        raise BenchCheckError(f"the swap in record {swap} does not fall between two updates ({before[-2:]})")
    if len(between) != 1:
        failures.append(f"{len(between)} taps updates between the swap and the freeze, expected one")
    moved = after - software
    if np.any(moved > TAP_UP) or np.any(moved < -TAP_DOWN):
        failures.append(f"taps after the next update moved from the software set by {moved.tolist()}, "
                        f"more than one update allows ({-TAP_DOWN} to {TAP_UP})")
    right, problems = payload_check(bench, link, found)
    failures.extend(problems)
    assert not failures, "\n".join(failures)


# 6. freeze, ownership and step sizes
@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def adapt_freeze_and_steps(dut):
    bench, link, found = await up_and_running(dut, 0.5, 410, 8000)
    failures = []

    # frozen levels and taps do not move
    await bench.write(adapt.ADDR_ADAPT_CTRL, (adapt.LEVELS | adapt.TAPS) << 8)
    frozen_levels = set()
    frozen_taps = set()
    for _ in range(10):
        frozen_levels.add((await read_estimates(bench))[1])
        frozen_taps.add(tuple((await read_taps(bench)).tolist()))
        await bench.cycles(2 * PERIOD)
    if len(frozen_levels) != 1 or len(frozen_taps) != 1:
        failures.append(f"frozen groups moved: levels {sorted(frozen_levels)}, {len(frozen_taps)} tap sets")

    # a frozen value takes a write, an owned one refuses it
    (h0, h1), levels = await read_estimates(bench)
    nudged = (levels[0], levels[1] - 1, levels[2] + 1, levels[3])
    word = sum((v & 0xFF) << (8 * l) for l, v in enumerate(nudged))
    await bench.write(fe.ADDR_DET_LEVELS, word)
    if (await read_estimates(bench))[1] != nudged:
        failures.append("a write of frozen DET_LEVELS did not take")
    refused_target = (h0 & 0xFF) | ((h1 // 2) & 0xFF) << 8
    await bench.write(fe.ADDR_DET_TARGET, refused_target, error=True)
    await bench.write(fe.ADDR_TRIM + 4 * 3, 0x0100_0010, error=True)
    if await bench.read(fe.ADDR_TRIM + 4 * 3) == 0x0100_0010:
        failures.append("a refused TRIM write took effect")
    status = await bench.read(adapt.ADDR_ADAPT_STATUS)
    if status & adapt.ALL_GROUPS != adapt.ESTIMATES | adapt.TRIMS | adapt.SLOPES:
        failures.append(f"ADAPT_STATUS.OWNED {status & adapt.ALL_GROUPS:#x} with taps and levels frozen")
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.TRIMS << 8)
    await bench.write(fe.ADDR_TRIM + 4 * 3, 0x0100_0000 | (await bench.read(fe.ADDR_TRIM + 4 * 3)) & 0xFF)

    # a tiny step holds the estimates within one LSB, a large one moves them
    await bench.write(adapt.ADDR_ADAPT_STEP, 0x0076_46F6)
    tiny = set()
    for _ in range(8):
        tiny.add((await read_estimates(bench))[0])
        await bench.cycles(2 * PERIOD)
    await bench.write(adapt.ADDR_ADAPT_STEP, 0x0076_4636)
    large = set()
    for _ in range(8):
        large.add((await read_estimates(bench))[0])
        await bench.cycles(PERIOD)
    await bench.write(adapt.ADDR_ADAPT_STEP, adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][1])
    await bench.write(adapt.ADDR_ADAPT_CTRL, 0)
    await bench.cycles(TRAFFIC)
    dut._log.info(f"frozen levels {frozen_levels}, estimates with step 15 {tiny}, with step 3 {large}")
    if len(tiny) != 1:
        failures.append(f"estimates moved with a step of 2^-15: {sorted(tiny)}")
    if len(large) < 2:
        failures.append(f"estimates did not move with a step of 2^-3: {sorted(large)}")
    bench_check(model_check(bench, limit=8))
    assert not failures, "\n".join(failures)


# 7. sub-ADC trims against programmed errors
def mismatch(seed):
    rng = np.random.default_rng(seed)
    offsets = rng.uniform(-1.5, 1.5, SUB_ADCS)
    gains = 1.0 + rng.uniform(-0.04, 0.04, SUB_ADCS)
    return offsets, gains


def compensating_trims(offsets, gains):
    """Trims that cancel the mismatch, about their means: sample =
    (8 (g y + o) + OFFSET) GAIN / 1024 is proportional to y when OFFSET =
    -8 o and GAIN = 256 / g, up to a common offset and gain."""
    offset = -8.0 * offsets
    gain = 256.0 / gains
    return offset - offset.mean(), gain - gain.mean()


def split_trims(values):
    offset = np.array([fe.signed(values[fe.ADDR_TRIM + 4 * k], 8) for k in range(SUB_ADCS)], dtype=float)
    gain = np.array([values[fe.ADDR_TRIM + 4 * k] >> 16 & 0x1FF for k in range(SUB_ADCS)], dtype=float)
    return offset, gain


# case results by place in the case list and settle time, so that the
# zero-payload test reads the random-payload cases when run.py runs it in the
# process of the random-payload test
TRIM_RUNS = {}


async def trim_run(dut, bench, index, ratio, payload, settle):
    """One case from the start set; its seed follows its place in the case
    list. Returns the bench and the case's trims (None when the lane gave no
    valid codeword), failures and model differences."""
    key = (index, ratio, payload, settle)
    if key in TRIM_RUNS:
        return bench, TRIM_RUNS[key]
    offsets, gains = mismatch(420)
    seed = 420 + index
    name = f"channel {ratio}, {payload} payload"
    failures = []
    link = link_for(ratio, seed, payload=payload, sub_adc_offset=offsets, sub_adc_gain=gains)
    bench, start, found = await bring_up(dut, bench, link, seed=seed, extra_cycles=settle + 2000)
    if found is None:
        status = await read_seq(bench)
        dut._log.info(f"{name}: no valid codeword within {BOUND} cycles after AUTO, step "
                      f"{seq.STEP_NAMES[status['step']]}, restarts {status['restarts']}")
        failures.append(f"{name}: no valid codeword after automatic mode")
        differences = [f"{name}: {text}" for text in model_check(bench, limit=6)]
        TRIM_RUNS[key] = {"trims": None, "failures": failures, "differences": differences}
        return bench, TRIM_RUNS[key]
    await bench.cycles(TRAFFIC)
    spans = set()
    for _ in range(settle // 500):
        spans.add((await read_estimates(bench))[1])
        await bench.cycles(500)
    values = await read_adapted(bench)
    offset, gain = split_trims(values)
    want_offset, want_gain = compensating_trims(offsets, gains)
    offset_error = float(np.sqrt(np.mean((offset - offset.mean() - want_offset) ** 2)))
    gain_error = float(np.sqrt(np.mean((gain - gain.mean() - want_gain) ** 2)))
    dut._log.info(f"{name}: offset trims {offset.astype(int).tolist()}, wanted {np.rint(want_offset).astype(int).tolist()}, "
                  f"rms error {offset_error:.2f}; gain trims {gain.astype(int).tolist()}, wanted "
                  f"{np.rint(want_gain).astype(int).tolist()}, rms error {gain_error:.2f}; levels seen {spans}")
    if offset_error > OFFSET_RMS or gain_error > GAIN_RMS:
        failures.append(f"{name}: trims rms error {offset_error:.2f} (offset, limit {OFFSET_RMS}) and "
                        f"{gain_error:.2f} (gain, limit {GAIN_RMS})")
    if abs(offset.mean()) > 0.5 or abs(gain.mean() - 256) > 0.5:
        failures.append(f"{name}: trim means {offset.mean():.2f} and {gain.mean():.2f} left their programmed values")
    if len({levels[3] - levels[0] for levels in spans}) != 1:
        failures.append(f"{name}: level span changed: {spans}")
    differences = [f"{name}: {text}" for text in model_check(bench, limit=6)]
    right, problems = payload_check(bench, link, found)
    failures.extend(f"{name}: {text}" for text in problems)
    TRIM_RUNS[key] = {"trims": (offset, gain), "failures": failures, "differences": differences}
    return bench, TRIM_RUNS[key]


async def trim_cases(dut, cases, settle, payload):
    """Checks the cases with the given payload. The zero-payload trims are
    also compared with the random-payload trims of their channel, so that
    test runs the random-payload cases as well. A case that never reaches
    valid data is reported, and the next one still runs."""
    failures = []
    found_trims = {}
    bench = None
    for index, (ratio, kind) in enumerate(cases):
        if kind != payload and not (payload == "zeros" and kind == "random"):
            continue
        bench, case = await trim_run(dut, bench, index, ratio, kind, settle)
        bench_check(case["differences"])
        if case["trims"] is not None:
            found_trims[(ratio, kind)] = case["trims"]
        if kind == payload:
            failures.extend(case["failures"])
    for ratio in {ratio for ratio, _ in cases}:
        if payload == "zeros" and (ratio, "zeros") in found_trims and (ratio, "random") in found_trims:
            idle, busy = found_trims[(ratio, "zeros")], found_trims[(ratio, "random")]
            offset_bias = float(np.sqrt(np.mean((idle[0] - busy[0]) ** 2)))
            gain_bias = float(np.sqrt(np.mean((idle[1] - busy[1]) ** 2)))
            dut._log.info(f"channel {ratio}: idle against random payload, offset {offset_bias:.2f}, gain {gain_bias:.2f} rms")
            if offset_bias > OFFSET_RMS or gain_bias > GAIN_RMS:
                failures.append(f"channel {ratio}: idle payload biases the trims by {offset_bias:.2f} (offset) and "
                                f"{gain_bias:.2f} (gain) rms")
    assert not failures, "\n".join(failures)


TRIM_CASES = [(0.5, "random"), (0.5, "zeros")]
TRIM_CASES_LONG = [(ratio, payload) for ratio in (0.3, 0.5, 0.7) for payload in ("random", "zeros")]


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def adapt_trims(dut):
    await trim_cases(dut, TRIM_CASES, settle=4000, payload="random")


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def adapt_trims_zeros(dut):
    await trim_cases(dut, TRIM_CASES, settle=4000, payload="zeros")


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def adapt_trims_long(dut):
    await trim_cases(dut, TRIM_CASES_LONG, settle=12000, payload="random")


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def adapt_trims_zeros_long(dut):
    await trim_cases(dut, TRIM_CASES_LONG, settle=12000, payload="zeros")


# steady traffic: estimates and levels stay put
@cocotb.test(timeout_time=40000, timeout_unit="ms")
async def adapt_steady_long(dut):
    failures = []
    bench = None
    for index, ratio in enumerate((0.3, 0.5, 0.7)):
        bench, link, found = await up_and_running(dut, ratio, 440 + index, 40000, bench=bench)
        await bench.cycles(4000)
        first = await read_estimates(bench)
        seen = [first]
        for _ in range(30):
            await bench.cycles(1000)
            seen.append(await read_estimates(bench))
        h0 = [s[0][0] for s in seen]
        h1 = [s[0][1] for s in seen]
        levels = np.array([s[1] for s in seen])
        name = f"channel {ratio}"
        dut._log.info(f"{name}: H0 {min(h0)}..{max(h0)}, H1 {min(h1)}..{max(h1)}, levels from {levels.min(axis=0).tolist()} "
                      f"to {levels.max(axis=0).tolist()} over 30,000 cycles")
        if max(abs(v - first[0][0]) for v in h0) > ESTIMATE_WANDER or max(abs(v - first[0][1]) for v in h1) > ESTIMATE_WANDER:
            failures.append(f"{name}: estimates wandered: H0 {h0}, H1 {h1}")
        if np.max(np.abs(levels - np.array(first[1]))) > LEVEL_WANDER:
            failures.append(f"{name}: levels wandered by {np.max(np.abs(levels - np.array(first[1])))}")
        if len(set(levels[:, 3] - levels[:, 0])) != 1:
            failures.append(f"{name}: level span changed")
        if any(128 * abs(b) > 96 * abs(a) for a, b in zip(h0, h1)):
            failures.append(f"{name}: H1 beyond the reset ratio of H0")
        bench_check(model_check(bench, limit=6), name)
        right, problems = payload_check(bench, link, found)
        failures.extend(f"{name}: {text}" for text in problems)
    assert not failures, "\n".join(failures)


# trims, estimates and levels through a long all-zero payload
IDLE_SETTLE = 4000
IDLE_CYCLES = 16000
IDLE_POLL = 1000


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def adapt_trims_idle_hold(dut):
    offsets, gains = mismatch(450)
    bench, link, found = await up_and_running(dut, 0.5, 450, IDLE_SETTLE + IDLE_CYCLES + 2000,
                                              sub_adc_offset=offsets, sub_adc_gain=gains)
    failures = []
    await bench.cycles(IDLE_SETTLE)
    busy = split_trims(await read_adapted(bench))
    first = await read_estimates(bench)
    before = await read_seq(bench)

    # every symbol framed from here carries zero data
    link.stream.source.kind = "zeros"
    switch = len(bench.records)
    seen = [first]
    taps = [(await read_taps(bench)).tolist()]
    steps = set()
    inactive = set()
    for _ in range(IDLE_CYCLES // IDLE_POLL):
        await bench.cycles(IDLE_POLL)
        seen.append(await read_estimates(bench))
        taps.append((await read_taps(bench)).tolist())
        steps.add((await read_seq(bench))["step"])
        active = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 8 & adapt.ALL_GROUPS
        if active != adapt.ALL_GROUPS:
            inactive.add(active)
    idle = split_trims(await read_adapted(bench))
    after = await read_seq(bench)

    offset_move = float(np.sqrt(np.mean((idle[0] - busy[0]) ** 2)))
    gain_move = float(np.sqrt(np.mean((idle[1] - busy[1]) ** 2)))
    h0 = np.array([s[0][0] for s in seen])
    h1 = np.array([s[0][1] for s in seen])
    levels = np.array([s[1] for s in seen])
    level_move = int(np.max(np.abs(levels - levels[0])))
    estimate_move = int(max(np.max(np.abs(h0 - h0[0])), np.max(np.abs(h1 - h1[0]))))
    valid_cycles = sum(1 for record in bench.records[switch:] if record["valid"])
    dut._log.info(f"over {IDLE_CYCLES} cycles of all-zero payload: trims moved {offset_move:.2f} (offset) and "
                  f"{gain_move:.2f} (gain) rms, H0 {h0.min()}..{h0.max()}, H1 {h1.min()}..{h1.max()}, levels from "
                  f"{levels.min(axis=0).tolist()} to {levels.max(axis=0).tolist()} (start {list(first[1])}), "
                  f"sequencer steps {sorted(steps)}, restarts {before['restarts']} then {after['restarts']}, "
                  f"{valid_cycles} of {len(bench.records) - switch} cycles valid")
    if offset_move > OFFSET_RMS or gain_move > GAIN_RMS:
        failures.append(f"trims moved {offset_move:.2f} (offset, limit {OFFSET_RMS}) and {gain_move:.2f} "
                        f"(gain, limit {GAIN_RMS}) rms from their converged values")
    if estimate_move > ESTIMATE_WANDER:
        failures.append(f"estimates moved by {estimate_move}: H0 {h0.tolist()}, H1 {h1.tolist()}")
    if level_move > LEVEL_WANDER:
        failures.append(f"levels moved by {level_move}: {levels.tolist()}")
    if inactive:
        failures.append(f"not every group adapted (ADAPT_STATUS.ACTIVE {sorted(inactive)})")
    if steps != {seq.DATA_VALID} or after["restarts"] != before["restarts"]:
        failures.append(f"the lane left DATA_VALID: steps {sorted(steps)}, restarts {before['restarts']} "
                        f"then {after['restarts']}")
    bench_check(model_check(bench, limit=6))
    left = next((i for i in range(switch, len(bench.model_out))
                 if bench.model_out[i]["seq"]["step"] != seq.DATA_VALID), None)
    if left is not None:
        cause = bench.model_out[min(left + 1, len(bench.model_out) - 1)]["seq"]["cause"]
        window = bench.records[switch:left + 1]
        flagged = [lanes_flagged(record[key] for record in window) for key in ("valid", "corrected", "uncorrectable")]
        dut._log.info(f"the model leaves DATA_VALID {left - switch} cycles after the change (cause {cause}); "
                      f"{flagged[0]} codewords valid up to then, {flagged[1]} corrected, {flagged[2]} uncorrectable "
                      f"(cycles {[i for i, record in enumerate(window) if record['uncorrectable']]} after the change); "
                      f"taps at each poll {taps}")
    right, problems = payload_check(bench, link, found)
    failures.extend(problems)
    assert not failures, "\n".join(failures)


# 9. bank swaps that meet an update
async def read_banks(bench):
    active = [fe.signed(await bench.read(fe.ADDR_FFE_ACTIVE + 4 * t), 8) for t in range(TAPS)]
    shadow = [fe.signed(await bench.read(fe.ADDR_FFE_SHADOW + 4 * t), 8) for t in range(TAPS)]
    return active, shadow


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def adapt_swap_meets_update(dut):
    """Two swaps in DATA_VALID, placed by the period rule of the adaptation
    document with a period of 512 cycles: one in the cycle u of an update,
    which drops it, and one in cycle u + 1 of the next update, which
    discards the new taps on the write port. The shadow bank starts as a
    copy of the active taps, so the lane keeps its eye."""
    bench, link, found = await up_and_running(dut, 0.5, 430, 4000)
    failures = []
    period = 512
    update_phase = GROUPS + 7
    await bench.write(adapt.ADDR_ADAPT_CFG, 9, strb=0x1)
    for tap, coef in enumerate(await read_taps(bench)):
        await bench.write(fe.ADDR_FFE_SHADOW + 4 * tap, int(coef) & 0xFF)

    # the first swap restarts the period, q = 0 in the next cycle
    called = len(bench.records)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    lag = access_cycle(bench, fe.ADDR_CMD, fe.CMD_FFE_SWAP) - called
    first = called + lag + 1

    async def timed_swap(cycle, name, expected_updates):
        """Swap with its pulse in record cycle. The taps are frozen right
        after it, before the next update, so both banks can be read whole."""
        await bench.cycles(cycle - period // 2 - len(bench.records))
        before = await read_banks(bench)
        count_before = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
        await bench.cycles(cycle - 1 - lag - len(bench.records))
        await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
        placed = access_cycle(bench, fe.ADDR_CMD, fe.CMD_FFE_SWAP) + 1
        await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.TAPS << 8)
        count_after = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
        after = await read_banks(bench)
        await bench.write(adapt.ADDR_ADAPT_CTRL, 0)
        if placed != cycle:
            raise BenchCheckError(f"{name}: the swap fell in record {placed}, planned {cycle}")
        if count_after != (count_before + expected_updates) % adapt.UPDATES_MODULO:
            failures.append(f"{name}: UPDATES moved from {count_before} to {count_after}, "
                            f"expected {expected_updates} update")
        if after != before[::-1]:
            failures.append(f"{name}: banks (active, shadow) {before} before and {after} after, "
                            "expected them exchanged and neither written")

    # in cycle u the update due at its edge is dropped, in u + 1 the new taps are discarded
    dropped = first + 1 + update_phase + period
    await timed_swap(dropped, "swap in the update cycle", 0)
    shown = dropped + 1 + update_phase + period + 1
    await timed_swap(shown, "swap with the new taps on the write port", 1)
    await bench.write(adapt.ADDR_ADAPT_CFG, 5, strb=0x1)
    await bench.cycles(TRAFFIC)

    bench_check(model_check(bench, limit=8))
    shows = tap_updates(bench, first, len(bench.model_out))
    dut._log.info(f"swaps in records {first}, {dropped} and {shown}, taps updates shown at {shows}")
    # an update written at the edge ending u shows from u + 1
    if dropped + 1 in shows or shown not in shows:
        failures.append(f"taps updates shown at {shows}, expected one at {shown} and none at {dropped + 1}")
    right, problems = payload_check(bench, link, found)
    failures.extend(problems)
    assert not failures, "\n".join(failures)


# tap step while hunting is enabled
STEP_FINE = 15
STEP_COARSE = 4
STEP_PERIODS = 32
STEP_FIELDS = 0xF | 0xF << adapt.TAPS_LOCK_SHIFT


def tap_step_bound(updates, step):
    """Largest move of a tap's value over the given updates at step 2^-step:
    each update moves the accumulator by at most N votes at that step, and
    the value can cross one more LSB boundary from where its fraction starts."""
    return (updates * SYMS >> step) + 1


async def tap_step_window(bench, hunt, taps_step, lock_step):
    """Lets the taps adapt alone in manual mode for STEP_PERIODS periods with
    HUNT_EN and the two tap step fields as given. The taps are frozen while
    they are read. Returns the number of updates and the tap moves."""
    step_word = adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_STEP][1] & ~STEP_FIELDS
    await bench.write(adapt.ADDR_ADAPT_STEP, step_word | lock_step << adapt.TAPS_LOCK_SHIFT | taps_step)
    enable = fe.ENABLE_CDR | adapt.TAPS << fe.ENABLE_ADAPT_SHIFT | (fe.ENABLE_HUNT if hunt else 0)
    await bench.write(fe.ADDR_ENABLE, enable)
    before = await read_taps(bench)
    first = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.TAPS)
    await bench.cycles(STEP_PERIODS * PERIOD)
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.TAPS << 8 | adapt.TAPS)
    updates = ((await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16) - first
    after = await read_taps(bench)
    return updates % adapt.UPDATES_MODULO, after - before


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def adapt_tap_step_follows_hunt(dut):
    """The taps take TAPS_LOCK while hunting is enabled and TAPS otherwise.
    In manual mode the taps adapt alone with one field at a coarse and the
    other at a fine step, and HUNT_EN and the fields change between windows.
    Every window must stay within the moves that its own field allows, and a
    coarse window must move a tap further than the fine field allows."""
    windows = [(False, STEP_COARSE, STEP_FINE), (True, STEP_COARSE, STEP_FINE),
               (True, STEP_FINE, STEP_COARSE), (False, STEP_FINE, STEP_COARSE)]
    window_cycles = STEP_PERIODS * PERIOD + 4 * TAPS + 200
    bench, link, found = await up_and_running(dut, 0.5, 460, len(windows) * window_cycles + 1000)
    failures = []

    # manual mode, the code keeps following the data and only the taps adapt
    await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1])
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.TAPS << 8 | adapt.TAPS)
    results = []
    for hunt, taps_step, lock_step in windows:
        updates, moves = await tap_step_window(bench, hunt, taps_step, lock_step)
        used, other = (lock_step, taps_step) if hunt else (taps_step, lock_step)
        largest = int(np.max(np.abs(moves)))
        results.append((hunt, taps_step, lock_step, updates, largest))
        name = f"HUNT_EN {int(hunt)}, TAPS {taps_step}, TAPS_LOCK {lock_step}"
        if updates < STEP_PERIODS - 2:
            failures.append(f"{name}: {updates} taps updates in {STEP_PERIODS} periods")
        if largest > tap_step_bound(updates, used):
            failures.append(f"{name}: a tap moved by {largest} over {updates} updates, more than the "
                            f"{tap_step_bound(updates, used)} that step 2^-{used} allows (moves {moves.tolist()})")
        if used < other and largest <= tap_step_bound(updates, other):
            failures.append(f"{name}: no tap moved by more than {largest} over {updates} updates, which step "
                            f"2^-{other} also allows, so step 2^-{used} was not seen (moves {moves.tolist()})")
    dut._log.info("windows (HUNT_EN, TAPS, TAPS_LOCK, updates, largest tap move): " + str(results))
    bench_check(model_check(bench, limit=8))
    assert not failures, "\n".join(failures)
