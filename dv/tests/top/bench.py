import logging
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, ReadOnly, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster

from dv.model import frontend as fe
from dv.model import gen_channels
from dv.model.channel import Channel, ChannelConfig
from dv.model.rxdsp import RxdspModel, code_steps

BUILD = os.environ.get("AVR_BUILD", "large")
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


class WatchdogError(Exception):
    pass


def pack_adc(word):
    bits = (np.asarray(word, dtype=np.int64)[:, None] >> np.arange(ADC_BITS)) & 1
    packed = np.packbits(bits.astype(np.uint8).ravel(), bitorder="little")
    return int.from_bytes(packed.tobytes(), "little")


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
        self._tick = Event()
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
            return self.channel.word(0)
        return self.channel.word(self.code)

    async def _run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            self.cycle += 1
            if self.cycle >= self.max_cycles:
                raise WatchdogError(f"watchdog: {self.max_cycles} cycles")
            rst_n = self.rst_n
            word = self._word(rst_n)
            dut.rst_ni.value = rst_n
            dut.adc_i.value = pack_adc(word)
            await ReadOnly()
            self.code = int(dut.pi_code_o.value)
            record = {"cycle": self.cycle, "rst_n": rst_n, "adc": word, "code": self.code,
                      "valid": int(dut.payload_valid_o.value),
                      "corrected": int(dut.payload_corrected_o.value),
                      "uncorrectable": int(dut.payload_uncorrectable_o.value)}
            if record["valid"]:
                record["payload"] = int(dut.payload_o.value)
            if int(dut.psel_i.value):
                record["apb"] = {
                    "psel": 1,
                    "penable": int(dut.penable_i.value),
                    "pwrite": int(dut.pwrite_i.value),
                    "paddr": int(dut.paddr_i.value),
                    "pwdata": int(dut.pwdata_i.value),
                    "pstrb": int(dut.pstrb_i.value),
                    "pready": int(dut.pready_o.value),
                    "prdata": int(dut.prdata_o.value),
                    "pslverr": int(dut.pslverr_o.value),
                }
            if self.watch_internal:
                record["internal"] = {
                    "cap": unpack_samples(dut.cap_sample.value),
                    "eq": unpack_samples(dut.eq_sample.value),
                    "slice": unpack_slices(dut.eq_slice.value),
                }
            if self.channel is not None:
                record["slip"] = self.channel.slip()
                first = self.channel.last_times[0]
                record["phase"] = first - np.rint(first)
            self.records.append(record)
            tick, self._tick = self._tick, Event()
            tick.set()

    def new_run(self, channel, max_cycles):
        """Starts a fresh record with a new channel. Call reset() next."""
        self.channel = channel
        self.records = []
        self.max_cycles = self.cycle + max_cycles

    async def cycles(self, count):
        """Waits until count more cycles are recorded. Inputs set afterwards
        (rst_n) apply from the next cycle, which is self.cycle + 1."""
        for _ in range(count):
            await self._tick.wait()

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
        compared in pieces."""
        if model is None:
            model = RxdspModel(BUILD, detector=detector)
        mismatches = []
        self.model_out = []
        for record in self.records:
            apb = record.get("apb")
            out = model.step(record["rst_n"], record["adc"], apb)
            self.model_out.append(out)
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
            if len(mismatches) >= limit:
                break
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
        compared = {"cap": 0, "eq": 0, "slice": 0}
        for record, out in zip(self.records, self.model_out):
            seen = record.get("internal")
            if seen is None:
                continue
            cycle = record["cycle"]
            for name in ("cap", "eq"):
                diff = np.nonzero(seen[name] != out[name])[0]
                assert not len(diff), (f"cycle {cycle}: {name} word differs at positions {diff[:8].tolist()}: "
                                       f"seen {seen[name][diff[:8]].tolist()}, model {out[name][diff[:8]].tolist()}")
                compared[name] += 1
            dec, err = seen["slice"]
            diff = np.nonzero((dec != out["dec"]) | (err != out["err"]))[0]
            assert not len(diff), (f"cycle {cycle}: slicer differs at positions {diff[:8].tolist()}: "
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
