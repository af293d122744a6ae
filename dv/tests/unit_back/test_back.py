import cocotb
import numpy as np

from back_bench import (BUILD, CONFIRM, HUNT, LANES, LOCKED, SYMS, Forcer, make_levels, start,
                        sweep_bound)


@cocotb.test()
async def lock_at_far_offset(dut):
    """Random payload at an offset that needs the last window word, locks and stays."""
    offset = 153 if BUILD == "large" else 155
    bench = await start(dut, make_levels(offset, seed=1), seed=1)
    bench.chase = 1
    locked = await bench.run(sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked, "no lock within the sweep bound"
    await bench.run(200)
    bench.assert_clean()
    assert bench.model.state == LOCKED and bench.model.offset == offset
    assert bench.model.moves == 1 and bench.model.losses == 0


@cocotb.test()
async def lock_idle_payloads(dut):
    """All-zero and all-one payloads lock only at the true offset."""
    for seed, (payload, offset) in enumerate((("zeros", 37), ("ones", 121))):
        bench = await start(dut, make_levels(offset, payload=payload, seed=seed), seed=seed,
                            clock=seed == 0)
        locked = await bench.run(sweep_bound(), until=lambda out: out["state"] == LOCKED)
        assert locked, f"{payload}: no lock"
        await bench.run(100)
        bench.assert_clean()
        assert bench.model.offset == offset and bench.model.moves == 1, payload


@cocotb.test()
async def precode_switch(dut):
    """A precoded stream locks only after PRECODE_EN is set, the switch is checked per symbol."""
    offset = 70
    bench = await start(dut, make_levels(offset, precode=True, seed=3), seed=3)
    await bench.run(2 * sweep_bound())
    assert bench.model.state == HUNT and bench.model.moves == 0
    bench.precode = 1
    locked = await bench.run(sweep_bound() + 40, until=lambda out: out["state"] == LOCKED)
    assert locked, "no lock after the precoding switch"
    await bench.run(100)
    bench.assert_clean()
    assert bench.model.offset == offset


@cocotb.test()
async def loss_restart_and_enable(dut):
    """Errors drop lock, a restart and HUNT_EN gate the hunt, and the lock returns."""
    offset = 11
    levels = make_levels(offset, seed=4)
    bench = await start(dut, levels, seed=4)
    locked = await bench.run(sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked

    # random symbols over a stretch of the stream
    begin = (bench.cycle - 23 + 20) * SYMS
    noise = np.random.default_rng(5).integers(0, 4, 200 * SYMS)
    levels[begin:begin + len(noise)] = noise
    await bench.run(120)
    assert bench.model.losses == 1 and bench.model.state != LOCKED

    # hunt held off, then released
    bench.hunt_enable = 0
    await bench.run(sweep_bound())
    assert bench.model.state == HUNT
    bench.hunt_enable = 1
    locked = await bench.run(2 * sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked and bench.model.offset == offset

    # restart from lock, then back-to-back restarts
    bench.restart = 1
    await bench.run(1)
    for _ in range(6):
        await bench.run(3)
        bench.restart = 1
    locked = await bench.run(2 * sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked and bench.model.offset == offset
    assert bench.model.losses == 1
    bench.assert_clean()


@cocotb.test()
async def confirm_boundary(dut):
    """An uncorrectable 32nd codeword fails confirmation, the 33rd enters the window."""
    offset = 90
    bench = await start(dut, make_levels(offset, seed=6, cycles=4000), seed=6)
    forcer = Forcer({CONFIRM}, "uncorrectable", 1, [31])
    bench.hook = forcer
    forcer.active = True
    await bench.run(sweep_bound(), until=lambda out: bench.model.state == CONFIRM)
    await bench.run(60)
    assert bench.model.state == HUNT and bench.model.losses == 0 and bench.model.moves == 1

    # next sweep: the 33rd codeword, the first in the window, is uncorrectable
    forcer.active = False
    window = Forcer({CONFIRM, LOCKED}, "uncorrectable", 1, [32])
    window.active = True
    bench.hook = window
    locked = await bench.run(2 * sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked and bench.model.moves == 2
    await bench.run(40 // LANES)
    assert bench.model.state == LOCKED and sum(bench.model.window) == 1
    bench.assert_clean()


@cocotb.test()
async def loss_thresholds(dut):
    """Seven uncorrectable in 64 keep lock and eight drop it, likewise 63 and 64 without a zero syndrome."""
    offset = 5
    bench = await start(dut, make_levels(offset, seed=7, cycles=6000), seed=7)
    locked = await bench.run(sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked

    # seven spread over 64 codewords, then an eighth 64 codewords after the first
    bench.hook = Forcer({LOCKED}, "uncorrectable", 1, [0, 9, 18, 27, 36, 45, 54, 64])
    bench.hook.active = True
    per_cycle = LANES
    await bench.run(120 // per_cycle)
    assert bench.model.state == LOCKED and bench.model.losses == 0
    bench.hook = Forcer({LOCKED}, "uncorrectable", 1, [0, 8, 16, 24, 32, 40, 48, 56])
    bench.hook.active = True
    await bench.run(80 // per_cycle)
    assert bench.model.losses == 1 and bench.model.state != LOCKED
    bench.hook = None

    locked = await bench.run(2 * sweep_bound(), until=lambda out: out["state"] == LOCKED)
    assert locked
    bench.hook = Forcer({LOCKED}, "syndrome_zero", 0, range(63))
    bench.hook.active = True
    await bench.run(160 // per_cycle)
    assert bench.model.state == LOCKED and bench.model.losses == 1
    bench.hook = Forcer({LOCKED}, "syndrome_zero", 0, range(64))
    bench.hook.active = True
    await bench.run(160 // per_cycle)
    assert bench.model.losses == 2 and bench.model.state != LOCKED
    bench.assert_clean()
