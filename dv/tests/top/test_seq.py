import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from bench import (BOUND, BUILD, LATENCY, TAPS, TRAFFIC, access_cycle, bench_check, binomial_limit, bring_up,
                   calibrate_noise, convergence_failures, detector_errors, link_for, model_check, model_steps,
                   noise_for_ser, payload_check, payload_counts, random_state, rate_exceeds, rate_interval,
                   reacquisition_bound, read_adapted, read_lock, read_seq, slew_problems, step_entries, wait_valid)
from bench import SUB_ADCS, SYMS, Bench, BenchCheckError, first_valid, load_channel
from dv.model import adapt, cdr
from dv.model import frontend as fe
from dv.model import seq
from dv.studies import jitter_study as study
from test_acquire import CAUSE_NAMES, valid_gaps
from test_cdr import STATUS_EYE, STATUS_PHASE, integ_ppm

CI_CHANNELS = {"small": (0.3, 0.5), "large": (0.5,)}
ALL_CHANNELS = (0.3, 0.5, 0.7)


async def converge_cases(dut, cases):
    failures = []
    bench = None
    for index, (ratio, random_start, negative_main) in enumerate(cases):
        seed = 300 + index + (20 if random_start else 0)
        link = link_for(ratio, seed)
        state = random_state(np.random.default_rng(seed), negative_main) if random_start else None
        bench, start, found = await bring_up(dut, bench, link, state=state, seed=seed)
        if found is not None:
            await bench.cycles(TRAFFIC)
        values = await read_adapted(bench)
        status = await read_seq(bench)
        lock = await read_lock(bench)
        name = f"channel {ratio}" + (f", random start seed {seed}" + (" negative main tap" if negative_main else "")
                                     if random_start else "")
        dut._log.info(f"{name}: first valid {None if found is None else found - start} cycles after AUTO "
                      f"(bound {BOUND}), step {seq.STEP_NAMES[status['step']]}, restarts "
                      f"{ {k: v for k, v in status['restarts'].items() if v} }, lock {lock}, "
                      f"taps {[fe.signed(values[fe.ADDR_FFE_ACTIVE + 4 * t], 8) for t in range(TAPS)]}, "
                      f"target {values[fe.ADDR_DET_TARGET]:#06x} levels {values[fe.ADDR_DET_LEVELS]:#010x}")
        failures.extend(convergence_failures(bench, link, start, found, name))
        if status["step"] != seq.DATA_VALID:
            failures.append(f"{name}: sequencer in step {seq.STEP_NAMES[status['step']]} at the end")
    assert not failures, "\n".join(failures)


# 1. convergence from reset
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def seq_converge_reset(dut):
    await converge_cases(dut, [(ratio, False, False) for ratio in CI_CHANNELS[BUILD]])


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def seq_converge_reset_post07(dut):
    """The 0.7 channel on its own, so that its result does not hide the others."""
    await converge_cases(dut, [(0.7, False, False)])


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def seq_converge_reset_long(dut):
    await converge_cases(dut, [(ratio, False, False) for ratio in ALL_CHANNELS])


# 2. convergence from random coefficients
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def seq_converge_random(dut):
    await converge_cases(dut, [(0.5, True, True), (0.7 if BUILD == "small" else 0.3, True, False)])


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_converge_random_long(dut):
    await converge_cases(dut, [(ratio, True, negative) for ratio in ALL_CHANNELS for negative in (True, False)])


# 3. resets under traffic
async def hw_reset_in_traffic(bench, low_cycles=5):
    """Asserts the hardware reset and starts the AUTO write during it, so
    that its access phase completes in the first cycle out of reset.
    Returns the record index of that cycle."""
    bench.rst_n = 0
    await bench.cycles(2)
    bench.apb.write_nowait(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
    await bench.cycles(low_cycles - 2)
    release = len(bench.records)
    bench.rst_n = 1
    await bench.apb.wait()
    # the block leaves reset at the second edge after rst_ni rises
    return release + 2


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def seq_reset_under_traffic(dut):
    link = link_for(0.5, 340)
    bench, start, found = await bring_up(dut, None, link, seed=340, extra_cycles=2 * BOUND + 4 * TRAFFIC)
    failures = []
    if found is None:
        failures.append("no valid codeword before the resets")
    await bench.cycles(TRAFFIC)

    # hardware reset in mid-traffic, AUTO written in the first cycle out of it
    before_hw = len(bench.records)
    first_out = await hw_reset_in_traffic(bench)
    access = bench.records[first_out].get("apb")
    if not (access and access["penable"] and access["pready"] and access["pwrite"]):
        failures.append(f"the AUTO write did not complete in cycle {bench.records[first_out]['cycle']}, "
                        f"the first out of the hardware reset")
    after_hw = await wait_valid(bench, BOUND + 3, first_out + 1)
    if after_hw is None or after_hw - (first_out + 1) > BOUND + 2:
        failures.append(f"no valid codeword within {BOUND} cycles after the hardware reset "
                        f"({None if after_hw is None else after_hw - first_out - 1})")
    await bench.cycles(TRAFFIC)

    # data-path reset in mid-traffic, a read in the first cycle after it
    await bench.write(fe.ADDR_CTRL, 1)
    held = access_cycle(bench, fe.ADDR_CTRL, 1)
    await bench.cycles(20)
    await bench.write(fe.ADDR_CTRL, 0)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    bench.apb.read_nowait(seq.ADDR_SEQ_STATUS)
    await bench.apb.wait()
    after_dp_write = len(bench.records)
    after_dp = await wait_valid(bench, BOUND + 40, after_dp_write)
    await bench.cycles(TRAFFIC)
    status = await read_seq(bench)

    bench_check(model_check(bench, limit=8) + slew_problems(bench))
    release = next(i for i in range(held + 1, len(bench.records)) if bench.model_out[i]["dp_rst_n"])
    access = bench.records[release].get("apb")
    if not (access and access["penable"] and not access["pwrite"]):
        raise BenchCheckError(f"no access in cycle {bench.records[release]['cycle']}, the first out of the "
                              f"data-path reset")
    if after_dp is None or after_dp - (release + 1) > BOUND + 1:
        failures.append(f"no valid codeword within {BOUND} cycles of CDR acquire after the data-path reset "
                        f"({None if after_dp is None else after_dp - release - 1})")
    flagged = [bench.records[i]["cycle"] for i in range(held + 1, release + 1)
               if bench.records[i]["valid"] or bench.records[i]["corrected"] or bench.records[i]["uncorrectable"]]
    if flagged:
        failures.append(f"payload flags high during the data-path reset in cycles {flagged[:5]}")
    for first in (after_hw, after_dp):
        if first is not None:
            right, problems = payload_check(bench, link, first)
            failures.extend(problems)
    dut._log.info(f"valid {found - start if found else None} cycles after AUTO, hardware reset at record "
                  f"{before_hw}, valid again {after_hw - first_out if after_hw else None} cycles after it, "
                  f"data-path release at {release}, valid again {after_dp - release if after_dp else None} "
                  f"cycles after it, final {status}")
    if status["step"] != seq.DATA_VALID:
        failures.append(f"final step {seq.STEP_NAMES[status['step']]}")
    assert not failures, "\n".join(failures)


# 4. loss of signal and return
LOS_CYCLES = 3000


def los_window_cycles():
    window_log2 = seq.SEQ_REGISTERS[seq.ADDR_SEQ_LOS_CFG][1] & 0xF
    return 2 * (1 << window_log2) + 5


async def loss_run(dut, bench, ratio, kind, rms, seed, line_ppm=None):
    """Bring-up, the input replaced for LOS_CYCLES cycles, and the wait for
    valid data after the return. With line_ppm the line's offset changes to
    it when the loss starts, so that the signal returns at that offset."""
    link = link_for(ratio, seed)
    # the watchdog must outlast the longest wait below, so that a late
    # re-acquisition is reported with the model comparison
    bench, start, found = await bring_up(dut, bench, link, seed=seed,
                                         extra_cycles=LOS_CYCLES + 2 * BOUND + 3 * TRAFFIC + 500)
    await bench.cycles(TRAFFIC)
    lost = bench.force_input(kind, LOS_CYCLES, rms=rms)
    if line_ppm is not None:
        link.channel.set_ppm(line_ppm)
    await bench.cycles(LOS_CYCLES // 2)
    during = await read_seq(bench)
    back = lost + LOS_CYCLES
    await bench.cycles(back - len(bench.records))
    again = await wait_valid(bench, los_window_cycles() + 2 * BOUND, back)
    if again is not None:
        await bench.cycles(TRAFFIC)
    final = await read_seq(bench)
    return bench, {"link": link, "found": found, "lost": lost, "back": back, "again": again, "during": during,
                   "final": final}


def return_failures(bench, run, name):
    """Checks of the return after a loss: no valid data during it, valid
    again within two loss-of-signal windows plus B of the return and within
    B of the last entry into CDR acquire, right payload, DATA_VALID at the
    end. Returns the failures, the entries into CDR acquire and the last
    entry before valid data."""
    bench_check(model_check(bench, limit=6), name)
    lost, back, again = run["lost"], run["back"], run["again"]
    entries = step_entries(bench, seq.CDR_ACQUIRE) if len(bench.model_out) == len(bench.records) else []
    last_entry = max([e for e in entries if again is None or e < again], default=None)
    failures = []
    if run["found"] is None:
        failures.append(f"{name}: no valid codeword before the loss")
    # the first all-quiet window ends within two windows of the loss, the
    # flag follows 5 cycles after its last word left the capture, and the
    # restart clears the output enable for the next cycle
    early = [i for i in range(lost + los_window_cycles() + 3, back) if bench.records[i]["valid"]]
    if early:
        failures.append(f"{name}: valid high during the loss in {len(early)} cycles")
    if again is None or again - back > los_window_cycles() + BOUND + 1:
        failures.append(f"{name}: valid {None if again is None else again - back} cycles after the return, "
                        f"bound {los_window_cycles()} + {BOUND}")
    elif last_entry is not None and again - last_entry > BOUND + 1:
        failures.append(f"{name}: valid {again - last_entry} cycles after the last entry into CDR acquire")
    if again is not None:
        right, problems = payload_check(bench, run["link"], again)
        failures.extend(f"{name}: {text}" for text in problems)
    if run["final"]["step"] != seq.DATA_VALID:
        failures.append(f"{name}: final step {seq.STEP_NAMES[run['final']['step']]}")
    return failures, entries, last_entry


async def loss_cases(dut, cases):
    failures = []
    bench = None
    for index, (ratio, kind, rms) in enumerate(cases):
        bench, run = await loss_run(dut, bench, ratio, kind, rms, 360 + index)
        name = f"channel {ratio}, input {kind} for {LOS_CYCLES} cycles"
        problems, _, last_entry = return_failures(bench, run, name)
        back, again, during = run["back"], run["again"], run["during"]
        dut._log.info(f"{name}: during the loss {during}, valid again {None if again is None else again - back} "
                      f"cycles after the return, {None if again is None or last_entry is None else again - last_entry} "
                      f"after the last entry into CDR acquire (bound {BOUND}), final {run['final']}")
        if not during["signal_low"] or during["step"] != seq.CDR_ACQUIRE or during["restarts"][seq.CAUSE_LOS] < 1:
            failures.append(f"{name}: during the loss {during}, expected SIGNAL_LOW in CDR acquire after a LOS restart")
        failures.extend(problems)
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def seq_loss_of_signal(dut):
    await loss_cases(dut, [(0.5, "zero", 0.0)])


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_loss_of_signal_long(dut):
    await loss_cases(dut, [(ratio, kind, 1.5) for ratio in ALL_CHANNELS for kind in ("zero", "noise")])


LOS_OFFSET_PPM = {"large": 25.0, "small": 50.0}
LOS_OFFSET_SEED = 366


def restart_events(bench, first):
    """(record index, cause) of every restart the model shows from record first on."""
    events = []
    for index in range(max(first, 1), len(bench.model_out)):
        now, before = bench.model_out[index]["seq"]["restarts"], bench.model_out[index - 1]["seq"]["restarts"]
        events.extend((index, cause) for cause in range(1, seq.CAUSES + 1) if now[cause] > before[cause])
    return events


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def seq_los_offset(dut):
    """Bring-up on the 0.5 channel at 0 ppm, then zero input for LOS_CYCLES
    cycles, longer than the first phase lock after a clear takes, and the
    line back at LOS_OFFSET_PPM. The return must meet the bounds of
    seq_loss_of_signal, and the lane must then hold DATA_VALID with every
    lane valid in each of the TRAFFIC cycles from the first valid codeword.
    The restarts the model shows from the loss on are logged by cause."""
    ppm = LOS_OFFSET_PPM[BUILD]
    bench, run = await loss_run(dut, None, 0.5, "zero", 0.0, LOS_OFFSET_SEED, line_ppm=ppm)
    name = f"channel 0.5, input zero for {LOS_CYCLES} cycles, back at {ppm:+.0f} ppm"
    failures, entries, last_entry = return_failures(bench, run, name)
    lost, back, again = run["lost"], run["back"], run["again"]
    gaps = valid_gaps(bench, again, name, TRAFFIC)
    if gaps:
        failures.append(f"{name}: valid clear on a lane in {len(gaps)} of the {TRAFFIC} cycles from the first "
                        f"valid codeword after the return, first {gaps[0]} cycles after it")
    events = [(index - lost, CAUSE_NAMES[cause]) for index, cause in restart_events(bench, lost)]
    restarts = {CAUSE_NAMES[cause]: count for cause, count in run["final"]["restarts"].items() if count}
    adapting = [entry - lost for entry in step_entries(bench, seq.EQ_ADAPT) if entry >= lost]
    locked = [bool(out["cdr"]["phase_lock"]) for out in bench.model_out]
    rises = [index - lost for index in range(lost + 1, back) if locked[index] and not locked[index - 1]]
    integ = None if again is None else integ_ppm(bench.model_out[again]["cdr"]["integ"])
    dut._log.info(f"{name}: valid again {None if again is None else again - back} cycles after the return, "
                  f"{None if again is None or last_entry is None else again - last_entry} after the last entry "
                  f"into CDR acquire (bound {los_window_cycles()} + {BOUND} from the return, {BOUND} from an "
                  f"entry), entries into CDR acquire at {[entry - lost for entry in entries if entry >= lost]} "
                  f"cycles after the loss began, phase lock set during the loss at {rises} and "
                  f"{'set' if locked[back] else 'clear'} at the return, EQ_ADAPT at {adapting}, "
                  f"restarts (cycles after the loss began, "
                  f"cause) {events}, integrator at the first valid codeword "
                  f"{'none' if integ is None else f'{integ:+.1f} ppm'}, "
                  f"restart counts {restarts}, during the loss {run['during']}, final step "
                  f"{seq.STEP_NAMES[run['final']['step']]}")
    assert not failures, "\n".join(failures)


# 4b. damage that loss of signal does not see
DROP_CYCLES = 40
DROP_RMS = 20.0


def lock_path_bound(fields=None):
    values = {addr: reset for addr, (_, reset) in seq.SEQ_REGISTERS.items()}
    values.update(fields or {})
    limit = max(values[seq.ADDR_SEQ_CTRL] >> 8 & 0xF, 1)
    return limit * (seq.TIME_UNIT * values[seq.ADDR_SEQ_LOCK_TIMEOUT] + 1)


def eye_restart_cycles(fields=None):
    """What one eye-loss restart can add to an attempt or to the lock path:
    16 (D + G + X) + 3, the equalizer and estimates steps again and the
    step that the loss cut short."""
    values = {addr: reset for addr, (_, reset) in seq.SEQ_REGISTERS.items()}
    values.update(fields or {})
    ctrl = values[seq.ADDR_SEQ_CTRL]
    estimate = values[seq.ADDR_SEQ_EST_TIMEOUT] if ctrl & seq.CTRL_EYE_GATE else values[seq.ADDR_SEQ_EST_DWELL]
    return seq.TIME_UNIT * (values[seq.ADDR_SEQ_EQ_DWELL] + estimate + values[seq.ADDR_SEQ_LOCK_TIMEOUT]) + 3


async def wait_invalid(bench, limit, first_index):
    """Waits until no lane is valid, at most limit cycles from record
    first_index. Returns the record index or None."""
    index = first_index
    while index < first_index + limit:
        while len(bench.records) <= index:
            await bench.cycles(1)
        if not bench.records[index]["valid"]:
            return index
        index += 1
    return None


def eye_restarts(bench, first, last):
    """EYE_LOSS restarts the model shows between two record indices."""
    counts = [out["seq"]["restarts"][seq.CAUSE_EYE_LOSS] for out in bench.model_out[first:last + 1]]
    return counts[-1] - counts[0] if counts else 0


def loss_detection_cycles():
    """Cycles for the codeword lock to see a damaged stream: 64 counted
    codewords through the decoder and the delay line."""
    return 64 // fe.BUILDS[BUILD]["lanes"] + LATENCY + 2


async def damage_case(dut, kind, seed):
    link = link_for(0.5, seed)
    bench, start, found = await bring_up(dut, None, link, seed=seed,
                                         extra_cycles=lock_path_bound() + 2 * eye_restart_cycles() + 2 * BOUND
                                         + 2 * TRAFFIC)
    failures = []
    if found is None:
        failures.append(f"{kind}: no valid codeword before the damage")
    await bench.cycles(TRAFFIC)
    if kind == "drop":
        first = bench.force_input("noise", DROP_CYCLES, rms=DROP_RMS)
        await bench.cycles(DROP_CYCLES)
        damaged_at = first + DROP_CYCLES
    else:
        # the active taps with the main tap inverted, swapped in under traffic;
        # adaptation never moves the main tap, so only the start set repairs it
        taps = [fe.signed(await bench.read(fe.ADDR_FFE_ACTIVE + 4 * t), 8) for t in range(TAPS)]
        for tap, coef in enumerate(taps):
            await bench.write(fe.ADDR_FFE_SHADOW + 4 * tap, (-coef if tap == fe.MAIN_TAP else coef) & 0xFF)
        await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
        damaged_at = access_cycle(bench, fe.ADDR_CMD, fe.CMD_FFE_SWAP) + 1
    # damaged codewords stay valid, and flagged, until the codeword lock
    # drops, so the return is looked for only after valid has fallen
    fallen = await wait_invalid(bench, loss_detection_cycles(), damaged_at)
    # an eye-loss restart on the way adds to the lock path and to the attempt
    wait = loss_detection_cycles() + lock_path_bound() + 2 * eye_restart_cycles() + BOUND + 1
    again = await wait_valid(bench, wait, fallen) if fallen is not None else None
    if again is not None:
        await bench.cycles(TRAFFIC)
    final = await read_seq(bench)

    bench_check(model_check(bench, limit=6), kind)
    complete = len(bench.model_out) == len(bench.records)
    left = next((i for i in range(damaged_at, len(bench.model_out))
                 if bench.model_out[i]["seq"]["step"] != seq.DATA_VALID), None) if complete else None
    entries = [e for e in step_entries(bench, seq.CDR_ACQUIRE) if e > damaged_at] if complete else []
    path = lock_path_bound()
    if left is not None and entries and eye_restarts(bench, left, entries[0]):
        path += eye_restart_cycles()
    attempt = BOUND
    if entries and again is not None and eye_restarts(bench, entries[-1], again):
        attempt += eye_restart_cycles()
    limit = loss_detection_cycles() + path + attempt + 1
    dut._log.info(f"{kind}: damage ends at record {damaged_at}, valid falls "
                  f"{None if fallen is None else fallen - damaged_at} cycles after it, DATA_VALID left at {left}, "
                  f"CDR acquire entered at {entries[:3]}, valid again {None if again is None else again - damaged_at} "
                  f"cycles after the damage (bound {limit}), final {final}")
    if final["restarts"][seq.CAUSE_LOS]:
        failures.append(f"{kind}: the damage tripped loss of signal")
    if fallen is None:
        failures.append(f"{kind}: valid still high {loss_detection_cycles()} cycles after the damage")
    elif left is not None and again is not None and again <= left:
        failures.append(f"{kind}: valid again at record {again}, before DATA_VALID was left at {left}")
    if again is None or again - damaged_at > limit:
        failures.append(f"{kind}: valid again {None if again is None else again - damaged_at} cycles after the "
                        f"damage, bound {loss_detection_cycles()} + {path} + {attempt} + 1 = {limit}")
    if left is not None and entries and entries[0] - left > path + 1:
        failures.append(f"{kind}: CDR acquire entered {entries[0] - left} cycles after DATA_VALID was left, "
                        f"bound {path} (M (16 X + 1), plus 16 (D + G + X) + 3 after an eye-loss restart)")
    if entries and again is not None and again - entries[-1] > attempt + 1:
        failures.append(f"{kind}: valid {again - entries[-1]} cycles after the last entry into CDR acquire, "
                        f"bound {attempt}")
    if final["step"] != seq.DATA_VALID:
        failures.append(f"{kind}: final step {seq.STEP_NAMES[final['step']]}")
    if again is not None:
        right, problems = payload_check(bench, link, again)
        failures.extend(f"{kind}: {text}" for text in problems)
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_short_drop(dut):
    """Noise far above the loss-of-signal threshold for 40 cycles, fewer
    than one loss-of-signal window: the lane recovers within the bound of a
    codeword-lock loss followed by a full attempt."""
    await damage_case(dut, "drop", 380)


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_inverted_main_tap(dut):
    """An equalizer that adaptation cannot repair: whichever restart comes
    first, the lane is back within the same bound, from the start set."""
    await damage_case(dut, "inverted", 385)


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_lock_limit_path(dut):
    """A stream that cannot lock while the eye and phase lock are fine
    (precoding inverse on, transmitter not precoding). Lock steps time out,
    every LOCK_LIMIT-th timeout restarts CDR acquire, each failing attempt
    ends within B, and once the setting is corrected the lane is back
    within two attempts."""
    link = link_for(0.5, 387)
    bench, start, found = await bring_up(dut, None, link, seed=387,
                                         extra_cycles=3 * lock_path_bound() + 4 * BOUND + 2 * TRAFFIC)
    failures = []
    if found is None:
        failures.append("no valid codeword before the mismatch")
    # shorter steps keep the run short; the bounds follow the fields
    fields = {seq.ADDR_SEQ_EQ_DWELL: 0x80, seq.ADDR_SEQ_EST_DWELL: 0x40, seq.ADDR_SEQ_LOCK_TIMEOUT: 0x30,
              seq.ADDR_SEQ_CTRL: seq.CTRL_AUTO | 2 << 8}
    for addr, value in fields.items():
        await bench.write(addr, value)
    bound = reacquisition_bound(fields)
    path = lock_path_bound(fields)
    await bench.cycles(TRAFFIC)
    await bench.write(fe.ADDR_DEC_CFG, 2)
    mismatch = access_cycle(bench, fe.ADDR_DEC_CFG, 2) + 1
    await bench.cycles(loss_detection_cycles() + 2 * path + 200)
    during = await read_seq(bench)
    await bench.write(fe.ADDR_DEC_CFG, 0)
    fixed = access_cycle(bench, fe.ADDR_DEC_CFG, 0) + 1
    again = await wait_valid(bench, 2 * bound + 2, fixed + LATENCY + 2)
    if again is not None:
        await bench.cycles(TRAFFIC)
    final = await read_seq(bench)

    bench_check(model_check(bench, limit=6))
    complete = len(bench.model_out) == len(bench.records)
    left = next((i for i in range(mismatch, len(bench.model_out))
                 if bench.model_out[i]["seq"]["step"] != seq.DATA_VALID), None) if complete else None
    entries = [e for e in step_entries(bench, seq.CDR_ACQUIRE) if e > mismatch] if complete else []
    dut._log.info(f"mismatch from record {mismatch}, DATA_VALID left at {left}, CDR acquire entered at {entries}, "
                  f"during {during}, fixed at {fixed}, valid again at {again}, final {final}")
    if during["restarts"][seq.CAUSE_PHASE_LOSS] or during["restarts"][seq.CAUSE_LOS]:
        failures.append(f"phase lock or signal lost during the mismatch: {during['restarts']}")
    if not during["restarts"][seq.CAUSE_LOCK_LIMIT]:
        failures.append(f"no LOCK_LIMIT restart during the mismatch: {during['restarts']}")
    if left is None or not entries or entries[0] - left > path + 1:
        failures.append(f"first CDR acquire entry {entries[:1]} not within M (16 X + 1) = {path} of "
                        f"leaving DATA_VALID at {left}")
    failing = [e for e in entries if e < fixed]
    gaps = [b - a for a, b in zip(failing, failing[1:])]
    if any(gap > bound for gap in gaps):
        failures.append(f"failing attempts lasted {gaps} cycles, bound B = {bound}")
    if again is None or again - fixed > 2 * bound + 2:
        failures.append(f"valid {None if again is None else again - fixed} cycles after the fix, bound 2 B = {2 * bound}")
    if again is not None:
        right, problems = payload_check(bench, link, again)
        failures.extend(problems)
    assert not failures, "\n".join(failures)


# 8. re-acquisition statistics at the stated error rate
STATED_SER = 1e-3


def miss_probability(ser):
    """p = 1 - (1 - s)^160 (1 - u)^32, u the probability of three or more
    errors among 80 symbols, as the specification gives it."""
    from scipy import stats
    u = stats.binom.sf(2, 80, ser)
    return 1.0 - (1.0 - ser) ** 160 * (1.0 - u) ** 32


# cycles of one sweep of the hunt over every offset
SWEEP_CYCLES = {"large": 160, "small": 320}


def one_sweep_timeout():
    return SWEEP_CYCLES[BUILD] // 16 + 4


def lock_step_timeout_probability(ser):
    """p^v, the bound on the timeout rate of a lock step of the reset
    LOCK_TIMEOUT X, which holds v = floor((16 X - 64) / P) visits of the
    true offset."""
    timeout = seq.SEQ_REGISTERS[seq.ADDR_SEQ_LOCK_TIMEOUT][1]
    visits = (seq.TIME_UNIT * timeout - 64) // SWEEP_CYCLES[BUILD]
    return miss_probability(ser) ** visits


async def reacquire_statistics(dut, ratio, attempts, seed):
    noise = noise_for_ser(ratio, STATED_SER)
    link = link_for(ratio, seed, noise_rms=noise)
    per_attempt = 16 * one_sweep_timeout() + 1
    bench, start, found = await bring_up(dut, None, link, seed=seed,
                                         extra_cycles=attempts * per_attempt * 5 + BOUND)
    assert found is not None, "no valid codeword after automatic mode"
    # one sweep per lock step, and enough lock steps that none restarts CDR acquire
    await bench.write(seq.ADDR_SEQ_LOCK_TIMEOUT, one_sweep_timeout())
    await bench.write(seq.ADDR_SEQ_CTRL, seq.CTRL_AUTO | 15 << 8)
    calibration = await calibrate_noise(bench, STATED_SER)
    measured_from = len(bench.records)
    before = await read_seq(bench)
    # each restart waits for valid data again, so every restart makes one new lock step
    stuck = 0
    for _ in range(attempts):
        await bench.write(fe.ADDR_CMD, fe.CMD_HUNT_RESTART)
        restart = len(bench.records)
        again = await wait_valid(bench, 4 * per_attempt, restart + LATENCY + 2)
        stuck += again is None
        await bench.cycles(20)
    after = await read_seq(bench)
    bench_check(model_check(bench, limit=6))
    failures = []
    lock_steps = [e for e in step_entries(bench, seq.CW_LOCK) if e >= measured_from] \
        if len(bench.model_out) == len(bench.records) else []
    timeouts = after["restarts"][seq.CAUSE_LOCK_TIMEOUT] - before["restarts"][seq.CAUSE_LOCK_TIMEOUT]
    errors, symbols = detector_errors(bench, measured_from)
    ser = errors / max(symbols, 1)
    stated = miss_probability(STATED_SER)
    at_measured = miss_probability(ser)
    trials = len(lock_steps)
    low, high = rate_interval(timeouts, max(trials, 1))
    dut._log.info(f"channel {ratio}, noise steps {calibration}, final {bench.channel.cfg.noise_rms:.2f} LSB rms: "
                  f"detector SER {ser:.2e} ({errors} of {symbols}), "
                  f"{trials} lock steps, {timeouts} timed out ({timeouts / max(trials, 1):.3f}, 95 % interval "
                  f"{low:.3f} to {high:.3f}); stated p {stated:.3f} at 1e-3, {at_measured:.3f} at the measured SER")
    if stuck:
        failures.append(f"{stuck} restarts did not reach valid data within four lock steps")
    if trials < attempts:
        failures.append(f"only {trials} lock steps for {attempts} restarts")
    if not 0.5 * STATED_SER <= ser <= 2 * STATED_SER:
        raise BenchCheckError(f"the run's detector SER {ser:.2e} is not near the stated 1e-3, so it does not "
                              f"measure the bound")
    if rate_exceeds(timeouts, trials, max(stated, at_measured)):
        failures.append(f"{timeouts} of {trials} lock steps timed out, too many for p = {max(stated, at_measured):.3f}")
    if after["restarts"][seq.CAUSE_LOCK_LIMIT] != before["restarts"][seq.CAUSE_LOCK_LIMIT]:
        failures.append("a lock step sequence reached LOCK_LIMIT")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_reacquire_statistics(dut):
    await reacquire_statistics(dut, 0.5, 12, 390)


@cocotb.test(timeout_time=80000, timeout_unit="ms")
async def seq_reacquire_statistics_long(dut):
    await reacquire_statistics(dut, 0.5, 200, 391)


# 9. restart points, status and the start set on re-entry
async def read_status(bench):
    value = await bench.read(seq.ADDR_SEQ_STATUS)
    return {"index": len(bench.records) - 1, "step": value & 7, "cause": value >> 4 & 0xF,
            "lock_timeouts": value >> 8 & 0xF, "signal_low": value >> 12 & 1}


async def watch(bench, done, limit):
    """Reads SEQ_STATUS back to back until done(status) holds or limit
    cycles pass. Returns every status read, the last one first tested."""
    trace = []
    first = len(bench.records)
    while len(bench.records) < first + limit:
        trace.append(await read_status(bench))
        if done(trace[-1]):
            break
    return trace


def steps_seen(trace):
    return sorted({seq.STEP_NAMES[s["step"]] for s in trace})


def start_set_reset():
    return {"target": adapt.START_TARGET_RESET, "levels": adapt.LEVELS_RESET,
            "trims": [adapt.TRIM_RESET] * SUB_ADCS,
            "taps": [int(adapt.START_TAP_RESET.get(t, 0)) & 0xFF for t in range(TAPS)]}


async def start_set_in_acquire(bench, name):
    """Reads every adapted value while the lane is in CDR acquire, where no
    group runs, and compares them with the reset start set. The step is read
    before and after, so the values belong to one stay in the step."""
    before = await read_status(bench)
    values = {"target": await bench.read(fe.ADDR_DET_TARGET), "levels": await bench.read(fe.ADDR_DET_LEVELS),
              "trims": [await bench.read(fe.ADDR_TRIM + 4 * k) for k in range(SUB_ADCS)],
              "taps": [await bench.read(fe.ADDR_FFE_ACTIVE + 4 * t) for t in range(TAPS)]}
    after = await read_status(bench)
    if before["step"] != seq.CDR_ACQUIRE or after["step"] != seq.CDR_ACQUIRE:
        return [f"{name}: left CDR acquire while the start set was read ({before}, {after})"]
    return [f"{name}: {key} reads {values[key]}, start set {value}"
            for key, value in start_set_reset().items() if values[key] != value]


def changed_counts(before, after):
    return {cause: after["restarts"][cause] - before["restarts"][cause] for cause in before["restarts"]
            if after["restarts"][cause] != before["restarts"][cause]}


async def wait_eye_lock(bench, limit):
    """Reads CDR_STATUS until EYE_LOCK is set; returns the record index or None."""
    first = len(bench.records)
    while len(bench.records) < first + limit:
        if (await bench.read(fe.ADDR_CDR_STATUS)) >> 9 & 1:
            return len(bench.records) - 1
    return None


EYE_CFG_RESET = 0x0000_6017
# threshold 0 and share 0: every window fails eye lock
EYE_CFG_CLOSED = 0x0000_0000
LOCK_CFG_RESET = 0x0823_2008
LOCK_CFG_NO_BALANCE = 0x0823_0008
LOS_CFG_RESET = seq.SEQ_REGISTERS[seq.ADDR_SEQ_LOS_CFG][1]


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_restart_points(dut):
    """From DATA_VALID, each loss in turn: codeword lock (HUNT_RESTART),
    eye lock twice in one attempt (EYE_LIMIT 0, with the precoding inverse
    on so that the lock steps cannot end the attempt), phase lock (balance
    threshold 0) and loss of signal (THRESHOLD 255). Each restart must enter
    the step that control.rst gives and count its cause, and the values
    read in CDR acquire must be the start set."""
    link = link_for(0.5, 520)
    bench, start, found = await bring_up(dut, None, link, seed=520, extra_cycles=5 * BOUND)
    assert found is not None, "no valid codeword after automatic mode"
    failures = []
    await bench.write(seq.ADDR_SEQ_EST_DWELL, 0x40)
    fields = {seq.ADDR_SEQ_EST_DWELL: 0x40}
    bound = reacquisition_bound(fields)
    await bench.cycles(TRAFFIC // 2)

    # codeword lock: back to the lock step, CDR acquire not entered
    before = await read_seq(bench)
    await bench.write(fe.ADDR_CMD, fe.CMD_HUNT_RESTART)
    trace = await watch(bench, lambda s: s["step"] != seq.DATA_VALID, 200)
    trace += await watch(bench, lambda s: s["step"] == seq.DATA_VALID, lock_path_bound(fields) + 200)
    after = await read_seq(bench)
    dut._log.info(f"codeword lock: steps {steps_seen(trace)}, counts {changed_counts(before, after)}")
    if changed_counts(before, after) != {seq.CAUSE_CW_LOSS: 1} or after["cause"] != seq.CAUSE_CW_LOSS \
            or steps_seen(trace) != ["CW_LOCK", "DATA_VALID"]:
        failures.append(f"codeword lock loss: steps {steps_seen(trace)}, restarts {changed_counts(before, after)}, "
                        f"cause {after['cause']}, expected one CW_LOSS restart into CW_LOCK and back")

    # eye lock, first loss of the attempt: back to the equalizer step. Eye
    # lock is armed from the lock step on and can still be unset here, and
    # rule 5 needs it seen, so the test waits for it first
    before = after
    eye_first = await wait_eye_lock(bench, 3000)
    if eye_first is None:
        failures.append("eye lock not set within 3,000 cycles in DATA_VALID")
    await bench.write(fe.ADDR_DEC_CFG, 2)
    await bench.write(cdr.ADDR_EYE_CFG, EYE_CFG_CLOSED)
    trace = await watch(bench, lambda s: s["cause"] == seq.CAUSE_EYE_LOSS, 3000)
    await bench.write(cdr.ADDR_EYE_CFG, EYE_CFG_RESET)
    first_eye = trace[-1]
    dut._log.info(f"eye lock seen at record {eye_first}, first eye loss: steps {steps_seen(trace)}, "
                  f"last read {first_eye}")
    if first_eye["cause"] != seq.CAUSE_EYE_LOSS or first_eye["step"] != seq.EQ_ADAPT \
            or "CDR_ACQUIRE" in steps_seen(trace):
        failures.append(f"first eye loss: read {first_eye} after steps {steps_seen(trace)}, expected an "
                        f"EYE_LOSS restart into EQ_ADAPT")

    # eye lock found again in the lock step, then lost: CDR acquire
    trace = await watch(bench, lambda s: s["step"] == seq.CW_LOCK, 2 * eye_restart_cycles(fields))
    eye_back = await wait_eye_lock(bench, 2000) if trace and trace[-1]["step"] == seq.CW_LOCK else None
    await bench.write(cdr.ADDR_EYE_CFG, EYE_CFG_CLOSED)
    trace = await watch(bench, lambda s: s["step"] != seq.CW_LOCK, 3000)
    second_eye = trace[-1]
    middle = await read_seq(bench)
    dut._log.info(f"eye lock back in CW_LOCK at record {eye_back}, second loss read {second_eye}, "
                  f"counts {changed_counts(before, middle)}")
    if eye_back is None:
        failures.append("eye lock did not return in the lock step after the first eye-loss restart")
    elif second_eye["step"] != seq.CDR_ACQUIRE or second_eye["cause"] != seq.CAUSE_EYE_LOSS:
        failures.append(f"second eye loss of the attempt: read {second_eye}, expected an EYE_LOSS restart "
                        f"into CDR_ACQUIRE")
    else:
        failures += await start_set_in_acquire(bench, "after the second eye loss")
    if middle["restarts"][seq.CAUSE_EYE_LOSS] - before["restarts"][seq.CAUSE_EYE_LOSS] != 2:
        failures.append(f"EYE_LOSS counted {changed_counts(before, middle)} over the two eye losses")
    await bench.write(cdr.ADDR_EYE_CFG, EYE_CFG_RESET)
    await bench.write(fe.ADDR_DEC_CFG, 0)
    back = await wait_valid(bench, 2 * bound + 2)
    if back is None:
        failures.append(f"no valid codeword within 2 B = {2 * bound} after the eye losses")

    # phase lock: CDR acquire, cause PHASE_LOSS
    await bench.cycles(200)
    before = await read_seq(bench)
    await bench.write(fe.ADDR_CDR_LOCK_CFG, LOCK_CFG_NO_BALANCE)
    # eye lock falls with phase lock; it can fall one window earlier when an
    # earlier window failed on the eye alone, and then counts once more
    trace = await watch(bench, lambda s: s["cause"] == seq.CAUSE_PHASE_LOSS, 2500)
    await bench.write(fe.ADDR_CDR_LOCK_CFG, LOCK_CFG_RESET)
    phase = trace[-1]
    dut._log.info(f"phase lock loss: steps {steps_seen(trace)}, read {phase}")
    if phase["step"] != seq.CDR_ACQUIRE or phase["cause"] != seq.CAUSE_PHASE_LOSS:
        failures.append(f"phase lock loss: read {phase}, expected a PHASE_LOSS restart into CDR_ACQUIRE")
    else:
        failures += await start_set_in_acquire(bench, "after the phase lock loss")
    back = await wait_valid(bench, bound + 2)
    after = await read_seq(bench)
    if changed_counts(before, after) not in ({seq.CAUSE_PHASE_LOSS: 1},
                                             {seq.CAUSE_PHASE_LOSS: 1, seq.CAUSE_EYE_LOSS: 1}) or back is None:
        failures.append(f"phase lock loss: restarts {changed_counts(before, after)}, valid again at {back}")

    # loss of signal through a programmed threshold: CDR acquire, held there
    await bench.cycles(200)
    before = await read_seq(bench)
    await bench.write(seq.ADDR_SEQ_LOS_CFG, 0xFF << 8 | LOS_CFG_RESET & 0xF)
    trace = await watch(bench, lambda s: s["step"] != seq.DATA_VALID, 400)
    low = trace[-1]
    if low["step"] != seq.CDR_ACQUIRE or low["cause"] != seq.CAUSE_LOS or not low["signal_low"]:
        failures.append(f"threshold 255: read {low}, expected a LOS restart into CDR_ACQUIRE with SIGNAL_LOW")
    else:
        failures += await start_set_in_acquire(bench, "after the loss of signal")
    held = await watch(bench, lambda s: s["step"] != seq.CDR_ACQUIRE, 2000)
    if steps_seen(held) != ["CDR_ACQUIRE"] or not all(s["signal_low"] for s in held):
        failures.append(f"with SIGNAL_LOW the lane left CDR acquire: steps {steps_seen(held)}")
    await bench.write(seq.ADDR_SEQ_LOS_CFG, LOS_CFG_RESET)
    back = await wait_valid(bench, bound + 2 * los_window_cycles())
    after = await read_seq(bench)
    if changed_counts(before, after) != {seq.CAUSE_LOS: 1} or back is None:
        failures.append(f"loss of signal: restarts {changed_counts(before, after)}, valid again at {back}")
    await bench.cycles(TRAFFIC // 2)

    bench_check(model_check(bench, limit=6))
    right, problems = payload_check(bench, link, found)
    failures += problems
    assert not failures, "\n".join(failures)


# 10. the timeouts of the steps and the lock-step limit
def read_access(bench, addr):
    """Record index of the access phase of the last read of addr."""
    return max(i for i, r in enumerate(bench.records) if r.get("apb") and r["apb"]["penable"]
               and not r["apb"]["pwrite"] and r["apb"]["paddr"] == addr)


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_step_timeouts(dut):
    """CDR_TIMEOUT with the input at zero (loss of signal holds the step),
    EST_TIMEOUT below EST_DWELL and with EYE_GATE while eye lock cannot
    pass, and LOCK_TIMEOUT with LOCK_LIMIT 3 and 0 while the precoding
    inverse keeps the codeword from locking."""
    link = link_for(0.5, 530)
    budget = 8 * BOUND
    bench = Bench(dut, channel=link.channel, max_cycles=budget, seed=530)
    bench.lazy_model = True
    bench.force_input("zero", 10 ** 9)
    await bench.reset()
    failures = []

    # CDR acquire repeats every 16 C + 1 cycles
    cdr_field = 4
    await bench.write(seq.ADDR_SEQ_CDR_TIMEOUT, cdr_field)
    await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
    start = access_cycle(bench, seq.ADDR_SEQ_CTRL) + 1
    await bench.cycles(700)
    status = await read_seq(bench)
    counted = read_access(bench, seq.ADDR_SEQ_RESTARTS + 8)
    expected = (counted - start - 1) // (16 * cdr_field + 1)
    dut._log.info(f"zero input: {status}, {expected} CDR_TIMEOUT restarts expected")
    if status["step"] != seq.CDR_ACQUIRE or status["cause"] != seq.CAUSE_CDR_TIMEOUT \
            or status["restarts"][seq.CAUSE_CDR_TIMEOUT] != expected or not status["signal_low"]:
        failures.append(f"zero input with CDR_TIMEOUT {cdr_field}: {status}, expected {expected} "
                        f"CDR_TIMEOUT restarts in CDR_ACQUIRE with SIGNAL_LOW")

    # the estimates step ends on its timeout when it is shorter than the dwell
    await bench.write(seq.ADDR_SEQ_EST_DWELL, 0x40)
    await bench.write(seq.ADDR_SEQ_EST_TIMEOUT, 0x20)
    await bench.write(seq.ADDR_SEQ_CDR_TIMEOUT, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CDR_TIMEOUT][1])
    bench.forced = None
    trace = await watch(bench, lambda s: s["cause"] == seq.CAUSE_EST_TIMEOUT, BOUND)
    in_est = [s["index"] for s in trace if s["step"] == seq.EST_ADAPT]
    last = trace[-1]
    dut._log.info(f"EST_TIMEOUT 0x20 below EST_DWELL 0x40: steps {steps_seen(trace)}, last {last}, "
                  f"EST_ADAPT read from {in_est[:1]} to {in_est[-1:]}")
    if last["cause"] != seq.CAUSE_EST_TIMEOUT or last["step"] != seq.CDR_ACQUIRE or not in_est \
            or last["index"] - in_est[0] > 16 * 0x20 + 8:
        failures.append(f"EST_TIMEOUT below the dwell: last read {last}, EST_ADAPT reads {in_est[:1]}..{in_est[-1:]}")

    # with EYE_GATE the step waits past its dwell for eye lock, which cannot pass
    await bench.write(seq.ADDR_SEQ_EST_TIMEOUT, 0x60)
    await bench.write(cdr.ADDR_EYE_CFG, EYE_CFG_CLOSED)
    await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO | seq.CTRL_EYE_GATE)
    trace = await watch(bench, lambda s: s["step"] == seq.EST_ADAPT, BOUND)
    entered = trace[-1]["index"]
    trace = await watch(bench, lambda s: s["step"] != seq.EST_ADAPT, 16 * 0x60 + 200)
    last = trace[-1]
    dut._log.info(f"EYE_GATE without eye lock: EST_ADAPT from {entered} to {last}")
    if last["step"] != seq.CDR_ACQUIRE or last["cause"] != seq.CAUSE_EST_TIMEOUT \
            or last["index"] - entered < 16 * 0x40 + 1:
        failures.append(f"EYE_GATE without eye lock: EST_ADAPT read from record {entered}, then {last}; "
                        f"expected the step past its dwell of {16 * 0x40} and an EST_TIMEOUT restart")
    await bench.write(cdr.ADDR_EYE_CFG, EYE_CFG_RESET)
    await bench.write(seq.ADDR_SEQ_EST_TIMEOUT, seq.SEQ_REGISTERS[seq.ADDR_SEQ_EST_TIMEOUT][1])
    found = await wait_valid(bench, 2 * BOUND)
    if found is None:
        failures.append("no valid codeword with EYE_GATE set and eye lock possible")
    await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
    await bench.cycles(300)

    # lock steps that cannot lock: LOCK_LIMIT - 1 timeouts, then CDR acquire
    for limit in (3, 0):
        before = await read_seq(bench)
        await bench.write(seq.ADDR_SEQ_LOCK_TIMEOUT, 0x10)
        await bench.write(seq.ADDR_SEQ_CTRL, seq.CTRL_AUTO | limit << 8)
        await bench.write(fe.ADDR_DEC_CFG, 2)
        # the cause of the case before may still be LOCK_LIMIT, so the codeword-lock loss comes first
        trace = await watch(bench, lambda s: s["step"] != seq.DATA_VALID, 400)
        trace += await watch(bench, lambda s: s["cause"] == seq.CAUSE_LOCK_LIMIT, 3 * BOUND)
        after = await read_seq(bench)
        if after["step"] == seq.CDR_ACQUIRE:
            failures += await start_set_in_acquire(bench, f"after the LOCK_LIMIT {limit} restart")
        counts = changed_counts(before, after)
        timeouts = sorted({s["lock_timeouts"] for s in trace if s["step"] == seq.CW_LOCK})
        wanted = {seq.CAUSE_CW_LOSS: 1, seq.CAUSE_LOCK_LIMIT: 1}
        if max(limit, 1) > 1:
            wanted[seq.CAUSE_LOCK_TIMEOUT] = max(limit, 1) - 1
        dut._log.info(f"LOCK_LIMIT {limit}: counts {counts}, K read {timeouts}, last {trace[-1]}")
        if counts != wanted or trace[-1]["step"] != seq.CDR_ACQUIRE \
                or timeouts != list(range(max(limit, 1))):
            failures.append(f"LOCK_LIMIT {limit}: restarts {counts}, expected {wanted}; K read {timeouts}; "
                            f"last read {trace[-1]}")
        await bench.write(fe.ADDR_DEC_CFG, 0)
        await bench.write(seq.ADDR_SEQ_LOCK_TIMEOUT, seq.SEQ_REGISTERS[seq.ADDR_SEQ_LOCK_TIMEOUT][1])
        await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
        if await wait_valid(bench, 2 * BOUND) is None:
            failures.append(f"LOCK_LIMIT {limit}: no valid codeword after the fix")
        await bench.cycles(300)

    bench_check(model_check(bench, limit=6))
    assert not failures, "\n".join(failures)


# 11. payload valid and the output enable
@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_valid_gating(dut):
    """Manual mode with the hunt and no OUTPUT_EN, then OUTPUT_EN, then
    automatic mode with OUTPUT_EN still set in ENABLE, then manual mode
    again and OUTPUT_EN cleared. Valid must follow codeword lock and the
    output enable of the cycle before (control.rst, Payload valid)."""
    link = link_for(0.5, 540)
    bench = Bench(dut, channel=link.channel, max_cycles=4 * BOUND, seed=540)
    bench.lazy_model = True
    await bench.reset()
    failures = []
    await bench.load_equalizer(link.case)
    await bench.write(fe.ADDR_ENABLE, fe.ENABLE_CDR | fe.ENABLE_HUNT)
    locked = None
    while len(bench.records) < BOUND:
        if await bench.read(fe.ADDR_CW_STATUS) & 3 == 2:
            locked = len(bench.records) - 1
            break
        await bench.cycles(20)
    await bench.cycles(400)
    still = await bench.read(fe.ADDR_CW_STATUS) & 3
    quiet = [r["cycle"] for r in bench.records if r["valid"]]
    if locked is None or still != 2:
        failures.append(f"manual mode: no codeword lock to test against (locked at {locked}, state {still})")
    if quiet:
        failures.append(f"manual mode without OUTPUT_EN: valid in cycles {quiet[:5]}")

    await bench.write(fe.ADDR_ENABLE, fe.ENABLE_CDR | fe.ENABLE_HUNT | fe.ENABLE_OUTPUT)
    enabled = access_cycle(bench, fe.ADDR_ENABLE) + 1
    await bench.cycles(200)
    manual_valid = first_valid(bench, enabled)
    if manual_valid is None:
        failures.append("manual mode with OUTPUT_EN and codeword lock: no valid within 200 cycles")

    await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
    auto = access_cycle(bench, seq.ADDR_SEQ_CTRL) + 1
    found = await wait_valid(bench, BOUND + 3, auto + 2)
    if found is None:
        failures.append("automatic mode: no valid codeword within B")
    await bench.cycles(300)
    await bench.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1])
    manual = access_cycle(bench, seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1]) + 1
    await bench.cycles(300)
    if first_valid(bench, manual + 2) is None:
        failures.append("back in manual mode with OUTPUT_EN in ENABLE: no valid")
    await bench.write(fe.ADDR_ENABLE, fe.ENABLE_CDR | fe.ENABLE_HUNT)
    cleared = access_cycle(bench, fe.ADDR_ENABLE, fe.ENABLE_CDR | fe.ENABLE_HUNT) + 1
    await bench.cycles(300)
    still = await bench.read(fe.ADDR_CW_STATUS) & 3
    late = [r["cycle"] for r in bench.records[cleared + 1:] if r["valid"]]
    if late:
        failures.append(f"OUTPUT_EN cleared in manual mode: valid in cycles {late[:5]} (lock state {still})")
    if still != 2:
        failures.append(f"codeword lock lost at the end (state {still}), so the last check proves little")

    bench_check(model_check(bench, limit=6))
    if len(bench.model_out) == len(bench.records):
        unlocked = [r["cycle"] for k, r in enumerate(bench.records[1:], start=1)
                    if r["valid"] and not bench.model_out[k - 1].get("locked")]
        disabled = [r["cycle"] for k, r in enumerate(bench.records[1:], start=1)
                    if r["valid"] and not bench.model_out[k - 1]["control"].output_enable]
        early = [r["cycle"] for k, r in enumerate(bench.records[1:], start=1)
                 if r["valid"] and bench.model_out[k - 1]["seq"]["auto"]
                 and bench.model_out[k - 1]["seq"]["step"] != seq.DATA_VALID]
        for name, cycles in (("without codeword lock", unlocked), ("without the output enable", disabled),
                             ("in automatic mode outside DATA_VALID", early)):
            if cycles:
                failures.append(f"valid {name} in the cycle before, cycles {cycles[:5]}")
    dut._log.info(f"lock at {locked}, valid from {manual_valid} after OUTPUT_EN at {enabled}, automatic from {auto}, "
                  f"valid at {found}, manual from {manual}, OUTPUT_EN cleared at {cleared}")
    assert not failures, "\n".join(failures)


# 12. the loss-of-signal window and threshold
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def seq_los_config(dut):
    """A constant ADC code in manual mode, so every window has the same mean
    magnitude m. For several windows the flag must be set exactly when
    M < THRESHOLD * N * 2^W (control.rst), checked at THRESHOLD m and m + 1,
    M must be a whole window of the same mean, and THRESHOLD 0 never flags."""
    _, channel = load_channel(0.5, seed=550)
    bench = Bench(dut, channel=channel, max_cycles=20000, seed=550)
    bench.force_input("level", 10 ** 9, rms=11)
    await bench.reset()
    failures = []
    means = set()
    for window in (0, 3, 8, 2):
        await bench.write(seq.ADDR_SEQ_LOS_CFG, window)
        await bench.cycles(2 * (1 << window) + 8)
        magnitude = await bench.read(seq.ADDR_SEQ_LOS_STAT)
        words = SYMS << window
        mean, rest = divmod(magnitude, words)
        means.add(mean)
        if rest or not mean:
            failures.append(f"window 2^{window}: M = {magnitude} is not {words} samples of one magnitude")
            continue
        for threshold in (mean, mean + 1, 0):
            await bench.write(seq.ADDR_SEQ_LOS_CFG, threshold << 8 | window)
            await bench.cycles(2 * (1 << window) + 8)
            low = (await bench.read(seq.ADDR_SEQ_STATUS)) >> 12 & 1
            top = (await bench.read(fe.ADDR_STATUS)) >> 5 & 1
            seen = await bench.read(seq.ADDR_SEQ_LOS_STAT)
            want = int(seen < threshold * words)
            if low != want or top != want:
                failures.append(f"window 2^{window}, threshold {threshold}: M {seen}, SIGNAL_LOW {low} and "
                                f"STATUS.SIGNAL_LOW {top}, expected {want}")
    if len(means) != 1:
        failures.append(f"the mean magnitude differs between windows: {sorted(means)}")
    bench.force_input("zero", 10 ** 9)
    await bench.write(seq.ADDR_SEQ_LOS_CFG, 0)
    await bench.cycles(20)
    if (await bench.read(seq.ADDR_SEQ_STATUS)) >> 12 & 1:
        failures.append("THRESHOLD 0 flagged a zero input")
    await bench.write(seq.ADDR_SEQ_LOS_CFG, 1 << 8)
    await bench.cycles(20)
    if not (await bench.read(seq.ADDR_SEQ_STATUS)) >> 12 & 1:
        failures.append("THRESHOLD 1 did not flag a zero input")
    dut._log.info(f"mean magnitude {sorted(means)}")
    bench_check(model_check(bench, limit=8, detector=False))
    assert not failures, "\n".join(failures)


# 13. restart counters saturate
SATURATION_CYCLES = 17 * 0x10000 + 2000


@cocotb.test(timeout_time=10000, timeout_unit="ms")
async def seq_counter_saturation_long(dut):
    """CDR_TIMEOUT of 1 with the input at zero restarts CDR acquire every 17
    cycles, so its counter passes 65535 after about 1.1 million cycles. The
    run has no bench record and no model: the counts are checked against
    the restart period of control.rst, and the saturated value must hold."""
    from cocotb.clock import Clock
    from cocotb.triggers import ClockCycles
    from cocotbext.apb import ApbBus, ApbMaster
    from bench import APB_OPTIONAL, APB_SIGNALS, PERIOD_PS

    dut.rst_ni.value = 0
    dut.adc_i.value = 0
    for name in ("psel_i", "penable_i"):
        getattr(dut, name).value = 0
    apb = ApbMaster(ApbBus(dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL), dut.clk_i,
                    timeout_max=100)
    apb.return_int = True
    cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
    edges = {"count": 0}

    async def count_edges():
        while True:
            await RisingEdge(dut.clk_i)
            edges["count"] += 1

    await ClockCycles(dut.clk_i, 4)
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 4)
    cocotb.start_soon(count_edges())
    await apb.write(seq.ADDR_SEQ_CDR_TIMEOUT, 1)
    await apb.write(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1] | seq.CTRL_AUTO)
    start = edges["count"]

    async def counts():
        words = [int(await apb.read(seq.ADDR_SEQ_RESTARTS + 4 * k)) for k in range(4)]
        return [words[(cause - 1) // 2] >> (16 * ((cause - 1) % 2)) & 0xFFFF for cause in range(1, seq.CAUSES + 1)]

    failures = []
    for target in (17 * 1000, 17 * 65530, SATURATION_CYCLES, SATURATION_CYCLES + 17 * 200):
        await ClockCycles(dut.clk_i, target - (edges["count"] - start))
        seen = await counts()
        status = int(await apb.read(seq.ADDR_SEQ_STATUS))
        elapsed = edges["count"] - start
        expected = min(elapsed // 17, seq.COUNTER_MAX)
        timeout_count = seen[seq.CAUSE_CDR_TIMEOUT - 1]
        others = [c for cause, c in enumerate(seen, start=1) if cause != seq.CAUSE_CDR_TIMEOUT and c]
        dut._log.info(f"{elapsed} cycles: CDR_TIMEOUT count {timeout_count}, about {expected} expected, "
                      f"status {status:#06x}")
        if abs(timeout_count - expected) > 2 or (expected == seq.COUNTER_MAX and timeout_count != seq.COUNTER_MAX):
            failures.append(f"after {elapsed} cycles CDR_TIMEOUT count {timeout_count}, expected {expected}")
        if others or status & 7 != seq.CDR_ACQUIRE or status >> 4 & 0xF != seq.CAUSE_CDR_TIMEOUT:
            failures.append(f"after {elapsed} cycles: other counts {seen}, status {status:#06x}")
    assert not failures, "\n".join(failures)


# 14. phase lock through adaptation, and bring-up under the target 3 jitter
PHASE_HOLD_CHANNELS = (0.3, 0.7)
# noise of the lane model's 1e-3 point, from the noise searches of
# timing_target3_auto_long and timing_target3_auto_post07_long
JITTER_NOISE = {"large": {0.3: 4.263, 0.5: 2.985, 0.7: 1.216},
                "small": {0.3: 4.303, 0.5: 2.996, 0.7: 1.237}}
# detector error rate that target 3 allows under the jitter
JITTER_SER = 2e-3
JITTER_SEEDS = {0.3: range(571, 576), 0.5: range(576, 581), 0.7: range(581, 586)}
JITTER_CAUSES = (seq.CAUSE_PHASE_LOSS, seq.CAUSE_EYE_LOSS, seq.CAUSE_CDR_TIMEOUT, seq.CAUSE_EST_TIMEOUT)
AFTER_VALID = 2400
# the bring-up study's rotation, a phase move of more than 2 UI
ROTATION_UI = 2.0
ADAPT_STEPS = (seq.EQ_ADAPT, seq.EST_ADAPT, seq.CW_LOCK, seq.DATA_VALID)
STATUS_CW = 1 << 2
CDR_STATUS_LOCK = 1 << 8
CDR_STATUS_EYE = 1 << 9
CDR_STATUS_ROTATION = 1 << 11


def restarts_of(status):
    return {CAUSE_NAMES[cause]: count for cause, count in status["restarts"].items() if count}


async def poll_lock_flags(bench, cycles, addresses=(fe.ADDR_STATUS,)):
    """Reads the addresses in turn, back to back; returns the record index,
    address and value of each read."""
    reads = []
    end = len(bench.records) + cycles
    while len(bench.records) < end:
        for addr in addresses:
            value = await bench.read(addr)
            reads.append((len(bench.records) - 1, addr, value))
    return reads


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def seq_phase_lock_through_adapt(dut):
    """Automatic mode from reset on the 0.3 and 0.7 channels, where the
    start set leaves the most ISI. Phase lock must end CDR acquire once and
    then stay set in every cycle of the equalizer, estimate and lock steps
    up to the first valid codeword, with no PHASE_LOSS restart."""
    failures = []
    bench = None
    for index, ratio in enumerate(PHASE_HOLD_CHANNELS):
        seed = 560 + index
        link = link_for(ratio, seed)
        bench, start, found = await bring_up(dut, bench, link, seed=seed)
        if found is not None:
            await bench.cycles(TRAFFIC)
        status = await read_seq(bench)
        name = f"channel {ratio}"
        failures.extend(convergence_failures(bench, link, start, found, name))
        if len(bench.model_out) != len(bench.records):
            raise BenchCheckError(f"{name}: the model stopped before the end of the run")
        last = len(bench.records) if found is None else found
        steps = [out["seq"]["step"] for out in bench.model_out]
        locked = [bool(out["cdr"]["phase_lock"]) for out in bench.model_out]
        adapting = [i for i in range(start, last) if steps[i] in ADAPT_STEPS]
        dropped = [i for i in adapting if not locked[i]]
        entries = step_entries(bench, seq.CDR_ACQUIRE)
        dut._log.info(f"{name}: first valid {None if found is None else found - start} cycles after AUTO, "
                      f"CDR acquire entered at {entries[:4]}, {len(adapting)} cycles past CDR acquire before it, "
                      f"phase lock clear in {len(dropped)} of them, restarts {restarts_of(status)}")
        if not any(steps[i] == seq.EQ_ADAPT for i in adapting):
            failures.append(f"{name}: the lane never reached the equalizer step")
        if dropped:
            failures.append(f"{name}: phase lock clear in {len(dropped)} cycles after CDR acquire, first in "
                            f"step {seq.STEP_NAMES[steps[dropped[0]]]} at record {dropped[0]}")
        if status["restarts"][seq.CAUSE_PHASE_LOSS]:
            failures.append(f"{name}: {status['restarts'][seq.CAUSE_PHASE_LOSS]} PHASE_LOSS restarts")
    assert not failures, "\n".join(failures)


def phase_moves(bench, end):
    """Largest phase move in UI, from the code, after each entry into the
    equalizer step up to the next entry into CDR acquire."""
    codes = np.array([record["code"] for record in bench.records[:end]])
    moved = np.concatenate([[0.0], np.cumsum((np.diff(codes) + 32) % 64 - 32)]) / 64
    acquires = step_entries(bench, seq.CDR_ACQUIRE)
    moves = []
    for entry in step_entries(bench, seq.EQ_ADAPT):
        stop = min([first for first in acquires if first > entry] + [end])
        moves.append(float(np.max(np.abs(moved[entry:stop] - moved[entry]))))
    return moves


async def jitter_bring_up(dut, bench, ratio, seed):
    """One bring-up from reset under the target 3 jitter at the channel's
    1e-3 noise, then 2,400 cycles with STATUS and CDR_STATUS read in turn.
    Returns the bench, the run's figures and its failures."""
    noise = JITTER_NOISE[BUILD][ratio]
    link = link_for(ratio, seed, noise_rms=noise, sj_amplitude_ui=study.SJ_AMPLITUDE_UI,
                    sj_frequency=study.SJ_FREQUENCY)
    # a second attempt is waited for, so that its length is checked as well
    wait = 2 * (BOUND + eye_restart_cycles()) + 3
    bench, start, found = await bring_up(dut, bench, link, seed=seed, extra_cycles=wait - BOUND + AFTER_VALID)
    if found is None:
        found = await wait_valid(bench, wait, start)
    reads = await poll_lock_flags(bench, AFTER_VALID, (fe.ADDR_STATUS, fe.ADDR_CDR_STATUS)) \
        if found is not None else []
    status = await read_seq(bench)
    name = f"channel {ratio} seed {seed}"
    failures = convergence_failures(bench, link, start, found, name, bound=None)
    end = len(bench.records)
    if len(bench.model_out) != end:
        raise BenchCheckError(f"{name}: the model stopped before the end of the run")
    if found is not None and end < found + AFTER_VALID:
        raise BenchCheckError(f"{name}: the run ended {end - found} cycles after the first valid codeword")

    # attempts up to DATA_VALID, each within B, or B + E with an eye-loss restart
    outs = bench.model_out
    steps = model_steps(bench)
    valid_step = next((i for i in range(start, end) if steps[i] == seq.DATA_VALID), None)
    settled = end if valid_step is None else valid_step
    attempts = [i for i in step_entries(bench, seq.CDR_ACQUIRE) if i < settled]
    if not attempts:
        raise BenchCheckError(f"{name}: the model shows no entry into CDR acquire")
    ends = attempts[1:] + [settled]
    bounds = [BOUND + (eye_restart_cycles() if eye_restarts(bench, first, last) else 0)
              for first, last in zip(attempts, ends)]
    lengths = [last - first for first, last in zip(attempts, ends)]
    lock_steps = [i for i in step_entries(bench, seq.CW_LOCK) if i < settled]
    if valid_step is None:
        failures.append(f"{name}: no DATA_VALID in {end - attempts[0]} cycles after the first entry into CDR "
                        f"acquire, {len(attempts)} attempts")
    late = [(first - start, length, bound) for first, length, bound in zip(attempts, lengths, bounds)
            if length > bound]
    if late:
        failures.append(f"{name}: attempts longer than their bound (entry after AUTO, cycles, bound): {late}")

    # restarts by cause, from the counters
    forbidden = {CAUSE_NAMES[cause]: status["restarts"][cause] for cause in JITTER_CAUSES
                 if status["restarts"][cause]}
    if forbidden:
        failures.append(f"{name}: restarts {forbidden}")

    # rotation after CDR acquire
    rotating = [i for i in range(start, end) if steps[i] not in (seq.IDLE, seq.CDR_ACQUIRE)
                and outs[i]["cdr"]["rotation"]]
    moves = phase_moves(bench, end)
    if rotating:
        failures.append(f"{name}: rotation flag set in {len(rotating)} cycles after CDR acquire, first in step "
                        f"{seq.STEP_NAMES[steps[rotating[0]]]} {rotating[0] - start} cycles after AUTO")
    if any(move > ROTATION_UI for move in moves):
        failures.append(f"{name}: the phase moved {max(moves):.2f} UI after CDR acquire, more than {ROTATION_UI}")

    # lock held after the first valid codeword
    window = range(found, found + AFTER_VALID) if found is not None else range(0)
    phase_clear = [i for i in window if not outs[i]["cdr"]["phase_lock"]]
    cw_clear = [i for i in window if not outs[i].get("locked")]
    left = [i for i in window if steps[i] != seq.DATA_VALID]
    eye_from = next((i for i in window if outs[i]["cdr"]["eye_lock"]), None)
    eye_clear = [i for i in window if eye_from is not None and i > eye_from and not outs[i]["cdr"]["eye_lock"]]
    polled = [(index, addr, value) for index, addr, value in reads if index < found + AFTER_VALID]
    phase_bit = {fe.ADDR_STATUS: STATUS_PHASE, fe.ADDR_CDR_STATUS: CDR_STATUS_LOCK}
    eye_bit = {fe.ADDR_STATUS: STATUS_EYE, fe.ADDR_CDR_STATUS: CDR_STATUS_EYE}
    no_phase = [index for index, addr, value in polled if not value & phase_bit[addr]]
    no_cw = [index for index, addr, value in polled if addr == fe.ADDR_STATUS and not value & STATUS_CW]
    no_eye = [index for index, addr, value in polled if eye_from is not None and index > eye_from
              and not value & eye_bit[addr]]
    rotation_read = [index for index, addr, value in polled
                     if addr == fe.ADDR_CDR_STATUS and value & CDR_STATUS_ROTATION]
    if found is not None and not polled:
        failures.append(f"{name}: no status read after the first valid codeword")
    for what, cycles in (("phase lock clear", phase_clear), ("codeword lock clear", cw_clear),
                         ("sequencer outside DATA_VALID", left), ("eye lock clear after it was set", eye_clear),
                         ("reads without phase lock", no_phase), ("STATUS reads without CW_LOCK", no_cw),
                         ("reads without eye lock after it was set", no_eye),
                         ("CDR_STATUS reads with ROTATION", rotation_read)):
        if cycles:
            failures.append(f"{name}: {what} in {len(cycles)} cycles of the {AFTER_VALID} after the first valid "
                            f"codeword, first {cycles[0] - found} cycles after it")
    if found is not None and eye_from is None:
        failures.append(f"{name}: eye lock not set within {AFTER_VALID} cycles of the first valid codeword")

    counts = payload_counts(bench, link, found) if found is not None else {}
    figures = {"name": name, "first_valid": None if found is None else found - start, "attempts": lengths,
               "bounds": bounds, "lock_steps": len(lock_steps), "restarts": restarts_of(status), "wrong": counts,
               "another": valid_step is None or len(attempts) > 1 or len(lock_steps) > 1}
    dut._log.info(f"{name} at {noise} LSB rms under jitter: first valid {figures['first_valid']} cycles after "
                  f"AUTO, {len(attempts)} attempts of {lengths} cycles (bounds {bounds}), {len(lock_steps)} lock "
                  f"steps, restarts {figures['restarts']}, final step {seq.STEP_NAMES[status['step']]}; valid "
                  f"codewords {sum(counts.values())}, wrong {counts.get('uncorrectable')} uncorrectable, "
                  f"{counts.get('corrected')} corrected, {counts.get('none')} without a flag; eye lock from "
                  f"{None if eye_from is None else eye_from - found} cycles after the first valid codeword; phase "
                  f"moved up to {max(moves, default=0.0):.2f} UI after CDR acquire, rotation flag in "
                  f"{len(rotating)} cycles; {len(polled)} status reads, {len(no_phase)} without phase lock, "
                  f"{len(no_cw)} without codeword lock, {len(no_eye)} without eye lock after it was set, "
                  f"{len(rotation_read)} with ROTATION")
    return bench, figures, failures


def another_step_failures(runs, label):
    """Runs that needed another lock step or attempt, against the one-sided
    95 % binomial limit at their number for p^v under the jitter."""
    probability = lock_step_timeout_probability(JITTER_SER)
    limit = binomial_limit(len(runs), probability)
    another = [run["name"] for run in runs if run["another"]]
    if len(another) > limit:
        return another, [f"{label}: {len(another)} of {len(runs)} runs needed another lock step or attempt "
                         f"({', '.join(another)}), limit {limit} for p^v = {probability:.1e}"]
    return another, []


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def seq_jitter_bring_up(dut):
    """Automatic mode from reset on the 0.7 channel under the target 3
    jitter, at the noise of the lane model's 1e-3 point, seed 570, with the
    checks of jitter_bring_up and the lock-step limit for one run."""
    _, figures, failures = await jitter_bring_up(dut, None, 0.7, 570)
    _, problems = another_step_failures([figures], "channel 0.7")
    assert not failures + problems, "\n".join(failures + problems)


@cocotb.test(timeout_time=40000, timeout_unit="ms")
async def seq_jitter_bring_up_long(dut):
    """Five seeds per channel, each run as seq_jitter_bring_up, and the
    lock-step limit for five runs on every channel."""
    bench = None
    failures = []
    failing = []
    for ratio, seeds in JITTER_SEEDS.items():
        runs = []
        for seed in seeds:
            bench, figures, problems = await jitter_bring_up(dut, bench, ratio, seed)
            runs.append(figures)
            failures += problems
            if problems:
                failing.append(figures["name"])
        another, problems = another_step_failures(runs, f"channel {ratio}")
        failures += problems
        if problems:
            failing += [name for name in another if name not in failing]
        dut._log.info(f"channel {ratio}: {len(runs)} runs, {len(another)} needed another lock step or attempt, "
                      f"first valid {[run['first_valid'] for run in runs]} cycles after AUTO")
    assert not failures, f"failing runs: {', '.join(failing)}\n" + "\n".join(failures)
