import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from bench import (BOUND, BUILD, LATENCY, TAPS, TRAFFIC, access_cycle, bring_up, convergence_failures,
                   detector_errors, link_for, model_check, payload_check, random_state, rate_exceeds,
                   rate_interval, read_adapted, read_lock, read_seq, step_entries, wait_valid)
from dv.model import frontend as fe
from dv.model import seq

CI_CHANNELS = {"small": (0.3, 0.5, 0.7), "large": (0.5,)}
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

    failures.extend(model_check(bench, limit=8))
    release = next(i for i in range(held + 1, len(bench.records)) if bench.model_out[i]["dp_rst_n"])
    access = bench.records[release].get("apb")
    if not (access and access["penable"] and not access["pwrite"]):
        failures.append(f"no access in cycle {bench.records[release]['cycle']}, the first out of the data-path reset")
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
    assert not bench.slew_violations()
    assert not failures, "\n".join(failures)


# 4. loss of signal and return
LOS_CYCLES = 3000


def los_window_cycles():
    window_log2 = seq.SEQ_REGISTERS[seq.ADDR_SEQ_LOS_CFG][1] & 0xF
    return 2 * (1 << window_log2) + 5


async def loss_cases(dut, cases):
    failures = []
    bench = None
    for index, (ratio, kind, rms) in enumerate(cases):
        seed = 360 + index
        link = link_for(ratio, seed)
        bench, start, found = await bring_up(dut, bench, link, seed=seed,
                                             extra_cycles=LOS_CYCLES + BOUND + 2 * TRAFFIC)
        await bench.cycles(TRAFFIC)
        lost = bench.force_input(kind, LOS_CYCLES, rms=rms)
        await bench.cycles(LOS_CYCLES // 2)
        during = await read_seq(bench)
        back = lost + LOS_CYCLES
        await bench.cycles(back - len(bench.records))
        again = await wait_valid(bench, los_window_cycles() + 2 * BOUND, back)
        if again is not None:
            await bench.cycles(TRAFFIC)
        final = await read_seq(bench)
        name = f"channel {ratio}, input {kind} for {LOS_CYCLES} cycles"
        mismatches = model_check(bench, limit=6)
        failures.extend(f"{name}: {text}" for text in mismatches)
        entries = step_entries(bench, seq.CDR_ACQUIRE) if len(bench.model_out) == len(bench.records) else []
        last_entry = max([e for e in entries if again is None or e < again], default=None)
        dut._log.info(f"{name}: during the loss {during}, valid again {None if again is None else again - back} "
                      f"cycles after the return, {None if again is None or last_entry is None else again - last_entry} "
                      f"after the last entry into CDR acquire (bound {BOUND}), final {final}")
        if found is None:
            failures.append(f"{name}: no valid codeword before the loss")
        if not during["signal_low"] or during["step"] != seq.CDR_ACQUIRE or during["restarts"][seq.CAUSE_LOS] < 1:
            failures.append(f"{name}: during the loss {during}, expected SIGNAL_LOW in CDR acquire after a LOS restart")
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
            right, problems = payload_check(bench, link, again)
            failures.extend(f"{name}: {text}" for text in problems)
        if final["step"] != seq.DATA_VALID:
            failures.append(f"{name}: final step {seq.STEP_NAMES[final['step']]}")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def seq_loss_of_signal(dut):
    await loss_cases(dut, [(0.5, "zero", 0.0)])


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def seq_loss_of_signal_long(dut):
    await loss_cases(dut, [(ratio, kind, 1.5) for ratio in ALL_CHANNELS for kind in ("zero", "noise")])
