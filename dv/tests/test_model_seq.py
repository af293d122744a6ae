import numpy as np
import pytest
from scipy import stats

from dv.model import frontend as fe
from dv.model import seq
from dv.model.rxdsp import RxdspModel

LOS_QUIET = {"signal_low": False, "magnitude": 0}
LOS_LOW = {"signal_low": True, "magnitude": 0}


def auto_model(**fields):
    model = seq.SeqModel()
    model.write(seq.ADDR_SEQ_CTRL, model.values[seq.ADDR_SEQ_CTRL] | seq.CTRL_AUTO, 0xF)
    for addr, value in fields.items():
        model.write(getattr(seq, addr), value, 0xF)
    return model


def run(model, cycles, phase=True, eye=True, cw=False, los=LOS_QUIET, manual=None):
    """Steps with constant inputs; returns (step, outputs) per cycle."""
    manual = manual or seq.SeqManual()
    trace = []
    for _ in range(cycles):
        shown = model.step_code
        out = model.step(manual, phase, eye, cw, los)
        trace.append((shown, out))
    return trace


def entries(trace, step):
    return [i for i, (s, _) in enumerate(trace) if s == step and (i == 0 or trace[i - 1][0] != step)]


def test_register_reset_values_and_fields():
    model = seq.SeqModel()
    assert model.values[seq.ADDR_SEQ_CTRL] == 0x400 and model.lock_limit == 4 and not model.auto
    assert model.los_config() == (6, 8)
    model.write(seq.ADDR_SEQ_CTRL, 0xFFFF_FFFF, 0x1)
    assert model.values[seq.ADDR_SEQ_CTRL] == 0x403
    assert model.write_error(seq.ADDR_SEQ_STATUS) and not model.write_error(seq.ADDR_SEQ_LOS_CFG)
    assert not model.maps(0x834) and not model.maps(0x8FC) and model.maps(0x830)


def test_first_cycles_of_automatic_mode():
    model = auto_model()
    trace = run(model, 4)
    # rule 2 in the first cycle, then the entry pulses for exactly one cycle
    assert trace[0][0] == seq.IDLE
    assert trace[1][0] == seq.CDR_ACQUIRE
    first = trace[1][1]
    assert first.cdr_restart and first.start_load and not first.cdr_enable
    assert trace[2][1].cdr_enable and not trace[2][1].start_load and not trace[2][1].cdr_restart
    # no exit in the first cycle of a step, so phase lock leaves at T = 1
    assert trace[2][0] == seq.CDR_ACQUIRE and trace[3][0] == seq.EQ_ADAPT


def test_steps_and_dwell_lengths():
    model = auto_model(ADDR_SEQ_EQ_DWELL=3, ADDR_SEQ_EST_DWELL=2)
    trace = run(model, 400, cw=False)
    eq = entries(trace, seq.EQ_ADAPT)[0]
    est = entries(trace, seq.EST_ADAPT)[0]
    lock = entries(trace, seq.CW_LOCK)[0]
    assert est - eq == 16 * 3 + 1
    assert lock - est == 16 * 2 + 1
    assert trace[lock][1].hunt_restart and trace[lock][1].hunt_enable
    for step, out in trace:
        assert out.output_enable == (step == seq.DATA_VALID)
        if step == seq.EQ_ADAPT:
            assert out.adapt_run == seq.GROUP_TAPS and not out.eye_arm
        if step == seq.EST_ADAPT:
            assert out.adapt_run == seq.GROUP_TAPS | seq.GROUP_ESTIMATES | seq.GROUP_LEVELS
        if step == seq.CW_LOCK:
            assert out.adapt_run == seq.GROUPS_ALL and out.eye_arm


def test_lock_timeouts_reach_the_limit():
    model = auto_model(ADDR_SEQ_EQ_DWELL=1, ADDR_SEQ_EST_DWELL=1, ADDR_SEQ_LOCK_TIMEOUT=2)
    trace = run(model, 37 + 4 * 33 + 1, cw=False)
    lock = [i for i, (_, out) in enumerate(trace) if out.hunt_restart]
    acquire = [i for i, (_, out) in enumerate(trace) if out.start_load]
    # acquire at 1, equalizer at 3, estimates at 20, lock at 37, then four
    # lock steps of 33 cycles and a new attempt
    assert lock == [37, 70, 103, 136] and acquire == [1, 169]
    assert model.restarts[seq.CAUSE_LOCK_TIMEOUT] == 3 and model.restarts[seq.CAUSE_LOCK_LIMIT] == 1
    assert model.cause == seq.CAUSE_LOCK_LIMIT and model.lock_timeouts == 0


@pytest.mark.parametrize("limit", [0, 1, 2, 15])
def test_lock_limit_zero_and_one_restart_at_first_timeout(limit):
    model = auto_model(ADDR_SEQ_EQ_DWELL=1, ADDR_SEQ_EST_DWELL=1, ADDR_SEQ_LOCK_TIMEOUT=1)
    model.write(seq.ADDR_SEQ_CTRL, seq.CTRL_AUTO | limit << 8, 0xF)
    trace = run(model, 800)
    lock = entries(trace, seq.CW_LOCK)
    acquire = entries(trace, seq.CDR_ACQUIRE)
    steps = max(limit, 1)
    assert acquire[1] - lock[0] == steps * 17


def test_valid_only_with_codeword_lock_and_losses():
    model = auto_model(ADDR_SEQ_EQ_DWELL=1, ADDR_SEQ_EST_DWELL=1)
    run(model, 60, cw=True)
    assert model.step_code == seq.DATA_VALID
    # loss of codeword lock: back to the lock step, with the hunt restarted
    trace = run(model, 3, cw=False)
    assert trace[0][1].output_enable
    assert trace[1][0] == seq.CW_LOCK and trace[1][1].hunt_restart and not trace[1][1].output_enable
    assert model.cause == seq.CAUSE_CW_LOSS
    run(model, 3, cw=True)
    assert model.step_code == seq.DATA_VALID
    # loss of signal: back to CDR acquire, which it holds while the signal is low
    trace = run(model, 50, los=LOS_LOW, cw=True)
    assert trace[1][0] == seq.CDR_ACQUIRE and trace[1][1].start_load
    assert all(s == seq.CDR_ACQUIRE for s, _ in trace[1:])
    assert model.cause == seq.CAUSE_LOS and model.restarts[seq.CAUSE_LOS] == 1
    trace = run(model, 3, cw=True)
    assert trace[1][0] == seq.EQ_ADAPT
    # loss of phase lock
    run(model, 60, cw=True)
    trace = run(model, 2, phase=False, cw=True)
    assert trace[1][0] == seq.CDR_ACQUIRE and model.cause == seq.CAUSE_PHASE_LOSS


def test_eye_loss_restarts_the_equalizer_step():
    model = auto_model(ADDR_SEQ_EQ_DWELL=1, ADDR_SEQ_EST_DWELL=1)
    run(model, 60, cw=True)
    assert model.step_code == seq.DATA_VALID
    trace = run(model, 3, eye=False, cw=True)
    assert trace[1][0] == seq.EQ_ADAPT and model.cause == seq.CAUSE_EYE_LOSS
    # the eye-seen bit clears while eye lock is not armed
    assert not model.eye_seen


def test_second_eye_loss_of_an_attempt_reloads_the_start_set():
    model = auto_model(ADDR_SEQ_EQ_DWELL=1, ADDR_SEQ_EST_DWELL=1, ADDR_SEQ_LOCK_TIMEOUT=20)
    run(model, 60, cw=True)
    assert model.step_code == seq.DATA_VALID
    # codeword and eye lock lost together: the first eye loss repeats the equalizer step
    trace = run(model, 3, eye=False, cw=False)
    assert trace[1][0] == seq.EQ_ADAPT and model.cause == seq.CAUSE_EYE_LOSS
    run(model, 40, eye=True, cw=False)
    assert model.step_code == seq.CW_LOCK and model.eye_seen
    # a second one before DATA_VALID restarts from CDR acquire with the start set
    trace = run(model, 2, eye=False, cw=False)
    assert trace[1][0] == seq.CDR_ACQUIRE and trace[1][1].start_load
    assert model.cause == seq.CAUSE_EYE_LOSS and model.restarts[seq.CAUSE_EYE_LOSS] == 2
    # reaching DATA_VALID again allows one more equalizer restart
    run(model, 80, cw=True)
    assert model.step_code == seq.DATA_VALID
    trace = run(model, 2, eye=False, cw=True)
    assert trace[1][0] == seq.EQ_ADAPT and model.restarts[seq.CAUSE_EYE_LOSS] == 3


def test_eye_gate_and_estimate_timeout():
    model = auto_model(ADDR_SEQ_EQ_DWELL=1, ADDR_SEQ_EST_DWELL=1, ADDR_SEQ_EST_TIMEOUT=4)
    model.write(seq.ADDR_SEQ_CTRL, seq.CTRL_AUTO | seq.CTRL_EYE_GATE | 4 << 8, 0xF)
    trace = run(model, 200, eye=False)
    est = entries(trace, seq.EST_ADAPT)[0]
    assert trace[est + 16][1].eye_arm and not trace[est + 15][1].eye_arm
    assert trace[est + 65][0] == seq.CDR_ACQUIRE and model.restarts[seq.CAUSE_EST_TIMEOUT] >= 1


def test_cdr_timeout_and_los_hold():
    model = auto_model(ADDR_SEQ_CDR_TIMEOUT=2)
    trace = run(model, 120, phase=False)
    acquire = entries(trace, seq.CDR_ACQUIRE)
    # a repeat of the same step is an entry, with its pulse
    starts = [i for i, (_, out) in enumerate(trace) if out.start_load]
    assert starts[:3] == [1, 34, 67]
    assert acquire[0] == 1
    model = auto_model()
    trace = run(model, 40, los=LOS_LOW)
    assert all(s == seq.CDR_ACQUIRE for s, _ in trace[1:])


def test_clearing_auto_returns_to_manual():
    model = auto_model(ADDR_SEQ_EQ_DWELL=1, ADDR_SEQ_EST_DWELL=1)
    run(model, 60, cw=True)
    model.write(seq.ADDR_SEQ_CTRL, 0x400, 0xF)
    manual = seq.SeqManual(cdr_enable=True, output_enable=False, adapt_run=0x3)
    trace = run(model, 3, cw=True, manual=manual)
    assert trace[0][0] == seq.DATA_VALID and not trace[0][1].output_enable
    assert trace[1][0] == seq.IDLE and trace[1][1].adapt_run == 0x3 and trace[1][1].cdr_enable
    # T restarts from 0 in IDLE and counts there, K is cleared
    assert model.timer == 2 and model.lock_timeouts == 0


def test_reacquisition_bound():
    """A successful attempt whose lock comes in the last cycle before the
    M-th lock timeout reaches DATA_VALID within B of the entry, and a failing
    attempt enters CDR acquire again within B."""
    c, d, g, x, m = 3, 2, 2, 3, 3
    bound = 16 * (c + d + g + m * x) + 3 + m
    fields = dict(ADDR_SEQ_CDR_TIMEOUT=c, ADDR_SEQ_EQ_DWELL=d, ADDR_SEQ_EST_DWELL=g,
                  ADDR_SEQ_LOCK_TIMEOUT=x)
    model = auto_model(**fields)
    model.write(seq.ADDR_SEQ_CTRL, seq.CTRL_AUTO | m << 8, 0xF)
    for phase in (False, True):
        model = auto_model(**fields)
        model.write(seq.ADDR_SEQ_CTRL, seq.CTRL_AUTO | m << 8, 0xF)
        trace = run(model, 4 * bound, phase=phase)
        acquire = entries(trace, seq.CDR_ACQUIRE)
        starts = [i for i, (_, out) in enumerate(trace) if out.start_load]
        assert len(starts) >= 4 and all(b - a <= bound for a, b in zip(starts, starts[1:]))
        assert acquire[0] == starts[0]

    # phase lock only once the CDR timeout is reached, codeword lock only when
    # the last lock step is about to time out: the slowest success
    model = auto_model(**fields)
    model.write(seq.ADDR_SEQ_CTRL, seq.CTRL_AUTO | m << 8, 0xF)
    entry = None
    for cycle in range(2 * bound):
        step = model.step_code
        if step == seq.CDR_ACQUIRE and entry is None:
            entry = cycle
        phase = step != seq.CDR_ACQUIRE or model.timer >= 16 * c - 1
        cw = step == seq.CW_LOCK and model.lock_timeouts == m - 1 and model.timer >= 16 * x - 1
        model.step(seq.SeqManual(), phase, True, cw or step == seq.DATA_VALID, LOS_QUIET)
        if model.step_code == seq.DATA_VALID:
            break
    took = cycle + 1 - entry
    assert model.step_code == seq.DATA_VALID
    assert bound - 16 <= took <= bound


def test_miss_probability_formula():
    """p = 1 - (1 - s)^160 (1 - u)^32 at s = 1e-3 is 0.150, and the visits per
    lock step with the reset timeout are 12 (large) and 6 (small)."""
    s = 1e-3
    u = stats.binom.sf(2, 80, s)
    p = 1 - (1 - s) ** 160 * (1 - u) ** 32
    assert abs(p - 0.150) < 0.0005
    x = 0x80
    visits = {"large": (16 * x - 64) // 160, "small": (16 * x - 64) // 320}
    assert visits == {"large": 12, "small": 6}
    assert p ** visits["large"] < 1.4e-10 and abs(p ** visits["small"] - 1.1e-5) < 0.1e-5


def test_los_window_timing():
    n = 80
    los = seq.LosModel(n)
    words = [np.full(n, v) for v in (3, -3, 10, 10, 1, 1, 1, 1, 20, 20, 20, 20)]
    outs = []
    for cycle, word in enumerate(words + [np.zeros(n)] * 8):
        outs.append(los.step(word, cycle >= 0, 1, 5))
    # window of two words: words 0 and 1 end at cycle 1 + 3, M seen at cycle 5,
    # the flag at cycle 6
    assert outs[4]["magnitude"] == 0 and outs[5]["magnitude"] == 6 * n
    assert not outs[5]["signal_low"] and outs[6]["signal_low"]
    assert outs[7]["magnitude"] == 20 * n and not outs[8]["signal_low"]
    assert outs[9]["magnitude"] == 2 * n and outs[10]["signal_low"]
    # a threshold of 0 never flags
    quiet = seq.LosModel(n)
    assert not any(quiet.step(np.zeros(n), True, 0, 0)["signal_low"] for _ in range(10))


def lane_model():
    model = RxdspModel("small")
    zero = np.zeros(80, dtype=np.int64)
    for _ in range(4):
        model.step(True, zero)
    return model, zero


def write(model, word, addr, data):
    return model.step(True, word, {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr,
                                   "pwdata": data, "pstrb": 0xF})


def read(model, word, addr):
    return model.step(True, word, {"psel": 1, "penable": 1, "pwrite": 0, "paddr": addr,
                                   "pwdata": 0, "pstrb": 0})


def test_enable_refused_in_automatic_mode():
    model, zero = lane_model()
    assert not write(model, zero, fe.ADDR_ENABLE, 0xFF)["pslverr"]
    assert read(model, zero, fe.ADDR_ENABLE)["prdata"] == 0xFF
    write(model, zero, seq.ADDR_SEQ_CTRL, 0x401)
    assert write(model, zero, fe.ADDR_ENABLE, 0)["pslverr"]
    assert read(model, zero, fe.ADDR_ENABLE)["prdata"] == 0xFF
    status = read(model, zero, fe.ADDR_STATUS)["prdata"]
    assert status >> 4 & 1 and status >> 8 & 7 == seq.CDR_ACQUIRE
    assert read(model, zero, 0x834)["pslverr"]


def test_zero_input_raises_signal_low_in_the_lane():
    model, zero = lane_model()
    write(model, zero, seq.ADDR_SEQ_LOS_CFG, 0x0802)
    for _ in range(12):
        model.step(True, zero)
    value = read(model, zero, seq.ADDR_SEQ_STATUS)["prdata"]
    assert value >> 12 & 1
    busy = np.full(80, 20, dtype=np.int64)
    for _ in range(12):
        model.step(True, busy)
    assert not read(model, busy, seq.ADDR_SEQ_STATUS)["prdata"] >> 12 & 1
    assert read(model, busy, seq.ADDR_SEQ_LOS_STAT)["prdata"] == 4 * 80 * 40


def test_batched_detector_matches_the_cycle_model():
    from dv.model.mlsd import Mlsd
    from dv.model.rxdsp import BatchMlsd

    rng = np.random.default_rng(21)
    plain, batched = Mlsd("small"), BatchMlsd("small")
    expect = fe.target_table(fe.DetConfig())
    for cycle in range(120):
        word = rng.integers(-128, 128, 80)
        rst_n = not 50 <= cycle < 53
        a = plain.step(word, expect, cycle % 4, rst_n)
        b = batched.step(word, expect, cycle % 4, rst_n)
        assert np.array_equal(a[0], b[0]) and np.array_equal(a[1], b[1])


def test_lazy_back_end_matches_the_eager_one():
    """The lazy model replays the inputs it kept when the hunt starts; every
    output from then on equals that of the model that ran all along."""
    from dv.model import gen_channels, tx
    from dv.model.channel import Channel, ChannelConfig

    case = gen_channels.load_case(0.5)
    outs = []
    for lazy in (False, True):
        channel = Channel(ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"],
                                        noise_rms=0.5, initial_phase_ui=0.0, seed=3), 80, 16)
        stream = tx.TxStream(offset=(9 - channel.sym_base) % tx.PAIR_SYMS, seed=3)
        channel.source = stream.levels
        channel.reset()
        model = RxdspModel("small", detector=True, lazy=lazy)
        setting = case["builds"]["small"]
        writes = [(fe.ADDR_FFE_SHADOW + 4 * t, c & 0xFF) for t, c in enumerate(setting["ffe"])]
        levels = sum((v & 0xFF) << (8 * i) for i, v in enumerate(setting["det_levels"]))
        writes += [(fe.ADDR_CMD, fe.CMD_FFE_SWAP), (fe.ADDR_DEC_CFG, 1), (fe.ADDR_ENABLE, 1),
                   (fe.ADDR_DET_TARGET, (setting["det_h1"] & 0xFF) << 8 | setting["det_h0"] & 0xFF),
                   (fe.ADDR_DET_LEVELS, levels)]
        trace = []
        code = 0
        for cycle in range(700):
            apb = None
            if 4 <= cycle < 4 + len(writes):
                addr, data = writes[cycle - 4]
                apb = {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": data, "pstrb": 0xF}
            elif cycle == 200:
                apb = {"psel": 1, "penable": 1, "pwrite": 1, "paddr": fe.ADDR_ENABLE, "pwdata": 7, "pstrb": 0xF}
            out = model.step(cycle >= 2, channel.word(code), apb)
            code = out["code"]
            trace.append((out["payload"]["valid"], out["payload"]["payload"], out.get("locked")))
        outs.append(trace)
    eager, lazy = outs
    assert sum(t[0][0] for t in eager) > 50
    for cycle in range(201, 700):
        assert eager[cycle][0] == lazy[cycle][0] and eager[cycle][2] == lazy[cycle][2]
        if eager[cycle][0][0]:
            assert np.array_equal(eager[cycle][1][0], lazy[cycle][1][0])


def test_manual_output_enable_is_ignored_once_auto_is_set():
    model = seq.SeqModel()
    manual = seq.SeqManual(output_enable=True)
    assert model.outputs(manual).output_enable
    model.write(seq.ADDR_SEQ_CTRL, 0x401, 0xF)
    # the step is still IDLE in the cycle after AUTO is set
    assert model.step_code == seq.IDLE and not model.outputs(manual).output_enable
