import functools

import cocotb
import numpy as np

from bench import BUILD, SLEW_PPM, SYMS, Bench, load_channel
from dv.model import frontend as fe
from dv.model import gen_channels, viterbi
from dv.model.channel import PHASES

# the settled sampling phase must be within this many code steps of the
# phase at which the floating-point detector makes the fewest errors
PHASE_TOLERANCE_STEPS = 8
NOISE_RMS = 1.0
LOCK_CYCLES = 3000
TARGET2_CYCLES = 4000
TARGET2_PPM = 300.0
EDGE_FRACTION = 0.92
WRAP_FRACTION = 0.4
SETTLE_WINDOW = 256


def edge_ppm():
    return EDGE_FRACTION * SLEW_PPM[BUILD]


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
    mismatches = bench.compare()
    assert not mismatches, "RTL differs from the model:\n" + "\n".join(mismatches)
    bad = bench.slew_violations()
    assert not bad, f"code moved more than one step in cycles {bad[:10]}"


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
        dut._log.info(f"channel {ratio} start {phase:+.2f} UI: lock {locked}, settled {settled:+.1f} steps, "
                      f"best {best:+.1f} steps, integrator {integ_ppm(integ):+.2f} ppm")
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
        bench, start, locked, integ = await closed_loop_run(dut, 0.5, ppm, 0.3 * sign, LOCK_CYCLES,
                                                            seed=30 + index, bench=bench)
        check_exact(bench)
        dut._log.info(f"{ppm:+.1f} ppm: lock {locked}, integrator {integ_ppm(integ):+.2f} ppm, "
                      f"slips {slips(bench, start + LOCK_CYCLES // 2)}")
        if not locked:
            failures.append(f"{ppm:+.1f} ppm did not lock")
        if abs(integ_ppm(integ) - ppm) > 0.1 * abs(ppm):
            failures.append(f"{ppm:+.1f} ppm: integrator shows {integ_ppm(integ):+.2f} ppm")
        if len(slips(bench, start + LOCK_CYCLES // 2)) != 1:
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
    ppm = WRAP_FRACTION * SLEW_PPM[BUILD]
    bench, start, locked, integ = await closed_loop_run(dut, 0.3, ppm, 0.0, 1500, seed=40)
    check_exact(bench)
    codes = [r["code"] for r in bench.records if r["cycle"] >= start + 500]
    assert wraps(codes) >= 2, f"the code wrapped {wraps(codes)} times, the test needs two"
    first = next(i for i, r in enumerate(bench.records) if r["cycle"] >= start + 500)
    alignment = slicer_alignment(bench, first, len(bench.records) - 20)
    shifts = {shift for shift, _ in alignment}
    errors = sum(e for _, e in alignment)
    assert len(shifts) == 1, f"slicer alignment moved across code wraps: {sorted(shifts)}"
    assert errors <= 0.001 * SYMS * len(alignment), f"{errors} slicer errors after lock"
    assert len(slips(bench, start + 500)) == 1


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
    dut._log.info(f"from reset at {beyond:+.1f} ppm: {against} steps against the offset, {along} with it, "
                  f"lock reported in {len(false_locks)} of {len(lock_seen)} reads, slipping {slipping}")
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
    assert words["eq"] > 700, "too few equalized words compared"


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
        dut._log.info(f"target 2 at {ppm:+.0f} ppm from {phase:+.2f} UI: lock flag {locked}, "
                      f"symbols slipping {slipped}, integrator {integ_ppm(integ):+.1f} ppm")
        if not locked or slipped:
            failures.append(f"{ppm:+.0f} ppm from {phase:+.2f} UI: lock flag {locked}, slipping {slipped}")
    assert not failures, "target 2 missed: " + "; ".join(failures)


@cocotb.test(timeout_time=400, timeout_unit="ms")
async def cdr_lock_all_channels_long(dut):
    failures = []
    bench = None
    phases = np.linspace(-0.5, 0.5, 4, endpoint=False)
    for ratio in gen_channels.POST_CURSORS:
        for index, phase in enumerate(phases):
            for ppm in (0.0, edge_ppm(), -edge_ppm()):
                bench, start, locked, integ = await closed_loop_run(
                    dut, ratio, ppm, float(phase), LOCK_CYCLES, seed=100 + index, bench=bench)
                check_exact(bench)
                best, _ = best_phase_steps(ratio)
                settled = settled_phase_steps(bench)
                if not locked or abs(settled - best) > PHASE_TOLERANCE_STEPS:
                    failures.append(f"channel {ratio} {ppm:+.0f} ppm from {phase:+.2f}: lock {locked}, "
                                    f"settled {settled:+.1f}, best {best:+.1f}")
    assert not failures, "; ".join(failures)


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
                    dut, 0.5, sign * ppm, phase, LOCK_CYCLES, seed=200 + index, bench=bench)
                check_exact(bench)
                ok = locked and len(slips(bench, start + LOCK_CYCLES // 2)) == 1
                every = every and ok
        dut._log.info(f"{ppm:.1f} ppm: {'locks' if every else 'does not lock'} from every start")
        if every:
            largest = ppm
    dut._log.info(f"largest offset that locks: {largest:.1f} ppm (slew limit {SLEW_PPM[BUILD]} ppm)")
    assert largest >= EDGE_FRACTION * SLEW_PPM[BUILD], f"largest offset that locks is {largest:.1f} ppm"
