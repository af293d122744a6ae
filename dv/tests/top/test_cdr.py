import copy
import functools
import math

import cocotb
import numpy as np

from bench import (BUILD, SLEW_PPM, SYMS, Bench, BenchCheckError, access_cycle, automatic_mode, bench_check,
                   load_channel, model_check, model_differences, shard, slew_problems, write_at_edge)
from dv import cover
from dv.model import frontend as fe
from dv.model import gen_channels, viterbi
from dv.model.cdr import (ADDR_ACQ_CFG, ADDR_EYE_CFG, ADDR_EYE_COUNT, ADDR_MAG_CFG, ADDR_MAG_FLOOR,
                          ADDR_MAG_SUM, ADDR_ROT_CFG, ADDR_ROT_SUM, IMAX,
                          PRODUCT_MAX, RESET_CONFIG, CdrModel)
from dv.model.channel import PHASES, Channel, ChannelConfig
from dv.model.rxdsp import RxdspModel, code_steps
from dv.studies import jitter_study as study

# the settled sampling phase must be within this many code steps of the
# phase at which the floating-point detector makes the fewest errors
PHASE_TOLERANCE_STEPS = 8
NOISE_RMS = 1.0
LOCK_CYCLES = 3000
# an offset beyond the phase loop's own range waits for two rotation spans,
# the frequency steps, a span that clears the rotation flag and the lock
# windows, about 3,330 (large) and 3,590 (small) cycles at 0.92 of the slew
# limit
LOCK_DEADLINE = 4000
TARGET2_CYCLES = 4000
TARGET2_PPM = 300.0
EDGE_FRACTION = 0.92
WRAP_FRACTION = 0.4
SETTLE_WINDOW = 256


def edge_ppm():
    return EDGE_FRACTION * SLEW_PPM[BUILD]


def slew_limit_ppm():
    """One code step per cycle, exactly: 1/64 UI per word."""
    return 1e6 / (PHASES * SYMS)


def integ_ppm(integ):
    return integ / 2**24 / (PHASES * SYMS) * 1e6


@functools.lru_cache(maxsize=None)
def best_phase_steps(ratio, length=12000, span=24, seed=11):
    """Phase offset in code steps at which the floating-point Viterbi detector,
    after the channel's quantized FFE, has the lowest symbol error rate.

    The noise is raised until the best phase shows at least 30 errors, and the
    result is the centre of the phases within 25 % of the fewest errors."""
    case = gen_channels.load_case(ratio)
    pulse = gen_channels.pulse_of(case)
    setting = case["builds"][BUILD]
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, length)
    levels = viterbi.LEVELS[symbols]
    coef = np.array(setting["ffe"]) / 64.0
    det = fe.DetConfig(h0=setting["det_h0"], h1=setting["det_h1"], levels=tuple(setting["det_levels"]))
    expect = fe.target_table(det).astype(float)
    steps = np.arange(-span, span + 1)
    unit_noise = rng.normal(0.0, 1.0, length)
    clean = []
    for step in steps:
        cursors = pulse.cursors(step / PHASES) * case["amplitude"] * 2
        clean.append(np.convolve(levels, cursors)[pulse.pre:pulse.pre + length])
    clean = np.array(clean)
    for noise_rms in (1.0, 1.5, 2.0, 3.0, 4.0, 5.0, 6.0):
        received = clean + 2 * noise_rms * unit_noise[None, :]
        equalized = np.array([np.convolve(r, coef)[4:4 + length] for r in received])
        decided = viterbi.viterbi(equalized, expect)
        errors = (decided[:, 40:-40] != symbols[None, 40:-40]).sum(axis=1)
        if errors.min() >= 30:
            break
    good = steps[errors <= errors.min() * 1.25]
    return float(np.mean(good)), noise_rms


async def closed_loop_run(dut, ratio, ppm, phase, cycles, seed, bench=None, kp=None, ki=None):
    case, channel = load_channel(ratio, noise_rms=NOISE_RMS, ppm=ppm, initial_phase_ui=phase, seed=seed)
    if bench is None:
        bench = Bench(dut, channel=channel, max_cycles=cycles + 800, seed=seed)
    else:
        bench.new_run(channel, cycles + 800)
    await bench.reset()
    await bench.load_equalizer(case)
    if kp is not None:
        await bench.write(fe.ADDR_CDR_CFG, ki << 8 | kp)
    await bench.write(fe.ADDR_ENABLE, 1)
    start = bench.cycle
    await bench.cycles(cycles)
    status = await bench.read(fe.ADDR_STATUS)
    integ = fe.signed(await bench.read(fe.ADDR_CDR_INTEG), 32)
    return bench, start, bool(status >> 1 & 1), integ


def check_exact(bench):
    bench_check(model_check(bench, detector=False) + slew_problems(bench))


def settled_phase_steps(bench, window=SETTLE_WINDOW):
    phases = np.array([r["phase"] for r in bench.records[-window:]])
    return float(np.mean(phases) * PHASES)


def slips(bench, first_cycle):
    return sorted({r["slip"] for r in bench.records if r["cycle"] >= first_cycle})


def phase_cases():
    if BUILD == "large":
        return [(0.3, -0.4), (0.5, 0.1), (0.7, 0.45)]
    return [(0.3, 0.45), (0.5, -0.25), (0.7, 0.05)]


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def cdr_lock_zero_ppm(dut):
    failures = []
    bench = None
    for index, (ratio, phase) in enumerate(phase_cases()):
        bench, start, locked, integ = await closed_loop_run(dut, ratio, 0.0, phase, LOCK_CYCLES,
                                                            seed=20 + index, bench=bench)
        check_exact(bench)
        best, _ = best_phase_steps(ratio)
        settled = settled_phase_steps(bench)
        travel = bench_lock_travel(bench, start)
        dut._log.info(f"channel {ratio} start {phase:+.2f} UI: lock {locked}, settled {settled:+.1f} steps, "
                      f"best {best:+.1f} steps, integrator {integ_ppm(integ):+.2f} ppm, {travel_text(travel)}")
        failures.extend(travel_failures(travel, f"channel {ratio}"))
        if not locked:
            failures.append(f"channel {ratio} from {phase:+.2f} UI did not lock in {LOCK_CYCLES} cycles")
        if abs(settled - best) > PHASE_TOLERANCE_STEPS:
            failures.append(f"channel {ratio}: settled {settled:+.1f} steps, best {best:+.1f} steps")
        if len(slips(bench, start + LOCK_CYCLES // 2)) != 1:
            failures.append(f"channel {ratio}: symbols slipped after acquisition")
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def cdr_lock_edge_ppm(dut):
    failures = []
    bench = None
    for index, sign in enumerate((+1, -1)):
        ppm = sign * edge_ppm()
        bench, start, locked, integ = await closed_loop_run(dut, 0.5, ppm, 0.3 * sign, LOCK_DEADLINE,
                                                            seed=30 + index, bench=bench)
        check_exact(bench)
        travel = bench_lock_travel(bench, start)
        dut._log.info(f"{ppm:+.1f} ppm: lock {locked}, integrator {integ_ppm(integ):+.2f} ppm, "
                      f"slips {slips(bench, start + LOCK_DEADLINE // 2)}, {travel_text(travel)}")
        failures.extend(travel_failures(travel, f"{ppm:+.1f} ppm"))
        if not locked:
            failures.append(f"{ppm:+.1f} ppm did not lock in {LOCK_DEADLINE} cycles")
        if abs(integ_ppm(integ) - ppm) > 0.1 * abs(ppm):
            failures.append(f"{ppm:+.1f} ppm: integrator shows {integ_ppm(integ):+.2f} ppm")
        if len(slips(bench, start + LOCK_DEADLINE // 2)) != 1:
            failures.append(f"{ppm:+.1f} ppm: symbols slipped after acquisition")
    assert not failures, "; ".join(failures)


def wraps(codes):
    steps = np.diff(np.asarray(codes))
    return int(np.sum(np.abs(steps) == 63))


def slicer_alignment(bench, first, last):
    """Shift between slicer decisions (model, which matches the RTL code every
    cycle) and the transmitted symbols, per word, for words first..last."""
    shifts = []
    for index in range(first, last):
        out = bench.model_out[index]
        cycle = bench.records[index]["cycle"]
        adc_first = (cycle - bench.records[0]["cycle"] - 5) * SYMS - 4
        sent = bench.channel.transmitted(adc_first - 8, SYMS + 16)
        best = None
        for shift in range(-8, 9):
            errors = int(np.sum(out["dec"] != sent[8 + shift:8 + shift + SYMS]))
            if best is None or errors < best[1]:
                best = (shift, errors)
        shifts.append(best)
    return shifts


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def cdr_wrap_no_slip(dut):
    """At 0.4 of the slew limit either way on the 0.3 channel the code wraps
    every 160 cycles. From the first cycle with phase lock to the end of the
    run no symbol may slip and the slicer alignment must stay put across at
    least two wraps. The offset lies beyond the phase loop's own range, so
    phase lock comes only after the frequency steps of a rotation span, and
    the run lasts the acquisition deadline."""
    bench = None
    for sign in (1, -1):
        ppm = sign * WRAP_FRACTION * SLEW_PPM[BUILD]
        bench, start, locked, integ = await closed_loop_run(dut, 0.3, ppm, 0.0, LOCK_DEADLINE, seed=40,
                                                            bench=bench)
        check_exact(bench)
        first = next((i for i, (record, out) in enumerate(zip(bench.records, bench.model_out))
                      if record["cycle"] >= start and phase_locked(out)), None)
        assert first is not None, f"{ppm:+.1f} ppm: no phase lock within {LOCK_DEADLINE} cycles"
        lock_cycle = bench.records[first]["cycle"]
        codes = [r["code"] for r in bench.records[first:]]
        travel = bench_lock_travel(bench, start)
        dut._log.info(f"{ppm:+.1f} ppm: phase lock {lock_cycle - start} cycles after CDR_EN, "
                      f"{wraps(codes)} wraps after it, {travel_text(travel)}")
        if wraps(codes) < 2:
            raise BenchCheckError(f"{ppm:+.1f} ppm: the code wrapped {wraps(codes)} times, the test needs two")
        cover_turns(codes, [r["slip"] for r in bench.records[first:]])
        alignment = slicer_alignment(bench, first, len(bench.records) - 20)
        shifts = {shift for shift, _ in alignment}
        errors = sum(e for _, e in alignment)
        assert len(shifts) == 1, f"{ppm:+.1f} ppm: slicer alignment moved across code wraps: {sorted(shifts)}"
        assert errors <= 0.001 * SYMS * len(alignment), f"{ppm:+.1f} ppm: {errors} slicer errors after lock"
        assert len(slips(bench, lock_cycle)) == 1, f"{ppm:+.1f} ppm: symbols slipped after phase lock"
        travelled = travel_failures(travel, f"{ppm:+.1f} ppm")
        assert not travelled, travelled[0]


async def watch_lock(bench, cycles, every=100):
    """Reads STATUS every so often; returns (cycle, CDR_LOCK) pairs."""
    seen = []
    end = bench.cycle + cycles
    while bench.cycle < end:
        await bench.cycles(every)
        status = await bench.read(fe.ADDR_STATUS)
        seen.append((bench.cycle, bool(status >> 1 & 1)))
    return seen


def steps_against(bench, first_cycle, sign):
    codes = [r["code"] for r in bench.records if r["cycle"] >= first_cycle]
    steps = (np.diff(codes) + 32) % 64 - 32
    return int(np.sum(steps == -sign)), int(np.sum(steps == sign))


@cocotb.test(timeout_time=80, timeout_unit="ms")
async def cdr_past_slew_limit(dut):
    """Past the slew limit the code must never step against the offset, and
    a loop that slips symbols must not report lock. Two cases: acquisition
    from reset at 1.5 times the limit, and a frequency step from 0.7 to 1.5
    times the limit after the loop has settled."""
    failures = []
    beyond = 1.5 * SLEW_PPM[BUILD]
    case, channel = load_channel(0.5, noise_rms=NOISE_RMS, ppm=beyond, initial_phase_ui=0.0, seed=50)
    bench = Bench(dut, channel=channel, max_cycles=2200, seed=50)
    await bench.reset()
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_ENABLE, 1)
    start = bench.cycle
    lock_seen = await watch_lock(bench, 1400)
    check_exact(bench)
    against, along = steps_against(bench, start + 300, +1)
    false_locks = [c for c, locked in lock_seen if locked and c > start + 300]
    slipping = len(slips(bench, start + 300)) > 1
    travel = bench_lock_travel(bench, start)
    dut._log.info(f"from reset at {beyond:+.1f} ppm: {against} steps against the offset, {along} with it, "
                  f"lock reported in {len(false_locks)} of {len(lock_seen)} reads, slipping {slipping}, "
                  f"{travel_text(travel)}")
    failures.extend(travel_failures(travel, f"from reset at {beyond:+.1f} ppm"))
    if against:
        failures.append(f"from reset at {beyond:+.1f} ppm the code stepped {against} times against the offset")
    if false_locks and slipping:
        failures.append(f"from reset at {beyond:+.1f} ppm CDR_LOCK was reported while symbols slipped")

    case, channel = load_channel(0.5, noise_rms=NOISE_RMS, ppm=-0.7 * SLEW_PPM[BUILD], initial_phase_ui=0.0, seed=51)
    bench.new_run(channel, 3800)
    await bench.reset()
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_ENABLE, 1)
    await bench.cycles(1500)
    step_at = bench.cycle
    channel.set_ppm(-beyond)
    lock_seen = await watch_lock(bench, 1400)
    check_exact(bench)
    against, along = steps_against(bench, step_at + 1, -1)
    false_locks = [c for c, locked in lock_seen if locked and c > step_at + 300]
    slipping = len(slips(bench, step_at + 300)) > 1
    dut._log.info(f"step to {-beyond:+.1f} ppm: {against} steps against the offset, {along} with it, "
                  f"lock reported in {len(false_locks)} of {len(lock_seen)} reads, slipping {slipping}")
    if against:
        failures.append(f"after a step to {-beyond:+.1f} ppm the code stepped {against} times against the offset")
    if false_locks and slipping:
        failures.append(f"after a step to {-beyond:+.1f} ppm CDR_LOCK was reported while symbols slipped")
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=20, timeout_unit="ms")
async def cdr_hold_and_step(dut):
    case, channel = load_channel(0.5, noise_rms=NOISE_RMS, initial_phase_ui=0.0, seed=60)
    bench = Bench(dut, channel=channel, max_cycles=3000, seed=60)
    await bench.reset()
    await bench.load_equalizer(case)

    async def code():
        return (await bench.read(fe.ADDR_CDR_STATUS)) & 0x3F

    # a step with the loop disabled is ignored
    await bench.write(fe.ADDR_CDR_CFG, 0x1_0E06)
    await bench.write(fe.ADDR_CMD, fe.CMD_CDR_STEP_UP)
    assert await code() == 0
    await bench.write(fe.ADDR_ENABLE, 1)
    for _ in range(3):
        await bench.write(fe.ADDR_CMD, fe.CMD_CDR_STEP_DOWN)
    assert await code() == 61
    for _ in range(5):
        await bench.write(fe.ADDR_CMD, fe.CMD_CDR_STEP_UP)
    assert await code() == 2
    await bench.write(fe.ADDR_CMD, fe.CMD_CDR_STEP_UP | fe.CMD_CDR_STEP_DOWN)
    assert await code() == 2
    await bench.cycles(100)
    assert await code() == 2, "the code moved while held"
    # a step with hold clear is ignored, and the loop runs again
    await bench.write(fe.ADDR_CDR_CFG, 0x0E06)
    await bench.write(fe.ADDR_CMD, fe.CMD_CDR_STEP_UP)
    await bench.cycles(500)
    check_exact(bench)


@cocotb.test(timeout_time=40, timeout_unit="ms")
async def ffe_swap_under_traffic(dut):
    case, channel = load_channel(0.5, noise_rms=NOISE_RMS, initial_phase_ui=0.1, seed=70)
    bench = Bench(dut, channel=channel, max_cycles=4000, seed=70)
    bench.watch_internal = True
    await bench.reset()
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_ENABLE, 1)
    await bench.cycles(600)
    # a second set: the other channel's taps, then back, under traffic
    other = gen_channels.load_case(0.3)["builds"][BUILD]["ffe"]
    for tap, coef in enumerate(other):
        await bench.write(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    await bench.cycles(37)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    await bench.cycles(200)
    check_exact(bench)
    words = bench.compare_internal()
    if words["eq"] <= 700:
        raise BenchCheckError("too few equalized words compared")


RESTART_FRACTION = 0.6


@cocotb.test(timeout_time=60, timeout_unit="ms")
async def cdr_restart_clears_integrator(dut):
    """An entry into CDR acquire by the sequencer (AUTO set after a manual
    run with the loop locked at 0.6 of the slew limit) clears the
    integrator, and the loop acquires again from zero offset."""
    ppm = RESTART_FRACTION * SLEW_PPM[BUILD]
    bench, start, locked, before = await closed_loop_run(dut, 0.5, ppm, 0.2, LOCK_DEADLINE, seed=90)
    dut._log.info(f"manual run at {ppm:+.1f} ppm: lock {locked}, integrator {integ_ppm(before):+.2f} ppm")
    assert abs(integ_ppm(before) - ppm) < 0.1 * ppm, "the loop did not settle before the restart"
    entry = await automatic_mode(bench)
    # the entry comes a cycle after the write and the integrator clears a cycle later
    await bench.cycles(8)
    after = fe.signed(await bench.read(fe.ADDR_CDR_INTEG), 32)
    await bench.cycles(200)
    check_exact(bench)
    model = [out["cdr"]["integ"] for out in bench.model_out[entry:entry + 12]]
    travel = bench_lock_travel(bench, start)
    dut._log.info(f"after AUTO: integrator {integ_ppm(after):+.3f} ppm read back, model {model}; from CDR_EN "
                  f"{travel_text(travel)}")
    travelled = travel_failures(travel, f"{ppm:+.1f} ppm")
    assert not travelled, travelled[0]
    assert 0 in model, "the model's integrator was not cleared on entry to CDR acquire"
    assert abs(integ_ppm(after)) < 1.0, f"integrator {integ_ppm(after):+.2f} ppm after the restart"


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def cdr_target2_300ppm(dut):
    """Target 2 as written. The slew invariant caps tracking at one step per
    cycle, so this is expected to fail and is reported as a known issue."""
    failures = []
    bench = None
    for index, (sign, phase) in enumerate(((+1, 0.0), (-1, 0.4))):
        ppm = sign * TARGET2_PPM
        bench, start, locked, integ = await closed_loop_run(dut, 0.5, ppm, phase, TARGET2_CYCLES,
                                                            seed=80 + index, bench=bench)
        check_exact(bench)
        slipped = len(slips(bench, start + TARGET2_CYCLES - 1000)) != 1
        travel = bench_lock_travel(bench, start)
        dut._log.info(f"target 2 at {ppm:+.0f} ppm from {phase:+.2f} UI: lock flag {locked}, "
                      f"symbols slipping {slipped}, integrator {integ_ppm(integ):+.1f} ppm, {travel_text(travel)}")
        failures.extend(travel_failures(travel, f"{ppm:+.0f} ppm from {phase:+.2f} UI"))
        if not locked or slipped:
            failures.append(f"{ppm:+.0f} ppm from {phase:+.2f} UI: lock flag {locked}, slipping {slipped}")
    assert not failures, "target 2 missed: " + "; ".join(failures)


# run 23 (channel 0.5, -0.92 of the slew limit, from +0.25 UI) is a test of its own
LOCK_ALL_ALONE = 23


async def lock_all_channels(dut, alone):
    failures = []
    bench = None
    phases = np.linspace(-0.5, 0.5, 4, endpoint=False)
    run = -1
    largest_travel = 0.0
    far_cycles = 0
    for ratio in gen_channels.POST_CURSORS:
        for index, phase in enumerate(phases):
            for ppm in (0.0, edge_ppm(), -edge_ppm()):
                run += 1
                if (run == LOCK_ALL_ALONE) != alone:
                    continue
                bench, start, locked, integ = await closed_loop_run(
                    dut, ratio, ppm, float(phase), LOCK_DEADLINE, seed=100 + index, bench=bench)
                check_exact(bench)
                best, _ = best_phase_steps(ratio)
                settled = settled_phase_steps(bench)
                travel = bench_lock_travel(bench, start)
                largest_travel = max(largest_travel, travel["travel_ui"] or 0.0)
                far_cycles += travel["far_cycles"]
                failures.extend(travel_failures(travel, f"channel {ratio} {ppm:+.0f} ppm from {phase:+.2f}"))
                if not locked or abs(settled - best) > PHASE_TOLERANCE_STEPS:
                    failures.append(f"channel {ratio} {ppm:+.0f} ppm from {phase:+.2f}: lock {locked}, "
                                    f"settled {settled:+.1f}, best {best:+.1f}")
    dut._log.info(f"largest phase travel while locked {largest_travel:.2f} UI, locked at {LOCK_TRAVEL_UI:.0f} UI "
                  f"or more in {far_cycles} cycles")
    assert not failures, "; ".join(failures)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def cdr_lock_all_channels_long(dut):
    await lock_all_channels(dut, alone=False)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def cdr_lock_all_channels_run23_long(dut):
    await lock_all_channels(dut, alone=True)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def cdr_lock_range_long(dut):
    """Largest offset that locks with the reset loop gains, from three phases."""
    bench = None
    largest = 0.0
    for fraction in (0.25, 0.5, 0.7, 0.8, 0.92):
        ppm = fraction * SLEW_PPM[BUILD]
        every = True
        for index, phase in enumerate((0.0, 0.3, -0.4)):
            for sign in (+1, -1):
                bench, start, locked, integ = await closed_loop_run(
                    dut, 0.5, sign * ppm, phase, LOCK_DEADLINE, seed=200 + index, bench=bench)
                check_exact(bench)
                travel = bench_lock_travel(bench, start)
                ok = locked and len(slips(bench, start + LOCK_DEADLINE // 2)) == 1 and not travel_failures(travel, "")
                every = every and ok
                dut._log.info(f"{sign * ppm:+.1f} ppm from {phase:+.2f} UI: lock {locked}, {travel_text(travel)}")
        dut._log.info(f"{ppm:.1f} ppm: {'locks' if every else 'does not lock'} from every start")
        if every:
            largest = ppm
    dut._log.info(f"largest offset that locks: {largest:.1f} ppm (slew limit {SLEW_PPM[BUILD]} ppm)")
    assert largest >= EDGE_FRACTION * SLEW_PPM[BUILD], f"largest offset that locks is {largest:.1f} ppm"


# acquisition grid, lock holding and the range edge

JITTER = {"sj_amplitude_ui": study.SJ_AMPLITUDE_UI, "sj_frequency": study.SJ_FREQUENCY}

GRID_FRACTIONS = (-0.9, -0.6, -0.3, 0.0, 0.3, 0.6, 0.9)
GRID_PHASES = tuple(np.arange(8) / 8 - 0.5)
HOLD_CYCLES = 2000
SETTLE_CYCLES = 1000
SETTLE_FRACTION = 0.05
SETTLE_FLOOR_PPM = 1.0
BEYOND_FRACTION = 1.001
BEYOND_CYCLES = 3000
BEYOND_CYCLES_LONG = 200_000
COMPARE_CHUNK = 5000
ENABLE_ALL = 0x7
LOCK_TRAVEL_UI = 1.0


def phase_locked(out):
    return bool(out["cdr"]["phase_lock"])


def settle_band_ppm(ppm):
    return max(SETTLE_FRACTION * abs(ppm), SETTLE_FLOOR_PPM)


async def poll_status(bench, cycles):
    """Reads STATUS back to back for the given number of cycles, so that
    every lock flag of the RTL is read and compared with the model."""
    end = bench.cycle + cycles
    while bench.cycle < end:
        await bench.read(fe.ADDR_STATUS)


class Checked:
    """Compares a closed-loop run with the model in pieces and keeps only
    the per-cycle figures the checks need, so runs of any length fit."""

    def __init__(self, bench, detector=False):
        self.bench = bench
        self.detector = detector
        self.model = RxdspModel(BUILD, detector=detector)
        self.mismatches = []
        self.cycle = []
        self.slip = []
        self.code = []
        self.locked = []
        self.integ = []
        self.valid = []
        self.error_ui = []
        self.rtl_lock_reads = []
        self.rtl_reads = []

    def take(self):
        bench = self.bench
        self.mismatches.extend(bench.compare(detector=self.detector, model=self.model))
        for record, out in zip(bench.records, bench.model_out):
            self.cycle.append(record["cycle"])
            self.slip.append(record.get("slip", 0))
            self.error_ui.append(record.get("slip", 0) + record.get("phase", 0.0))
            self.code.append(record["code"])
            self.locked.append(phase_locked(out))
            self.integ.append(out["cdr"]["integ"])
            self.valid.append(record["valid"])
            apb = record.get("apb")
            read = apb and apb["penable"] and apb["pready"] and not apb["pwrite"]
            if read:
                self.rtl_reads.append((record["cycle"], apb["paddr"] & 0xFFC, apb["prdata"]))
            if read and apb["paddr"] & 0xFFC == fe.ADDR_STATUS:
                self.rtl_lock_reads.append((record["cycle"], bool(apb["prdata"] >> 1 & 1)))
        bench.records = []
        bench.model_out = []

    def arrays(self):
        return {name: np.asarray(getattr(self, name)) for name in
                ("cycle", "slip", "code", "locked", "integ", "valid", "error_ui")}


async def run_polled(bench, checked, cycles, chunk=COMPARE_CHUNK):
    """Polls STATUS for cycles cycles and compares with the model every chunk."""
    end = bench.cycle + cycles
    while bench.cycle < end:
        await poll_status(bench, min(chunk, end - bench.cycle))
        checked.take()


async def start_loop(dut, bench, ratio, ppm, phase, seed, max_cycles, noise_rms=NOISE_RMS,
                     enable=1, **channel_args):
    case, channel = load_channel(ratio, noise_rms=noise_rms, ppm=ppm, initial_phase_ui=phase,
                                 seed=seed, **channel_args)
    if bench is None:
        bench = Bench(dut, channel=channel, max_cycles=max_cycles, seed=seed)
    else:
        bench.new_run(channel, max_cycles)
    await bench.reset()
    await bench.load_equalizer(case)
    await bench.write(fe.ADDR_ENABLE, enable)
    return bench, bench.cycle


def acquisition_figures(checked, start, ppm):
    """Lock time, lock drops, slips after lock and the settle error of one run."""
    run = checked.arrays()
    after = run["cycle"] >= start
    locked = run["locked"] & after
    figures = {"lock_cycles": None, "drops": 0, "slips": 0, "settle_ppm": None,
               "mismatches": checked.mismatches[:3], "drop_cycles": [], "relock_cycles": []}
    figures.update(lock_travel(run["cycle"], run["error_ui"], run["locked"], checked.rtl_lock_reads, start))
    if not locked.any():
        return figures
    first = int(np.argmax(locked))
    figures["lock_cycles"] = int(run["cycle"][first] - start)
    held = run["locked"][first:]
    figures["drops"] = int(np.sum(held[1:] < held[:-1]))
    cycles = run["cycle"][first:] - start
    figures["drop_cycles"] = cycles[1:][held[1:] < held[:-1]].tolist()
    figures["relock_cycles"] = cycles[1:][held[1:] > held[:-1]].tolist()
    figures["slips"] = int(np.sum(np.diff(run["slip"][first:]) != 0))
    # the settled value is the mean over the last cycles; the spread of
    # single cycles is logged alongside
    last = integ_ppm(run["integ"][-SETTLE_CYCLES:])
    figures["integ_ppm"] = float(np.mean(last))
    figures["settle_ppm"] = abs(figures["integ_ppm"] - ppm)
    figures["integ_spread_ppm"] = float(np.max(np.abs(last - figures["integ_ppm"])))
    return figures


def lock_travel(cycle, error_ui, locked, reads, start, last=None):
    """Phase against the data from the first phase lock in or after cycle
    start to cycle last (default the end of the run), measured from its
    value in that first cycle with phase lock: the largest travel in a
    cycle with phase lock, the cycles with phase lock at LOCK_TRAVEL_UI or
    more, and of the given (cycle, lock) reads those made from the first
    lock on and those that read lock at LOCK_TRAVEL_UI or more."""
    cycle = np.asarray(cycle)
    locked = np.asarray(locked, dtype=bool)
    error = np.asarray(error_ui, dtype=float)
    inside = cycle >= start
    if last is not None:
        inside &= cycle <= last
    figures = {"travel_ui": None, "moved_ui": None, "far_cycles": 0, "far_first": None, "reads": 0,
               "far_reads": 0}
    if not (locked & inside).any():
        return figures
    first = int(np.argmax(locked & inside))
    span = inside[first:]
    moved = np.abs(error[first:] - error[first])
    held = locked[first:] & span
    far = held & (moved >= LOCK_TRAVEL_UI)
    figures["travel_ui"] = float(np.max(moved[held]))
    figures["moved_ui"] = float(np.max(moved[span]))
    figures["far_cycles"] = int(np.sum(far))
    if far.any():
        figures["far_first"] = int(cycle[first:][far][0] - start)
    for read_cycle, value in reads:
        index = int(np.searchsorted(cycle, read_cycle))
        if index >= len(cycle) or cycle[index] != read_cycle:
            raise BenchCheckError(f"STATUS read in cycle {read_cycle} is not in the trace")
        if index < first or not span[index - first]:
            continue
        figures["reads"] += 1
        if value and moved[index - first] >= LOCK_TRAVEL_UI:
            figures["far_reads"] += 1
    return figures


def bench_lock_travel(bench, start, last=None):
    """lock_travel over the bench's record, which compare has run over,
    with every STATUS read in it."""
    reads = []
    for record in bench.records:
        apb = record.get("apb")
        if apb and apb["penable"] and apb["pready"] and not apb["pwrite"] and apb["paddr"] == fe.ADDR_STATUS:
            reads.append((record["cycle"], bool(apb["prdata"] & STATUS_PHASE)))
    return lock_travel([record["cycle"] for record in bench.records],
                       [record["slip"] + record["phase"] for record in bench.records],
                       [phase_locked(out) for out in bench.model_out], reads, start, last)


def travel_text(figures):
    if figures["travel_ui"] is None:
        return "no phase lock, so no travel while locked"
    return (f"phase travel from the first lock {figures['travel_ui']:.2f} UI while locked "
            f"({figures['moved_ui']:.2f} UI in all), locked at {LOCK_TRAVEL_UI:.0f} UI or more in "
            f"{figures['far_cycles']} cycles and {figures['far_reads']} of {figures['reads']} STATUS reads")


def travel_failures(figures, where):
    if not figures["far_cycles"] and not figures["far_reads"]:
        return []
    return [f"{where}: phase lock set in {figures['far_cycles']} cycles (model, first "
            f"{figures['far_first']} cycles after the start) and read set in {figures['far_reads']} of "
            f"{figures['reads']} STATUS reads while the phase had moved {LOCK_TRAVEL_UI:.0f} UI or more "
            f"against the data from its value at the first lock, up to {figures['travel_ui']:.2f} UI"]


def cover_turns(codes, slips):
    """Bench cover of the code turning through a whole UI either way within
    a stretch of one slip value, so with no symbol lost or repeated."""
    codes = np.asarray(codes)
    slips = np.asarray(slips)
    for stretch in np.split(np.arange(codes.size), np.flatnonzero(np.diff(slips)) + 1):
        if stretch.size < 2:
            continue
        position = np.concatenate([[0], np.cumsum(code_steps(codes[stretch]))])
        if np.max(position - np.minimum.accumulate(position)) >= PHASES:
            cover.hit("tb_wrap_full_ui_up")
        if np.max(np.maximum.accumulate(position) - position) >= PHASES:
            cover.hit("tb_wrap_full_ui_down")


def cover_turns_after_lock(run, start):
    locked = run["locked"] & (run["cycle"] >= start)
    if locked.any():
        first = int(np.argmax(locked))
        cover_turns(run["code"][first:], run["slip"][first:])


def acquisition_failures(figures, ratio, ppm, phase):
    where = f"channel {ratio} {ppm:+.1f} ppm from {phase:+.3f} UI"
    bench_check(model_differences(figures["mismatches"]), where)
    failures = []
    if figures["lock_cycles"] is None:
        failures.append(f"{where}: no phase lock")
        return failures
    if figures["lock_cycles"] > LOCK_DEADLINE:
        failures.append(f"{where}: phase lock after {figures['lock_cycles']} cycles")
    if figures["drops"]:
        failures.append(f"{where}: phase lock dropped {figures['drops']} times after lock")
    if figures["slips"]:
        failures.append(f"{where}: {figures['slips']} symbol slips after lock")
    failures.extend(travel_failures(figures, where))
    if figures["settle_ppm"] > settle_band_ppm(ppm):
        failures.append(f"{where}: integrator settled {figures['settle_ppm']:.2f} ppm off "
                        f"(band {settle_band_ppm(ppm):.2f} ppm), mean of the last {SETTLE_CYCLES} cycles")
    return failures


async def acquisition_grid(dut, cases, hold=HOLD_CYCLES, runs=None):
    """cases: (ratio, fraction of the slew limit, initial phase). Every run
    is compared with the model word for word and judged on its own. runs
    keeps the runs whose index it holds."""
    failures = []
    bench = None
    worst = {"lock_cycles": 0, "settle_ppm": 0.0, "travel_ui": 0.0, "far_cycles": 0, "far_reads": 0}
    chosen = [(index, case) for index, case in shard(cases) if runs is None or index in runs]
    if not chosen:
        raise BenchCheckError("no grid run selected")
    for index, (ratio, fraction, phase) in chosen:
        ppm = fraction * slew_limit_ppm()
        total = LOCK_DEADLINE + hold
        bench, start = await start_loop(dut, bench, ratio, ppm, phase, seed=300 + index,
                                        max_cycles=total + 600)
        checked = Checked(bench)
        await run_polled(bench, checked, total)
        figures = acquisition_figures(checked, start, ppm)
        check_slew(checked)
        cover_turns_after_lock(checked.arrays(), start)
        dut._log.info(f"grid channel {ratio} {ppm:+7.2f} ppm phase {phase:+.3f}: "
                      f"lock after {figures['lock_cycles']} cycles, drops {figures['drops']}, "
                      f"slips {figures['slips']}, integrator {figures.get('integ_ppm', float('nan')):+.2f} ppm "
                      f"(single cycles within {figures.get('integ_spread_ppm', float('nan')):.2f} ppm of it), "
                      f"{travel_text(figures)}"
                      + (f", lock dropped at cycles {figures['drop_cycles']} and set again at "
                         f"{figures['relock_cycles']}" if figures["drops"] else ""))
        failures.extend(acquisition_failures(figures, ratio, ppm, phase))
        if figures["lock_cycles"] is not None:
            worst["lock_cycles"] = max(worst["lock_cycles"], figures["lock_cycles"])
            worst["settle_ppm"] = max(worst["settle_ppm"], figures["settle_ppm"] / settle_band_ppm(ppm))
            worst["travel_ui"] = max(worst["travel_ui"], figures["travel_ui"])
            worst["far_cycles"] += figures["far_cycles"]
            worst["far_reads"] += figures["far_reads"]
    dut._log.info(f"grid of {len(chosen)} runs: slowest lock {worst['lock_cycles']} cycles, "
                  f"worst integrator error {worst['settle_ppm']:.2f} of its band, largest phase travel while "
                  f"locked {worst['travel_ui']:.2f} UI, locked at {LOCK_TRAVEL_UI:.0f} UI or more in "
                  f"{worst['far_cycles']} cycles and {worst['far_reads']} STATUS reads, {len(failures)} failures")
    assert not failures, "\n".join(failures)


def check_slew(checked):
    steps = code_steps(checked.code)
    if np.any(np.abs(steps) > 1):
        raise BenchCheckError("code moved more than one step in a cycle")


def grid_cases(ratios, fractions=GRID_FRACTIONS, phases=GRID_PHASES):
    return [(ratio, fraction, float(phase)) for ratio in ratios for fraction in fractions
            for phase in phases]


def ci_grid_cases():
    """Both range edges and 0 ppm, one channel each, with the channels and
    phases rotated between the builds."""
    fractions = (0.9, 0.0, -0.9) if BUILD == "large" else (-0.9, 0.9, 0.0)
    phases = [GRID_PHASES[index] for index in ((1, 4, 7) if BUILD == "large" else (2, 5, 0))]
    return [(ratio, fraction, float(phase))
            for ratio, fraction, phase in zip(gen_channels.POST_CURSORS, fractions, phases)]


def model_run(build, ratio, noise_rms, jitter, cycles, writes=(), phase_ui=0.0):
    """Closed loop of the lane model and the channel, as the bench closes it.

    The channel's symbols and noise come from fixed seeds, so a run with
    jitter and one without carry the same symbols and noise samples. Returns
    the detector input word of every cycle, the lock flag and the sample
    instants."""
    case = gen_channels.load_case(ratio)
    sizes = fe.BUILDS[build]
    config = ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"],
                           noise_rms=noise_rms, initial_phase_ui=phase_ui, seed=study.NOISE_SEED,
                           **(JITTER if jitter else {}))
    channel = Channel(config, sizes["syms"], sizes["sub_adcs"],
                      source=study.SymbolSource(study.SYMBOL_SEED))
    setup = study.setup_writes(case["builds"][build], loop_enable=False)
    setup += list(writes) + [study.apb_write(fe.ADDR_ENABLE, 1)]
    model = RxdspModel(build)
    detector_in = np.zeros((cycles, sizes["syms"]), dtype=np.int16)
    locked = np.zeros(cycles, dtype=bool)
    times = np.zeros((cycles, sizes["syms"]))
    unwrapped = np.zeros(cycles, dtype=np.int64)
    code = 0
    for cycle in range(cycles):
        rst_n = cycle >= study.RESET_CYCLES
        if not rst_n:
            channel.reset_code()
        word = channel.word(code if rst_n else 0)
        times[cycle] = channel.last_times
        index = cycle - study.RESET_CYCLES - 3
        out = model.step(rst_n, word, setup[index] if 0 <= index < len(setup) else None)
        code = out["code"]
        detector_in[cycle] = out["det_in"]
        locked[cycle] = phase_locked(out)
        unwrapped[cycle] = channel.unwrapped
    return {"channel": channel, "det_in": detector_in, "locked": locked, "times": times,
            "unwrapped": unwrapped, "setting": case["builds"][build], "width": sizes["syms"]}


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def cdr_acquire_grid(dut):
    """The acquisition grid's CI subset: +-0.9 of the slew limit and 0 ppm on
    every channel, two initial phases each."""
    await acquisition_grid(dut, ci_grid_cases())


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def cdr_acquire_grid_post03_long(dut):
    await acquisition_grid(dut, grid_cases([0.3]))


# run 24 of the 0.5 grid (0 ppm from -0.5 UI) and run 18 of the 0.7 grid
# (-0.3 of the slew limit from -0.25 UI) are tests of their own
GRID_RUNS = range(len(GRID_FRACTIONS) * len(GRID_PHASES))


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def cdr_acquire_grid_post05_long(dut):
    await acquisition_grid(dut, grid_cases([0.5]), runs=set(GRID_RUNS) - {24})


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def cdr_acquire_grid_post05_run24_long(dut):
    await acquisition_grid(dut, grid_cases([0.5]), runs={24})


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def cdr_acquire_grid_post07_long(dut):
    await acquisition_grid(dut, grid_cases([0.7]), runs=set(GRID_RUNS) - {18})


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def cdr_acquire_grid_post07_run18_long(dut):
    await acquisition_grid(dut, grid_cases([0.7]), runs={18})


# figures of the beyond-limit runs by cycle count. When run.py runs the lock
# and valid checks in one simulator process, the second reads the first's
# runs instead of simulating the same cases again.
BEYOND_RUNS = {}


async def beyond_limit_runs(dut, cycles):
    if cycles in BEYOND_RUNS:
        return BEYOND_RUNS[cycles]
    runs = []
    bench = None
    cases = [(+BEYOND_FRACTION * slew_limit_ppm(), 0.0), (-BEYOND_FRACTION * slew_limit_ppm(), 0.25),
             (+TARGET2_PPM, -0.25), (-TARGET2_PPM, 0.4)]
    for index, (ppm, phase) in enumerate(cases):
        bench, start = await start_loop(dut, bench, 0.5, ppm, phase, seed=500 + index,
                                        max_cycles=cycles + 600, enable=ENABLE_ALL)
        checked = Checked(bench)
        await run_polled(bench, checked, cycles)
        run = checked.arrays()
        after = run["cycle"] >= start
        check_slew(checked)
        runs.append({"ppm": ppm,
                     "model_locks": int(np.sum(run["locked"][after])),
                     "rtl_locks": sum(1 for _, locked in checked.rtl_lock_reads if locked),
                     "reads": len(checked.rtl_lock_reads),
                     "valid": int(np.sum(run["valid"] != 0)),
                     "slipped": int(np.sum(np.diff(run["slip"][after]) != 0)),
                     "mismatches": checked.mismatches[:3]})
    BEYOND_RUNS[cycles] = runs
    return runs


async def beyond_limit(dut, cycles, check):
    """Past the slew limit, with codeword hunting and the output enabled:
    check "lock" asks that phase lock never reads 1, check "valid" that
    payload_valid_o never rises. Both figures are logged in either case."""
    failures = []
    for run in await beyond_limit_runs(dut, cycles):
        ppm = run["ppm"]
        dut._log.info(f"{ppm:+.2f} ppm over {cycles} cycles: phase lock in {run['model_locks']} cycles "
                      f"(model), {run['rtl_locks']} of {run['reads']} STATUS reads, valid in "
                      f"{run['valid']} cycles, {run['slipped']} slips")
        bench_check(model_differences(run["mismatches"]) + ([] if run["reads"] else ["no STATUS read was made"]),
                    f"{ppm:+.2f} ppm")
        if check == "lock" and (run["model_locks"] or run["rtl_locks"]):
            failures.append(f"{ppm:+.2f} ppm: phase lock read 1 ({run['rtl_locks']} reads, "
                            f"{run['model_locks']} cycles)")
        if check == "valid" and run["valid"]:
            failures.append(f"{ppm:+.2f} ppm: payload_valid_o high in {run['valid']} cycles")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def cdr_beyond_limit(dut):
    """CI form over BEYOND_CYCLES cycles per case."""
    await beyond_limit(dut, BEYOND_CYCLES, "lock")


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def cdr_beyond_limit_valid(dut):
    await beyond_limit(dut, BEYOND_CYCLES, "valid")


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def cdr_beyond_limit_long(dut):
    await beyond_limit(dut, BEYOND_CYCLES_LONG, "lock")


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def cdr_beyond_limit_valid_long(dut):
    await beyond_limit(dut, BEYOND_CYCLES_LONG, "valid")

WRAP_POINT = 63.5
WRAP_MIN_CROSSINGS = 4


def phase_for_code(ratio, code, noise_rms=NOISE_RMS):
    """Initial phase in UI that puts the model's lock point at the given code.

    The model settles from phase 0 at 0 ppm; its mean unwrapped code over
    the last 1,000 cycles is the lock point, which a phase shift moves."""
    run = model_run(BUILD, ratio, noise_rms, False, LOCK_DEADLINE)
    settled = float(np.mean(run["unwrapped"][-1000:]))
    phase = (settled - code) / PHASES
    return float((phase + 0.5) % 1.0 - 0.5), settled


def crossings(codes):
    codes = np.asarray(codes)
    up = int(np.sum((codes[:-1] == PHASES - 1) & (codes[1:] == 0)))
    down = int(np.sum((codes[:-1] == 0) & (codes[1:] == PHASES - 1)))
    return up, down


async def hold_cases(dut, cases, cycles, seed):
    """cases: (ratio, ppm, phase, channel arguments). Each run must reach
    phase lock within the deadline and then hold it, slip-free, to the end.
    Returns the per-run arrays for further checks."""
    failures = []
    runs = []
    bench = None
    for index, (ratio, ppm, phase, extra) in enumerate(cases):
        bench, start = await start_loop(dut, bench, ratio, ppm, phase, seed=seed + index,
                                        max_cycles=cycles + 600, **extra)
        checked = Checked(bench)
        await run_polled(bench, checked, cycles)
        check_slew(checked)
        figures = acquisition_figures(checked, start, ppm)
        cover_turns_after_lock(checked.arrays(), start)
        dut._log.info(f"channel {ratio} {ppm:+.2f} ppm from {phase:+.4f} UI {extra}: lock after "
                      f"{figures['lock_cycles']} cycles, drops {figures['drops']}, slips {figures['slips']}, "
                      f"integrator {figures.get('integ_ppm', float('nan')):+.2f} ppm, {travel_text(figures)}")
        failures.extend(acquisition_failures(figures, ratio, ppm, phase))
        runs.append(checked.arrays())
    return failures, runs


async def lock_at_wrap(dut, ratios):
    """0 ppm with the lock point at code 63.5, so that the locked code
    dithers across the wrap: phase lock must hold."""
    cases = []
    for ratio in ratios:
        phase, settled = phase_for_code(ratio, WRAP_POINT)
        dut._log.info(f"channel {ratio}: model lock point {settled:.2f} from phase 0, start at {phase:+.4f} UI")
        cases.append((ratio, 0.0, phase, {}))
    failures, runs = await hold_cases(dut, cases, LOCK_DEADLINE + HOLD_CYCLES, seed=600)
    for (ratio, _, _, _), run in zip(cases, runs):
        up, down = crossings(run["code"][-HOLD_CYCLES:])
        dut._log.info(f"channel {ratio}: code crossed 63 to 0 {up} times and 0 to 63 {down} times "
                      f"in the last {HOLD_CYCLES} cycles")
        if min(up, down) < WRAP_MIN_CROSSINGS:
            failures.append(f"channel {ratio}: the code did not dither across the wrap ({up} up, {down} down)")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def cdr_lock_at_wrap(dut):
    """CI form on one channel, the 0.3 channel in the large build and the
    0.7 channel in the small build."""
    await lock_at_wrap(dut, [0.3] if BUILD == "large" else [0.7])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def cdr_lock_at_wrap_long(dut):
    await lock_at_wrap(dut, gen_channels.POST_CURSORS)


async def jitter_lock(dut, ratios):
    """Target 3 jitter: phase lock within the deadline, then held with no
    slip."""
    phases = {0.3: -0.3, 0.5: 0.1, 0.7: 0.45}
    cases = [(ratio, 0.0, phases[ratio], JITTER) for ratio in ratios]
    failures, _ = await hold_cases(dut, cases, LOCK_DEADLINE + HOLD_CYCLES, seed=700)
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def cdr_jitter_lock(dut):
    """CI form on the 0.7 channel, where the jitter costs most."""
    await jitter_lock(dut, [0.7])


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def cdr_jitter_lock_long(dut):
    await jitter_lock(dut, gen_channels.POST_CURSORS)


# lock decisions at chosen window ends

UNLOCK_RATIO = 0.5
UNLOCK_PHASE = 0.1
UNLOCK_SEED = 800
UNLOCK_STEP_CYCLES = 2000
UNLOCK_FOLLOW_WINDOWS = 5
RESET_WINDOW_LOG2 = 8
RESET_UNLOCK_WINDOWS = 2
RESET_LOCK_WINDOWS = RESET_CONFIG.lock_windows
RESET_THRESHOLD = RESET_CONFIG.lock_threshold
UNLOCK_RUNS = ((0, 2), (1, 2), (0, 3))
FIRST_WINDOW_LOG2 = 4
FIRST_WINDOW_ATTEMPTS = 300
FIRST_WINDOW_CASES = (("pass", -0.5), ("fail", +0.5))
ACQ_WINDOW_LOG2 = 0x7
ACQ_ROT_LOG2 = 0x7 << 16
ROT_CFG_FAST = 0x1FFF


def rot_dead_field(smallest):
    """ROT_MANT and ROT_EXP of CDR_ROT_CFG for the smallest dead zone of the
    form m 2^e (m below 256, e below 32) that is at least the given value."""
    exponent = max(0, (smallest - 1).bit_length() - 8)
    mantissa = -(-smallest // (1 << exponent))
    if mantissa > 0xFF:
        exponent += 1
        mantissa = -(-smallest // (1 << exponent))
    assert exponent < 32, f"no dead zone reaches {smallest}"
    return exponent << 24 | mantissa << 16
THRESHOLD_MAX = 0xFF
SAT_MAX_RESET = 8
DP_RESET_HOLD = 4


class LoggedCdr(CdrModel):
    """The clock-recovery model, keeping per cycle whether the data path is
    out of reset and, at every lock window end, the balance B1, its limit
    T W, the phase decision and the flag after it."""

    def __init__(self, build):
        super().__init__(build)
        self.steps = 0
        self.released = []
        self.ends = []

    def step(self, dec, err, error, spacing, cfg, rst_n=True, dp_rst_n=True, eye_sample=None, table=None):
        self.steps += 1
        self.released.append(bool(rst_n and dp_rst_n))
        return super().step(dec, err, error, spacing, cfg, rst_n, dp_rst_n, eye_sample, table)

    def _lock(self, cfg, step, sat, *flags):
        window = 1 << cfg.lock_window_log2
        end = not cfg.restart and self.lock_count >= window - 1
        balance = self.balance + self.pd_sum
        super()._lock(cfg, step, sat, *flags)
        if end:
            self.ends.append({"step": self.steps - 1, "balance": balance,
                              "limit": cfg.lock_threshold * window, "passed": self.phase_fail == 0,
                              "fails": self.phase_fail, "locked": self.phase_lock})


class LockTrace(Checked):
    """Checked with the lock window ends of the model and the cycle of every
    STATUS read, so that reads can be placed on chosen cycles."""

    def __init__(self, bench):
        super().__init__(bench)
        self.model.cdr = LoggedCdr(BUILD)
        self.last_adc = None

    def take(self):
        if self.bench.records:
            self.last_adc = self.bench.records[-1]["adc"]
        super().take()

    def window_ends(self, first_cycle):
        ends = [dict(end, cycle=self.cycle[end["step"]]) for end in self.model.cdr.ends]
        return [end for end in ends if end["cycle"] >= first_cycle]

    def next_window_end(self, window):
        """Cycle of the next lock window end, if the loop keeps running."""
        return self.cycle[-1] + window - self.model.cdr.lock_count

    def release_after(self, cycle):
        """First cycle after the given one with the data path out of reset."""
        first = self.cycle[0]
        for index in range(cycle + 1 - first, len(self.cycle)):
            if self.model.cdr.released[index] and not self.model.cdr.released[index - 1]:
                return self.cycle[index]
        return None

    def model_lock(self, cycle):
        return self.locked[cycle - self.cycle[0]]

    def read_lock(self, cycle):
        """Phase-lock bit of the RTL's STATUS read in the given cycle, None
        if no read was made in it."""
        return next((locked for seen, locked in self.rtl_lock_reads if seen == cycle), None)


async def poll_until(bench, last):
    """STATUS reads back to back, every access phase at or before cycle last."""
    while bench.cycle + 2 <= last:
        await bench.read(fe.ADDR_STATUS)


async def read_at(bench, addr, cycle):
    """Read with its access phase in the given cycle. The master puts the
    setup phase in the cycle after the call and the access in the next."""
    wait = cycle - 2 - bench.cycle
    if wait < 0:
        raise BenchCheckError(f"a read of {addr:#05x} for cycle {cycle} cannot be placed from cycle {bench.cycle}")
    await bench.cycles(wait)
    return await bench.read(addr)


async def read_lock_at(bench, cycle):
    await read_at(bench, fe.ADDR_STATUS, cycle)


def lock_cfg(window_log2, threshold, lock_windows, unlock_windows, sat_max=SAT_MAX_RESET):
    return sat_max << 24 | unlock_windows << 20 | lock_windows << 16 | threshold << 8 | window_log2


async def unlock_run(dut, bench, parity, unlock_windows):
    """Phase lock at 0 ppm, then THRESHOLD 0, from which every lock window
    fails. STATUS is read back to back, and around every lock window end e
    after the write the reads are placed on cycles e - 1 + parity and
    e + 1 + parity."""
    window = 1 << RESET_WINDOW_LOG2
    budget = UNLOCK_STEP_CYCLES + (UNLOCK_FOLLOW_WINDOWS + 2) * window + 600
    bench, start = await start_loop(dut, bench, UNLOCK_RATIO, 0.0, UNLOCK_PHASE, seed=UNLOCK_SEED,
                                    max_cycles=budget)
    trace = LockTrace(bench)
    if unlock_windows != RESET_UNLOCK_WINDOWS:
        await bench.write(fe.ADDR_CDR_LOCK_CFG, lock_cfg(RESET_WINDOW_LOG2, RESET_THRESHOLD, RESET_LOCK_WINDOWS,
                                                         unlock_windows))
    step_cycle = start + UNLOCK_STEP_CYCLES
    await poll_until(bench, step_cycle - 6)
    trace.take()
    await write_at_edge(bench, fe.ADDR_CDR_LOCK_CFG,
                        lock_cfg(RESET_WINDOW_LOG2, 0, RESET_LOCK_WINDOWS, unlock_windows), step_cycle)
    last = step_cycle + UNLOCK_FOLLOW_WINDOWS * window
    while True:
        trace.take()
        edge = trace.next_window_end(window)
        if edge + 1 + parity > last:
            break
        await poll_until(bench, edge - 3 + parity)
        await read_lock_at(bench, edge - 1 + parity)
        await read_lock_at(bench, edge + 1 + parity)
    await poll_until(bench, last)
    trace.take()
    return bench, trace, step_cycle


def unlock_failures(trace, step_cycle, parity, unlock_windows):
    """Checks of one run; returns the failures and the model's clearing
    window end."""
    where = f"UNLOCK_WINDOWS {unlock_windows}, reads at e{parity - 1:+d} and e{parity + 1:+d}"
    bench_check(model_differences(trace.mismatches[:5]), where)
    failures = []
    if not trace.model_lock(step_cycle):
        failures.append(f"{where}: the model had no phase lock when THRESHOLD 0 took effect")
        return failures, None
    ends = trace.window_ends(step_cycle)
    clear = next((index for index, end in enumerate(ends) if not end["locked"]), None)
    if clear is None:
        failures.append(f"{where}: the model kept phase lock through {len(ends)} windows after THRESHOLD 0")
        return failures, None
    edge = ends[clear]["cycle"]
    failing = [end for end in ends[:clear + 1] if not end["passed"]]
    counted = ends[clear - unlock_windows + 1:clear + 1] if clear + 1 >= unlock_windows else []
    if (len(counted) != unlock_windows or any(end["passed"] for end in counted)
            or counted[-1]["fails"] != unlock_windows):
        failures.append(f"{where}: the model cleared phase lock in cycle {edge + 1} without "
                        f"{unlock_windows} consecutive failing windows")
    if not any(end["locked"] for end in failing):
        failures.append(f"{where}: no failing window kept phase lock, so the run does not count windows")
    before = trace.read_lock(edge - 1 + parity)
    after = trace.read_lock(edge + 1 + parity)
    if before is None or after is None:
        raise BenchCheckError(f"{where}: the reads meant for cycles {edge - 1 + parity} and {edge + 1 + parity} "
                              f"landed elsewhere")
    if (before, after) != (trace.model_lock(edge - 1 + parity), trace.model_lock(edge + 1 + parity)) \
            or (before, after) != (True, False):
        failures.append(f"{where}: STATUS.CDR_LOCK read {int(before)} in cycle {edge - 1 + parity} and "
                        f"{int(after)} in cycle {edge + 1 + parity}, the model clears it from cycle {edge + 1}")
    return failures, ends[clear]


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def cdr_unlock_after_failing_windows(dut):
    """Phase lock at 0 ppm, then THRESHOLD 0: the lock windows fail on the
    balance and the steady-integrator tests, and phase lock must clear at
    the end of the UNLOCK_WINDOWS-th consecutive failing window, exactly in
    the model's cycle. A frequency step past the slew limit would clear it
    at the first window end that sees the rotation flag instead, before the
    windows are counted out, and the flag stays clear at 0 ppm. The run is made twice at the reset UNLOCK_WINDOWS of 2 with the
    same stimulus and the reads shifted by one cycle, so that between them
    the flag is read in the clearing window end e, where it is still set, in
    e + 1, the first cycle without it, and in the cycles either side. A
    third run sets UNLOCK_WINDOWS to 3."""
    failures = []
    bench = None
    clears = {}
    for parity, unlock_windows in UNLOCK_RUNS:
        bench, trace, step_cycle = await unlock_run(dut, bench, parity, unlock_windows)
        found, clear = unlock_failures(trace, step_cycle, parity, unlock_windows)
        failures.extend(found)
        ends = [(end["cycle"] - step_cycle, end["passed"], end["fails"], end["locked"])
                for end in trace.window_ends(step_cycle)]
        dut._log.info(f"UNLOCK_WINDOWS {unlock_windows}, reads at e{parity - 1:+d}, e{parity + 1:+d}: window ends "
                      f"after THRESHOLD 0 (cycle, pass, fail count, lock) {ends}, "
                      f"{len(trace.rtl_lock_reads)} STATUS reads compared")
        if clear is not None:
            clears.setdefault(unlock_windows, []).append(clear["cycle"] - step_cycle)
    if len(set(clears.get(RESET_UNLOCK_WINDOWS, []))) > 1:
        failures.append(f"the two runs at UNLOCK_WINDOWS {RESET_UNLOCK_WINDOWS} cleared phase lock "
                        f"{clears[RESET_UNLOCK_WINDOWS]} cycles after THRESHOLD 0, not in the same cycle")
    assert not failures, "\n".join(failures)


def boundary_threshold(trace, edge, window, side):
    """THRESHOLD that puts the balance B1 of the lock window ending in cycle
    edge exactly on its limit, found from a copy of the model run on. Side
    "pass": B1 = -T W, so the window passes and fails with one count less.
    Side "fail": B1 = T W + 1, so it fails and passes with one count less.
    None when the balance allows neither or another test decides the window.
    The decision of cycle edge depends only on ADC words up to cycle edge - 6,
    so the words that the copy is given after the record do not matter."""
    model = copy.deepcopy(trace.model)
    for _ in range(edge - 1 - trace.cycle[-1]):
        model.step(1, trace.last_adc, None)
    cdr = model.cdr
    if cdr.lock_count != window - 1:
        raise BenchCheckError(f"the model's lock window does not end in cycle {edge}")
    balance = cdr.balance + cdr.pd_sum
    if side == "pass":
        if balance > 0 or balance % window:
            return None
        threshold = -balance // window
    else:
        if balance < 1 or (balance - 1) % window:
            return None
        threshold = (balance - 1) // window
    if threshold > THRESHOLD_MAX:
        return None
    decided = []
    for offset in (0, -1):
        probe = copy.deepcopy(model)
        value = probe.cdr_regs.values[fe.ADDR_CDR_LOCK_CFG]
        probe.cdr_regs.values[fe.ADDR_CDR_LOCK_CFG] = value & ~0xFF00 | threshold << 8
        probe.cdr.balance += offset
        probe.step(1, trace.last_adc, None)
        decided.append(probe.cdr.ends[-1]["passed"])
    return threshold if decided == ([True, False] if side == "pass" else [False, True]) else None


async def dp_reset(bench, writes=()):
    """Data-path reset with the given register writes (address, value) made
    while it is held. Returns the cycle in which the releasing write ends."""
    await bench.write(fe.ADDR_CTRL, 1)
    for addr, value in writes:
        await bench.write(addr, value)
    # the reset is held past two cycles, because a two-cycle data-path
    # reset fires the bypass assertion of the timing correction
    await bench.cycles(DP_RESET_HOLD)
    await bench.write(fe.ADDR_CTRL, 0)
    return bench.cycle


async def first_window(bench, trace, side):
    """Data-path resets with the loop enabled until the first lock window
    after the release can be put on its balance limit, then that window.
    Returns (attempts, release cycle, window end, threshold) or None."""
    window = 1 << FIRST_WINDOW_LOG2
    for attempt in range(1, FIRST_WINDOW_ATTEMPTS + 1):
        written = await dp_reset(bench)
        await bench.cycles(4)
        trace.take()
        release = trace.release_after(written)
        if release is None:
            raise BenchCheckError(f"the data path was not released after the write in cycle {written}")
        edge = release + window - 1
        await poll_until(bench, edge - 6)
        await bench.cycles(edge - 6 - bench.cycle)
        trace.take()
        threshold = boundary_threshold(trace, edge, window, side)
        if threshold is None:
            continue
        await bench.write(fe.ADDR_CDR_LOCK_CFG, lock_cfg(FIRST_WINDOW_LOG2, threshold, 1, RESET_UNLOCK_WINDOWS))
        await read_lock_at(bench, edge - 1)
        await read_lock_at(bench, edge + 1)
        await poll_until(bench, edge + 2 * window)
        trace.take()
        return attempt, release, edge, threshold
    return None


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def cdr_first_window_balance(dut):
    """The loop is enabled while the data-path reset is held, so it runs in
    the first cycle after the release, and that first lock window's balance
    is put exactly on the limit by a THRESHOLD written before the window
    ends (one lock window sets phase lock). Phase lock cannot rise before
    the second rotation span after a clear has been decided, so the
    rotational detector is given half-windows of one cycle and spans of one
    product, which decide the second span five cycles after the release,
    and a dead zone above the largest product, which keeps the rotation
    flag clear. Two cases: B1 = -T W, which passes and sets phase lock, and
    B1 = T W + 1, which fails. STATUS is read back to back, with reads
    placed in the cycles before and after the window end, and every read is
    compared with the model."""
    window = 1 << FIRST_WINDOW_LOG2
    case, channel = load_channel(UNLOCK_RATIO, noise_rms=NOISE_RMS, initial_phase_ui=UNLOCK_PHASE, seed=810)
    bench = Bench(dut, channel=channel, max_cycles=len(FIRST_WINDOW_CASES) * FIRST_WINDOW_ATTEMPTS * 60 + 2000,
                  seed=810)
    await bench.reset()
    await bench.load_equalizer(case)
    trace = LockTrace(bench)
    await bench.write(fe.ADDR_CDR_LOCK_CFG, lock_cfg(FIRST_WINDOW_LOG2, RESET_THRESHOLD, 1, RESET_UNLOCK_WINDOWS))
    acquisition = await bench.read(ADDR_ACQ_CFG)
    await bench.write(ADDR_ACQ_CFG, acquisition & ~(ACQ_WINDOW_LOG2 | ACQ_ROT_LOG2))
    rotation = await bench.read(ADDR_ROT_CFG)
    await bench.write(ADDR_ROT_CFG, rotation & ROT_CFG_FAST | rot_dead_field(PRODUCT_MAX + 1))
    await bench.write(fe.ADDR_CTRL, 1)
    await bench.write(fe.ADDR_ENABLE, 1)
    failures = []
    for side, fraction in FIRST_WINDOW_CASES:
        channel.set_ppm(fraction * slew_limit_ppm())
        found = await first_window(bench, trace, side)
        if found is None:
            raise BenchCheckError(f"side {side}: no first window on its balance limit in {FIRST_WINDOW_ATTEMPTS} "
                                  f"data-path resets")
        attempts, release, edge, threshold = found
        end = next((end for end in trace.window_ends(release) if end["cycle"] == edge), None)
        before, after = trace.read_lock(edge - 1), trace.read_lock(edge + 1)
        dut._log.info(f"side {side}: {attempts} data-path resets, release in cycle {release}, window end {edge}, "
                      f"T {threshold}, model B1 {end and end['balance']} limit {end and end['limit']} "
                      f"pass {end and end['passed']}, STATUS.CDR_LOCK read {before} in cycle {edge - 1} and "
                      f"{after} in cycle {edge + 1}")
        bench_check(model_differences(trace.mismatches[:5]), f"side {side}")
        if end is None:
            raise BenchCheckError(f"side {side}: the model has no lock window end in cycle {edge}")
        limit = threshold * window
        wanted = -limit if side == "pass" else limit + 1
        if end["balance"] != wanted or end["limit"] != limit or end["passed"] != (side == "pass"):
            raise BenchCheckError(f"side {side}: the model's first window has B1 {end['balance']}, limit "
                                  f"{end['limit']}, pass {end['passed']}; the stimulus was built for B1 {wanted}")
        if before is None or after is None:
            raise BenchCheckError(f"side {side}: the reads meant for cycles {edge - 1} and {edge + 1} landed "
                                  f"elsewhere")
        if (before, after) != (False, side == "pass"):
            failures.append(f"side {side}: STATUS.CDR_LOCK read {int(before)} in cycle {edge - 1} and {int(after)} "
                            f"in cycle {edge + 1}, the model gives 0 and {int(side == 'pass')}")
    bench_check(model_differences(trace.mismatches[:5]))
    assert not failures, "\n".join(failures)


# magnitude floor from a zero window sum, and a larger window while locked

FLOOR_RATIO = 0.5
FLOOR_PHASE = 0.1
FLOOR_SEED = 820
# (WINDOW_LOG2, first register read, first read in cycle r + offset)
FLOOR_START_CASES = ((0, ADDR_MAG_FLOOR, 1), (0, ADDR_MAG_SUM, 1), (0, ADDR_MAG_FLOOR, 2), (0, ADDR_MAG_SUM, 2),
                     (1, ADDR_MAG_FLOOR, 2), (1, ADDR_MAG_SUM, 2))
FLOOR_START_READS = 24
# mag is 0 in the first two cycles of the loop after a data-path reset
FLOOR_ZERO_CYCLES = 2
RAISED_WINDOW_LOG2 = 9
RAISE_AT = 100
RAISE_FOLLOW_WINDOWS = 14
MAG_NAMES = {ADDR_MAG_SUM: "MAG_SUM", ADDR_MAG_FLOOR: "MAG_FLOOR"}


def floor_after(total, floor, creep):
    """The floor after a window end outside settle, None while empty."""
    if total == 0:
        return None
    if floor is None:
        return total
    return min(total, floor + (floor >> creep))


def magnitude_pass(total, floor, last, earlier, margin, rise):
    held = [value for value in (last, earlier) if value is not None]
    smaller = min(held) if held else None
    return ((floor is None or total <= floor + (floor >> margin))
            and (smaller is None or total <= smaller + (smaller >> rise)))


async def floor_start(bench, trace, lock_value, case, latency):
    """Data-path reset with WINDOW_LOG2 written while it is held, then
    MAG_FLOOR and MAG_SUM read in turn, back to back, from cycle r + offset,
    r being the first cycle in which the loop runs. Returns r."""
    window_log2, first, offset = case
    written = await dp_reset(bench, [(fe.ADDR_CDR_LOCK_CFG, lock_value & ~0xF | window_log2)])
    release = written + latency
    order = (first, ADDR_MAG_SUM if first == ADDR_MAG_FLOOR else ADDR_MAG_FLOOR)
    for index in range(FLOOR_START_READS):
        await read_at(bench, order[index % 2], release + offset + 2 * index)
    trace.take()
    if trace.release_after(written) != release:
        raise BenchCheckError(f"the data path was released in cycle {trace.release_after(written)}, "
                              f"not {release} as after the first data-path reset")
    return release


def floor_start_failures(trace, release, case):
    """A read in cycle t shows the window that ended last before t. Windows
    that lie within the first FLOOR_ZERO_CYCLES cycles sum to 0, so they must
    read 0 in both registers, the floor being empty. Once a window sum is
    nonzero, every later window on the live line sums above 0 and the floor
    holds a value, so every later read is above 0."""
    window_log2, first, offset = case
    window = 1 << window_log2
    where = f"WINDOW_LOG2 {window_log2}, {MAG_NAMES[first]} first from r+{offset}"
    last_cycle = release + offset + 2 * FLOOR_START_READS
    reads = [(cycle - release, addr, value) for cycle, addr, value in trace.rtl_reads
             if addr in MAG_NAMES and release <= cycle < last_cycle]
    failures = []
    zero = [(at, addr) for at, addr, value in reads
            if (at - 1 - (window - 1)) // window * window + window - 1 < FLOOR_ZERO_CYCLES]
    if not any(addr == first for _, addr in zero):
        raise BenchCheckError(f"{where}: no {MAG_NAMES[first]} read shows a window within the first "
                              f"{FLOOR_ZERO_CYCLES} cycles")
    for at, addr, value in reads:
        if (at, addr) in zero and value:
            failures.append(f"{where}: {MAG_NAMES[addr]} read {value} in r+{at}, after windows that end by "
                            f"r+{FLOOR_ZERO_CYCLES - 1} and sum to 0")
    live = next((index for index, (_, addr, value) in enumerate(reads) if value), None)
    if live is None:
        failures.append(f"{where}: MAG_SUM and MAG_FLOOR read 0 in every read up to r+{reads[-1][0]}")
        return failures, reads
    empty = [(at, MAG_NAMES[addr]) for at, addr, value in reads[live:] if not value]
    if empty:
        failures.append(f"{where}: reads of 0 after a nonzero window sum (r+{reads[live][0]}): {empty[:6]}")
    if not any(addr == ADDR_MAG_FLOOR for _, addr, _ in reads[live:]):
        raise BenchCheckError(f"{where}: no MAG_FLOOR read after the first nonzero read")
    return failures, reads


async def window_reads(bench, end, window, after=None):
    """MAG_SUM, MAG_FLOOR and STATUS read in the first cycles after a lock
    window end, and STATUS again in the window's last cycles. after is
    (edge, value) of a CDR_LOCK_CFG write to make in the window, followed by
    a MAG_FLOOR read."""
    figures = {"end": end, "sum": await read_at(bench, ADDR_MAG_SUM, end + 1),
               "floor": await read_at(bench, ADDR_MAG_FLOOR, end + 3),
               "lock": bool(await read_at(bench, fe.ADDR_STATUS, end + 5) & STATUS_PHASE)}
    if after is not None:
        edge, value = after
        await write_at_edge(bench, fe.ADDR_CDR_LOCK_CFG, value, edge)
        figures["floor_written"] = await read_at(bench, ADDR_MAG_FLOOR, edge + 2)
    figures["lock_late"] = bool(await read_at(bench, fe.ADDR_STATUS, end + window - 2) & STATUS_PHASE)
    return figures


def raise_failures(before, after, mag_cfg, lock_windows):
    """Checks of the windows after the write of the larger WINDOW_LOG2 from
    the reads alone: the floor is kept through the write, each window end
    sets the floor as Lock detection gives, and phase lock is clear after
    every window end whose magnitude term fails, is set only at a window end
    after lock_windows passing terms, and holds or stays clear between ends."""
    margin, rise, creep = mag_cfg & 0x7, mag_cfg >> 4 & 0x7, mag_cfg >> 8 & 0x7
    failures = []
    kept = before[-1]
    if not kept["lock"] or not kept["lock_late"]:
        failures.append(f"phase lock read {int(kept['lock'])} and {int(kept['lock_late'])} in the window of "
                        f"the write, not set")
    if kept["floor_written"] != kept["floor"] or not kept["floor"]:
        failures.append(f"MAG_FLOOR read {kept['floor_written']} after the write and {kept['floor']} before it, "
                        f"where the write does not change the floor")
    windows = before + after
    passes = [True] * len(before)
    for index in range(len(before), len(windows)):
        now, last, earlier = windows[index], windows[index - 1], windows[index - 2]
        floor = last["floor"] or None
        wanted = floor_after(now["sum"], floor, creep) or 0
        passed = magnitude_pass(now["sum"], floor, last["sum"], earlier["sum"], margin, rise)
        passes.append(passed)
        now["pass"] = passed
        where = f"window end {index - len(before) + 1} after the write (cycle {now['end']})"
        if now["floor"] != wanted:
            failures.append(f"{where}: MAG_FLOOR read {now['floor']}, where MAG_SUM {now['sum']} and the "
                            f"floor {last['floor']} before it give {wanted}")
        if not passed and (now["lock"] or now["lock_late"]):
            failures.append(f"{where}: phase lock read set after a failing magnitude term (sum {now['sum']}, "
                            f"floor {last['floor']}, sums before {last['sum']} and {earlier['sum']})")
        if now["lock"] and not last["lock_late"] and not all(passes[-lock_windows:]):
            failures.append(f"{where}: phase lock set without {lock_windows} passing magnitude terms")
        if now["lock_late"] and not now["lock"]:
            failures.append(f"{where}: phase lock set between window ends")
    if not any(window["lock"] for window in after):
        failures.append(f"phase lock not set again in the {len(after)} windows of {1 << RAISED_WINDOW_LOG2} cycles "
                        f"after the write")
    return failures


async def floor_raise(bench, trace, lock_value):
    """Data-path reset at the reset WINDOW_LOG2, phase lock, two windows read,
    then WINDOW_LOG2 9 written RAISE_AT cycles into the next window and the
    windows after it read until phase lock has been read set at two window
    ends in a row. Returns the windows before and after the write."""
    window = 1 << (lock_value & 0xF)
    raised = 1 << RAISED_WINDOW_LOG2
    await dp_reset(bench, [(fe.ADDR_CDR_LOCK_CFG, lock_value)])
    if not await wait_status(bench, STATUS_PHASE, STATUS_PHASE, LOCK_DEADLINE):
        return [], []
    trace.take()
    end = trace.next_window_end(window)
    before = [await window_reads(bench, end, window)]
    end += window
    before.append(await window_reads(bench, end, raised,
                                     (end + RAISE_AT, lock_value & ~0xF | RAISED_WINDOW_LOG2)))
    after = []
    while len(after) < RAISE_FOLLOW_WINDOWS and not (len(after) > 1 and after[-1]["lock"] and after[-2]["lock"]):
        end += raised
        after.append(await window_reads(bench, end, raised))
    trace.take()
    model_ends = [item["cycle"] for item in trace.window_ends(before[0]["end"])]
    wanted = [item["end"] for item in before + after]
    if model_ends[:len(wanted)] != wanted:
        raise BenchCheckError(f"the model's lock window ends {model_ends[:len(wanted)]} are not those of "
                              f"the reads {wanted}")
    return before, after


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def cdr_mag_floor(dut):
    """Manual mode on the 0.5 channel at 0 ppm. First, WINDOW_LOG2 0 and 1
    are written while the data-path reset is held, and MAG_FLOOR and
    MAG_SUM are read in turn from the first cycles of the loop: the windows
    of the first two cycles sum to 0 and must leave the floor empty (read 0),
    and once the sums are nonzero the floor must hold a nonzero value. The
    read order and start are varied so that each register is read in each
    of those windows. Then the reset WINDOW_LOG2 of 8 is written under a
    data-path reset, the lane locks, and WINDOW_LOG2 9 is written in a
    window. The floor must be kept through the write, and at every window
    end after it the floor, the magnitude term and the clearing of phase
    lock are checked against Lock detection from the MAG_SUM, MAG_FLOOR and
    STATUS reads alone. Phase lock must be set again once the floor has
    crept up. Every read is compared with the model."""
    case, channel = load_channel(FLOOR_RATIO, noise_rms=NOISE_RMS, initial_phase_ui=FLOOR_PHASE, seed=FLOOR_SEED)
    bench = Bench(dut, channel=channel, max_cycles=30000, seed=FLOOR_SEED)
    await bench.reset()
    await bench.load_equalizer(case)
    trace = LockTrace(bench)
    lock_value = await bench.read(fe.ADDR_CDR_LOCK_CFG)
    mag_cfg = await bench.read(ADDR_MAG_CFG)
    await bench.write(fe.ADDR_ENABLE, fe.ENABLE_CDR)
    written = await dp_reset(bench)
    await bench.cycles(4)
    trace.take()
    latency = trace.release_after(written) - written

    failures = []
    for start_case in FLOOR_START_CASES:
        release = await floor_start(bench, trace, lock_value, start_case, latency)
        found, reads = floor_start_failures(trace, release, start_case)
        failures.extend(found)
        dut._log.info(f"WINDOW_LOG2 {start_case[0]}: reads (r+, register, value) "
                      f"{[(at, MAG_NAMES[addr], value) for at, addr, value in reads[:10]]}")

    before, after = await floor_raise(bench, trace, lock_value)
    bench_check(model_differences(trace.mismatches[:5]))
    if not before:
        failures.append(f"no phase lock within {LOCK_DEADLINE} cycles at WINDOW_LOG2 {lock_value & 0xF}")
    else:
        failures.extend(raise_failures(before, after, mag_cfg, lock_value >> 16 & 0xF))
        written = before[-1]["end"] + RAISE_AT
        ends = [(item["end"] - written, item["sum"], item["floor"], item.get("pass"), int(item["lock"]),
                 int(item["lock_late"])) for item in before + after]
        dut._log.info(f"WINDOW_LOG2 {RAISED_WINDOW_LOG2} written in cycle {written}, floor {before[-1]['floor']} "
                      f"before and {before[-1]['floor_written']} after it; window ends (cycles after the write, "
                      f"MAG_SUM, MAG_FLOOR, magnitude pass, lock after the end, late) {ends}")
    assert not failures, "\n".join(failures)


# eye-lock rules and the integrator clamp

EYE_RATIO = 0.5
EYE_SEED = 850
EYE_DEADLINE = 5000
EYE_CFG_NONE = 0
STATUS_PHASE = 1 << 1
STATUS_EYE = 1 << 6


async def wait_status(bench, mask, want, cycles):
    """STATUS read back to back until (STATUS & mask) == want or the cycles
    run out; returns whether it was seen."""
    end = bench.cycle + cycles
    while bench.cycle < end:
        if await bench.read(fe.ADDR_STATUS) & mask == want:
            return True
    return False


def status_reads(bench, first, last):
    """(record index, STATUS) of every STATUS read in records first..last-1."""
    reads = []
    for index in range(first, min(last, len(bench.records))):
        apb = bench.records[index].get("apb")
        if apb and apb["penable"] and apb["pready"] and not apb["pwrite"] and apb["paddr"] == fe.ADDR_STATUS:
            reads.append((index, apb["prdata"]))
    return reads


@cocotb.test(timeout_time=300, timeout_unit="ms")
async def cdr_eye_lock_rules(dut):
    """Manual mode with EYE_ARM on the 0.5 channel at 0 ppm. Once eye lock is
    set it is cleared in turn by clearing EYE_ARM (at once), by failing eye
    windows while phase lock holds (CDR_EYE_CFG 0, so every slicer error
    counts), and together with phase lock when the balance threshold is 0.
    STATUS is read back to back and every cycle is compared with the model."""
    armed = fe.ENABLE_CDR | fe.ENABLE_EYE_ARM
    bench, start = await start_loop(dut, None, EYE_RATIO, 0.0, UNLOCK_PHASE, seed=EYE_SEED,
                                    max_cycles=4 * EYE_DEADLINE, enable=armed)
    both = STATUS_PHASE | STATUS_EYE
    failures = []
    steps = []

    async def step(name, addr, data, mask, want, strb=0xF):
        await bench.write(addr, data, strb=strb)
        written = len(bench.records)
        seen = await wait_status(bench, mask, want, EYE_DEADLINE)
        steps.append((name, written, len(bench.records)))
        if not seen:
            failures.append(f"{name}: STATUS never showed {want:#x} under mask {mask:#x}")
        return seen

    if not await wait_status(bench, both, both, EYE_DEADLINE):
        failures.append("phase and eye lock not both set after EYE_ARM")
    eye_cfg = await bench.read(ADDR_EYE_CFG)
    lock_cfg_value = await bench.read(fe.ADDR_CDR_LOCK_CFG)
    await step("EYE_ARM cleared", fe.ADDR_ENABLE, fe.ENABLE_CDR, both, STATUS_PHASE)
    await step("EYE_ARM set again", fe.ADDR_ENABLE, armed, both, both)
    await step("eye windows failing", ADDR_EYE_CFG, EYE_CFG_NONE, both, STATUS_PHASE)
    await step("eye limit restored", ADDR_EYE_CFG, eye_cfg, both, both)
    await step("balance threshold 0", fe.ADDR_CDR_LOCK_CFG, 0, both, 0, strb=0x2)
    await bench.write(fe.ADDR_CDR_LOCK_CFG, lock_cfg_value)
    await poll_status(bench, 200)

    bench_check(model_check(bench, limit=8, detector=False))
    eye = [bool(out["cdr"]["eye_lock"]) for out in bench.model_out]
    phase = [bool(out["cdr"]["phase_lock"]) for out in bench.model_out]
    for name, written, seen in steps:
        reads = status_reads(bench, written, seen + 1)
        dut._log.info(f"{name}: write in record {written}, STATUS {[hex(v & both) for _, v in reads[-3:]]} "
                      f"up to record {seen}")
    # EYE_ARM reads 0 from the cycle after the access, and eye lock is 0 after that cycle
    name, written, seen = steps[0]
    access = access_cycle(bench, fe.ADDR_ENABLE, fe.ENABLE_CDR)
    cleared = next((i for i in range(access, len(eye)) if not eye[i]), None)
    if cleared != access + 2 or not phase[access + 2]:
        failures.append(f"{name}: eye lock cleared in record {cleared}, the ENABLE access in record {access}")
    # failing eye windows clear eye lock only, the zero threshold clears both in one cycle
    name, written, seen = steps[2]
    if any(value & STATUS_PHASE == 0 for _, value in status_reads(bench, written, seen + 1)):
        failures.append(f"{name}: phase lock read 0 while only the eye windows failed")
    name, written, seen = steps[4]
    lost_phase = next((i for i in range(written, len(phase)) if not phase[i]), None)
    lost_eye = next((i for i in range(written, len(eye)) if not eye[i]), None)
    if lost_phase is None or lost_phase != lost_eye:
        failures.append(f"{name}: phase lock cleared in record {lost_phase}, eye lock in {lost_eye}")
    if any(value & both == STATUS_EYE for _, value in status_reads(bench, 0, len(bench.records))):
        failures.append("a STATUS read showed eye lock without phase lock")
    assert not failures, "\n".join(failures)



# channel and noise rms near the 1e-3 symbol error rate of target 3
JITTER_EYE_CASES = ((0.5, 2.5), (0.3, 4.3))
JITTER_EYE_CASES_POST07 = ((0.7, 1.22),)
JITTER_EYE_SEED = 860
JITTER_EYE_HOLD = 3000
EYE_COUNT_READS = 4


async def eye_lock_jitter(dut, cases, seed):
    """Manual mode with EYE_ARM under the target 3 jitter. In each case
    phase and eye lock must both be set within the eye deadline and then read
    set in every STATUS read of the hold, with every cycle compared with the
    model. CDR_EYE_COUNT is read after the hold and logged as a share of the
    window's symbols against EYE_LIMIT."""
    armed = fe.ENABLE_CDR | fe.ENABLE_EYE_ARM
    both = STATUS_PHASE | STATUS_EYE
    failures = []
    bench = None
    for index, (ratio, noise_rms) in enumerate(cases):
        name = f"channel {ratio} at {noise_rms} LSB rms"
        bench, start = await start_loop(dut, bench, ratio, 0.0, UNLOCK_PHASE, seed=seed + index,
                                        max_cycles=EYE_DEADLINE + JITTER_EYE_HOLD + 2600, enable=armed,
                                        noise_rms=noise_rms, **JITTER)
        if not await wait_status(bench, both, both, EYE_DEADLINE):
            failures.append(f"{name}: phase and eye lock not both set within {EYE_DEADLINE} cycles")
        locked_at = len(bench.records)
        await poll_status(bench, JITTER_EYE_HOLD)
        held_until = len(bench.records)
        eye_cfg = await bench.read(ADDR_EYE_CFG)
        counts = []
        for _ in range(EYE_COUNT_READS):
            counts.append(await bench.read(ADDR_EYE_COUNT))
            await bench.cycles(1 << 8)

        bench_check(model_check(bench, limit=8, detector=False), name)
        reads = status_reads(bench, locked_at, held_until)
        dropped = [index for index, value in reads if value & both != both]
        shares = [count * 1024 / (SYMS << 8) for count in counts]
        travel = bench_lock_travel(bench, start)
        dut._log.info(f"{name}: hold from record {locked_at}, {len(reads)} STATUS reads in the hold of "
                      f"{JITTER_EYE_HOLD} cycles, {len(dropped)} without both flags; EYE_COUNT shares "
                      f"{[round(share, 1) for share in shares]} per 1024 against EYE_LIMIT {eye_cfg >> 8 & 0xFF}; "
                      f"{travel_text(travel)}")
        failures.extend(travel_failures(travel, name))
        if not reads:
            raise BenchCheckError(f"{name}: no STATUS read in the hold")
        if dropped:
            failures.append(f"{name}: {len(dropped)} STATUS reads in the hold without phase and eye lock, "
                            f"first in record {dropped[0]}")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def cdr_eye_lock_jitter(dut):
    """The 0.5 and 0.3 channels."""
    await eye_lock_jitter(dut, JITTER_EYE_CASES, JITTER_EYE_SEED)


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def cdr_eye_lock_jitter_post07(dut):
    """The 0.7 channel, on which target 3 is missed in the lane model."""
    await eye_lock_jitter(dut, JITTER_EYE_CASES_POST07, JITTER_EYE_SEED + len(JITTER_EYE_CASES))

# the start set on the 0.7 channel at 0.7 LSB rms, the damaged lane with the
# smallest eye share in the eye-lock study
START_SET_RATIO = 0.7
START_SET_NOISE = 0.7
START_SET_SEED = 870
START_SET_WINDOWS = 16


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def cdr_eye_lock_start_set(dut):
    """Manual mode with EYE_ARM on the start set, which leaves the eye of the
    0.7 channel partly closed. Phase lock must be set and then read set for
    START_SET_WINDOWS lock windows, and eye lock must never be set under the
    reset CDR_EYE_CFG. Every cycle is compared with the model."""
    armed = fe.ENABLE_CDR | fe.ENABLE_EYE_ARM
    window = 1 << RESET_WINDOW_LOG2
    hold = START_SET_WINDOWS * window
    case, channel = load_channel(START_SET_RATIO, noise_rms=START_SET_NOISE, initial_phase_ui=UNLOCK_PHASE,
                                 seed=START_SET_SEED)
    bench = Bench(dut, channel=channel, max_cycles=EYE_DEADLINE + hold + 2 * window + 600, seed=START_SET_SEED)
    await bench.reset()
    await bench.write(fe.ADDR_CMD, fe.CMD_START_LOAD)
    await bench.write(fe.ADDR_ENABLE, armed)
    start = bench.cycle
    failures = []
    if not await wait_status(bench, STATUS_PHASE, STATUS_PHASE, EYE_DEADLINE):
        failures.append(f"no phase lock within {EYE_DEADLINE} cycles on the start set")
    held_from = len(bench.records)
    await poll_status(bench, hold)
    counts = []
    for _ in range(EYE_COUNT_READS):
        counts.append(await bench.read(ADDR_EYE_COUNT))
        await bench.cycles(window)
    eye_cfg = await bench.read(ADDR_EYE_CFG)

    bench_check(model_check(bench, limit=8, detector=False))
    reads = status_reads(bench, 0, len(bench.records))
    held = [value for index, value in reads if index >= held_from]
    unlocked = [value for value in held if not value & STATUS_PHASE]
    eye = [index for index, value in reads if value & STATUS_EYE]
    shares = [count * 1024 / (SYMS << RESET_WINDOW_LOG2) for count in counts]
    travel = bench_lock_travel(bench, start)
    dut._log.info(f"start set on channel {START_SET_RATIO} at {START_SET_NOISE} LSB rms: {len(held)} STATUS reads "
                  f"over {START_SET_WINDOWS} windows after phase lock, {len(unlocked)} without it, {len(eye)} "
                  f"reads with eye lock; EYE_COUNT shares {[round(share, 1) for share in shares]} per 1024 "
                  f"against EYE_LIMIT {eye_cfg >> 8 & 0xFF}; {travel_text(travel)}")
    failures.extend(travel_failures(travel, "start set"))
    if not held:
        failures.append("no STATUS read after phase lock")
    if unlocked:
        failures.append(f"phase lock read 0 in {len(unlocked)} of {len(held)} reads after it was set")
    if eye:
        failures.append(f"eye lock read set on the start set in {len(eye)} reads, first at record {eye[0]}")
    assert not failures, "\n".join(failures)


CLAMP_KI_SHIFT = 0
# initial phases tried in turn for each sign, from model runs on the 0.5 channel
CLAMP_PHASES = {+1: (-0.2, -0.3, -0.25, -0.15), -1: (0.0, 0.1, -0.1, 0.15, 0.05)}
CLAMP_CYCLES = 1500


@cocotb.test(timeout_time=600, timeout_unit="ms")
async def cdr_integrator_clamp(dut):
    """KI_SHIFT 0 at 0 ppm on the 0.5 channel, so that the integral path
    drives the integrator past IMAX. Which rail it reaches depends on the
    first votes, so initial phases are tried in turn until the model shows
    the integrator held at +IMAX, and again for -IMAX. In every run each
    CDR_INTEG read is within +-IMAX, the code moves at most one step per
    cycle, and every cycle matches the model."""
    failures = []
    bench = None
    limit = IMAX[BUILD]
    trial = 0
    for sign, phases in CLAMP_PHASES.items():
        reached = None
        for phase in phases:
            case, channel = load_channel(EYE_RATIO, noise_rms=NOISE_RMS, ppm=0.0, initial_phase_ui=phase,
                                         seed=860 + trial)
            trial += 1
            if bench is None:
                bench = Bench(dut, channel=channel, max_cycles=CLAMP_CYCLES + 600, seed=860)
            else:
                bench.new_run(channel, CLAMP_CYCLES + 600)
            await bench.reset()
            await bench.load_equalizer(case)
            gains = await bench.read(fe.ADDR_CDR_CFG)
            await bench.write(fe.ADDR_CDR_CFG, gains & ~(0x1F << 8) | CLAMP_KI_SHIFT << 8)
            await bench.write(fe.ADDR_ENABLE, fe.ENABLE_CDR)
            reads = []
            end = bench.cycle + CLAMP_CYCLES
            while bench.cycle < end:
                reads.append(fe.signed(await bench.read(fe.ADDR_CDR_INTEG), 32))
            where = f"from {phase:+.2f} UI"
            bench_check(model_check(bench, limit=4, detector=False), where)
            integ = np.array([out["cdr"]["integ"] for out in bench.model_out])
            codes = [record["code"] for record in bench.records]
            dut._log.info(f"{where}: model integrator {integ.min()} to {integ.max()} (IMAX {limit}), "
                          f"{int(np.sum(np.abs(integ) == limit))} cycles at a rail, reads {min(reads)} to "
                          f"{max(reads)}")
            if np.any(np.abs(integ) > limit) or max(abs(value) for value in reads) > limit:
                failures.append(f"{where}: integrator beyond IMAX")
            if np.any(np.abs(code_steps(codes)) > 1):
                raise BenchCheckError(f"{where}: code moved more than one step in a cycle")
            if np.any(integ == sign * limit):
                reached = phase
                break
        if reached is None:
            failures.append(f"no initial phase of {phases} held the integrator at {sign:+d} IMAX")
    assert not failures, "\n".join(failures)


# false frequency and the rotation flag

ROTATION_SPAN = 512
SPAN_LATENCY = 2
FAST_SPAN = {"large": 32, "small": 64}
STEP_DIVISOR = {"large": 8, "small": 8}
CDR_STATUS_LOCK = 1 << 8
CDR_STATUS_ROTATION = 1 << 11
ACQ_FD_EN = 1 << 24
OPEN_SHIFT = 31
FALSE_RATIO = 0.5
FALSE_PPM = {"large": 60.0, "small": 120.0}
FALSE_PHASE = 0.1
FALSE_SEED = 880
WIND_FRACTION = 0.1
TRAVEL_LIMIT_UI = 1.0
# channel, initial phase and whether the open-loop rotation follows the hold;
# the 0.3 channel runs in the small build only, which keeps the large build's
# run near a minute
QUIET_CASES = ((0.7, 0.45, True),) + (((0.3, -0.3, False),) if BUILD == "small" else ())
QUIET_SEED = 890
QUIET_SPANS = 8
QUIET_SLIP_RATE = 0.15
QUIET_RATE_TOLERANCE = 0.1


def false_frequency_deadline():
    """Cycles from the change of the line by which the integrator is back
    and phase lock is set again (cdr_false_frequency)."""
    window = 1 << RESET_WINDOW_LOG2
    steps = math.ceil(FALSE_PPM[BUILD] / (slew_limit_ppm() / STEP_DIVISOR[BUILD]))
    return (2 * ROTATION_SPAN + SPAN_LATENCY + steps * FAST_SPAN[BUILD] + 2 * ROTATION_SPAN
            + (RESET_LOCK_WINDOWS + 1) * window)


class Polled(Checked):
    """Checked with every register read that the RTL answered, as (cycle,
    address, value), and the sampling phase against the data in every
    cycle, in UI."""

    def __init__(self, bench):
        super().__init__(bench)
        self.reads = []

    def take(self):
        for record in self.bench.records:
            apb = record.get("apb")
            if apb and apb["penable"] and apb["pready"] and not apb["pwrite"]:
                self.reads.append((record["cycle"], apb["paddr"], apb["prdata"]))
        super().take()

    def values(self, addr, first=None, last=None):
        return [(cycle, value) for cycle, seen, value in self.reads
                if seen == addr and (first is None or cycle >= first) and (last is None or cycle < last)]

    def travel(self, first, last):
        """Phase travel against the data over cycles first to last, in UI."""
        base = self.cycle[0]
        part = self.error_ui[max(first - base, 0):last - base + 1]
        return float(np.ptp(part)) if part else 0.0

    def slips_from(self, first):
        slip = np.asarray(self.slip)[np.asarray(self.cycle) >= first]
        return int(np.sum(np.diff(slip) != 0))


async def poll_reads(bench, trace, addresses, cycles):
    """Reads the addresses in turn, back to back, for the given cycles, and
    compares with the model every COMPARE_CHUNK cycles."""
    end = bench.cycle + cycles
    while bench.cycle < end:
        stop = min(bench.cycle + COMPARE_CHUNK, end)
        while bench.cycle < stop:
            for addr in addresses:
                await bench.read(addr)
        trace.take()


def first_at(reads, cycle):
    """First (cycle, value) read in or after the given cycle, None if none."""
    return next((read for read in reads if read[0] >= cycle), None)


def locked_stretches(reads, first_cycle):
    """(first, last) cycles of every run of STATUS reads with phase lock,
    from reads made in first_cycle or later. A run ends in the cycle before
    the next read without lock, and the first run starts in first_cycle
    if the first read shows lock."""
    stretches = []
    begin = last = None
    for index, (cycle, value) in enumerate(reads):
        if value & STATUS_PHASE:
            if begin is None:
                begin = first_cycle if index == 0 else cycle
            last = cycle
        elif begin is not None:
            stretches.append((begin, cycle - 1))
            begin = None
    if begin is not None:
        stretches.append((begin, last))
    return stretches


# the run of cdr_false_frequency, which cdr_false_frequency_travel reads
# when both run in one simulator process
FALSE_RUNS = {}


async def false_frequency_run(dut):
    if "run" in FALSE_RUNS:
        return FALSE_RUNS["run"]
    ppm = FALSE_PPM[BUILD]
    deadline = false_frequency_deadline()
    bench, start = await start_loop(dut, None, FALSE_RATIO, ppm, FALSE_PHASE, FALSE_SEED,
                                    max_cycles=LOCK_DEADLINE + deadline + SETTLE_CYCLES + 600)
    trace = Polled(bench)
    wound = None
    while bench.cycle < start + LOCK_DEADLINE:
        status = await bench.read(fe.ADDR_STATUS)
        integ = integ_ppm(fe.signed(await bench.read(fe.ADDR_CDR_INTEG), 32))
        if status & STATUS_PHASE and abs(integ - ppm) <= WIND_FRACTION * ppm:
            wound = integ
            break
    run = {"ppm": ppm, "deadline": deadline, "start": start, "wound": wound, "trace": trace}
    if wound is not None:
        # the line runs at 0 ppm from the next word on
        bench.channel.set_ppm(0.0)
        run["change"] = bench.cycle + 1
        await poll_reads(bench, trace, (fe.ADDR_STATUS, fe.ADDR_CDR_STATUS, fe.ADDR_CDR_INTEG),
                         deadline + SETTLE_CYCLES)
    trace.take()
    FALSE_RUNS["run"] = run
    return run


def false_frequency_checks(run):
    """Failures and figures of the run."""
    trace = run["trace"]
    bench_check(model_differences(trace.mismatches[:5]))
    failures = []
    figures = {"wound": run["wound"]}
    if run["wound"] is None:
        failures.append(f"no phase lock with CDR_INTEG within {WIND_FRACTION:.0%} of {run['ppm']:+.1f} ppm "
                        f"in {LOCK_DEADLINE} cycles, so the integrator was never wound")
        return failures, figures
    change, deadline = run["change"], run["deadline"]
    window = 1 << RESET_WINDOW_LOG2
    status = trace.values(fe.ADDR_STATUS, change)
    cdr_status = trace.values(fe.ADDR_CDR_STATUS, change)
    integ = [(cycle, integ_ppm(fe.signed(value, 32))) for cycle, value in trace.values(fe.ADDR_CDR_INTEG, change)]

    rotation = [cycle for cycle, value in cdr_status if value & CDR_STATUS_ROTATION]
    lost = next((cycle for cycle, value in status if not value & STATUS_PHASE), None)
    relock = next((cycle for cycle, value in status if lost is not None and cycle > lost
                   and value & STATUS_PHASE), None)
    settle_end = change + deadline + SETTLE_CYCLES
    settled = [value for cycle, value in integ if change + deadline <= cycle < settle_end]
    figures.update(rotation=rotation[0] - change if rotation else None,
                   rotation_reads=len(rotation), lost=None if lost is None else lost - change,
                   relock=None if relock is None else relock - change,
                   travel=trace.travel(change, lost if lost is not None else trace.cycle[-1]),
                   integ=float(np.mean(settled)) if settled else None,
                   spread=float(np.ptp(settled)) if settled else None,
                   slips=trace.slips_from(relock) if relock is not None else None,
                   moved=trace.travel(change, trace.cycle[-1]))

    if not rotation:
        failures.append("CDR_STATUS.ROTATION never read set after the change to 0 ppm")
    else:
        bound = first_at(cdr_status, change + 2 * ROTATION_SPAN + SPAN_LATENCY)
        if bound is None or rotation[0] > bound[0]:
            failures.append(f"ROTATION first read set {rotation[0] - change} cycles after the change, not within "
                            f"two rotation spans ({2 * ROTATION_SPAN + SPAN_LATENCY} cycles)")
        after = first_at(status, rotation[0] + window)
        if after is None or after[1] & STATUS_PHASE:
            failures.append(f"STATUS.CDR_LOCK still read set {None if after is None else after[0] - change} cycles "
                            f"after the change, a lock window after ROTATION was read set")
    if lost is None:
        failures.append("STATUS.CDR_LOCK never read 0 after the change to 0 ppm")
    if relock is None or relock > change + deadline:
        failures.append(f"phase lock read set again {figures['relock']} cycles after the change, "
                        f"not within {deadline}")
    else:
        if figures["slips"]:
            failures.append(f"{figures['slips']} symbol slips after phase lock was read set again")
        dropped = [cycle - change for cycle, value in status if cycle >= change + deadline
                   and not value & STATUS_PHASE]
        if dropped:
            failures.append(f"STATUS.CDR_LOCK read 0 in {len(dropped)} reads from {deadline} cycles after the "
                            f"change on, first {dropped[0]} cycles after it")
    if not settled:
        failures.append("no CDR_INTEG read in the settle stretch")
    elif abs(figures["integ"]) > settle_band_ppm(0.0):
        failures.append(f"CDR_INTEG averages {figures['integ']:+.2f} ppm over the {SETTLE_CYCLES} cycles from "
                        f"{deadline} cycles after the change, outside {settle_band_ppm(0.0):.1f} ppm of 0")
    return failures, figures


def log_false_frequency(dut, run, figures):
    dut._log.info(f"channel {FALSE_RATIO} at {run['ppm']:+.1f} ppm: CDR_INTEG {figures['wound']} ppm before the "
                  f"change, which came {run.get('change', 0) - run['start']} cycles after CDR_EN; after it "
                  f"ROTATION first read set at {figures.get('rotation')} cycles ({figures.get('rotation_reads')} "
                  f"reads), CDR_LOCK first read 0 at {figures.get('lost')} with the phase {figures.get('travel')} UI "
                  f"moved, set again at {figures.get('relock')} (deadline {run['deadline']}), "
                  f"{figures.get('slips')} slips after it, phase moved {figures.get('moved')} UI in all, "
                  f"CDR_INTEG mean {figures.get('integ')} ppm (spread {figures.get('spread')}) over the "
                  f"{SETTLE_CYCLES} cycles from the deadline")


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def cdr_false_frequency(dut):
    """Manual mode on the 0.5 channel at +60 ppm (large) or +120 ppm
    (small), about 0.6 of the slew limit, until phase lock is read and
    CDR_INTEG lies within 10 % of the offset. The line then changes to 0 ppm
    without a reset, so the loop holds a frequency that is not on the line
    and the phase turns against the data.

    ROTATION must be read set within two rotation spans of the change (the
    span running at the change and a whole one after it, and the two cycles
    in which a product reaches the spans), and STATUS.CDR_LOCK must read 0
    from the lock window end after that read. Within D cycles of the change
    phase lock must be read set again, with no symbol slip after that read
    and in every read from D on, and the mean of CDR_INTEG over the 1,000
    cycles from D must lie within 1 ppm of 0, the settle band of the
    acquisition tests at 0 ppm (a single read swings by a few tenths of a
    ppm). D adds up 2 * 512 + 2 = 1,026 cycles until a span shows the
    rotation, the frequency steps (60 ppm in 5 steps of 12.2 ppm, one per
    fast span of 32 cycles, 160 cycles in the large build, and 120 ppm in 5
    steps of 24.4 ppm, one per fast span of 64 cycles, 320 cycles in the
    small one), 2 * 512 = 1,024 cycles until a whole span without rotation
    clears the flag, and (3 + 1) * 256 = 1,024 cycles for the window that
    still sees the flag and the three passing windows that set phase lock,
    3,234 cycles (large) and 3,394 cycles (small)."""
    run = await false_frequency_run(dut)
    failures, figures = false_frequency_checks(run)
    log_false_frequency(dut, run, figures)
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=100, timeout_unit="ms")
async def cdr_false_frequency_travel(dut):
    """The run of cdr_false_frequency. From the change to 0 ppm on, the
    phase must not turn by more than 1 UI against the data within any
    stretch of STATUS reads with CDR_LOCK set. Note that cdr.rst lets phase
    lock stand until the first lock window end after a rotation span has
    set the flag, which at 0.6 of the slew limit can be several UI."""
    run = await false_frequency_run(dut)
    trace = run["trace"]
    bench_check(model_differences(trace.mismatches[:5]))
    failures = []
    if run["wound"] is None:
        failures.append(f"the integrator was never wound at {run['ppm']:+.1f} ppm")
    else:
        change = run["change"]
        stretches = locked_stretches(trace.values(fe.ADDR_STATUS, change), change)
        travels = [(first - change, last - change, trace.travel(first, last)) for first, last in stretches]
        dut._log.info(f"stretches of CDR_LOCK read set after the change (first, last cycle, phase travel in UI): "
                      f"{[(first, last, round(travel, 2)) for first, last, travel in travels]}")
        for first, last, travel in travels:
            if travel > TRAVEL_LIMIT_UI:
                failures.append(f"CDR_LOCK read set from {first} to {last} cycles after the change while the phase "
                                f"turned {travel:.2f} UI against the data")
    assert not failures, "\n".join(failures)


async def rotation_quiet_case(dut, bench, ratio, phase, seed, rotate):
    """One case of cdr_rotation_jitter_quiet; returns the bench and the failures."""
    window = 1 << RESET_WINDOW_LOG2
    hold = QUIET_SPANS * ROTATION_SPAN + 16
    turn = 2 * ROTATION_SPAN + SPAN_LATENCY + 2 * window + ROTATION_SPAN
    bench, start = await start_loop(dut, bench, ratio, 0.0, phase, seed,
                                    max_cycles=LOCK_DEADLINE + hold + (turn if rotate else 0) + 600, **JITTER)
    trace = Polled(bench)
    where = f"channel {ratio}"
    failures = []
    if not await wait_status(bench, STATUS_PHASE, STATUS_PHASE, LOCK_DEADLINE):
        trace.take()
        bench_check(model_differences(trace.mismatches[:3]), where)
        failures.append(f"{where}: no phase lock within {LOCK_DEADLINE} cycles")
        return bench, failures
    rot_cfg = await bench.read(ADDR_ROT_CFG)
    dead = (rot_cfg >> 16 & 0xFF) << (rot_cfg >> 24 & 0x1F)

    # quiet hold
    quiet_from = bench.cycle + 1
    await poll_reads(bench, trace, (fe.ADDR_CDR_STATUS, ADDR_ROT_SUM), hold)
    quiet_to = bench.cycle + 1
    statuses = trace.values(fe.ADDR_CDR_STATUS, quiet_from, quiet_to)
    sums = [(cycle, fe.signed(value, 32)) for cycle, value in trace.values(ADDR_ROT_SUM, quiet_from, quiet_to)]
    unlocked = [cycle for cycle, value in statuses if not value & CDR_STATUS_LOCK]
    rotating = [cycle for cycle, value in statuses if value & CDR_STATUS_ROTATION]
    outside = [(cycle, value) for cycle, value in sums if abs(value) > dead]
    gap = int(np.max(np.diff([quiet_from] + [cycle for cycle, _ in sums] + [quiet_to])))
    changes = sum(1 for (_, a), (_, b) in zip(sums, sums[1:]) if a != b)
    largest = max((abs(value) for _, value in sums), default=None)
    lock_reads = trace.rtl_lock_reads + [(cycle, bool(value & CDR_STATUS_LOCK))
                                         for cycle, value in trace.values(fe.ADDR_CDR_STATUS, None, quiet_to)]
    travel = lock_travel(trace.cycle, trace.error_ui, trace.locked, lock_reads, start, quiet_to - 1)
    failures.extend(travel_failures(travel, f"{where}, up to the end of the hold"))
    dut._log.info(f"{where}: up to the end of the hold {travel_text(travel)} and CDR_STATUS reads")
    dut._log.info(f"{where}: phase lock read {quiet_from - start} cycles after CDR_EN, hold of "
                  f"{quiet_to - quiet_from} cycles with {len(statuses)} CDR_STATUS and {len(sums)} CDR_ROT_SUM "
                  f"reads (largest gap {gap}), {changes} span sums read, largest |sum| {largest} against ROT_DEAD "
                  f"{dead} ({largest / dead if largest is not None and dead else float('nan'):.2f} of it), "
                  f"LOCK clear in {len(unlocked)} reads, ROTATION set in {len(rotating)}")
    if unlocked:
        failures.append(f"{where}: CDR_STATUS.LOCK read 0 in {len(unlocked)} reads of the hold, first "
                        f"{unlocked[0] - quiet_from} cycles into it")
    if rotating:
        failures.append(f"{where}: CDR_STATUS.ROTATION read set in {len(rotating)} reads of the hold, first "
                        f"{rotating[0] - quiet_from} cycles into it")
    if outside:
        failures.append(f"{where}: CDR_ROT_SUM read {outside[0][1]} {outside[0][0] - quiet_from} cycles into the "
                        f"hold, outside the dead zone of {dead} ({len(outside)} such reads)")
    if not sums or gap >= ROTATION_SPAN:
        failures.append(f"{where}: CDR_ROT_SUM reads {gap} cycles apart, so a span sum may have gone unread")

    # open loop, turning at QUIET_SLIP_RATE
    if rotate:
        await bench.write(fe.ADDR_CDR_CFG, OPEN_SHIFT << 8 | OPEN_SHIFT)
        acquisition = await bench.read(ADDR_ACQ_CFG)
        await bench.write(ADDR_ACQ_CFG, acquisition & ~ACQ_FD_EN)
        ppm = QUIET_SLIP_RATE * slew_limit_ppm()
        bench.channel.set_ppm(ppm)
        change = bench.cycle + 1
        await poll_reads(bench, trace, (fe.ADDR_CDR_STATUS,), turn)
        statuses = trace.values(fe.ADDR_CDR_STATUS, change)
        rotation = [cycle for cycle, value in statuses if value & CDR_STATUS_ROTATION]
        base = trace.cycle[0]
        error = trace.error_ui[change - base:]
        measured = -(error[-1] - error[0]) * PHASES / (len(error) - 1)
        first = rotation[0] if rotation else None
        cleared = first_at(statuses, first + window) if first is not None else None
        after = [(cycle, value) for cycle, value in statuses if cleared is not None and cycle >= cleared[0]]
        held = [cycle for cycle, value in after if value & CDR_STATUS_LOCK]
        dropped = [cycle for cycle, value in after if not value & CDR_STATUS_ROTATION]
        dut._log.info(f"{where}: open loop at {ppm:+.2f} ppm, the phase turning {measured:+.3f} step per cycle: "
                      f"ROTATION first read set {None if first is None else first - change} cycles after the "
                      f"change, LOCK read {None if cleared is None else cleared[1] >> 8 & 1} "
                      f"{None if cleared is None else cleared[0] - change} cycles after it, then LOCK set in "
                      f"{len(held)} and ROTATION clear in {len(dropped)} of {len(after)} reads")
        if abs(measured - QUIET_SLIP_RATE) > QUIET_RATE_TOLERANCE * QUIET_SLIP_RATE:
            failures.append(f"{where}: the phase turned {measured:+.3f} step per cycle, not the slip intended")
        bound = first_at(statuses, change + 2 * ROTATION_SPAN + SPAN_LATENCY)
        if first is None or bound is None or first > bound[0]:
            failures.append(f"{where}: ROTATION first read set {None if first is None else first - change} cycles "
                            f"after the slip began, not within two spans ({2 * ROTATION_SPAN + SPAN_LATENCY})")
        if cleared is None or cleared[1] & CDR_STATUS_LOCK:
            failures.append(f"{where}: LOCK still read set a lock window after ROTATION was read set")
        if held or dropped:
            failures.append(f"{where}: while the phase kept turning, LOCK read set in {len(held)} and ROTATION "
                            f"clear in {len(dropped)} of {len(after)} reads")
    trace.take()
    bench_check(model_differences(trace.mismatches[:3]), where)
    return bench, failures


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def cdr_rotation_jitter_quiet(dut):
    """Manual mode at 0 ppm under the target 3 jitter, on the 0.7 channel
    and, in the small build, then on the 0.3 channel. From the first STATUS read with phase lock,
    CDR_STATUS and CDR_ROT_SUM are read in turn over eight rotation spans:
    LOCK must read set and ROTATION clear in every read, and every span sum
    must lie within ROT_DEAD as CDR_ROT_CFG gives it. The reads of
    CDR_ROT_SUM are less than a span apart, so the sum of every span that
    ends in the hold is read.

    On the 0.7 channel the loop is then opened (KP_SHIFT and KI_SHIFT 31,
    FD_EN clear) and the line set to 0.15 step per cycle (14.6 ppm large,
    29.3 ppm small), which turns the phase past the still code by 1.2 UI per
    span. ROTATION must be read set within two spans of the change, LOCK
    must read clear from the lock window end after that read, and both must
    stay so for the rest of the run, two more windows and a span. The
    measured turn rate must lie within 10 % of 0.15 step per cycle, or the
    construction failed."""
    failures = []
    bench = None
    for index, (ratio, phase, rotate) in enumerate(QUIET_CASES):
        bench, found = await rotation_quiet_case(dut, bench, ratio, phase, QUIET_SEED + index, rotate)
        failures.extend(found)
    assert not failures, "\n".join(failures)
