from itertools import combinations

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, RisingEdge

from bench import (BUILD, DET_LATENCY, SUB_ADCS, SYMS, Bench, BenchCheckError, Source, access_cycle, allow_target,
                   bench_check, bits_to_int, check_outputs, describe, expected_outputs, load_channel, model_check,
                   model_differences, read_lock, wait_until, write_at_edge)
from dv import cover
from dv.model.channel import LEVELS, Channel
from dv.model import bch, tx
from dv.model import chase as chase_model
from dv.model import frontend as fe
from dv.model.cwlock import BUILDS as LOCK_BUILDS
from dv.model.rxdsp import RxdspModel

LATENCY = 48
LANES = fe.BUILDS[BUILD]["lanes"]
ALIGN = LOCK_BUILDS[BUILD]["align"]
PAIR_CYCLES = tx.PAIR_SYMS // SYMS
CONFIRM_CODEWORDS = 32
RUN_LIMIT = 64
# cycles in which the decoder result and the model's cw_o word of a pair
# starting in ADC word 0 are seen
DECODER_RESULT = DET_LATENCY + (14 if LANES == 2 else 15)
CW_CYCLE = DET_LATENCY + (0 if LANES == 2 else 1)
LOCKED = 2
ENABLE_HUNT = 2
ENABLE_OUTPUT = 4
CHASE = 1
PRECODE = 2
STEER_DEPTH = 0.5
STEER_REL_SHIFT = 3

# offsets the search and latency tests always visit
EDGE_OFFSETS = [0, 1, 79, 80, 81, 148, 149, 159]


def spread_offsets(count, seed):
    rng = np.random.default_rng(seed)
    rest = [o for o in range(tx.PAIR_SYMS) if o not in EDGE_OFFSETS]
    extra = rng.choice(rest, count - len(EDGE_OFFSETS), replace=False)
    return sorted(EDGE_OFFSETS + [int(o) for o in extra])


class ErrorStream(tx.TxStream):
    """Framing with bit errors added to the encoded words before mapping.

    flips(pair_index) returns a list of (lane, positions). steer(pair_index)
    returns a list of (lane, bits) whose symbols are pulled towards the
    nearest decision boundary that flips that bit. A steered b1 needs a sent
    level next to the middle boundary, so its b0 is set in the data."""

    def __init__(self, flips=None, steer=None, **kwargs):
        super().__init__(**kwargs)
        self.flips = flips
        self.steer = steer
        self.bias = {}

    def _shape(self, data, first):
        for i in range(len(data)):
            for lane, bits in self.steer(first + i):
                for bit in bits:
                    if not bit & 1:
                        data[i, lane, bit + 1] = 1

    def _pull(self, gray, first):
        for i in range(len(gray)):
            for lane, bits in self.steer(first + i):
                for bit in bits:
                    symbol = 2 * (bit // 2) + lane
                    level = gray[i, symbol]
                    up = level in (0, 2) if bit & 1 else level == 1
                    self.bias[self.next_start + i * tx.PAIR_SYMS + symbol] = STEER_DEPTH if up else -STEER_DEPTH

    def _frame(self, pairs):
        data = self.source.take(2 * pairs).reshape(pairs, 2, bch.K)
        if self.steer is not None:
            self._shape(data, len(self.sent_start))
        words = np.stack([tx.make_codewords(data[:, 0], self.coset_a),
                          tx.make_codewords(data[:, 1], self.coset_b)], axis=1)
        sent = words.copy()
        first = len(self.sent_start)
        if self.flips is not None:
            for i in range(pairs):
                for lane, positions in self.flips(first + i):
                    sent[i, lane, list(positions)] ^= 1
        gray = tx.interleave(tx.codeword_symbols(sent[:, 0]), tx.codeword_symbols(sent[:, 1]))
        if self.steer is not None:
            self._pull(gray, first)
        for i in range(pairs):
            self.sent_start.append(self.next_start + i * tx.PAIR_SYMS)
            self.sent_data.append(data[i])
            self.sent_words.append(words[i])
        self.next_start += pairs * tx.PAIR_SYMS
        return gray.reshape(-1)


class SteeredChannel(Channel):
    """Channel whose transmitted levels take a per-symbol offset."""

    def __init__(self, config, bias):
        super().__init__(config, SYMS, SUB_ADCS)
        self.bias = bias

    def analog(self, times):
        nearest = np.floor(times).astype(np.int64)
        frac = times - nearest
        low = int(nearest.min()) - self.cfg.pulse.post
        high = int(nearest.max()) + self.cfg.pulse.pre
        levels = LEVELS[self.transmitted(low, high - low + 1)]
        offsets = [(index - low, self.bias.get(index - self.sym_base)) for index in range(low, high + 1)]
        offsets = [(where, value) for where, value in offsets if value is not None]
        if offsets:
            levels = levels.copy()
            for where, value in offsets:
                levels[where] += value
        sym = nearest[:, None] - self.taps[None, :]
        weight = self.cfg.pulse.at(self.taps[None, :] + frac[:, None])
        return self.cfg.amplitude * np.sum(weight * levels[sym - low], axis=1)


class Scenario:
    """One transmitted stream, from a hardware reset, on a noise-free channel
    sampled at the reference phase with the loop open."""

    def __init__(self, offset, payload="random", dec_cfg=0, flips=None, steer=None, drops=(), rel_shift=None,
                 seed=1):
        self.case, self.channel = load_channel(0.5, initial_phase_ui=0.0, seed=seed)
        sym_base = self.channel.sym_base
        self.offset = offset
        self.dec_cfg = dec_cfg
        self.rel_shift = rel_shift
        self.stream = ErrorStream(flips=flips, steer=steer, payload=payload,
                                  offset=(offset - sym_base) % tx.PAIR_SYMS,
                                  precode_enable=bool(dec_cfg & PRECODE), seed=seed)
        if steer is not None:
            self.channel = SteeredChannel(self.channel.cfg, self.stream.bias)
        self.source = Source(self.stream, sym_base, drops)
        self.channel.source = self.source
        self.channel.reset()


async def load_equalizer(bench, case):
    setting = case["builds"][BUILD]
    for tap, coef in enumerate(setting["ffe"]):
        if coef != (0x40 if tap == 4 else 0):
            await bench.write(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    await allow_target(bench, setting["det_h0"], setting["det_h1"])
    await bench.write(fe.ADDR_DET_TARGET, (setting["det_h1"] & 0xFF) << 8 | (setting["det_h0"] & 0xFF))
    levels = 0
    for index, level in enumerate(setting["det_levels"]):
        levels |= (level & 0xFF) << (8 * index)
    if levels != 0x3C14_ECC4:
        await bench.write(fe.ADDR_DET_LEVELS, levels)


async def start(dut, bench, scenario, max_cycles, seed=1):
    """Resets the lane, configures it and lets it hunt."""
    if bench is None:
        bench = Bench(dut, channel=scenario.channel, max_cycles=max_cycles, seed=seed)
    else:
        bench.new_run(scenario.channel, max_cycles)
    await bench.reset()
    await load_equalizer(bench, scenario.case)
    await bench.write(fe.ADDR_DEC_CFG, scenario.dec_cfg)
    if scenario.rel_shift is not None:
        await bench.write(fe.ADDR_DET_CFG, scenario.rel_shift)

    # hunt only once the detector sees the loaded equalizer, so that the
    # sweep from candidate 0 meets clean words
    await bench.cycles(LATENCY)
    await bench.write(fe.ADDR_ENABLE, ENABLE_HUNT | ENABLE_OUTPUT)
    return bench


def search_cycles(offset):
    """Cycles from the hunt enable until codewords of the true offset have
    been confirmed and have left, for a sweep that starts at candidate 0."""
    return (offset + 2) * PAIR_CYCLES + CONFIRM_CODEWORDS // LANES + ALIGN + 9 + LATENCY + 40


# 1. codeword search on idle payloads
async def idle_search(dut, offsets):
    failures = []
    bench = None
    for index, (payload, offset) in enumerate(offsets):
        scenario = Scenario(offset, payload=payload, seed=10 + index)
        bench = await start(dut, bench, scenario, search_cycles(offset) + 300, seed=10 + index)
        await bench.cycles(search_cycles(offset))
        lock = await read_lock(bench)
        mismatches = model_check(bench, limit=4)
        table = expected_outputs(bench, scenario)
        truth = {entry[1] for entry in table.values()}
        right, wrong = check_outputs(bench, scenario, table)
        name = f"{payload} payload at offset {offset}"
        dut._log.info(f"{name}: {lock}, {len(right)} valid codewords at the true offset, {len(wrong)} others")
        bench_check(mismatches + ([] if truth == {offset} else [f"bench placed the pairs at offsets {sorted(truth)}"]),
                    name)
        if lock["state"] != LOCKED or lock["offset"] != offset:
            failures.append(f"{name}: CW_STATUS state {lock['state']} offset {lock['offset']}")
        if lock["moves"] != 1 or lock["losses"] != 0:
            failures.append(f"{name}: {lock['moves']} moves and {lock['losses']} losses, expected one move")
        if wrong:
            failures.append(f"{name}: valid high on {len(wrong)} codewords not from the true offset "
                            f"({describe(bench, wrong)})")
        if len(right) < 8:
            failures.append(f"{name}: only {len(right)} valid codewords")
        if lock["state"] == LOCKED and lock["offset"] == offset and right and not wrong:
            cover.hit(f"tb_search_all_{payload}")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def lock_search_idle_payloads(dut):
    offsets = spread_offsets(16, seed=3)
    await idle_search(dut, [(payload, offset) for payload in ("zeros", "ones") for offset in offsets])


@cocotb.test(timeout_time=40000, timeout_unit="ms")
async def lock_search_idle_payloads_long(dut):
    offsets = range(tx.PAIR_SYMS)
    await idle_search(dut, [(payload, offset) for payload in ("zeros", "ones") for offset in offsets])


# 2. lock time with a random payload
async def lock_time(dut, cases):
    failures = []
    bench = None
    bound = tx.PAIR_SYMS * PAIR_CYCLES + CONFIRM_CODEWORDS // LANES + LATENCY
    for index, (offset, dec_cfg) in enumerate(cases):
        scenario = Scenario(offset, dec_cfg=dec_cfg, seed=30 + index)
        bench = await start(dut, bench, scenario, search_cycles(offset) + 300, seed=30 + index)
        await bench.cycles(search_cycles(offset))
        lock = await read_lock(bench)
        enabled = access_cycle(bench, fe.ADDR_ENABLE) + 1
        first_valid = next((i for i, r in enumerate(bench.records) if r["valid"]), None)
        mismatches = model_check(bench, limit=4)
        table = expected_outputs(bench, scenario)
        right, wrong = check_outputs(bench, scenario, table)
        name = f"offset {offset}, DEC_CFG {dec_cfg}"
        took = None if first_valid is None else first_valid - enabled
        dut._log.info(f"{name}: first valid codeword {took} cycles after HUNT_EN (bound {bound}), {lock}, "
                      f"{len(right)} right, {len(wrong)} wrong")
        bench_check(mismatches, name)
        if took is None or took > bound:
            failures.append(f"{name}: first valid codeword {took} cycles after HUNT_EN, bound {bound}")
        if lock["state"] != LOCKED or lock["offset"] != offset or lock["moves"] != 1:
            failures.append(f"{name}: lock status {lock}")
        if wrong:
            failures.append(f"{name}: {len(wrong)} valid codewords differ from the pair sent "
                            f"{LATENCY} cycles before ({describe(bench, wrong)})")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def lock_time_random_payload(dut):
    await lock_time(dut, [(159, 0), (159, CHASE), (77, CHASE | PRECODE), (0, 0)])


# 3. slip to a false offset whose codewords decode as correctable
@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def false_offset_idle_drop(dut):
    synd = tx.false_offset_syndromes(tx.COSET_A, tx.COSET_B, "zeros")
    kind = bch.decode_syndrome(synd)[0]
    correctable = kind != bch.DEC_FAIL
    if tuple(correctable.sum(axis=0)) != (16, 20):
        raise BenchCheckError("correctable false offsets differ from the code document")
    shifts = [int(k) + 1 for k in np.flatnonzero(correctable.all(axis=1))]
    if not shifts:
        raise BenchCheckError("no false offset is correctable in both codewords")

    failures = []
    bench = None
    for index, shift in enumerate(shifts):
        offset = 40
        slip_word = 120 + search_cycles(offset)
        end = slip_word + RUN_LIMIT // LANES + search_cycles(tx.PAIR_SYMS - 1) + 40
        scenario = Scenario(offset, payload="zeros", drops={slip_word * SYMS + 7: shift}, seed=50 + index)
        bench = await start(dut, bench, scenario, end + 300, seed=50 + index)
        await bench.cycles(end - len(bench.records))
        lock = await read_lock(bench)
        mismatches = model_check(bench, limit=4)
        table = expected_outputs(bench, scenario)
        right, wrong = check_outputs(bench, scenario, table)
        model_wrong = 0
        for out_index, out in enumerate(bench.model_out):
            for lane in range(LANES):
                if not out["payload"]["valid"][lane]:
                    continue
                entry = table.get((out_index, lane))
                data = out["payload"]["payload"][lane]
                if entry is None or data is None or not np.array_equal(entry[0], data):
                    model_wrong += 1
        new_offset = (offset - shift) % tx.PAIR_SYMS
        name = f"slip by {shift} symbols"
        before = [item for item in right if item[0] < slip_word + LATENCY]
        after = [item for item in right if item[0] >= slip_word + LATENCY]
        span = wrong[-1][0] - wrong[0][0] + 1 if wrong else 0
        dut._log.info(f"{name}: {len(before)} right before, {len(wrong)} wrong with valid high over {span} "
                      f"cycles (model {model_wrong}), {len(after)} right after, {lock}")
        bench_check(mismatches, name)
        if not before:
            failures.append(f"{name}: no lock before the slip")
        if len(wrong) > RUN_LIMIT:
            failures.append(f"{name}: {len(wrong)} wrong codewords left with valid high, limit {RUN_LIMIT}")
        # the 64th counted codeword drops the lock at the next edge, and the
        # results still in the delay line behind it leave with valid low
        delay = LATENCY - DECODER_RESULT
        if len(wrong) != RUN_LIMIT - LANES * (delay - 1):
            failures.append(f"{name}: {len(wrong)} wrong codewords with valid high, expected "
                            f"{RUN_LIMIT - LANES * (delay - 1)} from the syndrome-run rule")
        if len(wrong) != model_wrong:
            failures.append(f"{name}: {len(wrong)} wrong codewords with valid high, model {model_wrong}")
        if span > RUN_LIMIT // LANES:
            failures.append(f"{name}: wrong codewords with valid high over {span} cycles")
        if lock["losses"] != 1 or lock["moves"] != 2:
            failures.append(f"{name}: {lock['losses']} losses and {lock['moves']} moves, expected 1 and 2")
        if lock["state"] != LOCKED or lock["offset"] != new_offset or not after:
            failures.append(f"{name}: no re-lock at offset {new_offset}: {lock}")
    assert not failures, "\n".join(failures)


# 4. every double error at the top level
PAIRS = list(combinations(range(bch.N), 2))
CLEAN_PERIOD = 32


def sweep_flips(first):
    """Errors from pair first on. Every 32nd pair is sent clean so that the
    syndrome run never reaches 64. The large build sends every position pair
    in both lanes (B half a sweep ahead), the small build alternates them."""
    half = len(PAIRS) // 2

    def flips(pair):
        slot = pair - first
        if slot < 0 or slot % CLEAN_PERIOD == CLEAN_PERIOD - 1:
            return []
        number = slot - slot // CLEAN_PERIOD
        if LANES == 2:
            if number >= len(PAIRS):
                return []
            return [(0, PAIRS[number]), (1, PAIRS[(number + half) % len(PAIRS)])]
        if 2 * number >= len(PAIRS):
            return []
        return [(0, PAIRS[2 * number]), (1, PAIRS[2 * number + 1])]
    return flips


def sweep_pairs():
    per_pair = len(PAIRS) // (1 if LANES == 2 else 2)
    return per_pair + per_pair // (CLEAN_PERIOD - 1) + 2


def completing_triples():
    """For each position pair, every set of three data bits that makes a
    weight-5 codeword with it, on five different symbols."""
    pairs = np.array(PAIRS)
    synd = bch.SYND_TERM[pairs[:, 0]] ^ bch.SYND_TERM[pairs[:, 1]]
    triples = [set() for _ in PAIRS]
    for third in range(bch.K):
        kind, first, second = bch.decode_syndrome(synd ^ bch.SYND_TERM[third])
        for index in np.flatnonzero((kind == bch.DEC_TWO) & (first < bch.K) & (second < bch.K)):
            triple = tuple(sorted((third, int(first[index]), int(second[index]))))
            if len({bit // 2 for bit in triple + tuple(PAIRS[index])}) == 5:
                triples[index].add(triple)
    return [sorted(found) for found in triples]


def sweep_steer(flips, triples):
    """Steered bits per pair. Codeword B takes a triple none of whose symbols
    is next to a steered symbol of A, because two pulled neighbours can push
    one of them across its boundary."""
    index = {pair: number for number, pair in enumerate(PAIRS)}

    def steer(pair):
        out = []
        taken = set()
        for lane, positions in flips(pair):
            for triple in triples[index[tuple(positions)]]:
                symbols = {2 * (bit // 2) + lane for bit in triple}
                if not any(symbol + step in taken for symbol in symbols for step in (-1, 1)):
                    out.append((lane, triple))
                    taken |= symbols
                    break
        return out
    return steer


def steered_count(bench, table, flips, steer):
    """Adversarial codewords whose three least reliable bits on cw_o of the
    model are the steered triple, and all adversarial codewords."""
    aligned = LATENCY - CW_CYCLE
    hit = total = 0
    for (out_index, lane), (_, _, pair, half) in table.items():
        triple = [bits for which, bits in steer(pair) if which == half]
        cycle = out_index - aligned
        if not triple or not 0 <= cycle < len(bench.model_out):
            continue
        total += 1
        codeword = bench.model_out[cycle]["cw"][lane]
        hit += set(chase_model.least_reliable(codeword["rel"]).tolist()) == set(triple[0])
    return hit, total


def hard_errors(bench, scenario, out_index, lane, pair, half):
    """Bits in which the model's codeword on cw_o differs from the sent one."""
    cycle = out_index - (LATENCY - CW_CYCLE)
    if not 0 <= cycle < len(getattr(bench, "model_out", [])):
        return "hard decisions not modelled"
    sent = tx.remove_coset(scenario.stream.sent_words[pair][half], tx.COSET_B if half else tx.COSET_A)
    bits = np.flatnonzero(bench.model_out[cycle]["cw"][lane]["bits"] != sent).tolist()
    return f"model hard decision wrong in bits {bits}"


async def double_error_sweep(dut, dec_cfg, model_cycles, adversarial=False):
    offset = 5
    first_cycle = 200
    first = first_cycle // PAIR_CYCLES
    flips = sweep_flips(first)
    triples = completing_triples() if adversarial else None
    steer = sweep_steer(flips, triples) if adversarial else None
    end = first_cycle + sweep_pairs() * PAIR_CYCLES + LATENCY + 20
    scenario = Scenario(offset, dec_cfg=dec_cfg, flips=flips, steer=steer,
                        rel_shift=STEER_REL_SHIFT if adversarial else None, seed=70)
    bench = await start(dut, None, scenario, end + 300, seed=70)
    await bench.cycles(end - len(bench.records))
    lock = await read_lock(bench)

    records = bench.records
    compared = min(len(records), model_cycles)
    bench.records = records[:compared]
    problems = model_check(bench, limit=8)
    bench.records = records
    table = expected_outputs(bench, scenario)

    seen = {}
    failures = []
    for (index, lane), (data, _, pair, half) in table.items():
        errors = [positions for which, positions in flips(pair) if which == half]
        if not errors or index >= len(records):
            continue
        record = records[index]
        flags = (record["valid"] >> lane & 1, record["corrected"] >> lane & 1,
                 record["uncorrectable"] >> lane & 1)
        exact = "payload" in record and \
            record["payload"] >> (bch.K * lane) & ((1 << bch.K) - 1) == bits_to_int(data)
        if flags == (1, 1, 0) and exact:
            seen.setdefault(lane, set()).add(errors[0])
        elif len(failures) < 8:
            failures.append(f"errors at bits {errors[0]} in codeword {'AB'[half]}: cycle {record['cycle']} "
                            f"lane {lane} valid, corrected, uncorrectable {flags}, "
                            f"payload {'exact' if exact else 'wrong'}, {hard_errors(bench, scenario, index, lane, pair, half)}")
    covered = {lane: len(found) for lane, found in seen.items()}
    dut._log.info(f"DEC_CFG {dec_cfg}: {covered} position pairs exact per lane, {lock}, "
                  f"model compared over {compared} cycles")
    if adversarial:
        hit, total = steered_count(bench, table, flips, steer)
        dut._log.info(f"{hit} of {total} adversarial codewords have the completing triple least reliable")
        if hit < 0.9 * total:
            problems.append(f"only {hit} of {total} adversarial codewords have the triple least reliable")
    for lane in range(LANES):
        if covered.get(lane, 0) != len(PAIRS):
            failures.append(f"lane {lane}: {covered.get(lane, 0)} of {len(PAIRS)} position pairs came back exact")
    if lock["state"] != LOCKED or lock["losses"] != 0 or lock["moves"] != 1:
        failures.append(f"lock status after the sweep {lock}")
    bench_check(problems)
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=8000, timeout_unit="ms")
async def double_error_sweep_top(dut):
    await double_error_sweep(dut, 0, model_cycles=2500)


@cocotb.test(timeout_time=16000, timeout_unit="ms")
async def double_error_sweep_top_long(dut):
    await double_error_sweep(dut, CHASE | PRECODE, model_cycles=10 ** 6)


@cocotb.test(timeout_time=16000, timeout_unit="ms")
async def double_error_sweep_top_adversarial_long(dut):
    """Chase on, each error pair sent with a completing triple pulled to low
    reliability, so that flipping the triple reaches a lighter wrong codeword."""
    await double_error_sweep(dut, CHASE, model_cycles=10 ** 6, adversarial=True)


# 4b. a third error on a weak symbol, which only Chase corrects
WEAK_CODEWORDS = 12


def weak_triples(first, seed):
    """Errors in codeword A of every other pair from pair first on: two on
    full symbols and a low bit whose symbol is pulled back towards the
    boundary that it crossed. Each triple is one that the hard decoder
    alone reports uncorrectable."""
    rng = np.random.default_rng(seed)
    triples = {}
    while len(triples) < WEAK_CODEWORDS:
        symbols = rng.choice(bch.K // 2, 3, replace=False)
        triple = (2 * int(symbols[0]) + int(rng.integers(2)), 2 * int(symbols[1]) + int(rng.integers(2)),
                  2 * int(symbols[2]) + 1)
        kind, _, _ = bch.decode_syndrome(np.bitwise_xor.reduce(bch.SYND_TERM[list(triple)]))
        if kind == bch.DEC_FAIL:
            triples[first + 2 * len(triples)] = triple
    return (lambda pair: [(0, triples[pair])] if pair in triples else [],
            lambda pair: [(0, triples[pair][2:])] if pair in triples else [])


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def lock_chase_weak_third_error(dut):
    offset = 5
    first_cycle = 200
    flips, steer = weak_triples(first_cycle // PAIR_CYCLES, seed=3)
    end = first_cycle + 2 * WEAK_CODEWORDS * PAIR_CYCLES + LATENCY + 20
    scenario = Scenario(offset, dec_cfg=CHASE, flips=flips, steer=steer, rel_shift=STEER_REL_SHIFT, seed=71)
    bench = await start(dut, None, scenario, end + 300, seed=71)
    await bench.cycles(end - len(bench.records))
    lock = await read_lock(bench)
    problems = model_check(bench, limit=8)
    table = expected_outputs(bench, scenario)

    exact = 0
    failures = []
    for (index, lane), (data, _, pair, half) in table.items():
        if half or not flips(pair) or index >= len(bench.records):
            continue
        record = bench.records[index]
        flags = (record["valid"] >> lane & 1, record["corrected"] >> lane & 1, record["uncorrectable"] >> lane & 1)
        payload = record.get("payload", 0) >> (bch.K * lane) & ((1 << bch.K) - 1)
        if flags == (1, 1, 0) and payload == bits_to_int(data):
            exact += 1
        else:
            failures.append(f"errors at bits {flips(pair)[0][1]}: cycle {record['cycle']} lane {lane} valid, "
                            f"corrected, uncorrectable {flags}, payload {'exact' if payload == bits_to_int(data) else 'wrong'}")
    dut._log.info(f"{exact} of {WEAK_CODEWORDS} codewords with a weak third error came back exact, {lock}")
    if exact + len(failures) != WEAK_CODEWORDS:
        problems.append(f"{exact + len(failures)} of {WEAK_CODEWORDS} codewords with errors seen at the output")
    bench_check(problems)
    if lock["state"] != LOCKED or lock["losses"] != 0 or lock["moves"] != 1:
        failures.append(f"lock status {lock}")
    assert not failures, "\n".join(failures)


# 5. latency across a re-lock by restart and by a symbol slip
async def relock(dut, cases):
    failures = []
    bench = None
    sweep = search_cycles(tx.PAIR_SYMS - 1)
    for index, (offset, dec_cfg) in enumerate(cases):
        shift = 37
        restart_at = 120 + search_cycles(offset)
        slip_word = restart_at + sweep + 20
        end = slip_word + RUN_LIMIT // LANES + sweep + 40
        scenario = Scenario(offset, dec_cfg=dec_cfg, drops={slip_word * SYMS + 3: shift}, seed=90 + index)
        bench = await start(dut, bench, scenario, end + 300, seed=90 + index)
        await wait_until(bench, restart_at)
        first = await read_lock(bench)
        await bench.write(fe.ADDR_CMD, fe.CMD_HUNT_RESTART)
        restart = access_cycle(bench, fe.ADDR_CMD, fe.CMD_HUNT_RESTART)
        await wait_until(bench, slip_word - 10)
        second = await read_lock(bench)
        await wait_until(bench, end)
        third = await read_lock(bench)

        mismatches = model_check(bench, limit=4)
        table = expected_outputs(bench, scenario)
        right, wrong = check_outputs(bench, scenario, table)
        name = f"offset {offset}, DEC_CFG {dec_cfg}"
        new_offset = (offset - shift) % tx.PAIR_SYMS
        phases = {"before the restart": (0, restart + 1),
                  "after the restart": (restart + 1, slip_word + LATENCY - PAIR_CYCLES),
                  "after the slip": (slip_word + LATENCY + RUN_LIMIT // LANES + 2, len(bench.records))}
        counts = {phase: sum(1 for item in right if low <= item[0] < high) for phase, (low, high) in phases.items()}
        early = [item for item in wrong if item[0] < slip_word + LATENCY - PAIR_CYCLES]
        late = [item for item in wrong if item[0] >= phases["after the slip"][0]]
        dut._log.info(f"{name}: {counts} valid codewords exact at j+{LATENCY}, {len(wrong)} wrong around "
                      f"the slip, lock {first} / {second} / {third}")
        bench_check(mismatches, name)
        for phase, count in counts.items():
            if count < 8:
                failures.append(f"{name}: only {count} exact codewords {phase}")
        if early or late:
            failures.append(f"{name}: valid codewords not from the pair sent {LATENCY} cycles before "
                            f"({describe(bench, early + late)})")
        expected = [(LOCKED, offset, 1, 0), (LOCKED, offset, 2, 0), (LOCKED, new_offset, 3, 1)]
        for seen, want in zip((first, second, third), expected):
            if (seen["state"], seen["offset"], seen["moves"], seen["losses"]) != want:
                failures.append(f"{name}: lock status {seen}, expected state, offset, moves, losses {want}")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def relock_latency(dut):
    await relock(dut, [(150, 0), (81, CHASE | PRECODE)])


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def relock_latency_long(dut):
    await relock(dut, [(150, CHASE), (81, PRECODE), (12, 0), (159, CHASE | PRECODE)])


# 6. latency at every offset
async def latency_offsets(dut, cases):
    failures = []
    bench = None
    for index, (offset, dec_cfg) in enumerate(cases):
        scenario = Scenario(offset, dec_cfg=dec_cfg, seed=110 + index)
        cycles = search_cycles(offset) + 40
        bench = await start(dut, bench, scenario, cycles + 300, seed=110 + index)
        await bench.cycles(cycles)
        lock = await read_lock(bench)
        mismatches = model_check(bench, limit=4)
        table = expected_outputs(bench, scenario)
        right, wrong = check_outputs(bench, scenario, table)
        name = f"offset {offset}, DEC_CFG {dec_cfg}"
        bench_check(mismatches, name)
        if wrong or len(right) < 16 or lock["offset"] != offset:
            failures.append(f"{name}: {len(right)} codewords exact at j+{LATENCY}, {len(wrong)} wrong "
                            f"({describe(bench, wrong)}), lock {lock}")
    dut._log.info(f"{len(cases)} offset and mode cases run")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=4000, timeout_unit="ms")
async def latency_all_offsets(dut):
    offsets = spread_offsets(16, seed=5)
    await latency_offsets(dut, [(offset, index % 4) for index, offset in enumerate(offsets)])


@cocotb.test(timeout_time=80000, timeout_unit="ms")
async def latency_all_offsets_long(dut):
    await latency_offsets(dut, [(offset, mode) for offset in range(tx.PAIR_SYMS) for mode in range(4)])


# 7. data-path reset while locked
@cocotb.test(timeout_time=2000, timeout_unit="ms")
async def lock_dp_reset_mid_traffic(dut):
    offset = 100
    scenario = Scenario(offset, dec_cfg=CHASE | PRECODE, seed=130)
    locked_at = 120 + search_cycles(offset)
    bench = await start(dut, None, scenario, locked_at + 2 * search_cycles(tx.PAIR_SYMS - 1) + 600, seed=130)
    await wait_until(bench, locked_at)
    before = await read_lock(bench)
    await bench.write(fe.ADDR_CTRL, 1)
    held = access_cycle(bench, fe.ADDR_CTRL, 1)
    await bench.cycles(20)

    # release, then an access in the first cycle with the data path out of reset
    await bench.write(fe.ADDR_CTRL, 0)
    await RisingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    bench.apb.read_nowait(fe.ADDR_CW_STATUS)
    await bench.apb.wait()
    released = len(bench.records)
    await bench.cycles(search_cycles(tx.PAIR_SYMS - 1))
    after = await read_lock(bench)

    bench_check(model_check(bench, limit=8))
    failures = []
    records = bench.records
    release = next(i for i in range(held + 1, len(records)) if bench.model_out[i]["dp_rst_n"])
    table = expected_outputs(bench, scenario)
    right, wrong = check_outputs(bench, scenario, table)
    truth = {entry[1] for key, entry in table.items() if key[0] >= release + LATENCY}
    relocked = [item for item in right if item[0] > release]
    dut._log.info(f"locked {before}, reset written in cycle {records[held]['cycle']}, released in cycle "
                  f"{records[release]['cycle']}, re-locked {after} at true offsets {truth}, "
                  f"{len(relocked)} exact codewords after the release")
    if before["state"] != LOCKED or not records[held]["valid"]:
        failures.append(f"not locked with valid high in the access cycle of the reset write: {before}")
    flagged = [records[i]["cycle"] for i in range(held + 1, release + 1)
               if records[i]["valid"] or records[i]["corrected"] or records[i]["uncorrectable"]]
    if flagged:
        failures.append(f"payload flags high during the data-path reset in cycles {flagged[:5]}")
    access = records[release].get("apb")
    if not (access and access["penable"] and not access["pwrite"]):
        raise BenchCheckError(f"no access in cycle {records[release]['cycle']}, the first out of data-path reset")
    if access["prdata"] != 0 or access["pslverr"]:
        failures.append(f"CW_STATUS in the first cycle after the reset {access['prdata']:#x}, "
                        f"pslverr {access['pslverr']}")
    if wrong:
        failures.append(f"valid codewords not from the pair sent {LATENCY} cycles before ({describe(bench, wrong)})")
    if len(truth) != 1 or after["offset"] not in truth or after["state"] != LOCKED or after["moves"] != 1:
        failures.append(f"re-lock after the reset: {after}, true offsets {truth}")
    if len(relocked) < 16:
        failures.append(f"only {len(relocked)} exact codewords after the release")
    if released <= release:
        raise BenchCheckError(f"the read after the release landed in record {released}, the release in {release}")
    assert not failures, "\n".join(failures)


# 8. confirmation ended by an uncorrectable codeword, and restarts in confirm and at a hit
CONFIRM = 1
HUNT = 0


class TracedModel(RxdspModel):
    """The lane model, keeping the codeword-lock state and move count shown
    in every cycle."""

    def __init__(self):
        super().__init__(BUILD, detector=True)
        self.states = []
        self.moves = []

    def step(self, *args, **kwargs):
        out = super().step(*args, **kwargs)
        self.states.append(self.cw_status["state"])
        self.moves.append(self.cw_status["moves"])
        return out


def traced_check(bench, limit=8):
    model = TracedModel()
    bench_check(model_differences(bench.compare(limit=limit, detector=True, model=model)))
    return model


def uncorrectable_positions():
    """Three bit positions whose error syndrome the hard decoder cannot
    decode, so that a codeword carrying them is flagged uncorrectable."""
    for positions in combinations(range(0, bch.N, 7), 3):
        if bch.decode_syndrome(bch.syndrome_of_positions(list(positions)))[0] == bch.DEC_FAIL:
            return list(positions)
    raise BenchCheckError("no three positions give a decoder failure")


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def lock_confirm_uncorrectable(dut):
    """Both codewords of every fourth pair carry three errors that the hard
    decoder cannot correct, over the first three sweeps of the hunt. A hit
    on a clean pair is followed within 32 codewords by an uncorrectable one,
    which returns CONFIRM to HUNT. Once the errors stop, the lane locks at
    the true offset, with more than one move and no loss."""
    offset = 60
    positions = uncorrectable_positions()
    last_pair = 3 * tx.PAIR_SYMS + 200 // PAIR_CYCLES

    def flips(pair):
        return [(0, positions), (1, positions)] if pair < last_pair and pair % 4 == 2 else []

    scenario = Scenario(offset, flips=flips, seed=140)
    end = last_pair * PAIR_CYCLES + search_cycles(tx.PAIR_SYMS - 1) + 200
    bench = await start(dut, None, scenario, end + 300, seed=140)
    await wait_until(bench, end)
    lock = await read_lock(bench)

    traced_check(bench)
    failures = []
    table = expected_outputs(bench, scenario)
    right, wrong = check_outputs(bench, scenario, table)
    dut._log.info(f"errors at bits {positions} in every fourth pair before pair {last_pair}: {lock}, "
                  f"{len(right)} valid codewords at the true offset, {len(wrong)} others")
    if lock["state"] != LOCKED or lock["offset"] != offset or lock["losses"] != 0:
        failures.append(f"lock status {lock}, expected LOCKED at offset {offset} with no loss")
    # without a loss or a restart, a second move needs a confirmation that failed
    if lock["moves"] < 2:
        failures.append(f"{lock['moves']} moves, so no confirmation ended on an uncorrectable codeword")
    if wrong:
        failures.append(f"valid codewords not from the pair sent {LATENCY} cycles before ({describe(bench, wrong)})")
    if len(right) < 16:
        failures.append(f"only {len(right)} exact codewords after the lock")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def lock_restart_in_confirm(dut):
    """HUNT_RESTART written as soon as CW_STATUS shows CONFIRM: the state is
    HUNT from the next cycle, the offset stays, and the sweep from offset + 1
    finds the true offset again and locks, with two moves and no loss."""
    offset = 100
    scenario = Scenario(offset, seed=150)
    bench = await start(dut, None, scenario, 4 * search_cycles(tx.PAIR_SYMS - 1), seed=150)
    deadline = len(bench.records) + search_cycles(offset)
    state = HUNT
    while state != CONFIRM and len(bench.records) < deadline:
        state = await bench.read(fe.ADDR_CW_STATUS) & 3
    await bench.write(fe.ADDR_CMD, fe.CMD_HUNT_RESTART)
    pulse = access_cycle(bench, fe.ADDR_CMD, fe.CMD_HUNT_RESTART) + 1
    after = await read_lock(bench)
    await bench.cycles(search_cycles(tx.PAIR_SYMS - 1))
    lock = await read_lock(bench)

    model = traced_check(bench)
    failures = []
    table = expected_outputs(bench, scenario)
    right, wrong = check_outputs(bench, scenario, table)
    dut._log.info(f"restart pulse in record {pulse}, model states {model.states[pulse - 1:pulse + 2]}, "
                  f"then {after}, finally {lock}")
    if state != CONFIRM:
        failures.append("CW_STATUS never showed CONFIRM")
    elif model.states[pulse] != CONFIRM or model.states[pulse + 1] != HUNT:
        failures.append(f"codeword lock states {model.states[pulse:pulse + 2]} in the restart cycle and the "
                        "next, expected CONFIRM then HUNT")
    if after["state"] == CONFIRM or after["offset"] != offset:
        failures.append(f"after the restart {after}, expected the offset {offset} kept and no confirmation")
    if (lock["state"], lock["offset"], lock["moves"], lock["losses"]) != (LOCKED, offset, 2, 0):
        failures.append(f"lock status {lock}, expected LOCKED at offset {offset} after two moves, no loss")
    if wrong:
        failures.append(f"valid codewords not from the pair sent {LATENCY} cycles before ({describe(bench, wrong)})")
    assert not failures, "\n".join(failures)


@cocotb.test(timeout_time=1000, timeout_unit="ms")
async def lock_restart_meets_hit(dut):
    """A first run finds the cycle of the hit at the true offset from the
    model. A second run of the same stimulus places a HUNT_RESTART pulse in
    that cycle: the restart wins, so there is no move, the sweep starts again
    from candidate 1 and the lane locks one sweep later with one move."""
    offset = 30
    runs = []
    bench = None
    for attempt in range(2):
        scenario = Scenario(offset, seed=160)
        bench = await start(dut, bench, scenario, 3 * search_cycles(tx.PAIR_SYMS - 1), seed=160)
        if attempt == 1:
            hit = bench.records[0]["cycle"] + runs[0]["hit"]
            await write_at_edge(bench, fe.ADDR_CMD, fe.CMD_HUNT_RESTART, hit)
        await bench.cycles(2 * search_cycles(tx.PAIR_SYMS - 1) - len(bench.records))
        lock = await read_lock(bench)
        model = traced_check(bench)
        confirm = next((i for i, state in enumerate(model.states) if state == CONFIRM), None)
        table = expected_outputs(bench, scenario)
        right, wrong = check_outputs(bench, scenario, table)
        # a hit in cycle c + 1 shows CONFIRM from cycle c + 2
        runs.append({"hit": None if confirm is None else confirm - 1, "lock": lock, "wrong": wrong,
                     "moves": model.moves})
    failures = []
    pulse = access_cycle(bench, fe.ADDR_CMD, fe.CMD_HUNT_RESTART) + 1
    dut._log.info(f"hit in record {runs[0]['hit']} of the first run, restart pulse in record {pulse} of the "
                  f"second, locks {runs[0]['lock']} and {runs[1]['lock']}")
    if runs[0]["hit"] is None or runs[0]["lock"]["moves"] != 1:
        failures.append(f"first run: no single hit ({runs[0]['lock']})")
    elif pulse != runs[0]["hit"]:
        raise BenchCheckError(f"the restart pulse fell in record {pulse}, the hit in record {runs[0]['hit']}")
    elif runs[1]["moves"][pulse + 1] != 0:
        failures.append("the hit met by the restart moved the aligner")
    if (runs[1]["lock"]["state"], runs[1]["lock"]["offset"], runs[1]["lock"]["moves"]) != (LOCKED, offset, 1):
        failures.append(f"second run: lock status {runs[1]['lock']}, expected LOCKED at {offset} after one move")
    if runs[0]["wrong"] or runs[1]["wrong"]:
        failures.append("valid codewords not from the pair sent 48 cycles before")
    assert not failures, "\n".join(failures)
