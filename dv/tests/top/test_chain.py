from types import SimpleNamespace

import cocotb
import numpy as np

from bench import (BUILD, DET_LATENCY, SLEW_PPM, SYMS, Bench, BenchCheckError, Source, bench_check, bits_to_int,
                   check_outputs, expected_outputs, lane_phase, load_channel, model_differences, slew_problems,
                   write_at_edge)
from dv.model import frontend as fe
from dv.model import tx

LATENCY = 48
CHAIN_CYCLES = 1400
# an offset beyond the phase loop's own range slips until the frequency steps
# that follow the second rotation span, so such a run lasts the 4,000-cycle
# acquisition deadline of target 2
ACQUIRE_CYCLES = 4000
NOISE_RMS = 0.7
WRAP_FRACTION = 0.4
LANES = fe.BUILDS[BUILD]["lanes"]


def tx_offset_for(adc_offset, channel):
    """TxStream framing offset that puts pairs at adc_offset with no slip."""
    return (adc_offset - channel.sym_base) % tx.PAIR_SYMS


async def chain_run(dut, bench, adc_offset, dec_cfg, ppm, seed, cycles):
    case, channel = load_channel(0.5, noise_rms=NOISE_RMS, ppm=ppm, initial_phase_ui=0.05, seed=seed)
    stream = tx.TxStream(payload="random", offset=tx_offset_for(adc_offset, channel),
                         precode_enable=bool(dec_cfg & 2), seed=seed)
    link = SimpleNamespace(stream=stream, source=Source(stream, channel.sym_base))
    channel.source = link.source
    channel.reset()
    if bench is None:
        bench = Bench(dut, channel=channel, max_cycles=cycles + 600, seed=seed)
    else:
        bench.new_run(channel, cycles + 600)
    bench.keep_times = True
    await bench.reset()
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_DEC_CFG, dec_cfg)
    await bench.write(fe.ADDR_ENABLE, 0x7)
    await bench.cycles(cycles)
    status = await bench.read(fe.ADDR_CW_STATUS)
    return bench, link, status


def latency_errors(bench, link):
    """Every valid codeword against the pair that started on adc_i 48 cycles
    earlier (codeword B of the small build one cycle later), from the
    transmitted data and the sample times alone. A pair starts at the sample
    nearest to its first symbol from the lane's settled phase, so the place
    follows every slip while the clock recovery acquires, and the codeword
    lock may move as often as it likes. Returns (checked, errors, table)."""
    table = expected_outputs(bench, link, phase=lane_phase(bench))
    right, wrong = check_outputs(bench, link, table)
    errors = []
    for index, lane, corrected in wrong:
        record = bench.records[index]
        cycle = record["cycle"]
        entry = table.get((index, lane))
        if entry is None:
            errors.append((False, f"cycle {cycle} lane {lane}: no transmitted pair started on adc_i "
                                  f"{LATENCY} cycles earlier"))
            continue
        # an uncorrectable codeword carries the hard decisions, and a
        # codeword with three or more errors can be miscorrected, so only
        # a wrong codeword with neither flag is a silent error
        uncorrectable = record["uncorrectable"] >> lane & 1
        seen = record["payload"] >> (144 * lane) & ((1 << 144) - 1)
        wrong_bits = bin(bits_to_int(entry[0]) ^ seen).count("1")
        errors.append((bool(corrected or uncorrectable),
                       f"cycle {cycle} lane {lane}: payload is not the data of the pair sent {LATENCY} cycles "
                       f"earlier ({wrong_bits} bits, corrected {corrected}, uncorrectable {uncorrectable})"))
    return len(right) + len(wrong), errors, table


def offset_problems(bench, table, offset):
    """The pairs of the valid codewords from the last cycle without one up to
    the CW_STATUS read must start at the offset that the read returned."""
    reads = [index for index, record in enumerate(bench.records)
             if record.get("apb") and record["apb"]["penable"] and not record["apb"]["pwrite"]
             and record["apb"]["paddr"] == fe.ADDR_CW_STATUS]
    if not reads:
        raise BenchCheckError("no CW_STATUS read recorded")
    starts = set()
    index = reads[-1]
    while index >= 0 and bench.records[index]["valid"]:
        for lane in range(LANES):
            entry = table.get((index, lane))
            if entry is not None and bench.records[index]["valid"] >> lane & 1:
                starts.add(entry[1])
        index -= 1
    if starts - {offset}:
        return [f"CW_STATUS reads offset {offset}, and the pairs of the codewords before the read start at "
                f"offsets {sorted(starts)}"]
    return []


def wraps_while_valid(bench):
    """Code wraps between the first and the last valid codeword."""
    valid = [index for index, record in enumerate(bench.records) if record["valid"]]
    if not valid:
        return 0
    codes = [record["code"] for record in bench.records[valid[0]:valid[-1] + 1]]
    return int(np.sum(np.abs(np.diff(codes)) == 63))


async def chain_case(dut, cases, cycles=CHAIN_CYCLES, wraps_needed=0):
    failures = []
    bench = None
    for index, (adc_offset, dec_cfg, ppm) in enumerate(cases):
        bench, link, status = await chain_run(dut, bench, adc_offset, dec_cfg, ppm, 90 + index, cycles)
        state = status & 3
        offset = status >> 8 & 0xFF
        mismatches = bench.compare(detector=True)
        checked, found, table = latency_errors(bench, link)
        # a flagged wrong codeword passes only because compare() has already
        # matched its payload and both flags with the model's decoder
        flagged = sum(1 for is_flagged, _ in found if is_flagged)
        errors = [text for is_flagged, text in found if not is_flagged]
        codes = [r["code"] for r in bench.records]
        wraps = int(np.sum(np.abs(np.diff(codes)) == 63))
        covered = wraps_while_valid(bench)
        dut._log.info(f"offset {offset} (aimed {adc_offset}), DEC_CFG {dec_cfg}, {ppm:+.1f} ppm, {wraps} code wraps "
                      f"({covered} while codewords were valid), lane phase {lane_phase(bench):+.3f} UI: "
                      f"state {state}, "
                      f"{checked} codewords checked by latency, {len(errors)} wrong and not flagged, "
                      f"{flagged} wrong and flagged (misdecoded), "
                      f"{len(mismatches)} model mismatches")
        bench_check(model_differences(mismatches[:4]) + slew_problems(bench),
                    f"aimed offset {adc_offset}, DEC_CFG {dec_cfg}")
        if covered < wraps_needed:
            raise BenchCheckError(f"aimed offset {adc_offset}: the code wrapped {covered} times while codewords "
                                  f"were valid, the test needs {wraps_needed}")
        if state != 2:
            failures.append(f"aimed offset {adc_offset}, DEC_CFG {dec_cfg}: codeword lock state {state}")
        if checked < 100:
            failures.append(f"aimed offset {adc_offset}: only {checked} valid codewords")
        failures.extend(offset_problems(bench, table, offset))
        failures.extend(errors[:8])
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def chain_latency_plain(dut):
    late = 155 if BUILD == "large" else 75
    await chain_case(dut, [(late, 0, 0.0), (3, 0, 0.0)])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def chain_latency_chase_precode_wraps(dut):
    """Chase and precoding on, with a frequency offset that makes the code
    wrap through whole UIs while codewords are checked by latency. The hunt
    runs together with the loop, so codeword lock can be found and lost
    while the phase still slips, and every valid codeword of the run is
    checked."""
    ppm = WRAP_FRACTION * SLEW_PPM[BUILD]
    await chain_case(dut, [(150, 3, ppm)], cycles=ACQUIRE_CYCLES, wraps_needed=2)


DET_CYCLES = DET_LATENCY
STREAM_SHIFT = 12
WORDS_PER_PAIR = tx.PAIR_SYMS // SYMS


class SwitchingStream(tx.TxStream):
    """TxStream whose precoding turns on or off at given stream indices. The
    first precoded symbol after a switch uses the level sent before it."""

    def __init__(self, **kwargs):
        super().__init__(**kwargs)
        self.switches = []

    def levels(self, count):
        first = self.position
        gray = self.gray(count)
        out = np.empty(count, dtype=np.int64)
        for n, value in enumerate(gray):
            while self.switches and self.switches[0][0] <= first + n:
                self.precode_enable = self.switches.pop(0)[1]
            self.previous = (int(value) - self.previous) % 4 if self.precode_enable else int(value)
            out[n] = self.previous
        return out


def pair_timing(bench, channel, stream_index):
    """Cycle in which the pair starting at stream_index is on adc_i, and the
    cycle in which its first symbol is on the demapper input."""
    adc_index = stream_index - bench.records[-1]["slip"] + channel.sym_base
    adc_cycle = bench.records[0]["cycle"] + adc_index // SYMS
    det_cycle = bench.records[0]["cycle"] + (adc_index + STREAM_SHIFT) // SYMS + DET_CYCLES
    return adc_cycle, det_cycle


async def switch_run(dut, bench, adc_offset, seed):
    """Locks with precoding and Chase off, then switches both on at one pair
    and off again at a later one, on the transmitter and through DEC_CFG."""
    case, channel = load_channel(0.5, noise_rms=NOISE_RMS, ppm=0.0, initial_phase_ui=0.05, seed=seed)
    stream = SwitchingStream(payload="random", offset=tx_offset_for(adc_offset, channel), seed=seed)
    link = SimpleNamespace(stream=stream, source=Source(stream, channel.sym_base))
    channel.source = link.source
    channel.reset()
    if bench is None:
        bench = Bench(dut, channel=channel, max_cycles=CHAIN_CYCLES + 1200, seed=seed)
    else:
        bench.new_run(channel, CHAIN_CYCLES + 1200)
    bench.keep_times = True
    await bench.reset()
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_ENABLE, 0x7)
    await bench.cycles(CHAIN_CYCLES)
    status = await bench.read(fe.ADDR_CW_STATUS)
    await bench.read(fe.ADDR_CW_PROGRESS)

    # the write to switch on completes in the cycle in which the pair's first
    # symbol is on the demapper input, the one to switch off in the cycle
    # after the previous pair's
    plan = []
    for mode, dec_cfg, lead_words in ((1, 3, 60), (0, 0, 60)):
        ahead = stream.position + lead_words * SYMS
        start = next(s for s in range(stream.offset, ahead + 2 * tx.PAIR_SYMS, tx.PAIR_SYMS) if s >= ahead)
        stream.switches.append((start, bool(mode)))
        adc_cycle, det_cycle = pair_timing(bench, channel, start)
        edge = det_cycle if mode else det_cycle - WORDS_PER_PAIR + 1
        await write_at_edge(bench, fe.ADDR_DEC_CFG, dec_cfg, edge)
        plan.append((start, adc_cycle, det_cycle, edge, dec_cfg))
        await bench.cycles(det_cycle + 2 - bench.cycle)
        applied = await bench.read(fe.ADDR_DEC_STATUS)
        assert applied == dec_cfg, f"DEC_STATUS reads {applied:#x} after the boundary, DEC_CFG {dec_cfg:#x}"
    await bench.cycles(120)
    return bench, link, channel, status, plan


def switch_failures(bench, link, channel, status, plan, adc_offset):
    stream = link.stream
    failures = []
    offset = status >> 8 & 0xFF
    if status & 3 != 2:
        failures.append(f"aimed offset {adc_offset}: codeword lock state {status & 3} before the switch")
    records = {r["cycle"]: r for r in bench.records}
    starts = {start: index for index, start in enumerate(stream.sent_start)}

    # the writes completed at the planned edges
    for start, adc_cycle, det_cycle, edge, dec_cfg in plan:
        access = [c for c, r in records.items() if r.get("apb") and r["apb"]["penable"] and r["apb"]["pwrite"]
                  and r["apb"]["paddr"] == fe.ADDR_DEC_CFG and r["apb"]["pwdata"] == dec_cfg]
        if access != [edge - 1]:
            raise BenchCheckError(f"DEC_CFG {dec_cfg:#x}: access phase in cycles {access}, planned {edge - 1}")

        # the pairs on either side of each switch come out valid and exact
        for pair_start in (start - 2 * tx.PAIR_SYMS, start - tx.PAIR_SYMS, start, start + tx.PAIR_SYMS):
            first, _ = pair_timing(bench, channel, pair_start)
            data = stream.sent_data[starts[pair_start]]
            for half in range(2):
                cycle = first + LATENCY + (half if LANES == 1 else 0)
                lane = half if LANES == 2 else 0
                record = records[cycle]
                seen = record.get("payload", 0) >> (144 * lane) & ((1 << 144) - 1)
                if not record["valid"] >> lane & 1:
                    failures.append(f"pair at stream index {pair_start} (switch at {start}), codeword {half}: "
                                    f"not valid in cycle {cycle}")
                elif bits_to_int(data[half]) != seen or record["uncorrectable"] >> lane & 1:
                    failures.append(f"pair at stream index {pair_start} (switch at {start}), codeword {half}: "
                                    f"payload wrong in cycle {cycle}")

    # every valid codeword of the run against the transmitted data, and the model
    mismatches = bench.compare(detector=True)
    bench_check(model_differences(mismatches[:4]), f"aimed offset {adc_offset}")
    checked, found, table = latency_errors(bench, link)
    # a flagged wrong codeword passes only because compare() has matched it with the model
    failures.extend(text for is_flagged, text in found if not is_flagged)
    failures.extend(offset_problems(bench, table, offset))
    # once locked, every cycle carries a valid codeword, so a gap means the switch cost lock
    window = range(plan[0][1] + LATENCY - 40, plan[-1][1] + LATENCY + 40)
    lost = [cycle for cycle in window if records[cycle]["valid"] != (1 << LANES) - 1]
    if lost:
        failures.append(f"no valid codeword in cycles {lost[:8]} around the switches")
    bench.dut._log.info(f"offset {offset} (aimed {adc_offset}): switches at stream indices "
                        f"{[p[0] for p in plan]}, writes at edges {[p[3] for p in plan]}, "
                        f"{checked} codewords checked, {len(lost)} cycles without valid around the switches, "
                        f"{len(mismatches)} model mismatches")
    return failures


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def precode_switch_under_traffic(dut):
    """Precoding and Chase switched on and off under traffic at known pairs,
    with the DEC_CFG writes at both ends of the window that reaches each pair."""
    failures = []
    bench = None
    late = 150 if BUILD == "large" else 75
    for index, adc_offset in enumerate((late, 3)):
        bench, link, channel, status, plan = await switch_run(dut, bench, adc_offset, seed=120 + index)
        failures.extend(switch_failures(bench, link, channel, status, plan, adc_offset))
    assert not failures, "\n".join(failures[:12])


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def precode_switch_at_word_end(dut):
    """The same switches at pair offset N - 13. Position i of the demapper
    input is ADC symbol jN + i - 12, so the first symbol of every pair, and
    with it the mode boundary, is the last position of a detector word."""
    adc_offset = SYMS - 13
    bench, link, channel, status, plan = await switch_run(dut, None, adc_offset, seed=125)
    failures = switch_failures(bench, link, channel, status, plan, adc_offset)
    assert not failures, "\n".join(failures[:12])
