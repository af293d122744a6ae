import cocotb
import numpy as np
import pytest
from cocotb.triggers import ReadOnly, RisingEdge

from bench import (BUILD, DET_LATENCY, NETLIST, SYMS, TAPS, Bench, BenchCheckError, Link, bench_check, bring_up,
                   lanes_flagged, model_differences, read_seq, slew_problems, unpack_samples)
from test_cdr import JITTER, Checked, model_run, phase_locked, run_polled
from test_chain import LATENCY, latency_errors
from dv.model import adapt
from dv.model import frontend as fe
from dv.model import gen_channels, seq, timing_corr
from dv.model.rxdsp import RxdspModel
from dv.studies import jitter_study as study

TARGET_RATIO = 2.0
TARGET_SER = 1e-3
CHAIN_NOISE_RMS = 0.7
CHAIN_CYCLES = 1400
LOCK_DEADLINE = 4000
JITTER_LOCK_CYCLES = 8000
SETTLE_CYCLES = 3000
SEARCH_SYMBOLS = 400_000
MEASURE_SYMBOLS = 3_000_000
RTL_COMPARE_CYCLES = {"large": 12_000, "small": 20_000}
ALIGN_PROBE = 40_000
ALIGN_SPAN = 8
DET_IN_CYCLE = study.EQ_CYCLE + timing_corr.LATENCY[BUILD]
LANES = fe.BUILDS[BUILD]["lanes"]
ERROR_BITS = 10
# top-level words compared with the model in the chain tests
WORDS = {"error": "slice_error", "det_in": "tc_sample"}
EVENT_GAP = 200
EVENT_DEADLINE = 1500
EVENT_BUDGET = 2500
# a bypass write reaches the vote words within a few cycles, and the period
# that counts their last votes ends within two periods of 32 cycles
BYPASS_SETTLE = 80
# the correction resumes with another gain, which the products of the gain and
# the slope taps take at the same edge
RESUME_CFG = 0x78 << 8 | 1
ALL_LANES = (1 << LANES) - 1
ENABLE_SLOPES = 1 << 8
SLOPE_TAPS = timing_corr.SLOPE_TAPS
# slope taps that the lane model settles at under the target 3 jitter on the
# 0.7 channel at 0.7 LSB rms with only the slope group adapting at the reset
# step and threshold (mean of the last 6,000 of 20,000 cycles, started from
# the start set and, in the large build, from zero as well)
SLOPE_REFERENCE = {"large": (-9, 17, -31, 53, 29, -52, -10), "small": (-10, 18, -35, 59, 33, -57, -13)}
SLOPE_OFFSET = (16, -16, 16, -16, -16, 16, 16)
SLOPE_BAND = 6
SLOPE_FAST_STEP = 4
SLOPE_HOLD_STEP = 15
CONVERGE_CYCLES = 3000
CONVERGE_POLL = 250
FREEZE_CYCLES = 300
HOLD_CYCLES = 600
DEAD_ZONE_CYCLES = 6000
DEAD_ZONE_POLL = 500
DEAD_ZONE_BAND = 2
AUTO_CHUNK = 4000
AUTO_MARGIN = 2000
STATUS_EYE_LOCK = 6


# target 3 in the model

def align(channel, decided, guess, span):
    """Shift of the transmitted stream that best matches the decisions."""
    probe = slice(1000, min(len(decided), 1000 + ALIGN_PROBE))
    best = None
    for shift in range(guess - span, guess + span + 1):
        sent = channel.transmitted(shift, len(decided))
        errors = np.count_nonzero(decided[probe] != sent[probe])
        if best is None or errors < best[1]:
            best = (shift, errors)
    if best[1] > 0.05 * (probe.stop - probe.start):
        raise BenchCheckError(f"no alignment of the decisions: {best[1]} errors in the probe")
    return best[0]


def error_flags(run, first_cycle=SETTLE_CYCLES):
    """Symbol error flags of the bit-exact detector over the measured window."""
    width = run["width"]
    samples = run["det_in"][first_cycle:].reshape(-1).astype(np.int64)
    table = fe.target_table(fe.DetConfig(h0=run["setting"]["det_h0"], h1=run["setting"]["det_h1"],
                                         levels=tuple(run["setting"]["det_levels"])))
    decided = study.detect_exact(samples, table, width)
    # the corrected word of cycle c starts at ADC symbol (c - DET_IN_CYCLE) N - 4
    first_adc = (first_cycle - DET_IN_CYCLE) * width - study.EQ_SHIFT
    guess = int(np.rint(run["times"].reshape(-1)[first_adc]))
    shift = align(run["channel"], decided, guess, ALIGN_SPAN)
    sent = run["channel"].transmitted(shift, len(decided))
    keep = slice(width, len(decided) - 2 * width)
    return decided[keep] != sent[keep]


def cycles_for(build, symbols):
    return SETTLE_CYCLES + 8 + -(-symbols // fe.BUILDS[build]["syms"])


def ser_at(build, ratio, noise_rms, symbols, jitter=False):
    return error_flags(model_run(build, ratio, noise_rms, jitter, cycles_for(build, symbols))).mean()


def noise_for_target(build, ratio, grid=study.NOISE_GRID, start=study.NOISE_START):
    """Noise rms at which the detector reaches TARGET_SER without jitter, from
    a grid, interpolating log SER linearly in log noise."""
    rates = {}
    index = start
    while 0 <= index < len(grid):
        rates[grid[index]] = ser_at(build, ratio, grid[index], SEARCH_SYMBOLS)
        above = [n for n, r in rates.items() if r >= TARGET_SER]
        below = [n for n, r in rates.items() if 0 < r < TARGET_SER]
        if above and below and grid.index(min(above)) == grid.index(max(below)) + 1:
            break
        index += 1 if rates[grid[index]] < TARGET_SER else -1
    points = sorted(rates.items())
    pairs = [(a, b) for a, b in zip(points[:-1], points[1:]) if 0 < a[1] < TARGET_SER <= b[1]]
    if not pairs:
        raise BenchCheckError(f"channel {ratio} {build}: no bracket around {TARGET_SER} in {points}")
    (low, rate_low), (high, rate_high) = pairs[0]
    slope = (np.log(rate_high) - np.log(rate_low)) / (np.log(high) - np.log(low))
    return float(np.exp(np.log(low) + (np.log(TARGET_SER) - np.log(rate_low)) / slope)), points


def target3_in_model(build, ratio, symbols=MEASURE_SYMBOLS):
    """Target 3 on the lane model: the same symbols and noise with and
    without jitter, ratio of the error counts with the 95 % interval of the
    paired batches."""
    noise, points = noise_for_target(build, ratio)
    cycles = cycles_for(build, symbols)
    clean = model_run(build, ratio, noise, False, cycles)
    jittered = model_run(build, ratio, noise, True, cycles)
    result = study.compare(error_flags(clean), error_flags(jittered))
    result.update({"ratio_channel": ratio, "build": build, "noise_rms": noise, "search": points,
                   "lock_clean": float(clean["locked"][SETTLE_CYCLES:].mean()),
                   "lock_jitter": float(jittered["locked"][SETTLE_CYCLES:].mean())})
    return result


# whole chain with the loop closed

def unpack_errors(value):
    raw = np.frombuffer(int(value).to_bytes((ERROR_BITS * SYMS + 7) // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[:ERROR_BITS * SYMS].reshape(SYMS, ERROR_BITS)
    values = bits.astype(np.int64) @ (1 << np.arange(ERROR_BITS))
    return np.where(values >= 1 << (ERROR_BITS - 1), values - (1 << ERROR_BITS), values)


async def record_words(dut, bench, store):
    """Reads the slicer error and the corrected word in every cycle."""
    unpack = {"error": unpack_errors, "det_in": unpack_samples}
    handles = {name: getattr(dut, signal) for name, signal in WORDS.items()}
    while True:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        store[bench.cycle] = {name: unpack[name](handle.value) for name, handle in handles.items()}


def compare_words(bench, store):
    """Compares the recorded words with the model's; returns the number of
    cycles compared and the first mismatches."""
    found = []
    compared = 0
    for record, out in zip(bench.records, bench.model_out):
        seen = store.get(record["cycle"])
        if seen is None:
            continue
        compared += 1
        for name in WORDS:
            diff = np.nonzero(seen[name] != out[name])[0]
            if len(diff) and len(found) < 4:
                found.append(f"cycle {record['cycle']}: {WORDS[name]} differs at positions {diff[:6].tolist()}: "
                             f"seen {seen[name][diff[:6]].tolist()}, model {out[name][diff[:6]].tolist()}")
    return compared, found


async def chain_run(dut, bench, ratio, adc_offset, dec_cfg, seed, jitter, writes=(), noise_rms=CHAIN_NOISE_RMS,
                    cycles=CHAIN_CYCLES, store=None, traffic=None):
    link = Link(ratio, noise_rms=noise_rms, initial_phase_ui=0.05, precode=bool(dec_cfg & 2),
                adc_offset=adc_offset, seed=seed, **(JITTER if jitter else {}))
    case, channel = link.case, link.channel
    if bench is None:
        bench = Bench(dut, channel=channel, max_cycles=cycles + LOCK_DEADLINE + 600, seed=seed)
        if store is not None:
            if NETLIST:
                pytest.skip(f"netlist build: internal probes {', '.join(WORDS.values())} are absent")
            cocotb.start_soon(record_words(dut, bench, store))
    else:
        bench.new_run(channel, cycles + LOCK_DEADLINE + 600)
    bench.keep_times = True
    await bench.reset()
    await bench.load_equalizer(case)
    for addr, data in writes:
        await bench.write(addr, data)
    await bench.write(fe.ADDR_DEC_CFG, dec_cfg)

    # the clock recovery acquires first, then the codeword hunt and the
    # output are enabled, in the order the sequencer uses
    await bench.write(fe.ADDR_ENABLE, 0x1)
    start = bench.cycle
    while bench.cycle < start + LOCK_DEADLINE:
        if await bench.read(fe.ADDR_STATUS) >> 1 & 1:
            break
    await bench.write(fe.ADDR_ENABLE, 0x7)
    if traffic is None:
        await bench.cycles(cycles)
    else:
        await traffic(bench, case)
    status = await bench.read(fe.ADDR_CW_STATUS)
    return bench, link, status


async def chain_cases(dut, cases):
    """cases: (ratio, aimed offset, DEC_CFG, jitter, extra register writes).
    Every code, read, flag and payload word, the slicer error and the
    corrected word are compared with the model, and every valid codeword
    with the data sent 48 cycles earlier."""
    failures = []
    bench = None
    store = {}
    for index, (ratio, adc_offset, dec_cfg, jitter, writes) in enumerate(cases):
        store.clear()
        bench, link, status = await chain_run(dut, bench, ratio, adc_offset, dec_cfg,
                                              seed=400 + index, jitter=jitter, writes=writes,
                                              store=store)
        where = f"channel {ratio}, aimed offset {adc_offset}, DEC_CFG {dec_cfg}, jitter {jitter}"
        failures.extend(chain_failures(dut, bench, link, status, store, where))
    assert not failures, "\n".join(failures)


def chain_failures(dut, bench, link, status, store, where):
    """Checks of one closed-loop run against the model and the transmitted data."""
    failures = []
    state = status & 3
    offset = status >> 8 & 0xFF
    mismatches = bench.compare(detector=True)
    words, word_mismatches = compare_words(bench, store)
    checked, found, _ = latency_errors(bench, link)
    # a flagged wrong codeword passes only because compare() has already
    # matched its payload and both flags with the model's decoder
    flagged = sum(1 for is_flagged, _ in found if is_flagged)
    silent = [text for is_flagged, text in found if not is_flagged]
    lock = [phase_locked(out) for out in bench.model_out]
    if not lock[-1]:
        failures.append(f"{where}: no phase lock at the end of the run")
    dut._log.info(f"{where}: offset {offset}, state {state}, {checked} codewords checked by latency, "
                  f"{len(silent)} wrong and not flagged, {flagged} wrong and flagged, "
                  f"{len(mismatches)} model mismatches, {words} slicer error and corrected words "
                  f"compared, phase lock in {np.mean(lock[-500:]):.2f} of the last 500 cycles")
    problems = model_differences(mismatches[:4] + word_mismatches) + slew_problems(bench)
    if words < len(bench.records) - 2:
        problems.append(f"only {words} of {len(bench.records)} cycles had their words recorded")
    bench_check(problems, where)
    if state != 2:
        failures.append(f"{where}: codeword lock state {state}")
    if checked < 100:
        failures.append(f"{where}: only {checked} valid codewords")
    failures.extend(f"{where}: {text}" for text in silent[:8])
    return failures


def correction_writes(bypass):
    """Register writes that select the bypass; the correction is on at reset."""
    if bypass:
        return [(timing_corr.ADDR_CFG, timing_corr.CFG_RESET & ~1)]
    return []


def slope_writes(taps, base=adapt.ADDR_SLOPE):
    return [(base + 4 * m, int(tap) & 0xFF) for m, tap in enumerate(taps)]


async def read_slopes(bench):
    taps = []
    for m in range(SLOPE_TAPS):
        taps.append(fe.signed(await bench.read(adapt.ADDR_SLOPE + 4 * m), 8))
    return tuple(taps)


async def reset_threshold(bench):
    """SLOPE_THRESHOLD back to its reset value. The equalizer set-up of the
    0.7 channel raises RATIO with a write of the whole ADAPT_CFG, which
    clears the threshold, so this writes its byte alone."""
    reset = adapt.CONTROL_REGISTERS[adapt.ADDR_ADAPT_CFG][1]
    await bench.write(adapt.ADDR_ADAPT_CFG, reset & 0x00FF_0000, strb=0x4)


async def wait_codeword_lock(bench):
    start = bench.cycle
    while bench.cycle < start + EVENT_DEADLINE:
        if await bench.read(fe.ADDR_CW_STATUS) & 3 == 2:
            return True
    return False


def valid_gaps(bench, first_cycle):
    """Cycles from first_cycle on without a valid codeword on every lane.
    The tests take first_cycle half an event gap after codeword lock, well
    past the output latency."""
    return [record["cycle"] for record in bench.records if record["cycle"] >= first_cycle
            and record["valid"] != ALL_LANES]


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def timing_chain_jitter(dut):
    """Whole chain with the loop closed and the correction on, under the
    target 3 jitter, on the 0.7 channel, Chase and precoding on, at a late
    pair offset. The slope taps are written with the channel's values, so
    the correction does not depend on their reset values."""
    late = 155 if BUILD == "large" else 75
    writes = correction_writes(bypass=False) + slope_writes(SLOPE_REFERENCE[BUILD])
    await chain_cases(dut, [(0.7, late, 3, True, writes)])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def timing_chain_bypass(dut):
    """Whole chain with the loop closed and the correction in bypass on the
    0.3 channel, so that the latency holds in both modes and the chain is
    compared on a second channel model."""
    await chain_cases(dut, [(0.3, 3, 0, False, correction_writes(bypass=True))])


def tweaked(taps):
    """The same taps with the main tap one step larger and the first
    post-cursor tap one step smaller."""
    changed = list(taps)
    changed[fe.MAIN_TAP] += 1
    changed[fe.MAIN_TAP + 1] -= 1
    return changed


async def toggle_and_swap(bench, case, seen):
    """Under traffic with the slope taps adapting: TC_CFG ENABLE written 1,
    0, 1 (with a new gain), then the shadow bank loaded with slightly
    different taps and swapped in, then loaded with the original taps and
    swapped back. Each setting runs for EVENT_GAP cycles, the bypass for
    BYPASS_SETTLE more."""
    await wait_codeword_lock(bench)
    seen["slopes"] = [await read_slopes(bench)]
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES)
    await bench.write(fe.ADDR_ENABLE, 0x7 | ENABLE_SLOPES)
    await bench.cycles(EVENT_GAP)

    # bypass toggle, in which the slope taps hold from the first period whose
    # votes all come from bypassed words, as these show a zero phase
    seen["cfg"] = []
    await bench.write(timing_corr.ADDR_CFG, timing_corr.CFG_RESET & ~1)
    seen["cfg"].append((timing_corr.CFG_RESET & ~1, await bench.read(timing_corr.ADDR_CFG)))
    await bench.cycles(BYPASS_SETTLE)
    seen["held"] = [await read_slopes(bench)]
    await bench.cycles(EVENT_GAP)
    seen["held"].append(await read_slopes(bench))
    await bench.write(timing_corr.ADDR_CFG, RESUME_CFG)
    seen["cfg"].append((RESUME_CFG, await bench.read(timing_corr.ADDR_CFG)))
    await bench.cycles(EVENT_GAP)
    seen["slopes"].append(await read_slopes(bench))

    # bank swaps
    seen["banks"] = []
    original = case["builds"][BUILD]["ffe"]
    for taps in (tweaked(original), original):
        for tap, coef in enumerate(taps):
            await bench.write(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF)
        await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
        active = [fe.signed(await bench.read(fe.ADDR_FFE_ACTIVE + 4 * tap) & 0xFF, 8) for tap in range(TAPS)]
        seen["banks"].append((list(taps), active))
        await bench.cycles(EVENT_GAP)
        seen["slopes"].append(await read_slopes(bench))


def write_edges(bench, addr):
    """Edges at which the writes to addr land: the edge that ends each
    completed access phase."""
    return [record["cycle"] + 1 for record in bench.records
            if record.get("apb") and record["apb"]["penable"] and record["apb"]["pready"]
            and record["apb"]["pwrite"] and record["apb"]["paddr"] == addr]


def event_failures(bench, store, seen):
    """Read-backs, the pass-through in bypass and unbroken codeword output
    across the toggle and the swaps."""
    failures = []
    for written, read in seen["cfg"]:
        if read != written:
            failures.append(f"TC_CFG reads {read:#010x} after a write of {written:#010x}")
    for written, active in seen["banks"]:
        if active != written:
            failures.append(f"active bank reads {active} after the swap, shadow written with {written}")
    if seen["held"][0] != seen["held"][1]:
        failures.append(f"the slope taps moved in bypass: {seen['held']}")
    if len(set(seen["slopes"])) < 2:
        failures.append(f"the slope taps did not move while adapting under jitter: {seen['slopes']}")

    internal = bench.compare_internal()

    # a TC_CFG write landing at edge t sets the words leaving from cycle t + 2
    edges = write_edges(bench, timing_corr.ADDR_CFG)
    swaps = write_edges(bench, fe.ADDR_CMD)
    if len(edges) != 2 or len(swaps) != 3:
        raise BenchCheckError(f"TC_CFG writes landed at {edges}, swaps at {swaps}: two and three expected")
    off, on = edges[0] + 2, edges[1] + 2
    records = {record["cycle"]: record for record in bench.records}
    delay = timing_corr.LATENCY[BUILD]
    passed = {"on before": 0, "bypass": 0, "on after": 0}
    changed = dict(passed)
    for cycle in range(off - EVENT_GAP // 2, on + EVENT_GAP // 2):
        word = store.get(cycle)
        source = records.get(cycle - delay, {}).get("internal")
        if word is None or source is None:
            raise BenchCheckError(f"cycle {cycle}: corrected or equalized word not recorded")
        part = "bypass" if off <= cycle < on else ("on before" if cycle < off else "on after")
        same = bool(np.array_equal(word["det_in"], source["eq"]))
        passed[part] += same
        changed[part] += not same
    if changed["bypass"]:
        failures.append(f"in bypass {changed['bypass']} of {on - off} corrected words differ from the "
                        f"equalized word {delay} cycles earlier (cycles {off} to {on - 1})")
    if not changed["on before"] or not changed["on after"]:
        failures.append(f"no word changed by the correction on one side of the bypass: {changed}")

    # once locked, every cycle carries a valid codeword on every lane
    window = range(edges[0] - EVENT_GAP // 2, bench.records[-1]["cycle"] + 1)
    lost = [cycle for cycle in window if records[cycle]["valid"] != ALL_LANES]
    if lost:
        failures.append(f"{len(lost)} cycles without a valid codeword on every lane from cycle {window.start}, "
                        f"first {lost[:8]}")
    bench.dut._log.info(f"TC_CFG writes landed at edges {edges}, swaps at {swaps[1:]}, bypass words "
                        f"{passed['bypass']} passed through and {changed['bypass']} changed, corrected words "
                        f"changed {changed['on before']} before and {changed['on after']} after, "
                        f"internal words compared {internal}, {len(lost)} cycles without valid codewords "
                        f"from cycle {window.start} to {window.stop - 1}, slope taps {seen['slopes']}, "
                        f"in bypass {seen['held']}")
    return failures


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def timing_chain_toggle_swap(dut):
    """Whole chain with the loop closed under the target 3 jitter on the 0.5
    channel. The correction is turned off and on again with another gain,
    and the FFE banks are swapped twice, while codewords flow. The words are
    compared with the model and the codewords with the data sent 48 cycles
    earlier throughout. The slope taps adapt from their start set and hold
    while the correction is off."""
    store = {}
    seen = {}

    async def traffic(bench, case):
        bench.watch_internal = True
        await toggle_and_swap(bench, case, seen)

    bench, link, status = await chain_run(dut, None, 0.5, 100 if BUILD == "large" else 50, 3,
                                          seed=420, jitter=True, cycles=EVENT_BUDGET, store=store,
                                          traffic=traffic)
    failures = chain_failures(dut, bench, link, status, store, "channel 0.5, jitter")
    failures.extend(event_failures(bench, store, seen))
    assert not failures, "\n".join(failures)


# slope-tap group

def distance(taps, reference):
    return max(abs(a - b) for a, b in zip(taps, reference))


async def slope_group_traffic(bench, case, seen):
    """From codeword lock: the slope group frozen while it runs, then owned,
    adapting with a fast step, held with a tiny step, and reloaded from the
    start set with every other group frozen, then frozen through a load."""
    reference = SLOPE_REFERENCE[BUILD]
    seen["locked"] = await wait_codeword_lock(bench)
    await bench.cycles(EVENT_GAP // 2)
    seen["first"] = bench.cycle
    await reset_threshold(bench)
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES | adapt.SLOPES << 8)
    await bench.write(fe.ADDR_ENABLE, 0x7 | ENABLE_SLOPES)

    # frozen group takes a write and holds under jitter
    seen["frozen_status"] = await bench.read(adapt.ADDR_ADAPT_STATUS)
    await bench.write(adapt.ADDR_SLOPE + 4 * 2, seen["start"][2] & 0xFF, strb=0x1)
    frozen = [await read_slopes(bench)]
    await bench.cycles(FREEZE_CYCLES)
    frozen.append(await read_slopes(bench))
    seen["frozen"] = frozen

    # owned group refuses a write
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES)
    seen["owned_status"] = await bench.read(adapt.ADDR_ADAPT_STATUS)
    await bench.write(adapt.ADDR_SLOPE, (seen["start"][0] + 40) & 0xFF, error=True)
    seen["refused"] = fe.signed(await bench.read(adapt.ADDR_SLOPE), 8)

    # adapting with a fast step
    await bench.write(adapt.ADDR_ADAPT_STEP, SLOPE_FAST_STEP << 16 | 0x4676)
    updates = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
    track = [await read_slopes(bench)]
    for _ in range(CONVERGE_CYCLES // CONVERGE_POLL):
        await bench.cycles(CONVERGE_POLL)
        track.append(await read_slopes(bench))
    seen["track"] = track
    seen["updates"] = ((await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16) - updates

    # a tiny step holds the taps although they keep updating
    await bench.write(adapt.ADDR_ADAPT_STEP, SLOPE_HOLD_STEP << 16 | 0x4676)
    updates = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
    hold = [await read_slopes(bench)]
    await bench.cycles(HOLD_CYCLES)
    hold.append(await read_slopes(bench))
    seen["hold"] = hold
    seen["hold_updates"] = ((await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16) - updates

    # start-set load into the slope taps alone, then a load that a frozen group skips
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES | (adapt.ALL_GROUPS & ~adapt.SLOPES) << 8)
    await bench.write(fe.ADDR_CMD, fe.CMD_START_LOAD)
    seen["loaded"] = await read_slopes(bench)
    await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES | adapt.ALL_GROUPS << 8)
    kept = tuple(tap + (1 if m % 2 else -1) for m, tap in enumerate(reference))
    for addr, data in slope_writes(kept):
        await bench.write(addr, data)
    await bench.write(fe.ADDR_CMD, fe.CMD_START_LOAD)
    seen["kept"] = (kept, await read_slopes(bench))
    await bench.write(adapt.ADDR_ADAPT_CTRL, 0)
    await bench.cycles(EVENT_GAP)


def slope_group_failures(bench, seen):
    reference = SLOPE_REFERENCE[BUILD]
    failures = []
    if not seen["locked"]:
        return [f"no codeword lock within {EVENT_DEADLINE} cycles"]
    if seen["frozen_status"] & adapt.ALL_GROUPS or seen["frozen_status"] >> 8 & adapt.ALL_GROUPS:
        failures.append(f"ADAPT_STATUS {seen['frozen_status']:#010x} with the slope group frozen")
    if seen["frozen"][0] != seen["start"] or seen["frozen"][1] != seen["start"]:
        failures.append(f"frozen slope taps read {seen['frozen']}, written {seen['start']}")
    if seen["owned_status"] & 0x1F1F != adapt.SLOPES | adapt.SLOPES << 8:
        failures.append(f"ADAPT_STATUS {seen['owned_status']:#010x}: slopes not owned and active")
    if seen["refused"] != seen["start"][0]:
        failures.append(f"SLOPE[0] reads {seen['refused']} after a refused write, was {seen['start'][0]}")
    track = seen["track"]
    if distance(track[0], reference) < max(abs(v) for v in SLOPE_OFFSET) - 2:
        failures.append(f"the slope taps had moved toward the reference before they were owned: {track[0]}")
    if distance(track[-1], reference) > SLOPE_BAND:
        failures.append(f"slope taps {track[-1]} after {CONVERGE_CYCLES} cycles, more than {SLOPE_BAND} from "
                        f"the model's {reference} (start {seen['start']})")
    if seen["hold_updates"] <= 0 or distance(seen["hold"][1], seen["hold"][0]) > 1:
        failures.append(f"with step {SLOPE_HOLD_STEP} the taps went from {seen['hold'][0]} to {seen['hold'][1]} "
                        f"over {seen['hold_updates']} updates")
    if seen["loaded"] != reference:
        failures.append(f"slope taps {seen['loaded']} after a start-set load, START_SLOPE {reference}")
    if seen["kept"][1] != seen["kept"][0]:
        failures.append(f"frozen slope taps {seen['kept'][1]} after a load, written {seen['kept'][0]}")
    gaps = valid_gaps(bench, seen["first"])
    if gaps:
        failures.append(f"{len(gaps)} cycles from codeword lock without a valid codeword on every lane, "
                        f"first {gaps[:6]}")
    bench.dut._log.info(f"slope taps: start {seen['start']}, frozen {seen['frozen']}, status frozen "
                        f"{seen['frozen_status']:#010x} and owned {seen['owned_status']:#010x}, with step "
                        f"{SLOPE_FAST_STEP} every {CONVERGE_POLL} cycles {track} over {seen['updates']} updates "
                        f"(reference {reference}), with step {SLOPE_HOLD_STEP} {seen['hold']} over "
                        f"{seen['hold_updates']} updates, loaded {seen['loaded']}, frozen through a load "
                        f"{seen['kept']}, {len(gaps)} cycles without valid codewords from cycle {seen['first']}")
    return failures


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def timing_slope_group(dut):
    """The slope-tap group under the target 3 jitter on the 0.7 channel in
    manual mode, with every other group idle: freeze, ownership (a refused
    SLOPE write), adaptation from a start off the model's settled taps by
    SLOPE_OFFSET to within SLOPE_BAND of them, a step that holds them, and
    the start-set load with and without the group frozen. The lane keeps a
    valid codeword on every lane from codeword lock, and every word, read
    and payload is compared with the model."""
    store = {}
    reference = SLOPE_REFERENCE[BUILD]
    start = tuple(tap + offset for tap, offset in zip(reference, SLOPE_OFFSET))
    seen = {"start": start}

    async def traffic(bench, case):
        await slope_group_traffic(bench, case, seen)

    writes = slope_writes(start) + slope_writes(reference, adapt.ADDR_START_SLOPE)
    cycles = FREEZE_CYCLES + CONVERGE_CYCLES + HOLD_CYCLES + 3 * EVENT_GAP + EVENT_DEADLINE
    bench, link, status = await chain_run(dut, None, 0.7, 60 if BUILD == "large" else 30, 3, seed=480,
                                          jitter=True, writes=writes, cycles=cycles, store=store,
                                          traffic=traffic)
    failures = chain_failures(dut, bench, link, status, store, "channel 0.7, jitter")
    failures.extend(slope_group_failures(bench, seen))
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def timing_slope_dead_zone(dut):
    """Without jitter the slope taps hold: on the 0.7 channel in manual mode,
    the slope group adapting at the reset step and threshold from the taps
    that it settles at under jitter, every tap stays within DEAD_ZONE_BAND
    of its start over DEAD_ZONE_CYCLES cycles. In the lane model a threshold
    of 16, which lets the jitter-free phase noise vote, moves a tap by 11
    or more from the same start over as many cycles in either build, so
    the run is long enough to show the dead zone."""
    store = {}
    start = SLOPE_REFERENCE[BUILD]
    seen = {}

    async def traffic(bench, case):
        seen["locked"] = await wait_codeword_lock(bench)
        await bench.cycles(EVENT_GAP // 2)
        seen["first"] = bench.cycle
        await reset_threshold(bench)
        await bench.write(adapt.ADDR_ADAPT_CTRL, adapt.SLOPES)
        await bench.write(fe.ADDR_ENABLE, 0x7 | ENABLE_SLOPES)
        updates = (await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16
        track = [await read_slopes(bench)]
        for _ in range(DEAD_ZONE_CYCLES // DEAD_ZONE_POLL):
            await bench.cycles(DEAD_ZONE_POLL)
            track.append(await read_slopes(bench))
        seen["track"] = track
        seen["updates"] = ((await bench.read(adapt.ADDR_ADAPT_STATUS)) >> 16) - updates

    cycles = DEAD_ZONE_CYCLES + EVENT_DEADLINE + EVENT_GAP
    bench, link, status = await chain_run(dut, None, 0.7, 20, 3, seed=490, jitter=False,
                                          writes=slope_writes(start), cycles=cycles, store=store,
                                          traffic=traffic)
    failures = chain_failures(dut, bench, link, status, store, "channel 0.7, no jitter")
    if not seen["locked"]:
        failures.append(f"no codeword lock within {EVENT_DEADLINE} cycles")
    else:
        track = seen["track"]
        moved = max(distance(taps, start) for taps in track)
        gaps = valid_gaps(bench, seen["first"])
        dut._log.info(f"slope taps without jitter from {start}, every {DEAD_ZONE_POLL} cycles: {track}, "
                      f"{seen['updates']} updates, largest move {moved}, {len(gaps)} cycles without valid "
                      f"codewords")
        if seen["updates"] <= 0:
            failures.append("ADAPT_STATUS.UPDATES did not move with the slope group adapting")
        if moved > DEAD_ZONE_BAND:
            failures.append(f"slope taps moved by {moved} (band {DEAD_ZONE_BAND}) without jitter: {track}")
        if gaps:
            failures.append(f"{len(gaps)} cycles without a valid codeword on every lane, first {gaps[:6]}")
    assert not failures, "\n".join(failures)


# lane-model results by channel, so that timing_target3_post07_long reads
# the one of timing_target3_long when run.py runs both in one process
MODEL_RESULTS = {}
# channel whose target 3 ratio is a test of its own in both modes
SPLIT_CHANNEL = 0.7


def model_target3(dut, ratio):
    if ratio not in MODEL_RESULTS:
        MODEL_RESULTS[ratio] = target3_in_model(BUILD, ratio)
    result = MODEL_RESULTS[ratio]
    dut._log.info(f"target 3 channel {ratio}: noise {result['noise_rms']:.3f} LSB rms, SER "
                  f"{result['ser_base']:.3e} without jitter, {result['ser_test']:.3e} with jitter, "
                  f"ratio {result['ratio']:.2f} (95 % interval {result['ratio_low']:.2f} to "
                  f"{result['ratio_high']:.2f}) over {result['symbols']} symbols, phase lock in "
                  f"{result['lock_clean']:.3f} and {result['lock_jitter']:.3f} of the measured cycles")
    return result


def model_ratio_failures(ratio, result):
    if result["ratio_high"] > TARGET_RATIO:
        return [f"channel {ratio}: target 3 missed, ratio {result['ratio']:.2f} "
                f"({result['ratio_low']:.2f} to {result['ratio_high']:.2f})"]
    return []


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def timing_target3_long(dut):
    """Target 3 in the lane model at the reset configuration, slope taps
    included, then an RTL run at the same noise with jitter compared with
    the model word for word, on every channel. A channel passes when the
    upper end of the 95 % interval of its ratio is at most 2. The ratio of
    the 0.7 channel is checked by timing_target3_post07_long, and its phase
    lock and RTL run here."""
    failures = []
    bench = None
    store = {}
    for index, ratio in enumerate(gen_channels.POST_CURSORS):
        result = model_target3(dut, ratio)
        if ratio != SPLIT_CHANNEL:
            failures.extend(model_ratio_failures(ratio, result))
        if result["lock_clean"] < 1.0 or result["lock_jitter"] < 1.0:
            failures.append(f"channel {ratio}: phase lock not held in the measured window")

        bench, link, status = await chain_run(
            dut, bench, ratio, 40 + index, 3, seed=450 + index, jitter=True,
            writes=correction_writes(bypass=False), noise_rms=result["noise_rms"],
            cycles=RTL_COMPARE_CYCLES[BUILD], store=store)
        mismatches = bench.compare(detector=True)
        words, word_mismatches = compare_words(bench, store)
        mismatches += word_mismatches
        store.clear()
        lock = np.array([phase_locked(out) for out in bench.model_out])
        valid = sum(1 for record in bench.records if record["valid"])
        dut._log.info(f"channel {ratio}: RTL run of {len(bench.records)} cycles under jitter, "
                      f"{len(mismatches)} model mismatches, {words} slicer error and corrected words "
                      f"compared, {valid} cycles with valid codewords, "
                      f"phase lock in {lock[-RTL_COMPARE_CYCLES[BUILD] // 2:].mean():.3f} of the second half")
        bench_check(model_differences(mismatches[:4]), f"channel {ratio}")
        if not valid:
            failures.append(f"channel {ratio}: no valid codeword in the RTL run")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def timing_target3_post07_long(dut):
    """Target 3 ratio of timing_target3_long on the 0.7 channel."""
    failures = model_ratio_failures(SPLIT_CHANNEL, model_target3(dut, SPLIT_CHANNEL))
    assert not failures, "\n".join(failures)


# target 3 in automatic mode

class AutoRun:
    """One bring-up in automatic mode followed by traffic, compared with the
    model in pieces. Keeps the detector decisions, the slip and the lock,
    step and valid flags of every cycle, indexed by record from the start
    of the run."""

    def __init__(self, bench):
        self.bench = bench
        self.channel = bench.channel
        self.model = RxdspModel(BUILD, detector=True, lazy=True)
        self.first_cycle = bench.records[0]["cycle"]
        self.mismatches = []
        self.det = {}
        self.offset = []
        self.corrected = []
        self.uncorrectable = []
        self.eye = []
        self.step = []
        self.valid = []
        self.eye_reads = []

    def take(self):
        bench = self.bench
        self.mismatches.extend(bench.compare(detector=True, model=self.model))
        for record, out in zip(bench.records, bench.model_out):
            index = record["cycle"] - self.first_cycle
            times = record.get("times")
            self.offset.append(None if times is None else
                               (times - (index * SYMS + np.arange(SYMS))).astype(np.float32))
            self.corrected.append(record["corrected"])
            self.uncorrectable.append(record["uncorrectable"])
            self.eye.append(bool(out["cdr"]["eye_lock"]))
            self.step.append(out["seq"]["step"])
            self.valid.append(record["valid"])
            if "det" in out:
                self.det[index] = np.asarray(out["det"][0], dtype=np.int8)
            apb = record.get("apb")
            if apb and apb["penable"] and apb["pready"] and not apb["pwrite"] and apb["paddr"] == fe.ADDR_STATUS:
                self.eye_reads.append((index, bool(apb["prdata"] >> STATUS_EYE_LOCK & 1)))
        bench.records = []
        bench.model_out = []

    def error_flags(self, first, last):
        """Symbol errors of the detector words of records first to last - 1.
        The detector word of record i holds ADC symbols (i - D) N - 12 on.

        ADC symbol s is sampled at t(s) in transmit UI and carries transmit
        symbol rint(t(s) - phase), with phase the mean of t(s) - s over the
        window. The lane can settle near half a UI from the transmit grid,
        where the jitter alone moves t(s) across the rounding point, so
        neither rint(t(s)) nor one slip per word gives the symbol. A real
        slip moves t(s) by a whole UI and still moves the symbol."""
        first_word = first - DET_LATENCY - 1
        missing = [index for index in range(first_word, last - DET_LATENCY) if self.offset[index] is None]
        if missing:
            raise BenchCheckError(f"no sample times for records {missing[:4]}")
        start = (first - DET_LATENCY) * SYMS - 12
        count = (last - first) * SYMS
        offset = np.concatenate(self.offset[first_word:last - DET_LATENCY]).astype(np.float64)
        offset = offset[start - first_word * SYMS:][:count]
        phase = float(offset.mean())
        shift = np.rint(offset - phase).astype(np.int64)
        symbols = start + np.arange(count) + shift
        low = int(symbols.min())
        sent = self.channel.transmitted(low, int(symbols.max()) - low + 1)[symbols - low]
        decided = np.concatenate([self.det[index] for index in range(first, last)])
        word_shift = np.repeat(np.rint(offset[12::SYMS]).astype(np.int64), SYMS)[:count]
        self.alignment = {"phase": phase, "spread": (float((offset - phase).min()), float((offset - phase).max())),
                          "slips": int(np.count_nonzero(np.diff(shift))),
                          "word_shift_differs": float(np.mean(word_shift != shift))}
        return decided != sent

    def codewords(self, first, last):
        """Valid, corrected and uncorrectable codewords of records first to last - 1."""
        return (lanes_flagged(self.valid[first:last]), lanes_flagged(self.corrected[first:last]),
                lanes_flagged(self.uncorrectable[first:last]))


async def auto_run(dut, bench, ratio, noise_rms, jitter, traffic, seed):
    """Hardware reset, AUTO, and traffic cycles after the first valid
    codeword, with STATUS read after every chunk."""
    link = Link(ratio, noise_rms=noise_rms, initial_phase_ui=0.05, adc_offset=40, seed=seed,
                **(JITTER if jitter else {}))
    bench, start, found = await bring_up(dut, bench, link, seed=seed, extra_cycles=traffic + 2 * AUTO_CHUNK)
    bench.keep_times = True
    run = AutoRun(bench)
    run.start, run.found = start, found
    if found is None:
        run.take()
        return bench, run
    run.seq_before = await read_seq(bench)
    await bench.read(fe.ADDR_STATUS)
    run.take()
    while len(run.step) < found + traffic and not run.mismatches:
        await bench.cycles(min(AUTO_CHUNK, found + traffic - len(run.step)))
        await bench.read(fe.ADDR_STATUS)
        run.take()
    run.seq_after = await read_seq(bench)
    run.take()
    return bench, run


def auto_failures(run, name, first):
    """DATA_VALID, eye lock and every lane valid held from record first on,
    no restart after the first valid codeword and no model mismatch."""
    bench_check(model_differences(run.mismatches[:4]), name)
    failures = []
    if run.found is None:
        return failures + [f"{name}: no valid codeword within the re-acquisition bound"]
    steps = sorted({seq.STEP_NAMES[step] for step in run.step[run.found:]})
    if steps != ["DATA_VALID"]:
        failures.append(f"{name}: sequencer steps {steps} after the first valid codeword")
    if run.seq_after["restarts"] != run.seq_before["restarts"]:
        failures.append(f"{name}: restarts {run.seq_before['restarts']} at the first valid codeword, "
                        f"{run.seq_after['restarts']} at the end")
    lost_eye = [index for index in range(first, len(run.eye)) if not run.eye[index]]
    if lost_eye:
        failures.append(f"{name}: no eye lock in {len(lost_eye)} measured cycles, first record {lost_eye[0]}")
    rtl_eye = [index for index, locked in run.eye_reads if index >= first and not locked]
    if rtl_eye:
        failures.append(f"{name}: STATUS read without eye lock at records {rtl_eye[:4]}")
    gaps = [index for index in range(first, len(run.valid)) if run.valid[index] != ALL_LANES]
    if gaps:
        failures.append(f"{name}: {len(gaps)} measured cycles without a valid codeword on every lane")
    return failures


# runs by channel, so that timing_target3_auto_post07_hold_long reads those
# of timing_target3_auto_post07_long when run.py runs both in one process
AUTO_RUNS = {}


async def auto_channel(dut, bench, index, ratio):
    """The same symbols and noise with and without jitter at the noise of a
    1e-3 symbol error rate. When one run comes up more than AUTO_MARGIN
    cycles after the other, the earlier one is repeated with its traffic
    extended by the difference, so that the shared records hold the
    measurement. Returns the bench and the runs with the records measured
    (first is None when the runs cannot be measured)."""
    if ratio in AUTO_RUNS:
        return bench, AUTO_RUNS[ratio]
    traffic = SETTLE_CYCLES + AUTO_MARGIN + -(-MEASURE_SYMBOLS // SYMS)
    noise, points = noise_for_target(BUILD, ratio)
    dut._log.info(f"channel {ratio}: noise {noise:.3f} LSB rms for {TARGET_SER} in the model ({points})")
    runs = {}
    for jitter in (False, True):
        bench, runs[jitter] = await auto_run(dut, bench, ratio, noise, jitter, traffic, seed=470 + index)
        run = runs[jitter]
        dut._log.info(f"channel {ratio}, jitter {jitter}: first valid "
                      f"{None if run.found is None else run.found - run.start} cycles after AUTO, "
                      f"{len(run.step)} cycles compared, {len(run.mismatches)} model mismatches")
    found = (runs[False].found, runs[True].found)
    if None not in found and abs(found[1] - found[0]) > AUTO_MARGIN and not any(r.mismatches for r in runs.values()):
        # the later bring-up leaves too few shared records for the measurement, so the
        # earlier run is repeated with the traffic extended by the difference
        earlier = found[1] < found[0]
        extra = abs(found[1] - found[0]) - AUTO_MARGIN
        bench, runs[earlier] = await auto_run(dut, bench, ratio, noise, earlier, traffic + extra, seed=470 + index)
        run = runs[earlier]
        dut._log.info(f"channel {ratio}, jitter {earlier} repeated with {extra} more cycles, as the other run "
                      f"came up {abs(found[1] - found[0])} cycles later: first valid "
                      f"{None if run.found is None else run.found - run.start} cycles after AUTO, "
                      f"{len(run.step)} cycles compared, {len(run.mismatches)} model mismatches")
    entry = {"runs": runs, "first": None, "last": None}
    if not any(run.found is None or run.mismatches for run in runs.values()):
        entry["first"] = max(runs[False].found, runs[True].found) + SETTLE_CYCLES
        entry["last"] = min(len(runs[False].step), len(runs[True].step))
    AUTO_RUNS[ratio] = entry
    return bench, entry


def auto_hold_failures(ratio, entry):
    """auto_failures of both runs over the measured records, or over every
    record when the runs cannot be measured."""
    first = 0 if entry["first"] is None else entry["first"]
    return [text for jitter, run in entry["runs"].items()
            for text in auto_failures(run, f"channel {ratio}, jitter {jitter}", first)]


def auto_ratio_failures(dut, ratio, entry):
    runs, first, last = entry["runs"], entry["first"], entry["last"]
    if first is None:
        return [f"channel {ratio}: target 3 not measured in automatic mode"] + auto_hold_failures(ratio, entry)
    try:
        result = study.compare(runs[False].error_flags(first, last), runs[True].error_flags(first, last))
    except ValueError as error:
        raise BenchCheckError(f"channel {ratio}: {error}") from error
    dut._log.info(f"target 3 channel {ratio} in automatic mode: SER {result['ser_base']:.3e} without "
                  f"jitter, {result['ser_test']:.3e} with jitter, ratio {result['ratio']:.2f} (95 % interval "
                  f"{result['ratio_low']:.2f} to {result['ratio_high']:.2f}) over {result['symbols']} symbols "
                  f"in {result['batches']} batches, records {first} to {last - 1}")
    for jitter, run in runs.items():
        shown = run.alignment
        valid, corrected, uncorrectable = run.codewords(first, last)
        dut._log.info(f"channel {ratio}, jitter {jitter}: sampling phase {shown['phase']:+.3f} UI, spread "
                      f"{shown['spread'][0]:+.3f} to {shown['spread'][1]:+.3f} UI, {shown['slips']} slips, "
                      f"one shift per word would misplace {shown['word_shift_differs']:.3f} of the symbols; "
                      f"{valid} valid codewords, {corrected} corrected, {uncorrectable} uncorrectable")
    if result["ratio_high"] > TARGET_RATIO:
        return [f"channel {ratio}: target 3 missed in automatic mode, ratio {result['ratio']:.2f} "
                f"({result['ratio_low']:.2f} to {result['ratio_high']:.2f})"]
    return []


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def timing_target3_auto_long(dut):
    """Target 3 on the RTL with the lane brought up by the sequencer, on the
    0.3 and 0.5 channels: the same symbols and noise with and without jitter
    at the noise of a 1e-3 symbol error rate, over the same records from
    the settle time after the later of the two first valid codewords. The
    slope taps adapt from their start set from codeword lock on. A channel
    passes when the upper end of the 95 % interval of its ratio is at most
    2 and both runs hold the lane (auto_failures)."""
    failures = []
    bench = None
    for index, ratio in enumerate(gen_channels.POST_CURSORS):
        if ratio == SPLIT_CHANNEL:
            continue
        bench, entry = await auto_channel(dut, bench, index, ratio)
        if entry["first"] is not None:
            failures.extend(auto_hold_failures(ratio, entry))
        failures.extend(auto_ratio_failures(dut, ratio, entry))
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def timing_target3_auto_post07_long(dut):
    """Target 3 ratio of timing_target3_auto_long on the 0.7 channel, which
    fails when the runs cannot be measured."""
    index = gen_channels.POST_CURSORS.index(SPLIT_CHANNEL)
    bench, entry = await auto_channel(dut, None, index, SPLIT_CHANNEL)
    failures = auto_ratio_failures(dut, SPLIT_CHANNEL, entry)
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def timing_target3_auto_post07_hold_long(dut):
    """The lane checks of timing_target3_auto_long (auto_failures) on the
    runs of the 0.7 channel."""
    index = gen_channels.POST_CURSORS.index(SPLIT_CHANNEL)
    bench, entry = await auto_channel(dut, None, index, SPLIT_CHANNEL)
    failures = auto_hold_failures(SPLIT_CHANNEL, entry)
    assert not failures, "\n".join(failures)
