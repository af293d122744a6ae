import sys
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.model import frontend as fe  # noqa: E402
from dv.model import mon, tx  # noqa: E402
from dv.model.chase import decode_words  # noqa: E402
from dv.model.bch import N as CODE_BITS, encode  # noqa: E402

SEED = 20261220
N_SMALL = fe.BUILDS["small"]["syms"]


def stream_words(order, count, invert=False, state=None):
    generator = mon.PrbsGenerator(order, invert=invert, state=state)
    return [generator.bits(mon.LANE_BITS) for _ in range(count)]


def empty_payload(lanes=2):
    return {"valid": [0] * lanes, "corrected": [0] * lanes, "uncorrectable": [0] * lanes,
            "payload": [None] * lanes, "change_count": [0] * lanes}


def lane_payload(words, lanes=1, flags=None):
    payload = empty_payload(lanes)
    for lane, word in enumerate(words):
        payload["valid"][lane] = 1
        payload["payload"][lane] = word
    for lane, (corrected, uncorrectable, count) in (flags or {}).items():
        payload["corrected"][lane] = corrected
        payload["uncorrectable"][lane] = uncorrectable
        payload["change_count"][lane] = count
    return payload


class Harness:
    """MonModel out of reset with zero equalizer and slicer words, driven a
    cycle at a time. write() lands at the edge that ends the cycle."""

    def __init__(self, build="small"):
        self.model = mon.MonModel(build)
        self.syms = fe.BUILDS[build]["syms"]
        self.lanes = fe.BUILDS[build]["lanes"]
        self.cycle = 0

    def run(self, payload=None, write=None, eq=None, dec=None, det=None, dp=True):
        zero = np.zeros(self.syms, dtype=np.int64)
        self.model.observe(zero if eq is None else eq, zero if dec is None else dec, det,
                           payload or empty_payload(self.lanes), dp)
        self.model.step(write)
        self.cycle += 1

    def command(self, bits):
        return (mon.ADDR_MON_CMD, bits, 0xFFFF_FFFF)

    def cfg(self, value):
        return (mon.ADDR_MON_CFG, value, 0xFFFF_FFFF)

    def read(self, addr):
        return self.model.read(addr, {})[0]


# generator
@pytest.mark.parametrize("order", [7, 15, 31])
def test_generator_matches_transmit_payload(order):
    bits = mon.PrbsGenerator(order).bits(4000)
    reference, _ = tx.prbs_bits(order, 4000)
    assert np.array_equal(bits, reference)
    inverted = mon.PrbsGenerator(order, invert=True).bits(4000)
    assert np.array_equal(inverted, 1 - reference)


@pytest.mark.parametrize("order", [7, 15])
def test_generator_period_and_balance(order):
    period = (1 << order) - 1
    bits = mon.PrbsGenerator(order).bits(2 * period)
    assert np.array_equal(bits[:period], bits[period:])
    for shorter in range(1, period):
        if period % shorter == 0:
            assert not np.array_equal(bits[:period - shorter], bits[shorter:period])
    assert int(bits[:period].sum()) == 1 << (order - 1)


def test_generator_prbs31_recursion_and_no_short_period():
    bits = mon.PrbsGenerator(31).bits(20000).astype(np.int64)
    n = np.arange(31, len(bits))
    assert np.array_equal(bits[n], bits[n - 28] ^ bits[n - 31])
    assert abs(int(bits.sum()) - 10000) < 400


# checker
def test_checker_locks_after_four_clean_words():
    checker = mon.PrbsChecker()
    words = stream_words(15, 12, state=0x1234)
    locked_after = None
    for index, word in enumerate(words):
        errors, checked = checker.cycle([word], 1, False)
        if checker.locked and locked_after is None:
            locked_after = index
            assert errors == checked == 0
    # the first word meets an all-zero history and is not clean
    assert locked_after == 4


def test_checker_lock_in_two_lane_cycles():
    checker = mon.PrbsChecker()
    words = stream_words(31, 8, state=0x5A5A_1234)
    checker.cycle(words[0:2], 2, False)
    assert not checker.locked and checker.clean_run == 1
    checker.cycle(words[2:4], 2, False)
    assert not checker.locked and checker.clean_run == 3
    checker.cycle(words[4:6], 2, False)
    assert checker.locked
    assert checker.cycle(words[6:8], 2, False) == (0, 288)


@pytest.mark.parametrize("order,invert", [(7, False), (15, True), (31, False), (31, True)])
def test_checker_counts_injected_errors(order, invert):
    rng = np.random.default_rng(SEED + order)
    select = mon.PRBS_ORDER[order]
    cfg = select | int(invert) << 4
    checker = mon.PrbsChecker()
    words = stream_words(order, 60, invert=invert)
    for word in words[:5]:
        checker.cycle([word], cfg, False)
    assert checker.locked
    flipped = 0
    total_errors = total_bits = 0
    for word in words[5:]:
        word = word.copy()
        count = int(rng.integers(0, 4))
        positions = rng.choice(mon.LANE_BITS, count, replace=False)
        word[positions] ^= 1
        flipped += count
        errors, checked = checker.cycle([word], cfg, False)
        total_errors += errors
        total_bits += checked
    assert checker.locked
    assert total_errors == flipped
    assert total_bits == 55 * mon.LANE_BITS


def test_checker_bad_word_threshold_and_unlock():
    checker = mon.PrbsChecker()
    words = stream_words(7, 40)
    for word in words[:5]:
        checker.cycle([word], 0, False)
    assert checker.locked

    def hit(word, groups):
        word = word.copy()
        for group in groups:
            word[16 * group + 3] ^= 1
        return word

    # four wrong groups is not bad, five is
    for word in words[5:13]:
        checker.cycle([hit(word, range(4))], 0, False)
    assert checker.locked and checker.bad_run == 0
    for word in words[13:16]:
        checker.cycle([hit(word, range(5))], 0, False)
    assert checker.locked and checker.bad_run == 3
    checker.cycle([words[16]], 0, False)
    assert checker.bad_run == 0
    for index, word in enumerate(words[17:21]):
        errors, _ = checker.cycle([hit(word, range(9))], 0, False)
        assert errors == 9
        assert checker.locked == (index < 3)


def test_checker_pattern_change_relocks():
    rng = np.random.default_rng(SEED)
    checker = mon.PrbsChecker()
    for word in stream_words(7, 6):
        checker.cycle([word], 0, False)
    assert checker.locked
    # the transmitter switches to PRBS31 and software changes PRBS_SEL only
    words = stream_words(31, 20, state=int(rng.integers(1, 1 << 31)))
    history = []
    for word in words:
        checker.cycle([word], 2, False)
        history.append(checker.locked)
    # four bad words drop the lock, then the next word is the first that can
    # be clean (its history already holds PRBS31 bits), and four clean ones lock
    assert history[:3] == [True] * 3
    assert history[3] is False
    first_lock = history.index(True, 4)
    assert first_lock == 7
    assert all(history[first_lock:])


def test_checker_resync_and_idle():
    checker = mon.PrbsChecker()
    words = stream_words(15, 20)
    for word in words[:5]:
        checker.cycle([word], 1, False)
    assert checker.locked
    # the words of the resync cycle are still counted
    assert checker.cycle([words[5]], 1, True) == (0, 144)
    assert not checker.locked
    for word in words[6:10]:
        checker.cycle([word], 1, False)
    assert checker.locked
    for word in words[10:20]:
        assert checker.cycle([word], 3, False) == (0, 0)
        assert not checker.locked and checker.clean_run == 0


# counters, snapshot and clear
def fec_event(lanes=1, corrected=0, uncorrectable=0, count=0):
    word = np.zeros(mon.LANE_BITS, dtype=np.uint8)
    return lane_payload([word] * lanes, lanes, {lane: (corrected, uncorrectable, count) for lane in range(lanes)})


def test_payload_event_reaches_live_counter_at_k_plus_4():
    bench = Harness("small")
    for _ in range(10):
        bench.run()
    event_cycle = bench.cycle
    bench.run(fec_event(corrected=1, count=3))
    live = []
    for _ in range(6):
        live.append(bench.model.live[mon.fec_slot(0, "codewords")])
        bench.run()
    # cycles event_cycle + 1 .. + 6: the counter shows it from cycle k + 4
    assert live == [0, 0, 0, 1, 1, 1]
    assert bench.model.live[mon.fec_slot(0, "bits")] == 3
    assert bench.model.live[mon.fec_slot(0, "corrected")] == 1
    assert event_cycle == 10


def test_snapshot_holds_events_up_to_t_minus_4():
    bench = Harness("small")
    for _ in range(5):
        bench.run()
    # events in every cycle from here on
    for _ in range(20):
        bench.run(fec_event())
    # the write completes at edge t: its access cycle is the one run here
    bench.run(fec_event(), write=bench.command(mon.CMD_SNAPSHOT))
    t = bench.cycle
    assert bench.read(mon.ADDR_FEC) == 0
    bench.run(fec_event())
    # events of cycles 5 .. t - 4 are in the snapshot
    assert bench.read(mon.ADDR_FEC) == t - 4 - 5 + 1
    for _ in range(10):
        bench.run(fec_event())
        assert bench.read(mon.ADDR_FEC) == t - 4 - 5 + 1


def test_snapshot_and_clear_split_without_loss():
    """Snapshot with clear at random times, each read after its edge: the
    intervals add up to every event sent."""
    bench = Harness("large")
    rng = np.random.default_rng(SEED)
    sent = 0
    counted = 0
    snapshots = 0
    for cycle in range(2000):
        valid = [int(v) for v in rng.integers(0, 2, 2)] if cycle < 1990 else [0, 0]
        payload = lane_payload([np.zeros(144, np.uint8)] * 2, 2)
        payload["valid"] = valid
        sent += valid[1]
        write = bench.command(mon.CMD_SNAPSHOT | mon.CMD_CLEAR) if rng.random() < 0.05 else None
        bench.run(payload, write)
        if write is not None:
            bench.run()
            counted += bench.read(mon.ADDR_FEC + mon.FEC_STRIDE)
            snapshots += 1
    bench.run(write=bench.command(mon.CMD_SNAPSHOT))
    bench.run()
    counted += bench.read(mon.ADDR_FEC + mon.FEC_STRIDE)
    assert snapshots > 50
    assert counted == sent


def test_clear_keeps_the_increment_of_its_edge():
    bench = Harness("small")
    for _ in range(6):
        bench.run(fec_event())
    # events in cycles 0 .. 5 reach the counter at edges 4 .. 9
    bench.run(write=bench.command(mon.CMD_CLEAR))
    clear_cycle = bench.cycle
    bench.run()
    # the pulse is in cycle 7 and acts at edge 8, where the event of cycle 4 lands
    assert clear_cycle == 7
    assert bench.model.live[mon.fec_slot(0, "codewords")] == 1
    for _ in range(3):
        bench.run()
    assert bench.model.live[mon.fec_slot(0, "codewords")] == 2


def test_counter_saturates():
    bench = Harness("small")
    slot = mon.fec_slot(0, "bits")
    # start the live counter close to the top instead of counting 4e9 events
    bench.model.live[slot] = mon.COUNTER_MAX - 7
    for _ in range(12):
        bench.run(fec_event(corrected=1, count=5))
    assert bench.model.live[slot] == mon.COUNTER_MAX
    bench.run(write=bench.command(mon.CMD_SNAPSHOT))
    bench.run()
    assert bench.read(mon.ADDR_FEC + 0xC) == 0xFFFF_FFFF


# histogram
def ramp(syms):
    return np.arange(syms, dtype=np.int64) - syms // 2


def test_histogram_rotation_bins_and_levels():
    bench = Harness("small")
    syms = bench.syms
    cfg = 0x100 | (0 << 12) | ((-40) & 0xFF) << 16 | 1 << 24
    bench.run(write=bench.cfg(cfg))
    words = 3 * syms
    rng = np.random.default_rng(SEED)
    decisions = [rng.integers(0, 4, syms) for _ in range(words + 10)]
    expected = np.zeros((4, 32), dtype=np.int64)
    for cycle in range(1, words + 1):
        # sampling stops with the word whose eq is in the cycle after the write
        bench.run(eq=ramp(syms), dec=decisions[cycle], write=bench.cfg(cfg & ~0x100) if cycle == words else None)
    # eq words of cycles 4 .. words are sampled, k-th at position k mod N,
    # with the slicer decision of the next cycle
    for k, cycle in enumerate(range(4, words + 1)):
        position = k % syms
        if cycle + 1 > words:
            break
        y = ramp(syms)[position]
        where = min(max((y + 40) >> 1, 0), 31)
        expected[decisions[cycle + 1][position], where] += 1
    for _ in range(4):
        bench.run()
    seen = bench.model.hist.copy()
    # the last word's level arrived after the loop and is counted too
    last_k = words - 4
    position = last_k % syms
    extra = np.zeros_like(expected)
    extra[0, min(max((ramp(syms)[position] + 40) >> 1, 0), 31)] = 1
    assert np.array_equal(seen, expected + extra)
    for level in range(4):
        for where in (0, 5, 31):
            bench.model.step((mon.ADDR_HIST_INDEX, where << 2 | level, 0xFFFF_FFFF))
            assert bench.read(mon.ADDR_HIST_DATA) == seen[level, where]


def test_histogram_decimation_and_clear():
    bench = Harness("small")
    bench.run(write=bench.cfg(0x100 | 3 << 12 | 0 << 16 | 7 << 24))
    while bench.cycle < 100:
        bench.run()
    # words j = 0, 8, ..., 88 are taken (eq in cycle j + 4) and reach bin 0 of
    # level 0 at edge j + 7
    assert bench.model.hist[0, 0] == 12 and bench.model.hist.sum() == 12
    assert bench.model.taken == 12

    # the pulse of cycle 102 acts at edge 103, where the sample of word 96 lands
    bench.run()
    bench.run(write=bench.command(mon.CMD_HIST_CLEAR))
    bench.run()
    assert bench.model.hist[0, 0] == 1 and bench.model.hist.sum() == 1
    # neither the rotation nor the decimation restarts
    assert bench.model.taken == 13
    while bench.cycle < 100 + 8 * 5:
        bench.run()
    assert bench.model.hist[0, 0] == 5 and bench.model.taken == 17


def test_histogram_bin_saturates_at_16_bits():
    bench = Harness("small")
    bench.run(write=bench.cfg(0x100 | 0x7F << 16))
    for _ in range(mon.BIN_MAX + 20):
        bench.run()
    assert bench.model.hist[0, 0] == mon.BIN_MAX
    assert bench.model.hist.sum() == mon.BIN_MAX


def test_hist_bin_edges():
    assert mon.hist_bin(-128, -128, 0) == 0
    assert mon.hist_bin(-97, -128, 0) == 31
    assert mon.hist_bin(-96, -128, 0) == 31
    assert mon.hist_bin(127, -128, 3) == 31
    assert mon.hist_bin(-129, -128, 3) == 0
    assert mon.hist_bin(-121, -128, 3) == 0
    assert mon.hist_bin(-120, -128, 3) == 1
    assert mon.hist_bin(0, 1, 0) == 0


# slicer against detector
def test_disagreement_alignment():
    bench = Harness("small")
    rng = np.random.default_rng(SEED)
    syms = bench.syms
    stream = rng.integers(0, 4, syms * 80)

    def slicer_word(j):
        # symbols jN - 4 .. jN + N - 5
        return stream[syms * j - 4 + 40:syms * j - 4 + 40 + syms]

    def detector_word(j):
        return stream[syms * j - 12 + 40:syms * j - 12 + 40 + syms].copy()

    flips = {}
    for cycle in range(60):
        j_slice = cycle - mon.SLICER_CYCLE
        dec = slicer_word(j_slice) if j_slice >= 0 else np.zeros(syms, dtype=np.int64)
        j_det = cycle - mon.DETECTOR_CYCLE["small"]
        det = detector_word(j_det) if j_det >= 1 else np.zeros(syms, dtype=np.int64)
        if j_det >= 1:
            count = int(rng.integers(0, 5))
            positions = rng.choice(syms, count, replace=False)
            det[positions] = (det[positions] + 1) % 4
            flips[j_det] = count
        bench.run(dec=dec, det=det)
    for _ in range(5):
        bench.run()
    bench.run(write=bench.command(mon.CMD_SNAPSHOT))
    bench.run()
    assert bench.read(mon.ADDR_COMPARED) == syms * len(flips)
    assert bench.read(mon.ADDR_DISAGREE) == sum(flips.values())


# decoder change count
def test_change_count_is_bits_changed():
    rng = np.random.default_rng(SEED)
    data = rng.integers(0, 2, (40, 144), dtype=np.uint8)
    words = encode(data)
    received = words.copy()
    errors = rng.integers(0, 4, 40)
    for row, count in enumerate(errors):
        received[row, rng.choice(CODE_BITS, count, replace=False)] ^= 1
    rel = rng.integers(0, 16, received.shape)
    for chase_enable in (False, True):
        out = decode_words(received, rel, chase_enable)
        changed = (out["word"] != received).sum(axis=1)
        assert np.array_equal(out["change_count"], changed)
        assert np.array_equal(out["change_count"] > 0, out["corrected"])
        assert out["change_count"].max() <= 5
        assert np.all(out["change_count"][out["uncorrectable"]] == 0)
        two_or_less = errors <= 2
        assert np.array_equal(out["change_count"][two_or_less], errors[two_or_less])


# registers and resets
def test_register_window():
    regs = fe.RegModel("small")
    model = mon.MonModel("small")
    regs.attach(model)
    assert regs.kind(0x930) is None and regs.kind(0x92C) == "ro"
    assert regs.write_error(mon.ADDR_DISAGREE)
    assert not regs.write_error(mon.ADDR_MON_CFG)
    assert not regs.write_error(mon.ADDR_MON_CMD)
    assert regs.write_error(0x90C) and regs.write_error(0x988)
    regs.step((mon.ADDR_MON_CFG, 0xFFFF_FFFF, 0x5))
    assert model.cfg == 0x00FF_0013
    regs.step((mon.ADDR_HIST_INDEX, 0xFFFF_FFFF, 0xF))
    assert model.index == 0x7F
    regs.step((mon.ADDR_MON_CMD, 0xF, 0xE))
    assert model.command == 0
    regs.step((mon.ADDR_MON_CMD, 0xFF, 0x1))
    assert model.command == 0xF
    assert model.read(mon.ADDR_MON_CMD, {}) == (0, False)
    large = mon.MonModel("large")
    assert large.kind(0x93C) == "ro" and large.kind(0x940) == "ro" and large.kind(0x948) is None


def test_data_path_reset_clears_all_but_configuration():
    bench = Harness("small")
    bench.run(write=bench.cfg(0x0102_0101))
    bench.run(write=(mon.ADDR_HIST_INDEX, 0x21, 0xFFFF_FFFF))
    for _ in range(30):
        bench.run(fec_event())
    bench.run(write=bench.command(mon.CMD_SNAPSHOT))
    bench.run()
    assert bench.read(mon.ADDR_FEC) > 0 and bench.model.hist.sum() > 0
    # in the first cycle of the reset the state is still there but reads 0
    in_reset = {"dp_reset_active": True}
    assert bench.model.read(mon.ADDR_FEC, in_reset) == (0, False)
    assert bench.model.read(mon.ADDR_HIST_DATA, in_reset) == (0, False)
    assert bench.model.read(mon.ADDR_MON_CFG, in_reset) == (0x0102_0101, False)
    bench.run(dp=False, write=bench.command(mon.CMD_SNAPSHOT))
    assert bench.read(mon.ADDR_FEC) == 0 and bench.model.hist.sum() == 0
    assert bench.read(mon.ADDR_MON_CFG) == 0x0102_0101 and bench.read(mon.ADDR_HIST_INDEX) == 0x21
    # the command written during the reset acts in the first cycle after it
    assert bench.model.command == mon.CMD_SNAPSHOT
    bench.run()
    assert all(value == 0 for value in bench.model.live)


def test_lane_model_taps_agree_on_a_clean_channel():
    """Through the whole lane model on a noise-free channel the slicer and
    the detector agree on every compared symbol once the equalizer is
    loaded, and every valid payload word of a PRBS7 stream is checked."""
    from dv.model import gen_channels
    from dv.model.channel import Channel, ChannelConfig
    from dv.model.rxdsp import RxdspModel

    build = "small"
    sizes = fe.BUILDS[build]
    case = gen_channels.load_case(0.5)
    channel = Channel(ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"], seed=5),
                      sizes["syms"], sizes["sub_adcs"])
    stream = tx.TxStream(payload="prbs7", offset=(3 - channel.sym_base) % tx.PAIR_SYMS, seed=5)
    channel.source = stream.levels
    channel.reset()
    setting = case["builds"][build]
    writes = [(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF) for tap, coef in enumerate(setting["ffe"])]
    writes += [(fe.ADDR_CMD, fe.CMD_FFE_SWAP),
               (fe.ADDR_DET_TARGET, (setting["det_h1"] & 0xFF) << 8 | setting["det_h0"] & 0xFF),
               (fe.ADDR_DET_LEVELS, sum((level & 0xFF) << (8 * i) for i, level in enumerate(setting["det_levels"]))),
               (fe.ADDR_ENABLE, 6), (mon.ADDR_MON_CFG, 0)]
    model = RxdspModel(build, detector=True)
    commands = {150: mon.CMD_SNAPSHOT | mon.CMD_CLEAR, 450: mon.CMD_SNAPSHOT}
    valid = 0
    for cycle in range(460):
        apb = None
        if cycle >= 6 and writes:
            addr, data = writes.pop(0)
            apb = {"psel": 1, "penable": 1, "pwrite": 1, "paddr": addr, "pwdata": data, "pstrb": 0xF}
        if cycle in commands:
            apb = {"psel": 1, "penable": 1, "pwrite": 1, "paddr": mon.ADDR_MON_CMD, "pwdata": commands[cycle],
                   "pstrb": 0xF}
        out = model.step(cycle >= 3, channel.word(0), apb)
        if 151 - 3 <= cycle <= 451 - 4:
            valid += sum(out["payload"]["valid"])
    snap = model.mon.snap
    assert snap[mon.COMPARED] == sizes["syms"] * 300
    assert snap[mon.DISAGREE] == 0
    assert valid > 100 and snap[mon.fec_slot(0, "codewords")] == valid
    assert model.mon.checker.locked
    assert snap[mon.PRBS_ERRORS] == 0 and snap[mon.PRBS_BITS] >= 144 * (valid - 5)


def test_status_reads_zero_in_an_idle_cycle():
    bench = Harness("small")
    for word in stream_words(7, 6):
        bench.run(lane_payload([word]))
    bench.run()
    assert bench.read(mon.ADDR_MON_STATUS) == 1
    # PRBS_SEL = 3 from the cycle after the write: status 0 in that cycle
    bench.run(write=bench.cfg(3))
    assert bench.model.checker.locked and bench.read(mon.ADDR_MON_STATUS) == 0
    bench.run()
    assert not bench.model.checker.locked
