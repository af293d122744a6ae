import cocotb
import numpy as np
from cocotb.triggers import ReadOnly, RisingEdge

from bench import BUILD, SYMS, Bench, load_channel, unpack_samples
from test_cdr import JITTER, Checked, model_run, phase_locked, run_polled
from test_chain import LATENCY, expected_by_latency, tx_offset_for
from dv.model import frontend as fe
from dv.model import gen_channels, timing_corr, tx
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
        raise AssertionError(f"no alignment of the decisions: {best[1]} errors in the probe")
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
    assert pairs, f"channel {ratio} {build}: no bracket around {TARGET_SER} in {points}"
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
                    cycles=CHAIN_CYCLES, store=None):
    stream = None

    def source(count):
        return stream.levels(count)

    case, channel = load_channel(ratio, noise_rms=noise_rms, initial_phase_ui=0.05, seed=seed,
                                 **(JITTER if jitter else {}))
    stream = tx.TxStream(payload="random", offset=tx_offset_for(adc_offset, channel),
                         precode_enable=bool(dec_cfg & 2), seed=seed)
    channel.source = source
    channel.reset()
    if bench is None:
        bench = Bench(dut, channel=channel, max_cycles=cycles + LOCK_DEADLINE + 600, seed=seed)
        if store is not None:
            cocotb.start_soon(record_words(dut, bench, store))
    else:
        bench.new_run(channel, cycles + LOCK_DEADLINE + 600)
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
    await bench.cycles(cycles)
    status = await bench.read(fe.ADDR_CW_STATUS)
    return bench, stream, channel, status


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
        bench, stream, channel, status = await chain_run(dut, bench, ratio, adc_offset, dec_cfg,
                                                         seed=400 + index, jitter=jitter, writes=writes,
                                                         store=store)
        where = f"channel {ratio}, aimed offset {adc_offset}, DEC_CFG {dec_cfg}, jitter {jitter}"
        state = status & 3
        offset = status >> 8 & 0xFF
        mismatches = bench.compare(detector=True)
        words, word_mismatches = compare_words(bench, store)
        checked, found = expected_by_latency(bench, stream, channel, offset)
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
        if mismatches:
            failures.append(f"{where}: RTL differs from the model: " + "; ".join(mismatches[:4]))
        failures.extend(f"{where}: {text}" for text in word_mismatches)
        if words < len(bench.records) - 2:
            failures.append(f"{where}: only {words} of {len(bench.records)} cycles had their words recorded")
        if bench.slew_violations():
            failures.append(f"{where}: code slew violated")
        if state != 2:
            failures.append(f"{where}: codeword lock state {state}")
        if checked < 100:
            failures.append(f"{where}: only {checked} valid codewords")
        failures.extend(f"{where}: {text}" for text in silent[:8])
    assert not failures, "\n".join(failures)


def correction_writes(bypass):
    """Register writes that select the bypass; the correction is on at reset."""
    if bypass:
        return [(timing_corr.ADDR_CFG, timing_corr.CFG_RESET & ~1)]
    return []


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def timing_chain_jitter(dut):
    """Whole chain with the loop closed and the correction on, under the
    target 3 jitter, on the 0.7 channel, Chase and precoding on, at a late
    pair offset."""
    late = 155 if BUILD == "large" else 75
    await chain_cases(dut, [(0.7, late, 3, True, correction_writes(bypass=False))])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def timing_chain_bypass(dut):
    """Whole chain with the loop closed and the correction in bypass on the
    0.3 channel, so that the latency holds in both modes and the chain is
    compared on a second channel model."""
    await chain_cases(dut, [(0.3, 3, 0, False, correction_writes(bypass=True))])


@cocotb.test(timeout_time=3000, timeout_unit="ms")
async def timing_target3_long(dut):
    """Target 3 in the lane model on every channel, then an RTL run at the
    same noise with jitter compared with the model word for word."""
    failures = []
    bench = None
    store = {}
    for index, ratio in enumerate(gen_channels.POST_CURSORS):
        result = target3_in_model(BUILD, ratio)
        dut._log.info(f"target 3 channel {ratio}: noise {result['noise_rms']:.3f} LSB rms, SER "
                      f"{result['ser_base']:.3e} without jitter, {result['ser_test']:.3e} with jitter, "
                      f"ratio {result['ratio']:.2f} (95 % interval {result['ratio_low']:.2f} to "
                      f"{result['ratio_high']:.2f}) over {result['symbols']} symbols, phase lock in "
                      f"{result['lock_clean']:.3f} and {result['lock_jitter']:.3f} of the measured cycles")
        if result["ratio"] > TARGET_RATIO:
            failures.append(f"channel {ratio}: target 3 missed, ratio {result['ratio']:.2f} "
                            f"({result['ratio_low']:.2f} to {result['ratio_high']:.2f})")
        if result["lock_clean"] < 1.0 or result["lock_jitter"] < 1.0:
            failures.append(f"channel {ratio}: phase lock not held in the measured window")

        bench, stream, channel, status = await chain_run(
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
        failures.extend(f"channel {ratio}: {text}" for text in mismatches[:4])
        if not valid:
            failures.append(f"channel {ratio}: no valid codeword in the RTL run")
    assert not failures, "\n".join(failures)
