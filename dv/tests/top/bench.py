import functools
import logging
import os

import cocotb
import numpy as np
import pytest
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from dv.model import adapt, bch, gen_channels, mlsd, seq, timing_corr, tx
from dv.model import frontend as fe
from dv.model.channel import Channel, ChannelConfig
from dv.model.rxdsp import RxdspModel, code_steps

BUILD = os.environ.get("AVR_BUILD", "large")
# a synthesized netlist keeps no internal word under its RTL name
NETLIST = os.environ.get("AVR_NETLIST") == "1"
INTERNAL_PROBES = ("cap_sample", "eq_sample", "eq_slice")
SYMS = fe.BUILDS[BUILD]["syms"]
SUB_ADCS = fe.BUILDS[BUILD]["sub_adcs"]
TAPS = fe.BUILDS[BUILD]["taps"]
PERIOD_PS = 3012
ADC_BITS = 7
PAYLOAD_BITS = 144
APB_SIGNALS = {"psel": "psel_i", "penable": "penable_i", "pwrite": "pwrite_i",
               "paddr": "paddr_i", "pwdata": "pwdata_i", "prdata": "prdata_o",
               "pready": "pready_o"}
APB_OPTIONAL = {"pstrb": "pstrb_i", "pprot": "pprot_i", "pslverr": "pslverr_o"}
SLEW_PPM = {"large": 97.66, "small": 195.3}
LATENCY = 48
# capture and FFE (two cycles each), timing correction, detector
DET_LATENCY = 2 + 2 + timing_corr.LATENCY[BUILD] + mlsd.LATENCY
LANES = fe.BUILDS[BUILD]["lanes"]
PAIR_CYCLES = tx.PAIR_SYMS // SYMS


class WatchdogError(Exception):
    pass


class BenchCheckError(Exception):
    """A check of the bench, of the stimulus or of the RTL against the model
    failed. It is not an AssertionError, so a test listed in
    dv/known_failures.txt that ends in it still fails the run."""


def bench_check(problems, where=None):
    """Raises BenchCheckError listing the problems, if there are any."""
    problems = [problem if where is None else f"{where}: {problem}" for problem in problems]
    if problems:
        raise BenchCheckError("\n".join(problems))


# eight 7-bit samples make one 56-bit group
PACK_SHIFTS = ADC_BITS * np.arange(8, dtype=np.int64)


def pack_adc(word):
    fields = np.asarray(word, dtype=np.int64) & ((1 << ADC_BITS) - 1)
    value = 0
    for k, group in enumerate((fields.reshape(-1, 8) << PACK_SHIFTS).sum(axis=1).tolist()):
        value |= group << (8 * ADC_BITS * k)
    return value


def unpack_samples(value):
    raw = int(value).to_bytes(SYMS, "little")
    return np.frombuffer(raw, dtype=np.int8).astype(np.int64)


def unpack_slices(value):
    """slice_t per symbol: dec in bits 2:1, err_pos in bit 0."""
    raw = np.frombuffer(int(value).to_bytes((3 * SYMS + 7) // 8, "little"), dtype=np.uint8)
    bits = np.unpackbits(raw, bitorder="little")[:3 * SYMS].reshape(SYMS, 3).astype(np.int64)
    return bits[:, 2] * 2 + bits[:, 1], bits[:, 0]


def bits_to_int(bits):
    bits = np.asarray(bits, dtype=np.uint8)
    return int.from_bytes(np.packbits(bits, bitorder="little").tobytes(), "little")


def lanes_flagged(flags):
    """Lanes set, summed over a run of per-cycle lane flag words (valid, corrected or uncorrectable)."""
    return sum(bin(value).count("1") for value in flags)


def shard(cases):
    """Index and case of every case that this process runs. AVR_SHARD set to
    k/n keeps the cases whose index is k modulo n, and the index is that of
    the whole list, so every case keeps its seed."""
    part, _, count = os.environ.get("AVR_SHARD", "0/1").partition("/")
    part, count = int(part), int(count)
    if not 0 <= part < count:
        raise BenchCheckError(f"AVR_SHARD {part}/{count} selects no case")
    return [(index, case) for index, case in enumerate(cases) if index % count == part]


def load_channel(ratio, noise_rms=0.0, ppm=0.0, initial_phase_ui=0.0, seed=1, source=None, **kwargs):
    case = gen_channels.load_case(ratio)
    cfg = ChannelConfig(pulse=gen_channels.pulse_of(case), amplitude=case["amplitude"],
                        noise_rms=noise_rms, ppm=ppm, initial_phase_ui=initial_phase_ui,
                        seed=seed, **kwargs)
    return case, Channel(cfg, SYMS, SUB_ADCS, source=source)


class Bench:
    """Drives the top level cycle by cycle and records every port.

    In every cycle the ADC word comes from the channel, sampled at the code
    read in the cycle before, and the inputs and outputs of the cycle are
    recorded after they settle. The model is run over the record afterwards.
    """

    def __init__(self, dut, channel=None, max_cycles=20000, seed=1):
        self.dut = dut
        self.channel = channel
        self.max_cycles = max_cycles
        self.rng = np.random.default_rng(seed)
        self.cycle = -1
        self.rst_n = 0
        self.code = 0
        self.records = []
        self.watch_internal = False
        self.keep_times = False
        self.lazy_model = False
        self.forced = None
        self._wake_cycle = None
        self._wake = Event()
        self._ports = {name: getattr(dut, name) for name in (
            "rst_ni", "adc_i", "pi_code_o", "payload_valid_o", "payload_corrected_o",
            "payload_uncorrectable_o", "payload_o", "psel_i", "penable_i", "pwrite_i", "paddr_i",
            "pwdata_i", "pstrb_i", "pready_o", "prdata_o", "pslverr_o")}
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        dut.rst_ni.value = 0
        dut.adc_i.value = 0
        bus = ApbBus(dut, None, signals=APB_SIGNALS, optional_signals=APB_OPTIONAL)
        self.apb = ApbMaster(bus, dut.clk_i, timeout_max=max_cycles, seednum=seed)
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        cocotb.start_soon(Clock(dut.clk_i, PERIOD_PS, unit="ps").start())
        cocotb.start_soon(self._run())

    def _word(self, rst_n):
        if self.channel is None:
            return self.rng.integers(-64, 64, SYMS)
        if not rst_n:
            self.channel.reset_code()
            word = self.channel.word(0)
        else:
            word = self.channel.word(self.code)
        if self.forced is not None:
            kind, first, last, rms = self.forced
            if first <= self.cycle < last:
                if kind == "zero":
                    return np.zeros(SYMS, dtype=np.int64)
                if kind == "level":
                    return np.full(SYMS, int(rms), dtype=np.int64)
                noise = np.rint(self.rng.normal(0.0, rms, SYMS))
                return np.clip(noise, -64, 63).astype(np.int64)
        return word

    def force_input(self, kind, cycles, rms=12.0):
        """Replaces the ADC word by zeros, by Gaussian noise of rms ADC LSB or
        (kind "level") by the constant code rms, for the given number of
        cycles, from the next cycle on. The channel keeps
        running underneath and follows the code, so the stream comes back where
        it would have been without the loss. Returns the record index of the
        first replaced cycle."""
        if kind not in ("zero", "noise", "level"):
            raise BenchCheckError(f"unknown forced input {kind!r}")
        first = self.cycle + 1
        self.forced = (kind, first, first + cycles, rms)
        # records restart with every run while the cycle count goes on
        return first - (self.records[0]["cycle"] if self.records else 0)

    async def _run(self):
        port = self._ports
        clock_edge = RisingEdge(self.dut.clk_i)
        settled = ReadOnly()
        while True:
            await clock_edge
            self.cycle += 1
            if self.cycle >= self.max_cycles:
                raise WatchdogError(f"watchdog: {self.max_cycles} cycles")
            rst_n = self.rst_n
            word = self._word(rst_n)
            port["rst_ni"].value = rst_n
            port["adc_i"].value = pack_adc(word)
            await settled
            self.code = int(port["pi_code_o"].value)
            record = {"cycle": self.cycle, "rst_n": rst_n, "adc": word, "code": self.code,
                      "valid": int(port["payload_valid_o"].value),
                      "corrected": int(port["payload_corrected_o"].value),
                      "uncorrectable": int(port["payload_uncorrectable_o"].value)}
            if record["valid"]:
                record["payload"] = int(port["payload_o"].value)
            if int(port["psel_i"].value):
                record["apb"] = {
                    "psel": 1,
                    "penable": int(port["penable_i"].value),
                    "pwrite": int(port["pwrite_i"].value),
                    "paddr": int(port["paddr_i"].value),
                    "pwdata": int(port["pwdata_i"].value),
                    "pstrb": int(port["pstrb_i"].value),
                    "pready": int(port["pready_o"].value),
                    "prdata": int(port["prdata_o"].value),
                    "pslverr": int(port["pslverr_o"].value),
                }
            if self.watch_internal and not NETLIST:
                record["internal"] = {
                    "cap": unpack_samples(self.dut.cap_sample.value),
                    "eq": unpack_samples(self.dut.eq_sample.value),
                    "slice": unpack_slices(self.dut.eq_slice.value),
                }
            if self.forced is not None and self.forced[1] <= self.cycle < self.forced[2]:
                record["forced"] = self.forced[0]
            if self.channel is not None:
                record["slip"] = self.channel.slip()
                first = self.channel.last_times[0]
                record["phase"] = first - np.rint(first)
                if self.keep_times:
                    record["times"] = self.channel.last_times.copy()
            self.records.append(record)

            # one wake-up when the awaited cycle is recorded, not one per cycle
            if self._wake_cycle is not None and self.cycle >= self._wake_cycle:
                self._wake_cycle = None
                wake, self._wake = self._wake, Event()
                wake.set()

    def new_run(self, channel, max_cycles):
        """Starts a fresh record with a new channel. Call reset() next."""
        self.channel = channel
        self.records = []
        self.forced = None
        self.max_cycles = self.cycle + max_cycles

    async def cycles(self, count):
        """Waits until count more cycles are recorded. Inputs set afterwards
        (rst_n) apply from the next cycle, which is self.cycle + 1."""
        if count <= 0:
            return
        target = self.cycle + count
        while self.cycle < target:
            if self._wake_cycle is None or target < self._wake_cycle:
                self._wake_cycle = target
            await self._wake.wait()

    async def reset(self, low_cycles=4):
        self.rst_n = 0
        await self.cycles(low_cycles)
        self.rst_n = 1
        await self.cycles(3)

    async def write(self, addr, data, strb=0xF, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)

    async def read(self, addr, error=False):
        value = await self.apb.read(addr, error_expected=error)
        return int.from_bytes(value, "little") if isinstance(value, (bytes, bytearray)) else int(value)

    def signed_read(self, value, bits=32):
        return fe.signed(value, bits)

    # closed-loop setup
    async def load_equalizer(self, case):
        setting = case["builds"][BUILD]
        for tap, coef in enumerate(setting["ffe"]):
            await self.write(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF)
        await self.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
        await allow_target(self, setting["det_h0"], setting["det_h1"])
        await self.write(fe.ADDR_DET_TARGET, (setting["det_h1"] & 0xFF) << 8 | (setting["det_h0"] & 0xFF))
        levels = 0
        for index, level in enumerate(setting["det_levels"]):
            levels |= (level & 0xFF) << (8 * index)
        await self.write(fe.ADDR_DET_LEVELS, levels)

    # batch comparison against the model
    def compare(self, limit=10, detector=False, model=None):
        """Runs the model over the record; returns a list of mismatch strings.

        With detector set the whole lane is modelled and every output flag,
        and the payload of every valid lane, is compared as well. A model
        passed in continues from its own state, so a long run can be
        compared in pieces. Comparison stops once limit mismatches are
        listed, but the model still runs over every record, so that
        model_out and a model passed in stay in step with the record."""
        if model is None:
            model = RxdspModel(BUILD, detector=detector, lazy=self.lazy_model)
        mismatches = []
        self.model_out = []
        for record in self.records:
            apb = record.get("apb")
            out = model.step(record["rst_n"], record["adc"], apb)
            self.model_out.append(out)
            if len(mismatches) >= limit:
                continue
            cycle = record["cycle"]
            if out["code"] != record["code"]:
                mismatches.append(f"cycle {cycle}: code {record['code']}, model {out['code']}")
            if apb is not None and apb["penable"]:
                if apb["pready"] != int(out["pready"]):
                    mismatches.append(f"cycle {cycle}: pready {apb['pready']}, model {int(out['pready'])}")
                elif apb["pready"]:
                    if apb["pslverr"] != int(out["pslverr"]):
                        mismatches.append(
                            f"cycle {cycle}: addr {apb['paddr']:#05x} write {apb['pwrite']} "
                            f"pslverr {apb['pslverr']}, model {int(out['pslverr'])}")
                    if not apb["pwrite"] and not out["pslverr"] and apb["prdata"] != out["prdata"]:
                        mismatches.append(
                            f"cycle {cycle}: read {apb['paddr']:#05x} = {apb['prdata']:#010x}, "
                            f"model {out['prdata']:#010x}")
            if detector:
                mismatches.extend(self._compare_payload(record, out["payload"]))
        return mismatches

    def _compare_payload(self, record, expected):
        found = []
        cycle = record["cycle"]
        for name in ("valid", "corrected", "uncorrectable"):
            value = sum(int(bit) << lane for lane, bit in enumerate(expected[name]))
            if record[name] != value:
                found.append(f"cycle {cycle}: {name} {record[name]:#x}, model {value:#x}")
        for lane, valid in enumerate(expected["valid"]):
            if not valid or not record["valid"] >> lane & 1:
                continue
            data = expected["payload"][lane]
            value = bits_to_int(data) if data is not None else None
            seen = record["payload"] >> (PAYLOAD_BITS * lane) & ((1 << PAYLOAD_BITS) - 1)
            if value != seen:
                found.append(f"cycle {cycle}: lane {lane} payload differs from the model")
        return found

    def compare_internal(self):
        """Compares the recorded capture, equalizer and slicer words with the
        model's. Fails on the first mismatch; returns the number compared."""
        if NETLIST:
            pytest.skip(f"netlist build: internal probes {', '.join(INTERNAL_PROBES)} are absent, "
                        "so the capture, equalizer and slicer words were not compared")
        compared = {"cap": 0, "eq": 0, "slice": 0}
        for record, out in zip(self.records, self.model_out):
            seen = record.get("internal")
            if seen is None:
                continue
            cycle = record["cycle"]
            for name in ("cap", "eq"):
                diff = np.nonzero(seen[name] != out[name])[0]
                if len(diff):
                    raise BenchCheckError(
                        f"RTL differs from the model: cycle {cycle}: {name} word differs at positions "
                        f"{diff[:8].tolist()}: seen {seen[name][diff[:8]].tolist()}, "
                        f"model {out[name][diff[:8]].tolist()}")
                compared[name] += 1
            dec, err = seen["slice"]
            diff = np.nonzero((dec != out["dec"]) | (err != out["err"]))[0]
            if len(diff):
                raise BenchCheckError(
                    f"RTL differs from the model: cycle {cycle}: slicer differs at positions {diff[:8].tolist()}: "
                    f"seen {dec[diff[:8]].tolist()}/{err[diff[:8]].tolist()}, "
                    f"model {out['dec'][diff[:8]].tolist()}/{out['err'][diff[:8]].tolist()}")
            compared["slice"] += 1
        return compared

    def slew_violations(self):
        """Cycles outside the hardware reset in which the code moved more than one step."""
        codes = [r["code"] for r in self.records]
        steps = code_steps(codes)
        hw = [out["hw_rst_n"] for out in self.model_out] if hasattr(self, "model_out") else None
        bad = []
        for index, step in enumerate(steps, start=1):
            if abs(step) > 1 and (hw is None or hw[index]):
                bad.append(self.records[index]["cycle"])
        return bad


class Source:
    """Channel symbol source that drops stream symbols at given channel indices."""

    def __init__(self, stream, sym_base, drops=()):
        self.stream = stream
        self.sym_base = sym_base
        self.index = sym_base
        self.position = 0
        self.drops = dict(drops)
        self.dropped = []

    def __call__(self, count):
        out = []
        while count:
            ahead = [p for p in self.drops if p >= self.index]
            take = count if not ahead else min(count, min(ahead) - self.index)
            if take:
                out.append(self.stream.levels(take))
                self.index += take
                self.position += take
                count -= take
            if self.index in self.drops:
                size = self.drops.pop(self.index)
                self.stream.levels(size)
                self.dropped.append((self.position, size))
                self.position += size
        return np.concatenate(out)

    def channel_index(self, start, length=tx.PAIR_SYMS):
        """Channel symbol index of stream symbol start, or None when any of
        the length symbols from it was dropped or a drop falls inside them."""
        shift = 0
        for first, size in self.dropped:
            if start >= first + size:
                shift += size
            elif start + length > first:
                return None
        return start + self.sym_base - shift


def access_cycle(bench, addr, data=None):
    """Record index of the access phase of the last write to addr."""
    found = None
    for index, record in enumerate(bench.records):
        apb = record.get("apb")
        if apb and apb["penable"] and apb["pwrite"] and apb["paddr"] == addr \
                and (data is None or apb["pwdata"] == data):
            found = index
    if found is None:
        raise BenchCheckError(f"no write to {addr:#05x} recorded")
    return found


def lane_phase(bench, cycles=1024):
    """Sampling phase of the lane in UI from the transmit grid, -0.5 to 0.5,
    as the circular mean over every sample of the last cycles records. Needs
    the sample times (keep_times)."""
    times = [record["times"] for record in bench.records[-cycles:] if "times" in record]
    if not times:
        raise BenchCheckError("no sample times recorded, set keep_times before the run")
    mean = np.mean(np.exp(2j * np.pi * np.concatenate(times)))
    return float(np.angle(mean) / (2 * np.pi))


def carrying_sample(records, index, phase):
    """ADC symbol index of the first sample whose instant, taken from the
    lane's phase (UI from the transmit grid), is nearest to transmit symbol
    index. None when the records do not reach it or no sample carries it."""

    def carried(adc):
        word = adc // SYMS
        if not 0 <= word < len(records):
            return None
        return int(np.rint(records[word]["times"][adc % SYMS] - phase))

    word = index // SYMS
    if not 0 <= word < len(records):
        return None
    adc = index - records[word]["slip"]
    for _ in range(4):
        symbol = carried(adc)
        if symbol is None:
            return None
        if symbol == index:
            while carried(adc - 1) == index:
                adc -= 1
            return adc
        adc += index - symbol
    return None


def expected_outputs(bench, scenario, phase=None):
    """(record index, lane) -> (data, true offset) of every fully sent pair,
    placed at j+48 (codeword B of the small build at j+49) from the ADC word
    j in which the pair starts. Words count from each data-path release.

    Without phase a pair starts at the ADC symbol nearest to its first symbol
    on the transmit grid, taken with the slip of the word's first sample. A
    lane that settles near half a UI from the grid under jitter decides the
    same symbol on both sides of that point, so with phase (the lane's
    settled phase, see lane_phase) the first symbol is placed at the sample
    nearest to it from that phase instead, with the time of that sample.
    This needs the sample times (keep_times)."""
    records = bench.records
    releases = [i for i, out in enumerate(bench.model_out)
                if out["dp_rst_n"] and (i == 0 or not bench.model_out[i - 1]["dp_rst_n"])]
    table = {}
    for pair, (start, data) in enumerate(zip(scenario.stream.sent_start, scenario.stream.sent_data)):
        index = scenario.source.channel_index(start)
        if index is None:
            continue
        word = index // SYMS
        if not 0 <= word < len(records):
            continue
        if phase is None:
            adc = index - records[word]["slip"]
        else:
            adc = carrying_sample(records, index, phase)
            if adc is None:
                continue
        word = adc // SYMS
        release = max([r for r in releases if r <= word], default=None)
        if release is None:
            continue
        offset = (adc - release * SYMS) % tx.PAIR_SYMS
        if LANES == 2:
            table[(word + LATENCY, 0)] = (data[0], offset, pair, 0)
            table[(word + LATENCY, 1)] = (data[1], offset, pair, 1)
        else:
            table[(word + LATENCY, 0)] = (data[0], offset, pair, 0)
            table[(word + LATENCY + 1, 0)] = (data[1], offset, pair, 1)
    return table


def check_outputs(bench, scenario, table):
    """Every valid output against the pair sent 48 cycles before it.

    Returns (right, wrong) lists of (record index, lane, corrected flag)."""
    right = []
    wrong = []
    for index, record in enumerate(bench.records):
        for lane in range(LANES):
            if not record["valid"] >> lane & 1:
                continue
            seen = record["payload"] >> (bch.K * lane) & ((1 << bch.K) - 1)
            entry = table.get((index, lane))
            item = (index, lane, record["corrected"] >> lane & 1)
            if entry is not None and bits_to_int(entry[0]) == seen:
                right.append(item)
            else:
                wrong.append(item)
    return right, wrong


def describe(bench, items, limit=4):
    return ", ".join(f"cycle {bench.records[i]['cycle']} lane {lane}" for i, lane, _ in items[:limit])


def model_differences(mismatches):
    return [f"RTL differs from the model: {text}" for text in mismatches]


def model_check(bench, limit=10, detector=True):
    return model_differences(bench.compare(limit=limit, detector=detector))


def slew_problems(bench):
    bad = bench.slew_violations()
    return [f"code moved more than one step in cycles {bad[:10]}"] if bad else []


async def read_lock(bench):
    status = await bench.read(fe.ADDR_CW_STATUS)
    counts = await bench.read(fe.ADDR_CW_COUNT)
    return {"state": status & 3, "offset": status >> 8 & 0xFF, "epoch": status >> 16 & 3,
            "moves": counts & 0xFFFF, "losses": counts >> 16}


async def apb_cycle_by_hand(dut, address, write, data=0):
    """Drives a setup phase in the current cycle; returns after the edge that starts the access phase."""
    dut.paddr_i.value = address
    dut.pwrite_i.value = int(write)
    dut.pwdata_i.value = data
    dut.pstrb_i.value = 0xF
    dut.pprot_i.value = 0
    dut.psel_i.value = 1
    dut.penable_i.value = 0
    await RisingEdge(dut.clk_i)
    dut.penable_i.value = 1


def release_bus(dut):
    for name in ("psel_i", "penable_i", "pwrite_i", "paddr_i", "pwdata_i", "pstrb_i", "pprot_i"):
        getattr(dut, name).value = 0


async def write_at_edge(bench, addr, data, edge):
    """Drives one APB write by hand so that it completes at the given edge:
    setup phase in cycle edge-2, access phase in cycle edge-1."""
    dut = bench.dut
    if bench.cycle >= edge - 3:
        raise BenchCheckError(f"too late for a write at edge {edge}, now in cycle {bench.cycle}")
    await bench.cycles(edge - 3 - bench.cycle)
    await RisingEdge(dut.clk_i)
    await apb_cycle_by_hand(dut, addr, True, data)
    await RisingEdge(dut.clk_i)
    release_bus(dut)
    await bench.cycles(1)


async def wait_until(bench, index):
    if index > len(bench.records):
        await bench.cycles(index - len(bench.records))




# framed stream through a noisy channel
class Link:
    """A framed payload stream through one of the channel models, with pairs
    starting at ADC offset adc_offset while no symbol has slipped."""

    def __init__(self, ratio, noise_rms=0.7, ppm=0.0, initial_phase_ui=0.0, payload="random",
                 precode=False, adc_offset=0, seed=1, **channel_kwargs):
        self.ratio = ratio
        self.case, self.channel = load_channel(ratio, noise_rms=noise_rms, ppm=ppm,
                                               initial_phase_ui=initial_phase_ui, seed=seed,
                                               **channel_kwargs)
        self.stream = tx.TxStream(payload=payload, offset=(adc_offset - self.channel.sym_base) % tx.PAIR_SYMS,
                                  precode_enable=precode, seed=seed)
        self.source = Source(self.stream, self.channel.sym_base)
        self.channel.source = self.source
        self.channel.reset()


def payload_check(bench, link, first_index=0, misdecode_fraction=0.01):
    """Valid codewords from record first_index on against the data sent 48
    cycles earlier. A wrong codeword that carries neither flag is a failure.
    Flagged wrong ones (uncorrectable, or miscorrected past two errors) are
    allowed up to misdecode_fraction. Returns (right count, failure list)."""
    table = expected_outputs(bench, link)
    right, wrong = check_outputs(bench, link, table)
    right = [item for item in right if item[0] >= first_index]
    wrong = [item for item in wrong if item[0] >= first_index]
    failures = []
    silent = []
    for index, lane, corrected in wrong:
        record = bench.records[index]
        if not (corrected or record["uncorrectable"] >> lane & 1):
            silent.append((index, lane, corrected))
    if silent:
        failures.append(f"{len(silent)} valid codewords differ from the pair sent {LATENCY} cycles earlier "
                        f"with neither flag ({describe(bench, silent)})")
    checked = len(right) + len(wrong)
    if len(wrong) - len(silent) > misdecode_fraction * max(checked, 1):
        failures.append(f"{len(wrong) - len(silent)} of {checked} valid codewords wrong and flagged, "
                        f"more than {misdecode_fraction:.0%}")
    return len(right), failures


def payload_counts(bench, link, first_index=0):
    """Valid codewords from record first_index on against the data sent 48
    cycles earlier: right ones and wrong ones by flag. A wrong codeword with
    the corrected flag is a miscorrection and counts as corrected, not as
    uncorrectable."""
    right, wrong = check_outputs(bench, link, expected_outputs(bench, link))
    counts = {"right": sum(1 for item in right if item[0] >= first_index),
              "uncorrectable": 0, "corrected": 0, "none": 0}
    for index, lane, corrected in wrong:
        if index < first_index:
            continue
        if corrected:
            counts["corrected"] += 1
        elif bench.records[index]["uncorrectable"] >> lane & 1:
            counts["uncorrectable"] += 1
        else:
            counts["none"] += 1
    return counts


def first_valid(bench, first_index=0):
    """Record index of the first cycle from first_index with any lane valid."""
    return next((i for i in range(first_index, len(bench.records)) if bench.records[i]["valid"]), None)


# random initial state
MAIN_TAP = fe.MAIN_TAP
RATIO_RESET = 96


async def allow_target(bench, h0, h1):
    """Raises ADAPT_CFG.RATIO when a fixed target beyond the reset ratio
    (the 0.7 channel's) is to be written, since such a write is refused."""
    need = -(-128 * abs(h1) // max(abs(h0), 1))
    if need > RATIO_RESET:
        await bench.write(adapt.ADDR_ADAPT_CFG, min(need, 255) << 8, strb=0x2)


def random_state(rng, negative_main=False):
    """Random FFE taps, estimates, levels and trims, each inside its register
    range. With negative_main the main tap is negative."""
    taps = rng.integers(-48, 49, TAPS)
    taps[MAIN_TAP] = int(rng.integers(24, 128))
    if negative_main:
        taps[MAIN_TAP] = -taps[MAIN_TAP]
    h0 = int(rng.integers(16, 128))
    limit = RATIO_RESET * h0 // 128
    h1 = int(rng.integers(-limit, limit + 1))
    inner = int(rng.integers(5, 40))
    outer = int(rng.integers(inner + 10, 128))
    shift = int(rng.integers(-10, 11))
    levels = [max(-128, min(127, v + shift)) for v in (-outer, -inner, inner, outer)]
    offsets = rng.integers(-128, 128, SUB_ADCS)
    gains = rng.integers(192, 320, SUB_ADCS)
    return {"taps": [int(t) for t in taps], "h0": h0, "h1": h1, "levels": levels,
            "trims": [(int(o), int(g)) for o, g in zip(offsets, gains)]}


def levels_word(levels):
    value = 0
    for index, level in enumerate(levels):
        value |= (level & 0xFF) << (8 * index)
    return value


def trim_word(offset, gain):
    return (gain & 0x1FF) << 16 | (offset & 0xFF)


async def load_state(bench, state):
    """Writes a state from random_state() into the active FFE bank, the
    detector target and levels, and the trims."""
    for tap, coef in enumerate(state["taps"]):
        await bench.write(fe.ADDR_FFE_SHADOW + 4 * tap, coef & 0xFF)
    await bench.write(fe.ADDR_CMD, fe.CMD_FFE_SWAP)
    await bench.write(fe.ADDR_DET_TARGET, (state["h1"] & 0xFF) << 8 | (state["h0"] & 0xFF))
    await bench.write(fe.ADDR_DET_LEVELS, levels_word(state["levels"]))
    for sub, (offset, gain) in enumerate(state["trims"]):
        await bench.write(fe.ADDR_TRIM + 4 * sub, trim_word(offset, gain))


# statistics
def binomial_tail(failures, trials, probability):
    """Probability of failures or more in trials at the given probability."""
    from scipy import stats
    return float(stats.binom.sf(failures - 1, trials, probability))


def rate_interval(failures, trials, confidence=0.95):
    """Two-sided Clopper-Pearson interval of a rate."""
    from scipy import stats
    alpha = 1.0 - confidence
    low = 0.0 if failures == 0 else float(stats.beta.ppf(alpha / 2, failures, trials - failures + 1))
    high = 1.0 if failures == trials else float(stats.beta.ppf(1 - alpha / 2, failures + 1, trials - failures))
    return low, high


def binomial_limit(trials, probability, confidence=0.95):
    """One-sided upper limit on the number of events in trials at the given
    probability: the smallest count that is not exceeded with that confidence."""
    from scipy import stats
    return int(stats.binom.ppf(confidence, trials, probability))


def rate_exceeds(failures, trials, stated, significance=1e-3):
    """True when failures in trials is too many for a rate of at most stated,
    at the given significance. A design that meets the rate fails this with
    probability below the significance."""
    return binomial_tail(failures, trials, stated) < significance


def detector_errors(bench, first_index, last_index=None):
    """Symbol errors of the model's detector against the transmitted levels
    over the records first_index to last_index. Needs compare(detector=True).

    The detector word of cycle c holds ADC symbols (c - D) N + i - 12, with D
    the detector latency of 29 (large) or 30 (small) cycles (capture, FFE,
    timing correction and detector), and ADC symbol k carries transmit symbol k + slip of its word."""
    last_index = len(bench.model_out) if last_index is None else min(last_index, len(bench.model_out))
    errors = symbols = 0
    for index in range(max(first_index, DET_LATENCY + 1), last_index):
        out = bench.model_out[index]
        if "det" not in out:
            continue
        word = index - DET_LATENCY
        record = bench.records[word]
        if "forced" in record or "forced" in bench.records[word - 1]:
            continue
        adc = word * SYMS + np.arange(SYMS) - 12
        sent = bench.channel.transmitted(int(adc[0] + record["slip"]), SYMS)
        errors += int(np.count_nonzero(out["det"][0] != sent))
        symbols += SYMS
    return errors, symbols


@functools.lru_cache(maxsize=None)
def noise_for_ser(ratio, ser, length=40000, seed=12):
    """Channel noise (ADC LSB rms) at which the floating-point Viterbi
    detector behind the channel's quantized FFE, sampled at the reference
    phase, reaches the given symbol error rate. Found by bisection on the log
    of the noise. The run itself measures the rate the RTL saw."""
    from dv.model import viterbi

    case = gen_channels.load_case(ratio)
    pulse = gen_channels.pulse_of(case)
    setting = case["builds"][BUILD]
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, length)
    cursors = pulse.cursors(0.0) * case["amplitude"] * 2
    clean = np.convolve(viterbi.LEVELS[symbols], cursors)[pulse.pre:pulse.pre + length]
    unit_noise = rng.normal(0.0, 1.0, length)
    coef = np.array(setting["ffe"]) / 64.0
    det = fe.DetConfig(h0=setting["det_h0"], h1=setting["det_h1"], levels=tuple(setting["det_levels"]))
    expect = fe.target_table(det).astype(float)

    def rate(noise_rms):
        received = clean + 2 * noise_rms * unit_noise
        equalized = np.convolve(received, coef)[4:4 + length]
        decided = viterbi.viterbi(equalized, expect)
        return float(np.mean(decided[40:-40] != symbols[40:-40]))

    low, high = 0.2, 8.0
    for _ in range(14):
        middle = np.sqrt(low * high)
        if rate(middle) < ser:
            low = middle
        else:
            high = middle
    return float(np.sqrt(low * high))


# automatic mode
def reacquisition_bound(fields=None):
    """Cycles from an entry into CDR acquire to DATA_VALID for a successful
    attempt: B = 16 (C + D + G + M X) + 3 + M over the sequencer fields."""
    values = {addr: reset for addr, (_, reset) in seq.SEQ_REGISTERS.items()}
    values.update(fields or {})
    ctrl = values[seq.ADDR_SEQ_CTRL]
    limit = max(ctrl >> 8 & 0xF, 1)
    estimate = values[seq.ADDR_SEQ_EST_TIMEOUT] if ctrl & seq.CTRL_EYE_GATE else values[seq.ADDR_SEQ_EST_DWELL]
    total = (values[seq.ADDR_SEQ_CDR_TIMEOUT] + values[seq.ADDR_SEQ_EQ_DWELL] + estimate
             + limit * values[seq.ADDR_SEQ_LOCK_TIMEOUT])
    return seq.TIME_UNIT * (total & 0xFFFFF) + 3 + limit


async def automatic_mode(bench, fields=None):
    """Writes the sequencer fields given (address: value), then sets AUTO,
    keeping the other SEQ_CTRL fields at the value given or their reset value."""
    fields = dict(fields or {})
    ctrl = fields.pop(seq.ADDR_SEQ_CTRL, seq.SEQ_REGISTERS[seq.ADDR_SEQ_CTRL][1])
    for addr, value in fields.items():
        await bench.write(addr, value)
    await bench.write(seq.ADDR_SEQ_CTRL, ctrl | seq.CTRL_AUTO)
    return len(bench.records) - 1


async def wait_valid(bench, limit, first_index=None):
    """Waits until a lane is valid, at most limit cycles from record
    first_index (default: now). Returns the record index or None."""
    first_index = len(bench.records) if first_index is None else first_index
    while len(bench.records) < first_index + limit:
        found = first_valid(bench, max(first_index, len(bench.records) - 1))
        if found is not None:
            return found
        await bench.cycles(1)
    return first_valid(bench, first_index)


async def read_seq(bench):
    value = await bench.read(seq.ADDR_SEQ_STATUS)
    restarts = [await bench.read(seq.ADDR_SEQ_RESTARTS + 4 * k) for k in range(4)]
    counts = {}
    for cause in range(1, seq.CAUSES + 1):
        word = restarts[(cause - 1) // 2]
        counts[cause] = word >> (16 * ((cause - 1) % 2)) & 0xFFFF
    return {"step": value & 7, "cause": value >> 4 & 0xF, "lock_timeouts": value >> 8 & 0xF,
            "signal_low": value >> 12 & 1, "eye_arm": value >> 13 & 1, "restarts": counts}


def model_steps(bench):
    """Sequencer step of every compared cycle, from the model."""
    return [out["seq"]["step"] for out in bench.model_out]


def step_entries(bench, step):
    """Record indices at which the model's sequencer enters a step, repeats
    included (the entry pulses mark them)."""
    found = []
    for index, out in enumerate(bench.model_out):
        control = out["control"]
        if step == seq.CDR_ACQUIRE and control.cdr_restart:
            found.append(index)
        elif step == seq.CW_LOCK and control.hunt_restart:
            found.append(index)
        elif step not in (seq.CDR_ACQUIRE, seq.CW_LOCK) and out["seq"]["step"] == step \
                and (index == 0 or bench.model_out[index - 1]["seq"]["step"] != step):
            found.append(index)
    return found


# bring-up in automatic mode
NOISE_RMS = 1.0
BOUND = reacquisition_bound()
# cycles of traffic kept after the first valid codeword
TRAFFIC = 600


def adapted_addresses():
    """Every adapted value readable over APB."""
    addresses = [fe.ADDR_FFE_ACTIVE + 4 * t for t in range(TAPS)]
    addresses += [fe.ADDR_DET_TARGET, fe.ADDR_DET_LEVELS]
    addresses += [fe.ADDR_TRIM + 4 * k for k in range(SUB_ADCS)]
    return addresses


async def read_adapted(bench):
    return {addr: await bench.read(addr) for addr in adapted_addresses()}


def link_for(ratio, seed, **kwargs):
    rng = np.random.default_rng(seed)
    kwargs.setdefault("noise_rms", NOISE_RMS)
    kwargs.setdefault("initial_phase_ui", float(rng.uniform(-0.5, 0.5)))
    kwargs.setdefault("adc_offset", int(rng.integers(0, 160)))
    return Link(ratio, seed=seed, **kwargs)


async def bring_up(dut, bench, link, state=None, fields=None, seed=1, extra_cycles=0):
    """Hardware reset, optional random state, then only the mode register.
    Returns the bench, the record index of the first cycle of automatic mode
    (the cycle after the write lands) and that of the first valid codeword."""
    budget = BOUND + TRAFFIC + 3000 + extra_cycles
    if bench is None:
        bench = Bench(dut, channel=link.channel, max_cycles=budget, seed=seed)
    else:
        bench.new_run(link.channel, budget)
    # the detector model starts with the hunt (see RxdspModel), which saves
    # most of the model time of a bring-up
    bench.lazy_model = True
    await bench.reset()
    if state is not None:
        await load_state(bench, state)
    await automatic_mode(bench, fields)
    start = access_cycle(bench, seq.ADDR_SEQ_CTRL) + 1
    found = await wait_valid(bench, BOUND + 3, start)
    return bench, start, found


def convergence_failures(bench, link, start, found, name, bound=BOUND, misdecode_fraction=0.01):
    """Checks common to every bring-up: valid within the bound, the step and
    payload by latency, with wrong flagged codewords allowed up to
    misdecode_fraction. The model comparison word for word and the slew
    check raise BenchCheckError instead of returning a failure. With bound
    None the caller checks the time to valid data itself."""
    bench_check(model_check(bench, limit=6) + slew_problems(bench), name)
    failures = []
    # the write lands at edge start, rule 2 applies in cycle start, CDR
    # acquire is entered in start + 1, and valid follows DATA_VALID by a cycle
    if bound is not None and (found is None or found - start > bound + 2):
        failures.append(f"{name}: no valid codeword within {bound} cycles of the entry into CDR acquire "
                        f"(first valid {None if found is None else found - start} cycles after AUTO)")
    if found is not None:
        right, problems = payload_check(bench, link, found, misdecode_fraction)
        failures.extend(f"{name}: {text}" for text in problems)
        if right < TRAFFIC // 2:
            failures.append(f"{name}: only {right} codewords right after the first valid one")
    return failures


async def calibrate_noise(bench, target_ser, rounds=4, window=600):
    """Adjusts the channel noise in the running simulation until the share
    of valid codewords flagged corrected or uncorrectable matches a symbol
    error rate of target_ser, with one bit error per symbol error (Gray
    mapping, precoding off): f = 1 - (1 - s)^80. With s = Q(d / sigma),
    log s is close to proportional to -1 / sigma^2, which gives the update.
    Returns the list of (noise, estimated rate) steps."""
    steps = []
    for _ in range(rounds):
        first = len(bench.records)
        await bench.cycles(window)
        flagged = total = 0
        for record in bench.records[first:]:
            for lane in range(LANES):
                if record["valid"] >> lane & 1:
                    total += 1
                    flagged += (record["corrected"] | record["uncorrectable"]) >> lane & 1
        noise = bench.channel.cfg.noise_rms
        if total < window // 4:
            steps.append((noise, None))
            continue
        share = min(max(flagged, 1) / total, 0.99)
        ser = 1.0 - (1.0 - share) ** (1.0 / 80)
        steps.append((noise, ser))
        bench.channel.cfg.noise_rms = noise * np.sqrt(np.log(ser) / np.log(target_ser))
    return steps
