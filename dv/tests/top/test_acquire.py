import cocotb
import numpy as np

from bench import (BOUND, BUILD, SUB_ADCS, SYMS, TRAFFIC, Bench, BenchCheckError, Source, bench_check, bring_up,
                   convergence_failures, model_differences, read_seq, shard, step_entries)
from dv.model import cdr, seq, tx
from dv.model import frontend as fe
from dv.model.channel import PHASES, Channel, ChannelConfig, Pulse
from test_cdr import (DP_RESET_HOLD, ENABLE_ALL, HOLD_CYCLES, LOCK_DEADLINE, Checked, check_slew, integ_ppm,
                      run_polled, slew_limit_ppm)

# channels with a first pre-cursor that the reset equalizer leaves in place
ROLL_OFF = 0.7
LEVEL_LSB = 9.5
PRE_CURSOR = 0.08
PULSE_PRE_UI = 6
PULSE_POST_UI = 10
MANUAL_CURSORS = (PRE_CURSOR, 1.0, 0.5, 0.1)
MANUAL_NOISE = 0.8
AUTO_NOISE = 1.0
AUTO_POST_CURSORS = (0.3, 0.5, 0.7)
SECOND_POST_SHARE = 0.2

MANUAL_FRACTIONS = tuple(round(0.1 * k, 1) for k in range(-9, 10))
MANUAL_PHASES = (0.2, 0.45, 0.7, 0.95)
MANUAL_CI = {"large": ((0.2, 0.2),), "small": ((0.5, 0.2),)}
MANUAL_SEED = 900

# shifts of 31 leave each loop path a few 2^-24 step per cycle at most, so
# the code stays put while the line turns the phase
OPEN_SHIFT = 31
SLIP_RATES_CI = (0.1, -0.2, 0.3, -0.4)
SLIP_RATES_LONG = tuple(sign * rate for rate in (0.1, 0.15, 0.2, 0.25, 0.3, 0.35, 0.4) for sign in (1, -1))
SLIP_PHASES_CI = (0.5,)
SLIP_PHASES_LONG = (0.0, 0.5)
SLIP_CYCLES = 3000
SLIP_RATE_TOLERANCE = 0.1
SLIP_SEED = 950

AUTO_FRACTIONS = (-0.9, -0.6, -0.3, 0.3, 0.6, 0.9)
AUTO_CI = ((0.5, 0.3),)
AUTO_SEED = 980

STATUS_PHASE = 1 << 1
CAUSE_NAMES = {seq.CAUSE_LOS: "LOS", seq.CAUSE_PHASE_LOSS: "PHASE_LOSS", seq.CAUSE_EYE_LOSS: "EYE_LOSS",
               seq.CAUSE_CW_LOSS: "CW_LOSS", seq.CAUSE_CDR_TIMEOUT: "CDR_TIMEOUT", seq.CAUSE_EST_TIMEOUT: "EST_TIMEOUT",
               seq.CAUSE_LOCK_TIMEOUT: "LOCK_TIMEOUT", seq.CAUSE_LOCK_LIMIT: "LOCK_LIMIT"}


def raised_cosine(t):
    t = np.asarray(t, dtype=float)
    denominator = 1.0 - (2.0 * ROLL_OFF * t) ** 2
    pole = np.abs(denominator) < 1e-9
    value = np.sinc(t) * np.cos(np.pi * ROLL_OFF * t) / np.where(pole, 1.0, denominator)
    return np.where(pole, np.pi / 4 * np.sinc(1.0 / (2.0 * ROLL_OFF)), value)


def cursor_pulse(cursors):
    """Pulse whose symbol-spaced samples are the cursors, the first one a
    UI before the main cursor, joined by raised cosines."""
    x = np.arange((PULSE_PRE_UI + PULSE_POST_UI + 1) * PHASES + 1) / PHASES - PULSE_PRE_UI
    table = sum(value * raised_cosine(x - (index - 1)) for index, value in enumerate(cursors))
    return Pulse(table=table, pre=PULSE_PRE_UI, post=PULSE_POST_UI)


def auto_cursors(post):
    return (PRE_CURSOR, 1.0, post, SECOND_POST_SHARE * post)


class Line:
    """Random framed payload from the transmitter through a cursor pulse, at
    LEVEL_LSB ADC LSB per unit level."""

    def __init__(self, cursors, noise_rms, ppm, phase, seed, adc_offset=0):
        config = ChannelConfig(pulse=cursor_pulse(cursors), amplitude=LEVEL_LSB, noise_rms=noise_rms, ppm=ppm,
                               initial_phase_ui=phase, seed=seed)
        self.channel = Channel(config, SYMS, SUB_ADCS)
        self.stream = tx.TxStream(payload="random", offset=(adc_offset - self.channel.sym_base) % tx.PAIR_SYMS,
                                  precode_enable=False, seed=seed)
        self.source = Source(self.stream, self.channel.sym_base)
        self.channel.source = self.source
        self.channel.reset()

    def set(self, ppm, phase):
        """From the next word on the line runs at ppm, and its first sample
        lies phase UI after a transmit symbol's reference instant, wherever
        the code stands."""
        channel = self.channel
        channel.set_ppm(ppm)
        channel.cfg.initial_phase_ui = phase + channel.ppm_index - channel.ppm_time - channel.unwrapped / PHASES


class Traced(Checked):
    """Checked on the whole lane, since ENABLE = 0x7 lets the codeword lock
    hunt and STATUS shows it, with the data-path reset of every cycle and the
    sampling phase against the data (ADC symbol index to sampling instant,
    in UI), which the channel takes from the unwrapped code and the line."""

    def __init__(self, bench):
        super().__init__(bench, detector=True)
        self.released = []
        self.error_ui = []

    def take(self):
        bench = self.bench
        self.mismatches.extend(bench.compare(detector=True, model=self.model))
        for record, out in zip(bench.records, bench.model_out):
            self.cycle.append(record["cycle"])
            self.slip.append(record["slip"])
            self.error_ui.append(record["slip"] + record["phase"])
            self.code.append(record["code"])
            self.locked.append(bool(out["cdr"]["phase_lock"]))
            self.released.append(bool(out["dp_rst_n"]))
            self.integ.append(out["cdr"]["integ"])
            self.valid.append(record["valid"])
            apb = record.get("apb")
            if apb and apb["penable"] and apb["pready"] and not apb["pwrite"] and apb["paddr"] == fe.ADDR_STATUS:
                self.rtl_lock_reads.append((record["cycle"], bool(apb["prdata"] & STATUS_PHASE)))
        bench.records = []
        bench.model_out = []

    def release(self, after):
        """Cycle in which the data path first runs after the given cycle."""
        for index in range(1, len(self.cycle)):
            if self.cycle[index] > after and self.released[index] and not self.released[index - 1]:
                return self.cycle[index]
        return None


async def manual_run(dut, bench, ppm, phase, seed, cycles, writes=()):
    """Manual acquisition from the reset configuration: ENABLE = 0x7 in the
    first cycle after the reset, then the writes given, then CTRL.DP_RESET
    set, the line moved to ppm with the sampling phase at phase UI, and
    DP_RESET cleared. STATUS is read back to back for cycles cycles after the
    release and every cycle is compared with the model. Returns the bench,
    the trace and the release cycle."""
    line = Line(MANUAL_CURSORS, MANUAL_NOISE, 0.0, phase, seed)
    budget = cycles + 200 + 10 * len(writes)
    if bench is None:
        bench = Bench(dut, channel=line.channel, max_cycles=budget, seed=seed)
    else:
        bench.new_run(line.channel, budget)
    await bench.reset()
    await bench.write(fe.ADDR_ENABLE, ENABLE_ALL)
    for addr, value in writes:
        await bench.write(addr, value)
    await bench.write(fe.ADDR_CTRL, 1)
    written = bench.cycle
    await bench.cycles(DP_RESET_HOLD)
    line.set(ppm, phase)
    await bench.write(fe.ADDR_CTRL, 0)
    trace = Traced(bench)
    await run_polled(bench, trace, cycles)
    return bench, trace, trace.release(written)


def manual_figures(trace, release):
    """Phase-lock time from the release, drops and symbol slips after it,
    the phase travel against the data while locked and the end integrator."""
    run = trace.arrays()
    error = np.asarray(trace.error_ui)
    after = run["cycle"] >= release
    locked = run["locked"] & after
    figures = {"lock_cycles": None, "drops": 0, "slips": 0, "travel_ui": 0.0,
               "integ_ppm": integ_ppm(run["integ"][-1]), "reads": len(trace.rtl_lock_reads),
               "lock_reads": sum(1 for _, value in trace.rtl_lock_reads if value),
               "moved_ui": float(error[after][-1] - error[after][0]), "cycles": int(after.sum())}
    if locked.any():
        first = int(np.argmax(locked))
        held = run["locked"][first:]
        figures["lock_cycles"] = int(run["cycle"][first] - release)
        figures["drops"] = int(np.sum(held[1:] < held[:-1]))
        figures["slips"] = int(np.sum(np.diff(run["slip"][first:]) != 0))
        stretches = np.split(np.arange(first, len(held) + first),
                             np.flatnonzero(np.diff(held.astype(int))) + 1)
        figures["travel_ui"] = max(float(np.ptp(error[part])) for part in stretches if run["locked"][part[0]])
    return figures


async def manual_cases(dut, cases):
    """cases: (fraction of the slew limit, initial phase in UI). Phase lock
    within LOCK_DEADLINE cycles of the release, then held with no symbol
    slip for HOLD_CYCLES more."""
    failures = []
    bench = None
    slowest = 0
    for index, (fraction, phase) in shard(cases):
        ppm = fraction * slew_limit_ppm()
        bench, trace, release = await manual_run(dut, bench, ppm, phase, MANUAL_SEED + index,
                                                 LOCK_DEADLINE + HOLD_CYCLES)
        check_slew(trace)
        where = f"{fraction:+.1f} of the slew limit ({ppm:+.1f} ppm) from {phase:.2f} UI"
        if release is None:
            raise BenchCheckError(f"{where}: the data path was not released")
        figures = manual_figures(trace, release)
        dut._log.info(f"{where}: phase lock after {figures['lock_cycles']} cycles, drops {figures['drops']}, "
                      f"slips after lock {figures['slips']}, phase travel while locked {figures['travel_ui']:.2f} "
                      f"UI, phase moved {figures['moved_ui']:+.1f} UI against the data in {figures['cycles']} "
                      f"cycles, integrator {figures['integ_ppm']:+.2f} ppm at the end, CDR_LOCK in "
                      f"{figures['lock_reads']} of {figures['reads']} STATUS reads")
        bench_check(model_differences(trace.mismatches[:3]), where)
        if figures["lock_cycles"] is None:
            failures.append(f"{where}: no phase lock in {figures['cycles']} cycles, the phase moving "
                            f"{figures['moved_ui']:+.1f} UI against the data")
        elif figures["lock_cycles"] > LOCK_DEADLINE:
            failures.append(f"{where}: phase lock after {figures['lock_cycles']} cycles, past {LOCK_DEADLINE}")
        else:
            slowest = max(slowest, figures["lock_cycles"])
        if figures["drops"]:
            failures.append(f"{where}: phase lock dropped {figures['drops']} times after it was set")
        if figures["slips"]:
            failures.append(f"{where}: {figures['slips']} symbol slips after phase lock, the phase moving "
                            f"{figures['travel_ui']:.2f} UI against the data while locked")
    dut._log.info(f"{len(shard(cases))} runs: {len(failures)} failures, slowest lock within the deadline "
                  f"{slowest} cycles")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def acq_manual_precursor(dut):
    """+0.2 of the slew limit in the large build and +0.5 in the small
    build, from 0.2 UI. The long grid has both offsets with other seeds."""
    await manual_cases(dut, MANUAL_CI[BUILD])


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def acq_manual_precursor_long(dut):
    await manual_cases(dut, [(fraction, phase) for fraction in MANUAL_FRACTIONS for phase in MANUAL_PHASES])


async def slip_cases(dut, cases):
    """cases: (rate in code steps per cycle, initial phase in UI).

    The hold of CDR_CFG and a clear CDR_EN both stop the loop, and a loop
    that does not run clears the lock detector and the rotational detector,
    so a slip under either says nothing of the rotation flag. Instead the
    loop runs with KP_SHIFT and KI_SHIFT at 31 and CDR_ACQ_CFG.FD_EN clear,
    and the line offset turns the phase past the nearly still code at the
    given rate. From 0.1 step per cycle on every rotation span sets the
    rotation flag, which keeps phase lock clear, so phase lock must never be
    set. The measured rate must lie
    within SLIP_RATE_TOLERANCE of the given one, or the construction
    failed."""
    failures = []
    bench = None
    open_loop = ((fe.ADDR_CDR_CFG, OPEN_SHIFT << 8 | OPEN_SHIFT),
                 (cdr.ADDR_ACQ_CFG, cdr.ACQ_RESET[BUILD] & ~(1 << 24)))
    for index, (rate, phase) in shard(cases):
        ppm = rate * slew_limit_ppm()
        bench, trace, release = await manual_run(dut, bench, ppm, phase, SLIP_SEED + index, SLIP_CYCLES,
                                                 writes=open_loop)
        check_slew(trace)
        where = f"slip of {rate:+.2f} step per cycle ({ppm:+.1f} ppm) from {phase:.2f} UI"
        if release is None:
            raise BenchCheckError(f"{where}: the data path was not released")
        run = trace.arrays()
        after = run["cycle"] >= release
        error = np.asarray(trace.error_ui)[after]
        moved = float(error[-1] - error[0])
        measured = -moved * PHASES / (after.sum() - 1)
        locked = int(np.sum(run["locked"][after]))
        lock_reads = [cycle for cycle, value in trace.rtl_lock_reads if value]
        first = int(np.argmax(run["locked"][after])) if locked else None
        travel = manual_figures(trace, release)["travel_ui"]
        dut._log.info(f"{where}: phase moved {moved:+.2f} UI against the data in {after.sum()} cycles "
                      f"({measured:+.3f} step per cycle), code moved {int(np.sum(np.diff(run['code'][after]) != 0))} "
                      f"times, phase lock set in {locked} cycles (model, first after {first}) with the phase moving "
                      f"up to {travel:.2f} UI in one locked stretch, CDR_LOCK in "
                      f"{len(lock_reads)} of {len(trace.rtl_lock_reads)} STATUS reads")
        problems = model_differences(trace.mismatches[:3])
        if abs(measured - rate) > SLIP_RATE_TOLERANCE * abs(rate):
            problems.append(f"the phase moved {measured:+.3f} step per cycle, not the slip intended")
        if not trace.rtl_lock_reads:
            problems.append("no STATUS read was made")
        bench_check(problems, where)
        if locked or lock_reads:
            failures.append(f"{where}: phase lock set in {locked} cycles, first {first} cycles after the release, "
                            f"and read in {len(lock_reads)} of {len(trace.rtl_lock_reads)} STATUS reads while the "
                            f"phase moved {abs(moved):.1f} UI")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def acq_slow_slip(dut):
    await slip_cases(dut, [(rate, phase) for rate in SLIP_RATES_CI for phase in SLIP_PHASES_CI])


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def acq_slow_slip_long(dut):
    await slip_cases(dut, [(rate, phase) for rate in SLIP_RATES_LONG for phase in SLIP_PHASES_LONG])


async def auto_cases(dut, cases):
    """cases: (post-cursor, fraction of the slew limit). Hardware reset,
    SEQ_CTRL = 0x401 (AUTO at the reset LOCK_LIMIT), every other register at
    reset; a valid codeword within B of the entry into CDR acquire, with the
    checks of every bring-up (payload by latency, model word for word)."""
    failures = []
    bench = None
    for index, (post, fraction) in shard(cases):
        seed = AUTO_SEED + index
        rng = np.random.default_rng(seed)
        ppm = fraction * slew_limit_ppm()
        line = Line(auto_cursors(post), AUTO_NOISE, ppm, float(rng.uniform(-0.5, 0.5)), seed,
                    adc_offset=int(rng.integers(0, tx.PAIR_SYMS)))
        bench, start, found = await bring_up(dut, bench, line, seed=seed)
        if found is not None:
            await bench.cycles(TRAFFIC)
        status = await read_seq(bench)
        where = (f"channel {auto_cursors(post)} at {fraction:+.1f} of the slew limit ({ppm:+.1f} ppm) from "
                 f"{line.channel.cfg.initial_phase_ui:+.2f} UI")
        failures.extend(convergence_failures(bench, line, start, found, where))
        entries = step_entries(bench, seq.CDR_ACQUIRE) if len(bench.model_out) == len(bench.records) else []
        restarts = {CAUSE_NAMES[cause]: count for cause, count in status["restarts"].items() if count}
        dut._log.info(f"{where}: first valid {None if found is None else found - start} cycles after AUTO "
                      f"(B {BOUND}), entries into CDR acquire at {[entry - start for entry in entries[:6]]}, "
                      f"restarts by cause {restarts}, step {seq.STEP_NAMES[status['step']]} at the end")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def acq_auto_precursor(dut):
    await auto_cases(dut, AUTO_CI)


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def acq_auto_precursor_long(dut):
    await auto_cases(dut, [(post, fraction) for post in AUTO_POST_CURSORS for fraction in AUTO_FRACTIONS])
