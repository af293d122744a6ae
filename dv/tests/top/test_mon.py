import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from bench import (BUILD, LANES, SYMS, Bench, BenchCheckError, Source, access_cycle, bench_check, bits_to_int,
                   expected_outputs, load_channel, model_check)
from test_lock import ErrorStream, search_cycles, start
from dv.model import bch, mon, tx
from dv.model import frontend as fe

LATENCY = 48
PAIR_CYCLES = tx.PAIR_SYMS // SYMS
NOISE_RMS = 1.5
SEL = {7: 0, 15: 1, 31: 2}
HIST_ON = 0x100
# a cut at snapshot edge t holds the payload events of cycles up to t - 4
PAYLOAD_TO_EDGE = mon.PAYLOAD_TO_EDGE
# record by which a lane hunting from offset 20 or less after the bring-up
# of the lock tests delivers codewords and the checker has locked
LOCKED_BY = 450

COUNTER_ADDRESSES = ([mon.ADDR_MON_STATUS, mon.ADDR_DISAGREE, mon.ADDR_COMPARED]
                     + [mon.ADDR_FEC + mon.FEC_STRIDE * lane + 4 * field
                        for lane in range(LANES) for field in range(4)]
                     + [mon.ADDR_PRBS_ERRORS, mon.ADDR_PRBS_BITS])


def fec_addr(lane, field):
    return mon.ADDR_FEC + mon.FEC_STRIDE * lane + 4 * mon.FEC_FIELDS.index(field)


def cfg_value(order=7, invert=False, hist=False, decim=0, low=-128, shift=3):
    return (SEL[order] | int(invert) << 4 | int(hist) << 8 | decim << 12 | (low & 0xFF) << 16
            | shift << 24)


class PrbsSource:
    """Payload of successive codewords (lane order) from the monitor model's
    transmit generator. patterns lists (first codeword, order, invert); flips
    maps a codeword index to data bits inverted before encoding."""

    def __init__(self, patterns, flips=None, seed=1):
        self.patterns = sorted(patterns)
        self.flips = flips or {}
        self.rng = np.random.default_rng(seed)
        self.index = 0
        self.generator = None
        self.current = None
        self.clean = []

    def _generator_for(self, index):
        chosen = max((p for p in self.patterns if p[0] <= index), default=self.patterns[0])
        if chosen is not self.current:
            self.current = chosen
            _, order, invert = chosen
            state = int(self.rng.integers(1, 1 << order))
            self.generator = mon.PrbsGenerator(order, invert=invert, state=state)
        return self.generator

    def take(self, count):
        out = np.zeros((count, bch.K), dtype=np.uint8)
        for row in range(count):
            out[row] = self._generator_for(self.index).bits(bch.K)
            self.clean.append(out[row].copy())
            for bit in self.flips.get(self.index, ()):
                out[row, bit] ^= 1
            self.index += 1
        return out


class MonScenario:
    """A PRBS payload through the 0.5 channel at the reference phase with the
    loop open. code_flips(pair) gives channel errors as in the lock tests."""

    def __init__(self, offset, patterns, data_flips=None, code_flips=None, noise_rms=0.0, dec_cfg=0,
                 seed=1):
        self.case, self.channel = load_channel(0.5, noise_rms=noise_rms, initial_phase_ui=0.0, seed=seed)
        sym_base = self.channel.sym_base
        self.offset = offset
        self.dec_cfg = dec_cfg
        self.rel_shift = None
        self.stream = ErrorStream(flips=code_flips, payload="random", offset=(offset - sym_base) % tx.PAIR_SYMS,
                                  seed=seed)
        self.payload = PrbsSource(patterns, data_flips, seed=seed)
        self.stream.source = self.payload
        self.source = Source(self.stream, sym_base)
        self.channel.source = self.source
        self.channel.reset()


async def read_counters(bench):
    return {addr: await bench.read(addr) for addr in COUNTER_ADDRESSES}


async def snapshot(bench, clear=False):
    """SNAPSHOT (with CLEAR) and the record index of the write's access
    phase. The pulse is in the next cycle t and the read registers hold
    the payload events of cycles up to t - 4."""
    value = mon.CMD_SNAPSHOT | (mon.CMD_CLEAR if clear else 0)
    await bench.write(mon.ADDR_MON_CMD, value)
    return access_cycle(bench, mon.ADDR_MON_CMD, value)


def release_index(bench, after=0):
    return next(i for i in range(after, len(bench.model_out))
                if bench.model_out[i]["dp_rst_n"] and not bench.model_out[i - 1]["dp_rst_n"])


def report(dut, failures):
    assert not failures, "\n".join(failures)


async def bring_up(dut, scenario, cycles, cfg, seed):
    bench = await start(dut, None, scenario, cycles, seed=seed)
    await bench.write(mon.ADDR_MON_CFG, cfg)
    return bench


# 1. every counter on a PRBS payload with known errors
async def counters_case(dut, order, invert, seed):
    """Data bits flipped before encoding reach the checker as payload bit
    errors. Pairs with two channel errors in codeword A are corrected with a
    change count of 2, pairs with three chosen errors in codeword B are
    uncorrectable for the hard decoder. Noise gives slicer disagreements."""
    offset = 5
    first_pair = LOCKED_BY // PAIR_CYCLES
    data_flips = {}
    rng = np.random.default_rng(seed)
    for codeword in range(2 * first_pair, 2 * first_pair + 400, 7):
        data_flips[codeword] = [int(b) for b in rng.choice(bch.K, int(rng.integers(1, 4)), replace=False)]
    triple = uncorrectable_triple()

    def code_flips(pair):
        if pair < first_pair or pair % 11:
            return []
        return [(0, (3, 150)), (1, triple)]

    scenario = MonScenario(offset, [(0, order, invert)], data_flips, code_flips, noise_rms=NOISE_RMS, seed=seed)
    end = LOCKED_BY + 700
    bench = await bring_up(dut, scenario, end + 1200, cfg_value(order, invert, hist=True), seed)
    failures = []
    await bench.cycles(LOCKED_BY - len(bench.records))
    locked_early = await bench.read(mon.ADDR_MON_STATUS)
    # reads while counters move, then a cut
    first = await read_counters(bench)
    await bench.cycles(end - len(bench.records))
    cut = await snapshot(bench)
    second = await read_counters(bench)
    cut2 = await snapshot(bench, clear=True)
    third = await read_counters(bench)
    await bench.cycles(40)
    cut3 = await snapshot(bench)
    fourth = await read_counters(bench)
    await bench.cycles(4)

    bench_check(model_check(bench, limit=10))

    # independent counts at the first cut (pulse in cut + 1): the ports and
    # the clean transmitted sequence
    table = expected_outputs(bench, scenario)
    last = cut + 1 - PAYLOAD_TO_EDGE
    release = release_index(bench, 1)
    wrong_bits = 0
    fed = 0
    for index, record in enumerate(bench.records[:last + 1]):
        for lane in range(LANES):
            if not record["valid"] >> lane & 1:
                continue
            fed += 1
            entry = table.get((index, lane))
            if entry is None:
                failures.append(f"record {index} lane {lane}: valid word of no sent pair")
                continue
            clean = scenario.payload.clean[2 * entry[2] + entry[3]]
            seen = record["payload"] >> (bch.K * lane) & ((1 << bch.K) - 1)
            wrong_bits += bin(seen ^ bits_to_int(clean)).count("1")
    words = cut + 1 - mon.DETECTOR_CYCLE[BUILD] - mon.DETECTOR_TO_EDGE - release
    expect = {mon.ADDR_COMPARED: SYMS * words, mon.ADDR_PRBS_ERRORS: wrong_bits}
    for lane in range(LANES):
        for field, flag in (("codewords", "valid"), ("corrected", "corrected"),
                            ("uncorrectable", "uncorrectable")):
            expect[fec_addr(lane, field)] = sum(record[flag] >> lane & 1 for record in bench.records[:last + 1])
    dut._log.info(f"PRBS{order}{' inverted' if invert else ''}: lock status {locked_early} at record {LOCKED_BY}, "
                  f"{fed} valid lane words in the cut with {wrong_bits} bits off the sequence, "
                  f"counters {({hex(a): v for a, v in second.items()})}")
    for addr, value in expect.items():
        if second[addr] != value:
            failures.append(f"{addr:#05x} after the cut reads {second[addr]}, expected {value}")
    if not locked_early or not second[mon.ADDR_MON_STATUS]:
        failures.append("checker not locked on a clean PRBS payload")
    # the first word meets a zero history, so the lock takes 4 or 5 words (one
    # more in the large build, where words come in pairs)
    unchecked = {4, 5} if LANES == 1 else {4, 6}
    if second[mon.ADDR_PRBS_BITS] not in {144 * (fed - n) for n in unchecked}:
        failures.append(f"PRBS_BITS {second[mon.ADDR_PRBS_BITS]} for {fed} valid lane words")
    uncorrectable = sum(second[fec_addr(lane, "uncorrectable")] for lane in range(LANES))
    corrected = sum(second[fec_addr(lane, "corrected")] for lane in range(LANES))
    bits = sum(second[fec_addr(lane, "bits")] for lane in range(LANES))
    if not corrected <= bits <= 5 * corrected:
        failures.append(f"FEC_BITS {bits} outside 1 to 5 bits for each of {corrected} corrected codewords")
    if uncorrectable < 5 or corrected < 5 or second[mon.ADDR_DISAGREE] == 0 or wrong_bits < 20:
        failures.append(f"stimulus too weak: {corrected} corrected, {uncorrectable} uncorrectable, "
                        f"{wrong_bits} payload bit errors, {second[mon.ADDR_DISAGREE]} disagreements")
    # the snapshot with clear holds the same cut plus the cycles since, and the
    # one after it only the events since the clear
    if third[mon.ADDR_COMPARED] != SYMS * (words + cut2 - cut):
        failures.append(f"MON_COMPARED {third[mon.ADDR_COMPARED]} at the second cut, "
                        f"expected {SYMS * (words + cut2 - cut)}")
    if fourth[mon.ADDR_COMPARED] != SYMS * (cut3 - cut2):
        failures.append(f"MON_COMPARED {fourth[mon.ADDR_COMPARED]} after the clear, expected {SYMS * (cut3 - cut2)}")
    if first == second:
        failures.append("counters did not move between the reads")
    report(dut, failures)


def uncorrectable_triple():
    """Three codeword bits on three symbols of codeword B that the hard
    decoder cannot correct."""
    for third in range(2, bch.K, 2):
        positions = (10, 40, third)
        synd = 0
        for bit in positions:
            synd ^= int(bch.SYND_TERM[bit])
        kind, _, _ = bch.decode_syndrome(np.array([synd]))
        if kind[0] == bch.DEC_FAIL and len({bit // 2 for bit in positions}) == 3:
            return positions
    raise BenchCheckError("no uncorrectable triple found")


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_counters_prbs7(dut):
    await counters_case(dut, 7, False, seed=201)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_counters_prbs31_inverted(dut):
    await counters_case(dut, 31, True, seed=202)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_counters_prbs15_long(dut):
    await counters_case(dut, 15, False, seed=203)


# 2. pattern change under traffic
async def pattern_change_case(dut, write_select, seed):
    """The transmitter moves from PRBS15 to PRBS7 under traffic. The
    checker loses the lock after 4 bad lane words and locks again after 4
    clean ones, with or without software changing PRBS_SEL."""
    offset = 10
    switch = LOCKED_BY + 100
    scenario = MonScenario(offset, [(0, 15, False), (2 * (switch // PAIR_CYCLES), 7, False)], seed=seed)
    end = switch + LATENCY + 200
    bench = await bring_up(dut, scenario, end + 600, cfg_value(15), seed)
    failures = []
    await bench.cycles(LOCKED_BY - len(bench.records))
    before = await bench.read(mon.ADDR_MON_STATUS)
    if write_select:
        await bench.cycles(switch + LATENCY - len(bench.records))
        await bench.write(mon.ADDR_MON_CFG, cfg_value(7))
    polls = []
    while len(bench.records) < end:
        polls.append((len(bench.records), await bench.read(mon.ADDR_MON_STATUS)))
    await snapshot(bench)
    counters = await read_counters(bench)
    await bench.cycles(4)
    bench_check(model_check(bench, limit=10))
    states = [value for _, value in polls]
    dropped = 0 in states
    relocked = dropped and 1 in states[states.index(0):]
    dut._log.info(f"PRBS_SEL written {write_select}: locked before {before}, dropped {dropped}, relocked {relocked}, "
                  f"PRBS_ERRORS {counters[mon.ADDR_PRBS_ERRORS]}, PRBS_BITS {counters[mon.ADDR_PRBS_BITS]}")
    if not before:
        failures.append("not locked on PRBS15 before the change")
    if write_select and not (dropped and relocked and states[-1] == 1):
        failures.append(f"no loss and re-lock after the change: {polls[:40]}")
    if not write_select and states[-1] != 0:
        failures.append("checker locked on PRBS7 while PRBS_SEL still selects PRBS15")
    if counters[mon.ADDR_PRBS_ERRORS] == 0:
        failures.append("no errors counted across the pattern change")
    report(dut, failures)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_pattern_change(dut):
    await pattern_change_case(dut, True, seed=211)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_pattern_change_unselected(dut):
    await pattern_change_case(dut, False, seed=212)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_resync_and_idle(dut):
    """PRBS_RESYNC under traffic drops the lock and the checker seeds again;
    PRBS_SEL = 3 keeps it idle with nothing counted."""
    scenario = MonScenario(12, [(0, 31, False)], seed=215)
    bench = await bring_up(dut, scenario, 1400, cfg_value(31), 215)
    failures = []
    await bench.cycles(LOCKED_BY - len(bench.records))
    locked = await bench.read(mon.ADDR_MON_STATUS)
    await bench.write(mon.ADDR_MON_CMD, mon.CMD_PRBS_RESYNC)
    # back-to-back reads through the re-lock, each against the model
    polls = [await bench.read(mon.ADDR_MON_STATUS) for _ in range(8)]
    after_resync = polls[0]
    await bench.cycles(30)
    relocked = await bench.read(mon.ADDR_MON_STATUS)
    await bench.write(mon.ADDR_MON_CFG, 3)
    cleared = await snapshot(bench, clear=True)
    await bench.cycles(100)
    idle = await bench.read(mon.ADDR_MON_STATUS)
    cut = await snapshot(bench)
    counters = await read_counters(bench)
    await bench.cycles(4)
    bench_check(model_check(bench, limit=10))
    dut._log.info(f"lock {locked}, after resync {polls}, later {relocked}, idle {idle}, "
                  f"idle PRBS_BITS {counters[mon.ADDR_PRBS_BITS]}")
    if (locked, after_resync, relocked, idle) != (1, 0, 1, 0):
        failures.append(f"lock status {locked}, {after_resync}, {relocked}, {idle}, expected 1, 0, 1, 0")
    if counters[mon.ADDR_PRBS_BITS] != 0 or counters[mon.ADDR_PRBS_ERRORS] != 0:
        failures.append(f"idle checker counted {counters[mon.ADDR_PRBS_BITS]} bits")
    # on the noise-free channel the slicer and the detector agree everywhere
    if counters[mon.ADDR_DISAGREE] != 0 or counters[mon.ADDR_COMPARED] != SYMS * (cut - cleared):
        failures.append(f"clean channel: {counters[mon.ADDR_DISAGREE]} disagreements in "
                        f"{counters[mon.ADDR_COMPARED]} symbols, expected 0 in {SYMS * (cut - cleared)}")
    report(dut, failures)


# 3. histogram
async def read_histogram(bench):
    bins = np.zeros((4, 32), dtype=np.int64)
    for level in range(4):
        for where in range(32):
            await bench.write(mon.ADDR_HIST_INDEX, where << 2 | level)
            bins[level, where] = await bench.read(mon.ADDR_HIST_DATA)
    return bins


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_histogram(dut):
    """Noisy traffic, decimation 2, a full readout after HIST_ENABLE is
    cleared, then reads of a bin while it counts and a HIST_CLEAR."""
    scenario = MonScenario(50, [(0, 7, False)], noise_rms=NOISE_RMS, seed=221)
    cfg = cfg_value(7, hist=True, decim=1, low=-80, shift=3)
    bench = await bring_up(dut, scenario, 3000, cfg, 221)
    failures = []
    await bench.cycles(400)
    await bench.write(mon.ADDR_MON_CFG, cfg & ~HIST_ON)
    stopped = access_cycle(bench, mon.ADDR_MON_CFG, cfg & ~HIST_ON)
    bins = await read_histogram(bench)
    enabled = access_cycle(bench, mon.ADDR_MON_CFG, cfg) + 1

    # live reads of a busy bin, then a clear under traffic
    busy = np.unravel_index(int(np.argmax(bins)), bins.shape)
    await bench.write(mon.ADDR_MON_CFG, cfg_value(7, hist=True, decim=0, low=-80, shift=3))
    await bench.write(mon.ADDR_HIST_INDEX, int(busy[1]) << 2 | int(busy[0]))
    live = [await bench.read(mon.ADDR_HIST_DATA) for _ in range(20)]
    await bench.write(mon.ADDR_MON_CMD, mon.CMD_HIST_CLEAR)
    cleared = [await bench.read(mon.ADDR_HIST_DATA) for _ in range(5)]
    await bench.cycles(4)
    bench_check(model_check(bench, limit=10))

    # every taken word adds one sample: even ADC words from the enable to the stop
    release = release_index(bench, 1)
    taken = sum(1 for word in range(max(enabled - release - 4, 0), stopped + 1 - release - 4) if word % 2 == 0)
    dut._log.info(f"{int(bins.sum())} samples in the histogram, {taken} words taken, per level {bins.sum(axis=1)}")
    if bins.sum() != taken:
        failures.append(f"histogram holds {int(bins.sum())} samples, {taken} words were taken")
    if np.count_nonzero(bins.sum(axis=1)) != 4:
        failures.append("a level has no samples")
    dut._log.info(f"bin {busy}: live {live}, after the clear {cleared}")
    if live[-1] <= live[0]:
        failures.append("busy bin did not count during the live reads")
    if cleared[0] > live[-1] // 2:
        failures.append(f"bin not cleared: {cleared}")
    report(dut, failures)


class ConstantInput:
    """Stands in for the channel with the same ADC code on every sample."""

    def __init__(self, code):
        self.code = code
        self.last_times = [0.0]

    def word(self, _):
        return np.full(SYMS, self.code, dtype=np.int64)

    def reset_code(self):
        pass

    def slip(self):
        return 0


@cocotb.test(timeout_time=20000, timeout_unit="ms")
async def mon_hist_saturation_long(dut):
    """A constant ADC word sends every sample to one bin, which stops at
    0xFFFF. The 32-bit counters cannot reach their limit in a simulation
    (4e9 events) and their saturation is left to the model's unit test."""
    bench = Bench(dut, channel=ConstantInput(50), max_cycles=72000, seed=231)
    await bench.reset()
    # no post-cursor in the target, so a constant sample keeps one decision
    await bench.write(fe.ADDR_DET_TARGET, 0x0040)
    await bench.cycles(20)
    await bench.write(mon.ADDR_MON_CFG, cfg_value(7, hist=True, low=-128, shift=0))
    await bench.write(mon.ADDR_HIST_INDEX, 31 << 2 | 3)
    await bench.cycles(65535 + 400)
    value = await bench.read(mon.ADDR_HIST_DATA)
    bins = await read_histogram(bench)
    bench_check(model_check(bench, limit=10, detector=False))
    failures = []
    dut._log.info(f"bin 31 of level 3 reads {value:#x}, histogram total {int(bins.sum())}")
    if value != 0xFFFF or bins[3, 31] != 0xFFFF or bins.sum() != 0xFFFF:
        failures.append(f"saturated bin reads {value:#x}, histogram total {int(bins.sum())}")
    report(dut, failures)


# 4. reads against increments, snapshot and clear collisions
@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_snapshot_clear_collisions(dut):
    """Snapshot registers read back to back while the live counters move,
    SNAPSHOT and CLEAR alone and together, and a read in the first cycle
    after a SNAPSHOT. The intervals of SNAPSHOT with CLEAR add up to every
    valid lane word."""
    scenario = MonScenario(8, [(0, 15, False)], noise_rms=NOISE_RMS, seed=241)
    bench = await bring_up(dut, scenario, 3000, cfg_value(15, hist=True), 241)
    failures = []
    await bench.cycles(LOCKED_BY - len(bench.records))
    await snapshot(bench)
    steady = [await bench.read(mon.ADDR_COMPARED) for _ in range(12)]
    if len(set(steady)) != 1:
        failures.append(f"snapshot register moved between reads: {steady}")

    # a read in the cycle right after the write that takes the snapshot
    await FallingEdge(dut.clk_i)
    bench.apb.write_nowait(mon.ADDR_MON_CMD, mon.CMD_SNAPSHOT)
    bench.apb.read_nowait(mon.ADDR_COMPARED)
    await bench.apb.wait()

    # intervals split by SNAPSHOT with CLEAR, a lone CLEAR and lone SNAPSHOTs
    await bench.write(mon.ADDR_MON_CMD, mon.CMD_CLEAR)
    cleared = access_cycle(bench, mon.ADDR_MON_CMD, mon.CMD_CLEAR)
    rng = np.random.default_rng(241)
    totals = []
    cuts = []
    for _ in range(12):
        await bench.cycles(int(rng.integers(0, 30)))
        if rng.random() < 0.3:
            await bench.write(mon.ADDR_MON_CMD, mon.CMD_SNAPSHOT)
        cuts.append(await snapshot(bench, clear=True))
        totals.append([await bench.read(fec_addr(lane, "codewords")) for lane in range(LANES)])
    await bench.cycles(4)
    bench_check(model_check(bench, limit=10))
    # the clear pulse in cleared + 1 keeps the events of cycle cleared + 1 - 4 on
    first = cleared + 1 - PAYLOAD_TO_EDGE + 1
    last = cuts[-1] + 1 - PAYLOAD_TO_EDGE
    for lane in range(LANES):
        sent = sum(record["valid"] >> lane & 1 for record in bench.records[first:last + 1])
        counted = sum(total[lane] for total in totals)
        dut._log.info(f"lane {lane}: {counted} codewords over {len(totals)} intervals, {sent} valid on the port")
        if counted != sent:
            failures.append(f"lane {lane}: intervals add up to {counted}, {sent} valid on the port")
    report(dut, failures)


# 5. resets
@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def mon_dp_reset(dut):
    """A data-path reset under traffic clears every counter, the histogram
    and the checker and keeps MON_CFG and HIST_INDEX. Commands during the
    reset do nothing. An access in the first cycle after the release, then
    counting from the new cycle 0, and last a hardware reset mid-traffic."""
    scenario = MonScenario(20, [(0, 7, False)], noise_rms=NOISE_RMS, seed=251)
    cfg = cfg_value(7, hist=True, decim=2, low=-96, shift=2)
    bench = await bring_up(dut, scenario, 4000, cfg, 251)
    failures = []
    await bench.write(mon.ADDR_HIST_INDEX, 16 << 2 | 2)
    await bench.cycles(LOCKED_BY - len(bench.records))
    await snapshot(bench)
    before = await read_counters(bench)
    await bench.write(fe.ADDR_CTRL, 1)
    held = access_cycle(bench, fe.ADDR_CTRL, 1)
    await bench.write(mon.ADDR_MON_CMD, mon.CMD_SNAPSHOT | mon.CMD_HIST_CLEAR | mon.CMD_PRBS_RESYNC)
    during = await read_counters(bench)
    during[mon.ADDR_HIST_DATA] = await bench.read(mon.ADDR_HIST_DATA)
    kept = (await bench.read(mon.ADDR_MON_CFG), await bench.read(mon.ADDR_HIST_INDEX))
    await bench.cycles(10)

    await bench.write(fe.ADDR_CTRL, 0)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    bench.apb.read_nowait(mon.ADDR_COMPARED)
    await bench.apb.wait()
    await bench.cycles(search_cycles(tx.PAIR_SYMS - 1) + 200)
    await snapshot(bench)
    after = await read_counters(bench)

    # hardware reset under traffic, then an access in its first cycle
    bench.rst_n = 0
    await bench.cycles(3)
    bench.rst_n = 1
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    bench.apb.read_nowait(mon.ADDR_MON_CFG)
    await bench.apb.wait()
    hw = [await bench.read(mon.ADDR_MON_CFG), await bench.read(mon.ADDR_HIST_INDEX)]
    hw += list((await read_counters(bench)).values())
    await bench.cycles(4)
    bench_check(model_check(bench, limit=10))
    dut._log.info(f"before {before}, during {during}, kept {kept}, after {after}, after hardware reset {hw}")
    if any(during.values()):
        failures.append(f"read-only registers during the data-path reset: {during}")
    if kept != (cfg, 16 << 2 | 2):
        failures.append(f"MON_CFG and HIST_INDEX after the data-path reset: {kept}")
    if not before[mon.ADDR_MON_STATUS] or not after[mon.ADDR_MON_STATUS]:
        failures.append("checker not locked before the reset or after the re-lock")
    release = release_index(bench, held + 1)
    if after[mon.ADDR_COMPARED] == 0 or after[mon.ADDR_COMPARED] > SYMS * (len(bench.records) - release):
        failures.append(f"MON_COMPARED {after[mon.ADDR_COMPARED]} does not restart at the release")
    if any(hw):
        failures.append(f"registers after the hardware reset: {hw}")
    report(dut, failures)
