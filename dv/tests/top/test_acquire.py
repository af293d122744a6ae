import cocotb
import numpy as np

from bench import (BOUND, BUILD, LANES, SUB_ADCS, SYMS, TRAFFIC, Bench, BenchCheckError, Source, bench_check,
                   bring_up, convergence_failures, model_differences, read_seq, shard, step_entries, write_at_edge)
from dv.model import cdr, seq, tx
from dv.model import frontend as fe
from dv.model.channel import (CURSOR_LEVEL_LSB, PHASES, Channel, ChannelConfig, cursor_pulse,
                              pre_cursor_cursors)
from test_cdr import (DP_RESET_HOLD, ENABLE_ALL, HOLD_CYCLES, LOCK_DEADLINE, LOCK_TRAVEL_UI, Checked, check_slew,
                      integ_ppm, lock_travel, poll_until, run_polled, slew_limit_ppm)

# channels with a first pre-cursor that the reset equalizer leaves in place
MANUAL_CURSORS = pre_cursor_cursors(0.5)
MANUAL_NOISE = 0.8
AUTO_NOISE = 1.0
AUTO_POST_CURSORS = (0.3, 0.5, 0.7)

MANUAL_FRACTIONS = tuple(round(0.1 * k, 1) for k in range(-9, 10))
MANUAL_PHASES = (0.2, 0.45, 0.7, 0.95)
MANUAL_CI = {"large": ((0.2, 0.2),), "small": ((0.5, 0.2),)}
MANUAL_SEED = 900

# phase lock must not stand while the phase lies a whole UI or more from
# where it was at the first lock, over TRAVEL_HOLD cycles from that lock
TRAVEL_HOLD = 3000
TRAVEL_LIMIT_UI = LOCK_TRAVEL_UI
# the release follows the clearing write by a few cycles, and the hold
# after a lock at LOCK_DEADLINE must still fit in the run
RELEASE_MARGIN = 8
MANUAL_CYCLES = LOCK_DEADLINE + max(HOLD_CYCLES, TRAVEL_HOLD) + RELEASE_MARGIN

RELOCK_FRACTION = 0.5
RELOCK_PHASES = (0.2, 0.7)
RELOCK_AFTER = 3000
RELOCK_SEED = 1010

# offsets of 0.4 and 0.7 of the slew limit, given in ppm for the small
# build and halved for the large one, whose slew limit is half as large
PAIR_PPM = {"large": 39.0, "small": 78.0}
PAIR_PHASES = (0.38, 0.88)
PAIR_SEED = 15
LATE_PPM = {"large": 68.25, "small": 136.5}
LATE_PHASE = 0.72
LATE_SEED = 6
PAIR_DENSE_FRACTIONS = (0.3, 0.4, 0.5, 0.6, 0.7)
PAIR_DENSE_SEEDS = 40
PAIR_SPARSE_SEEDS = 2
PAIR_LONG_SEED = 1100
LOCK_POLL = 128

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
AUTO_HOLD = max(TRAFFIC, 1500)

STATUS_PHASE = 1 << 1
CAUSE_NAMES = {seq.CAUSE_LOS: "LOS", seq.CAUSE_PHASE_LOSS: "PHASE_LOSS", seq.CAUSE_EYE_LOSS: "EYE_LOSS",
               seq.CAUSE_CW_LOSS: "CW_LOSS", seq.CAUSE_CDR_TIMEOUT: "CDR_TIMEOUT", seq.CAUSE_EST_TIMEOUT: "EST_TIMEOUT",
               seq.CAUSE_LOCK_TIMEOUT: "LOCK_TIMEOUT", seq.CAUSE_LOCK_LIMIT: "LOCK_LIMIT"}


class Line:
    """Random framed payload from the transmitter through a cursor pulse, at
    CURSOR_LEVEL_LSB ADC LSB per unit level."""

    def __init__(self, cursors, noise_rms, ppm, phase, seed, adc_offset=0):
        config = ChannelConfig(pulse=cursor_pulse(cursors), amplitude=CURSOR_LEVEL_LSB, noise_rms=noise_rms,
                               ppm=ppm, initial_phase_ui=phase, seed=seed)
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

    def reset_after(self, after):
        """First cycle after the given one in which the data path is held in reset."""
        for index in range(len(self.cycle)):
            if self.cycle[index] > after and not self.released[index]:
                return self.cycle[index]
        return None


async def data_path_reset(bench, line, ppm, phase, edge=None):
    """CTRL.DP_RESET set (at the given edge, if one is given), the line moved
    to ppm with the sampling phase at phase UI, and DP_RESET cleared. Returns
    the cycle after the setting write."""
    if edge is None:
        await bench.write(fe.ADDR_CTRL, 1)
    else:
        await write_at_edge(bench, fe.ADDR_CTRL, 1, edge)
    written = bench.cycle
    await bench.cycles(DP_RESET_HOLD)
    line.set(ppm, phase)
    await bench.write(fe.ADDR_CTRL, 0)
    return written


async def enabled_run(dut, bench, line, seed, budget, writes=()):
    """Hardware reset with the line given, ENABLE = 0x7 in the first cycle
    after it, then the writes given. Returns the bench."""
    if bench is None:
        bench = Bench(dut, channel=line.channel, max_cycles=budget, seed=seed)
    else:
        bench.new_run(line.channel, budget)
    await bench.reset()
    await bench.write(fe.ADDR_ENABLE, ENABLE_ALL)
    for addr, value in writes:
        await bench.write(addr, value)
    return bench


async def manual_run(dut, bench, ppm, phase, seed, cycles, writes=()):
    """Manual acquisition from the reset configuration: ENABLE = 0x7 in the
    first cycle after the reset, then the writes given, then CTRL.DP_RESET
    set, the line moved to ppm with the sampling phase at phase UI, and
    DP_RESET cleared. STATUS is read back to back for cycles cycles after the
    release and every cycle is compared with the model. Returns the bench,
    the trace and the release cycle."""
    line = Line(MANUAL_CURSORS, MANUAL_NOISE, 0.0, phase, seed)
    bench = await enabled_run(dut, bench, line, seed, cycles + 200 + 10 * len(writes), writes)
    written = await data_path_reset(bench, line, ppm, phase)
    trace = Traced(bench)
    await run_polled(bench, trace, cycles)
    return bench, trace, trace.release(written)


def manual_figures(trace, release, end=None):
    """Phase-lock time from the release, drops and symbol slips after it,
    the phase travel against the data while locked and the end integrator,
    over the cycles from the release up to end (to the end of the trace
    without it). Over the TRAVEL_HOLD cycles from the first lock, or fewer
    if the span ends before, it also gives the largest distance of the
    phase from its value at that lock, and the cycles (model) and STATUS
    reads (RTL) with phase lock set while it lay TRAVEL_LIMIT_UI or more
    away."""
    run = trace.arrays()
    span = run["cycle"] >= release
    if end is not None:
        span &= run["cycle"] < end
    cycle = run["cycle"][span]
    locked = run["locked"][span]
    slip = run["slip"][span]
    error = np.asarray(trace.error_ui)[span]
    if np.any(np.diff(cycle) != 1):
        raise BenchCheckError(f"the trace from cycle {release} is not one record per cycle")
    reads = [(read, value) for read, value in trace.rtl_lock_reads if cycle[0] <= read <= cycle[-1]]
    figures = {"lock_cycles": None, "drops": 0, "slips": 0, "travel_ui": 0.0,
               "integ_ppm": integ_ppm(run["integ"][span][-1]), "reads": len(reads),
               "lock_reads": sum(1 for _, value in reads if value),
               "moved_ui": float(error[-1] - error[0]), "cycles": int(span.sum()),
               "hold_cycles": 0, "hold_reads": 0, "away_ui": 0.0, "away_cycles": 0, "away_reads": 0}
    if locked.any():
        first = int(np.argmax(locked))
        held = locked[first:]
        figures["lock_cycles"] = int(cycle[first] - release)
        figures["drops"] = int(np.sum(held[1:] < held[:-1]))
        figures["slips"] = int(np.sum(np.diff(slip[first:]) != 0))
        stretches = np.split(np.arange(first, len(held) + first),
                             np.flatnonzero(np.diff(held.astype(int))) + 1)
        figures["travel_ui"] = max(float(np.ptp(error[part])) for part in stretches if locked[part[0]])

        # distance from the phase at the first lock
        last = min(int(cycle[first]) + TRAVEL_HOLD - 1, int(cycle[-1]))
        travel = lock_travel(cycle, error, locked, reads, cycle[first], last)
        figures["hold_cycles"] = last - int(cycle[first]) + 1
        figures["away_ui"] = travel["moved_ui"]
        figures["away_cycles"] = travel["far_cycles"]
        figures["hold_reads"] = travel["reads"]
        figures["away_reads"] = travel["far_reads"]
    return figures


def travel_failures(figures, where):
    """Phase lock set, in the model or in a STATUS read, while the phase lay
    TRAVEL_LIMIT_UI or more from its value at the first lock."""
    if figures["lock_cycles"] is None:
        return []
    if not figures["hold_reads"]:
        raise BenchCheckError(f"{where}: no STATUS read in the {figures['hold_cycles']} cycles after the first lock")
    if not figures["away_cycles"] and not figures["away_reads"]:
        return []
    return [f"{where}: phase lock set in {figures['away_cycles']} cycles and CDR_LOCK read set in "
            f"{figures['away_reads']} of {figures['hold_reads']} STATUS reads while the phase lay "
            f"{TRAVEL_LIMIT_UI:.0f} UI or more from its value at the first lock, in the {figures['hold_cycles']} "
            f"cycles from it (the phase moving up to {figures['away_ui']:.2f} UI from that value)"]


def travel_text(figures):
    return (f"phase up to {figures['away_ui']:.2f} UI from its value at the first lock in the "
            f"{figures['hold_cycles']} cycles from it, with phase lock set in {figures['away_cycles']} cycles and "
            f"CDR_LOCK in {figures['away_reads']} STATUS reads at {TRAVEL_LIMIT_UI:.0f} UI or more")


async def manual_cases(dut, cases):
    """cases: (fraction of the slew limit, initial phase in UI). Phase lock
    within LOCK_DEADLINE cycles of the release, then held with no symbol
    slip to the end of the run, at least HOLD_CYCLES more, and never set
    while the phase lies TRAVEL_LIMIT_UI or more from its value at the first
    lock in the TRAVEL_HOLD cycles from it."""
    failures = []
    bench = None
    slowest = 0
    for index, (fraction, phase) in shard(cases):
        ppm = fraction * slew_limit_ppm()
        bench, trace, release = await manual_run(dut, bench, ppm, phase, MANUAL_SEED + index, MANUAL_CYCLES)
        check_slew(trace)
        where = f"{fraction:+.1f} of the slew limit ({ppm:+.1f} ppm) from {phase:.2f} UI"
        if release is None:
            raise BenchCheckError(f"{where}: the data path was not released")
        figures = manual_figures(trace, release)
        dut._log.info(f"{where}: phase lock after {figures['lock_cycles']} cycles, drops {figures['drops']}, "
                      f"slips after lock {figures['slips']}, phase travel while locked {figures['travel_ui']:.2f} "
                      f"UI, phase moved {figures['moved_ui']:+.1f} UI against the data in {figures['cycles']} "
                      f"cycles, integrator {figures['integ_ppm']:+.2f} ppm at the end, CDR_LOCK in "
                      f"{figures['lock_reads']} of {figures['reads']} STATUS reads, {travel_text(figures)}")
        bench_check(model_differences(trace.mismatches[:3]), where)
        if figures["lock_cycles"] is not None and figures["lock_cycles"] <= LOCK_DEADLINE \
                and figures["hold_cycles"] < TRAVEL_HOLD:
            raise BenchCheckError(f"{where}: the run ends {figures['hold_cycles']} cycles after the lock, "
                                  f"before {TRAVEL_HOLD}")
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
        failures.extend(travel_failures(figures, where))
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


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def acq_manual_precursor_relock(dut):
    """Two manual acquisitions at +0.5 of the slew limit, from 0.2 UI and,
    after a data-path reset set RELOCK_AFTER cycles after the first release,
    from 0.7 UI with the loop starting from the code it held. Each must set
    phase lock within LOCK_DEADLINE cycles of its release and never hold it
    while the phase lies TRAVEL_LIMIT_UI or more from its value at the first
    lock, over the TRAVEL_HOLD cycles from that lock. The first acquisition
    ends at the second reset, so it has RELOCK_AFTER cycles for both."""
    ppm = RELOCK_FRACTION * slew_limit_ppm()
    tail = LOCK_DEADLINE + TRAVEL_HOLD + RELEASE_MARGIN
    line = Line(MANUAL_CURSORS, MANUAL_NOISE, 0.0, RELOCK_PHASES[0], RELOCK_SEED)
    bench = Bench(dut, channel=line.channel, max_cycles=RELOCK_AFTER + tail + 300, seed=RELOCK_SEED)
    await bench.reset()
    await bench.write(fe.ADDR_ENABLE, ENABLE_ALL)
    written = await data_path_reset(bench, line, ppm, RELOCK_PHASES[0])
    trace = Traced(bench)
    await run_polled(bench, trace, 2 * RELEASE_MARGIN)
    first_release = trace.release(written)
    if first_release is None:
        raise BenchCheckError("the data path was not released after the first reset")

    # second reset, its write landing exactly RELOCK_AFTER cycles after the release
    edge = first_release + RELOCK_AFTER
    await poll_until(bench, edge - 6)
    trace.take()
    written = await data_path_reset(bench, line, ppm, RELOCK_PHASES[1], edge=edge)
    await run_polled(bench, trace, tail)
    check_slew(trace)
    second_release = trace.release(written)
    first_end = trace.reset_after(first_release)
    if second_release is None or first_end is None:
        raise BenchCheckError(f"the data path was not reset and released again after the write at edge {edge}")

    failures = []
    for number, (phase, release, end) in enumerate(((RELOCK_PHASES[0], first_release, first_end),
                                                    (RELOCK_PHASES[1], second_release, None)), start=1):
        where = (f"acquisition {number} at {RELOCK_FRACTION:+.1f} of the slew limit ({ppm:+.1f} ppm) from "
                 f"{phase:.2f} UI")
        figures = manual_figures(trace, release, end)
        dut._log.info(f"{where}: released in cycle {release}, phase lock after {figures['lock_cycles']} cycles, "
                      f"drops {figures['drops']}, slips after lock {figures['slips']}, phase travel while locked "
                      f"{figures['travel_ui']:.2f} UI, phase moved {figures['moved_ui']:+.1f} UI against the data in "
                      f"{figures['cycles']} cycles, integrator {figures['integ_ppm']:+.2f} ppm at the end, "
                      f"CDR_LOCK in {figures['lock_reads']} of {figures['reads']} STATUS reads, {travel_text(figures)}")
        deadline = LOCK_DEADLINE if end is None else min(LOCK_DEADLINE, end - release)
        if figures["lock_cycles"] is None:
            failures.append(f"{where}: no phase lock in {figures['cycles']} cycles, the phase moving "
                            f"{figures['moved_ui']:+.1f} UI against the data")
        elif figures["lock_cycles"] > deadline:
            failures.append(f"{where}: phase lock after {figures['lock_cycles']} cycles, past {deadline}")
        elif end is None and figures["hold_cycles"] < TRAVEL_HOLD:
            raise BenchCheckError(f"{where}: the run ends {figures['hold_cycles']} cycles after the lock, "
                                  f"before {TRAVEL_HOLD}")
        failures.extend(travel_failures(figures, where))
    bench_check(model_differences(trace.mismatches[:3]), "relock")
    assert not failures, "\n".join(failures)


async def run_to_lock(bench, trace, start, last):
    """Polls STATUS and compares with the model until the model sets phase
    lock in or after cycle start, or up to cycle last. Returns the lock
    cycle, None without one."""
    seen = 0
    while True:
        for index in range(seen, len(trace.cycle)):
            if trace.locked[index] and trace.cycle[index] >= start:
                return trace.cycle[index]
        seen = len(trace.cycle)
        if bench.cycle >= last:
            return None
        await run_polled(bench, trace, min(LOCK_POLL, last - bench.cycle))


async def acquisitions(dut, bench, ppm, phases, seed, from_reset=False):
    """Acquisitions on the pre-cursor channel at ppm, one per phase given.
    The first starts after ENABLE = 0x7 in the first cycle after the
    hardware reset, with the line at ppm and the first phase from the reset
    on if from_reset is set, else through a data-path reset that sets them.
    Each later one is a data-path reset that
    sets the line to its phase, so the loop starts from the code it held.
    Each acquisition runs until TRAVEL_HOLD cycles after its first phase
    lock, or LOCK_DEADLINE + TRAVEL_HOLD cycles without one, and the next
    data-path reset lands at its end. Returns the bench, the trace and the
    phase, start and end cycle of each acquisition (end None for the last)."""
    line = Line(MANUAL_CURSORS, MANUAL_NOISE, ppm if from_reset else 0.0, phases[0], seed)
    budget = len(phases) * (LOCK_DEADLINE + 2 * TRAVEL_HOLD + 100) + 300
    bench = await enabled_run(dut, bench, line, seed, budget)
    written = None if from_reset else await data_path_reset(bench, line, ppm, phases[0])
    start = bench.cycle
    trace = Traced(bench)
    starts = []
    for number, phase in enumerate(phases):
        if number:
            await poll_until(bench, end - 6)
            trace.take()
            written = await data_path_reset(bench, line, ppm, phase, edge=end)
        if written is not None:
            await run_polled(bench, trace, 2 * RELEASE_MARGIN)
            start = trace.release(written)
            if start is None:
                raise BenchCheckError(f"acquisition {number + 1}: the data path was not released")
        starts.append(start)
        # the search stops short of the end without a lock, so the next reset can still land there
        lock = await run_to_lock(bench, trace, start, start + LOCK_DEADLINE + TRAVEL_HOLD - LOCK_POLL)
        end = (start + LOCK_DEADLINE if lock is None else lock) + TRAVEL_HOLD
    if bench.cycle < end:
        await run_polled(bench, trace, end - bench.cycle)
    check_slew(trace)
    spans = []
    for number, (phase, start) in enumerate(zip(phases, starts)):
        last = number == len(phases) - 1
        spans.append((phase, start, None if last else trace.reset_after(start)))
    return bench, trace, spans


def lock_stretches(trace, start, end=None):
    """Every phase lock set from cycle start up to end (to the end of the
    trace without it): its cycle counted from start and the lock_travel
    figures over the TRAVEL_HOLD cycles from it, or fewer where the lock
    falls or the span ends before, measured from the phase in the cycle the
    lock was set."""
    run = trace.arrays()
    span = run["cycle"] >= start
    if end is not None:
        span &= run["cycle"] < end
    cycle = run["cycle"][span]
    locked = run["locked"][span]
    error = run["error_ui"][span]
    if np.any(np.diff(cycle) != 1):
        raise BenchCheckError(f"the trace from cycle {start} is not one record per cycle")
    reads = [(read, value) for read, value in trace.rtl_lock_reads if cycle[0] <= read <= cycle[-1]]
    rises = np.flatnonzero(locked & ~np.concatenate(([False], locked[:-1])))
    stretches = []
    for rise in rises:
        falls = np.flatnonzero(~locked[rise:])
        held_to = rise + (int(falls[0]) if len(falls) else len(locked) - rise) - 1
        last = min(int(cycle[rise]) + TRAVEL_HOLD - 1, int(cycle[held_to]))
        figures = lock_travel(cycle, error, locked, reads, cycle[rise], last)
        figures["lock_cycles"] = int(cycle[rise] - start)
        figures["held_cycles"] = last - int(cycle[rise]) + 1
        stretches.append(figures)
    return stretches, int(span.sum())


def acquisition_report(trace, spans):
    """Lock cycles of every lock and the largest travel while one stood, per
    acquisition, and the failures: a first lock missing or later than
    LOCK_DEADLINE cycles after the start, and a lock that stands while the
    phase lies TRAVEL_LIMIT_UI or more from its value at that lock."""
    rows = []
    failures = []
    for number, (phase, start, end) in enumerate(spans, start=1):
        stretches, cycles = lock_stretches(trace, start, end)
        locks = [stretch["lock_cycles"] for stretch in stretches]
        travel = max((stretch["travel_ui"] for stretch in stretches), default=0.0)
        rows.append({"phase": phase, "locks": locks, "travel_ui": travel, "cycles": cycles})
        where = f"acquisition {number} from {phase:.2f} UI"
        if not locks:
            failures.append(f"{where}: no phase lock in {cycles} cycles")
        elif locks[0] > LOCK_DEADLINE:
            failures.append(f"{where}: phase lock after {locks[0]} cycles, past {LOCK_DEADLINE}")
        for stretch in stretches:
            if not stretch["reads"]:
                raise BenchCheckError(f"{where}: no STATUS read while the lock set after "
                                      f"{stretch['lock_cycles']} cycles stood")
            if stretch["far_cycles"] or stretch["far_reads"]:
                failures.append(f"{where}: the lock set after {stretch['lock_cycles']} cycles stands in "
                                f"{stretch['far_cycles']} cycles (model) and {stretch['far_reads']} of "
                                f"{stretch['reads']} STATUS reads with the phase {TRAVEL_LIMIT_UI:.0f} UI or more "
                                f"from its value at that lock, up to {stretch['travel_ui']:.2f} UI")
    return rows, failures


def report_text(rows):
    return "; ".join(f"acquisition {number} from {row['phase']:.2f} UI: locks after {row['locks']} cycles, "
                     f"travel while locked up to {row['travel_ui']:.2f} UI"
                     for number, row in enumerate(rows, start=1))


async def acquisition_case(dut, ppm, phases, seed, from_reset=False):
    bench, trace, spans = await acquisitions(dut, None, ppm, phases, seed, from_reset)
    rows, failures = acquisition_report(trace, spans)
    where = f"{ppm:+.2f} ppm ({ppm / slew_limit_ppm():+.3f} of the slew limit), seed {seed}"
    dut._log.info(f"{where}: starts in cycles {[start for _, start, _ in spans]}, {report_text(rows)}, "
                  f"integrator {integ_ppm(trace.integ[-1]):+.2f} ppm at the end")
    bench_check(model_differences(trace.mismatches[:3]), where)
    assert not failures, "\n".join(f"{where}, {failure}" for failure in failures)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def acq_manual_precursor_pair(dut):
    """Two manual acquisitions at +0.4 of the slew limit, from 0.38 UI and
    then, with the loop starting from the code it held, from 0.88 UI."""
    await acquisition_case(dut, PAIR_PPM[BUILD], PAIR_PHASES, PAIR_SEED)


@cocotb.test(timeout_time=200, timeout_unit="ms")
async def acq_manual_precursor_from_reset(dut):
    """The line at +0.7 of the slew limit and 0.72 UI from the hardware
    reset on, and ENABLE = 0x7 after it, the start counted from that write."""
    await acquisition_case(dut, LATE_PPM[BUILD], (LATE_PHASE,), LATE_SEED, from_reset=True)


def pair_cases():
    """(fraction of the slew limit, phases, seed): PAIR_DENSE_SEEDS pairs at
    each offset of PAIR_DENSE_FRACTIONS and PAIR_SPARSE_SEEDS at every other
    offset of MANUAL_FRACTIONS, each from two phases drawn from its seed."""
    cases = []
    for fraction in MANUAL_FRACTIONS:
        count = PAIR_DENSE_SEEDS if fraction in PAIR_DENSE_FRACTIONS else PAIR_SPARSE_SEEDS
        for _ in range(count):
            seed = PAIR_LONG_SEED + len(cases)
            rng = np.random.default_rng(seed)
            cases.append((fraction, tuple(round(float(phase), 2) for phase in rng.uniform(0.0, 1.0, 2)), seed))
    return cases


@cocotb.test(timeout_time=6000, timeout_unit="ms")
async def acq_manual_precursor_pairs_long(dut):
    """Pairs of manual acquisitions as in acq_manual_precursor_pair over
    the offsets of MANUAL_FRACTIONS. Every failing pair is reported in one
    line."""
    failed = []
    bench = None
    cases = shard(pair_cases())
    for _, (fraction, phases, seed) in cases:
        ppm = fraction * slew_limit_ppm()
        bench, trace, spans = await acquisitions(dut, bench, ppm, phases, seed)
        rows, failures = acquisition_report(trace, spans)
        where = (f"{fraction:+.1f} of the slew limit ({ppm:+.1f} ppm) from {phases[0]:.2f} and {phases[1]:.2f} UI, "
                 f"seed {seed}")
        dut._log.info(f"{where}: {report_text(rows)}{', FAILS' if failures else ''}")
        bench_check(model_differences(trace.mismatches[:3]), where)
        if failures:
            failed.append(f"{where}: locks after {rows[0]['locks']} and {rows[1]['locks']} cycles, travel while "
                          f"locked up to {rows[0]['travel_ui']:.2f} and {rows[1]['travel_ui']:.2f} UI ("
                          + "; ".join(failures) + ")")
    dut._log.info(f"{len(cases)} pairs, {len(failed)} failing")
    assert not failed, f"{len(failed)} of {len(cases)} pairs fail:\n" + "\n".join(failed)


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


def valid_gaps(bench, found, where, cycles=AUTO_HOLD):
    """Cycles, counted from the first valid codeword, of the given number of
    cycles from it in which some lane is not valid."""
    if found is None:
        return []
    held = bench.records[found:found + cycles]
    if len(held) < cycles:
        raise BenchCheckError(f"{where}: {len(held)} cycles recorded after the first valid codeword, "
                              f"not {cycles}")
    every_lane = (1 << LANES) - 1
    return [offset for offset, record in enumerate(held) if record["valid"] != every_lane]


async def auto_cases(dut, cases):
    """cases: (post-cursor, fraction of the slew limit). Hardware reset,
    SEQ_CTRL = 0x401 (AUTO at the reset LOCK_LIMIT), every other register at
    reset; a valid codeword within B of the entry into CDR acquire, with the
    checks of every bring-up (payload by latency, model word for word), then
    valid on every lane in each of the AUTO_HOLD cycles from the first valid
    codeword, and every valid codeword right."""
    failures = []
    bench = None
    for index, (post, fraction) in shard(cases):
        seed = AUTO_SEED + index
        rng = np.random.default_rng(seed)
        ppm = fraction * slew_limit_ppm()
        line = Line(pre_cursor_cursors(post), AUTO_NOISE, ppm, float(rng.uniform(-0.5, 0.5)), seed,
                    adc_offset=int(rng.integers(0, tx.PAIR_SYMS)))
        bench, start, found = await bring_up(dut, bench, line, seed=seed, extra_cycles=AUTO_HOLD - TRAFFIC)
        if found is not None:
            await bench.cycles(AUTO_HOLD)
        status = await read_seq(bench)
        where = (f"channel {pre_cursor_cursors(post)} at {fraction:+.1f} of the slew limit ({ppm:+.1f} ppm) from "
                 f"{line.channel.cfg.initial_phase_ui:+.2f} UI")
        failures.extend(convergence_failures(bench, line, start, found, where, misdecode_fraction=0.0))
        gaps = valid_gaps(bench, found, where)
        if gaps:
            failures.append(f"{where}: valid clear on a lane in {len(gaps)} of the {AUTO_HOLD} cycles from the "
                            f"first valid codeword, first {gaps[0]} cycles after it")
        entries = step_entries(bench, seq.CDR_ACQUIRE) if len(bench.model_out) == len(bench.records) else []
        restarts = {CAUSE_NAMES[cause]: count for cause, count in status["restarts"].items() if count}
        held = "" if found is None else f", valid clear on a lane in {len(gaps)} of the {AUTO_HOLD} cycles after it"
        dut._log.info(f"{where}: first valid {None if found is None else found - start} cycles after AUTO "
                      f"(B {BOUND}){held}, entries into CDR acquire at {[entry - start for entry in entries[:6]]}, "
                      f"restarts by cause {restarts}, step {seq.STEP_NAMES[status['step']]} at the end")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def acq_auto_precursor(dut):
    await auto_cases(dut, AUTO_CI)


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def acq_auto_precursor_long(dut):
    await auto_cases(dut, [(post, fraction) for post in AUTO_POST_CURSORS for fraction in AUTO_FRACTIONS])
