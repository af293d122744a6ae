"""Cycle model of avr_mon and its register window, and a PRBS generator for
the transmitter side."""

from collections import deque

import numpy as np

from dv.model.frontend import BUILDS
from dv.model.mlsd import LATENCY as DET_LATENCY
from dv.model.timing_corr import LATENCY as TC_LATENCY

WINDOW_LOW = 0x900
WINDOW_HIGH = 0x9FF
ADDR_MON_CFG = 0x900
ADDR_MON_CMD = 0x904
ADDR_MON_STATUS = 0x908
ADDR_DISAGREE = 0x910
ADDR_COMPARED = 0x914
ADDR_FEC = 0x920
FEC_STRIDE = 0x10
ADDR_PRBS_ERRORS = 0x940
ADDR_PRBS_BITS = 0x944
ADDR_HIST_INDEX = 0x980
ADDR_HIST_DATA = 0x984

CFG_MASK = 0x07FF_F113
INDEX_MASK = 0x0000_007F
CMD_SNAPSHOT = 1
CMD_CLEAR = 2
CMD_HIST_CLEAR = 4
CMD_PRBS_RESYNC = 8
CMD_MASK = 0xF

# counter slots, in the order of the read registers
DISAGREE = 0
COMPARED = 1
FEC_FIELDS = ("codewords", "corrected", "uncorrectable", "bits")
MAX_LANES = 2


def fec_slot(lane, field):
    return 2 + 4 * lane + FEC_FIELDS.index(field)


PRBS_ERRORS = 2 + 4 * MAX_LANES
PRBS_BITS = PRBS_ERRORS + 1
COUNTERS = PRBS_BITS + 1
COUNTER_MAX = 0xFFFF_FFFF

# x(n) = x(n - a) xor x(n - b) by PRBS_SEL
PRBS_TAPS = {0: (6, 7), 1: (14, 15), 2: (28, 31)}
PRBS_ORDER = {7: 0, 15: 1, 31: 2}
SEL_IDLE = 3
HISTORY = 31
LANE_BITS = 144
GROUP_BITS = 16
LOCK_WORDS = 4
UNLOCK_WORDS = 4
BAD_GROUPS = 5

LEVELS = 4
BINS = 32
BIN_MAX = 0xFFFF

# cycles from the tap to the edge that adds the increment
DETECTOR_TO_EDGE = 4
PAYLOAD_TO_EDGE = 4
HIST_TO_EDGE = 3
# detector word of ADC word j on det_i in cycle j + 29 (large) or j + 30
# (small), slicer word in j + 5, equalized word in j + 4
DETECTOR_CYCLE = {build: 4 + TC_LATENCY[build] + DET_LATENCY for build in BUILDS}
SLICER_CYCLE = 5
EQ_CYCLE = 4
DETECTOR_SHIFT = 8
FIRST_COMPARED_WORD = 1


class PrbsGenerator:
    """Transmit-side PRBS x(n) = x(n - a) xor x(n - b), kept as a shift
    register of the last `order` bits. The default state is all ones."""

    def __init__(self, order, invert=False, state=None):
        self.a, self.b = PRBS_TAPS[PRBS_ORDER[order]]
        self.order = order
        self.invert = int(bool(invert))
        self.mask = (1 << order) - 1
        self.state = self.mask if state is None else int(state) & self.mask
        if self.state == 0:
            raise ValueError("an all-zero state never leaves zero")

    def bit(self):
        # bit i of the state is x(n - 1 - i)
        new = (self.state >> (self.a - 1) ^ self.state >> (self.b - 1)) & 1
        self.state = (self.state << 1 | new) & self.mask
        return new ^ self.invert

    def bits(self, count):
        return np.fromiter((self.bit() for _ in range(count)), dtype=np.uint8, count=count)


def sat_add(value, increment, limit=COUNTER_MAX):
    return min(int(value) + int(increment), limit)


def hist_bin(sample, low, shift):
    """Bin of a sample for HIST_LOW and HIST_SHIFT, clamped to 0..31."""
    return min(max((int(sample) - int(low)) >> int(shift), 0), BINS - 1)


def signed8(value):
    value &= 0xFF
    return value - 0x100 if value & 0x80 else value


def wrong_groups(errors):
    """Number of 16-bit groups of a lane word that hold a wrong bit."""
    return int(np.count_nonzero(np.asarray(errors).reshape(-1, GROUP_BITS).any(axis=1)))


class PrbsChecker:
    """The payload checker of one lane stream, lane word by lane word."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.locked = False
        self.clean_run = 0
        self.bad_run = 0
        self.received = np.zeros(HISTORY, dtype=np.uint8)
        self.generator = np.zeros(HISTORY, dtype=np.uint8)

    def _seed_word(self, word, a, b, invert):
        line = np.concatenate([self.received, word])
        predicted = line[HISTORY - a:HISTORY - a + LANE_BITS] ^ line[HISTORY - b:HISTORY - b + LANE_BITS] ^ invert
        return bool(np.array_equal(predicted, word))

    def _locked_word(self, word, a, b, invert):
        line = np.concatenate([self.generator, np.zeros(LANE_BITS, dtype=np.uint8)])
        for start in range(HISTORY, HISTORY + LANE_BITS, a):
            stop = min(start + a, HISTORY + LANE_BITS)
            line[start:stop] = line[start - a:stop - a] ^ line[start - b:stop - b]
        expected = line[HISTORY:] ^ invert
        self.generator = line[-HISTORY:].copy()
        return word != expected

    def cycle(self, words, cfg, resync):
        """Checks the lane words taken in one cycle with the MON_CFG value of
        that cycle. Returns (wrong bits, bits checked) of the locked words."""
        select = cfg & 3
        invert = cfg >> 4 & 1
        errors = checked = 0
        for word in words:
            word = np.asarray(word, dtype=np.uint8)
            if select != SEL_IDLE:
                a, b = PRBS_TAPS[select]
                if self.locked:
                    wrong = self._locked_word(word, a, b, invert)
                    errors += int(wrong.sum())
                    checked += LANE_BITS
                    self.bad_run = self.bad_run + 1 if wrong_groups(wrong) >= BAD_GROUPS else 0
                else:
                    self.clean_run = self.clean_run + 1 if self._seed_word(word, a, b, invert) else 0
            self.received = np.concatenate([self.received, word])[-HISTORY:]

        # mode at the end of the cycle
        if resync or select == SEL_IDLE:
            self.locked = False
            self.clean_run = self.bad_run = 0
        elif self.locked and self.bad_run >= UNLOCK_WORDS:
            self.locked = False
            self.clean_run = self.bad_run = 0
        elif not self.locked and self.clean_run >= LOCK_WORDS:
            self.locked = True
            self.generator = self.received ^ invert
            self.clean_run = self.bad_run = 0
        return errors, checked


class MonModel:
    """avr_mon as seen at the top: it takes the taps of each cycle and answers
    the register window as RegModel expects of an attached window.

    observe() runs once per cycle after the reads of that cycle and before
    the edge that ends it, with the data-path reset of the cycle."""

    low = WINDOW_LOW
    high = WINDOW_HIGH

    def __init__(self, build):
        self.build = build
        self.detector_cycle = DETECTOR_CYCLE[build]
        self.syms = BUILDS[build]["syms"]
        self.lanes = BUILDS[build]["lanes"]
        self.cfg = 0
        self.index = 0
        self.command = 0
        self.clear_state()

    # registers
    def reset(self):
        self.cfg = 0
        self.index = 0
        self.command = 0
        self.clear_state()

    def clear_state(self):
        self.cycle = 0
        self.live = [0] * COUNTERS
        self.snap = [0] * COUNTERS
        self.pending = {}
        self.slicer = {}
        self.hist = np.zeros((LEVELS, BINS), dtype=np.int64)
        self.hist_pending = {}
        self.hist_waiting = None
        self.taken = 0
        self.checker = PrbsChecker()
        self.last_payload = None

    def _fec_lane(self, addr):
        lane, field = divmod(addr - ADDR_FEC, FEC_STRIDE)
        return lane, field // 4

    def kind(self, addr):
        addr &= 0xFFC
        if addr in (ADDR_MON_CFG, ADDR_HIST_INDEX):
            return "rw"
        if addr == ADDR_MON_CMD:
            return "cmd"
        if addr in (ADDR_MON_STATUS, ADDR_DISAGREE, ADDR_COMPARED, ADDR_PRBS_ERRORS,
                    ADDR_PRBS_BITS, ADDR_HIST_DATA):
            return "ro"
        if ADDR_FEC <= addr < ADDR_FEC + FEC_STRIDE * self.lanes:
            return "ro"
        return None

    def register(self, addr):
        """Value of a mapped register in the current cycle."""
        addr &= 0xFFC
        if addr == ADDR_MON_CFG:
            return self.cfg
        if addr == ADDR_HIST_INDEX:
            return self.index
        if addr == ADDR_MON_CMD:
            return 0
        if addr == ADDR_MON_STATUS:
            # a cycle with the checker idle is never a locked one
            return int(self.checker.locked and self.cfg & 3 != SEL_IDLE)
        if addr == ADDR_DISAGREE:
            return self.snap[DISAGREE]
        if addr == ADDR_COMPARED:
            return self.snap[COMPARED]
        if addr == ADDR_PRBS_ERRORS:
            return self.snap[PRBS_ERRORS]
        if addr == ADDR_PRBS_BITS:
            return self.snap[PRBS_BITS]
        if addr == ADDR_HIST_DATA:
            return int(self.hist[self.index & 3, self.index >> 2 & 0x1F])
        lane, field = self._fec_lane(addr)
        return self.snap[2 + 4 * lane + field]

    def read(self, addr, status):
        """status is the register block's view of the cycle; while the data
        path is in reset the read-only registers read 0."""
        kind = self.kind(addr)
        if kind is None:
            return 0, True
        if kind == "ro" and status.get("dp_reset_active"):
            return 0, False
        return self.register(addr), False

    def step(self, write):
        """The edge: a write (addr, data, mask) completing at it, or None."""
        self.command = 0
        if write is None:
            return
        addr, data, mask = write
        addr &= 0xFFC
        if addr == ADDR_MON_CFG:
            self.cfg = self.cfg & ~(mask & CFG_MASK) | (data & mask & CFG_MASK)
        elif addr == ADDR_HIST_INDEX:
            self.index = self.index & ~(mask & INDEX_MASK) | (data & mask & INDEX_MASK)
        elif addr == ADDR_MON_CMD:
            self.command = data & mask & CMD_MASK

    # data taps
    def _schedule(self, edge, slot, amount):
        if amount:
            increments = self.pending.setdefault(edge, [0] * COUNTERS)
            increments[slot] += amount

    def observe(self, eq, dec, det, payload, dp):
        """One cycle. eq and dec are the equalizer and slicer words on the
        taps in this cycle, det the detector level indices (or None), and
        payload the output ports of this cycle as a dict of per-lane lists
        valid, corrected, uncorrectable, payload and change_count."""
        if not dp:
            self.clear_state()
            return
        cycle = self.cycle
        command = self.command

        self._compare(cycle, dec, det)
        self._fec(cycle, payload)
        self._prbs(cycle, command)
        self._histogram(cycle, eq, dec)

        # the edge that ends the cycle
        edge = cycle + 1
        if command & CMD_SNAPSHOT:
            self.snap = list(self.live)
        increments = self.pending.pop(edge, [0] * COUNTERS)
        if command & CMD_CLEAR:
            self.live = [min(value, COUNTER_MAX) for value in increments]
        else:
            self.live = [sat_add(value, amount) for value, amount in zip(self.live, increments)]
        if command & CMD_HIST_CLEAR:
            self.hist[:] = 0
        for level, where in self.hist_pending.pop(edge, []):
            self.hist[level, where] = min(self.hist[level, where] + 1, BIN_MAX)
        self.last_payload = payload
        self.cycle = edge

    def _compare(self, cycle, dec, det):
        word = cycle - SLICER_CYCLE
        self.slicer[word] = np.asarray(dec, dtype=np.int64).copy()
        self.slicer.pop(word - (self.detector_cycle - SLICER_CYCLE) - 2, None)
        word = cycle - self.detector_cycle
        if word < FIRST_COMPARED_WORD or det is None:
            return
        shift = DETECTOR_SHIFT
        slicer = np.concatenate([self.slicer[word - 1][-shift:], self.slicer[word][:-shift]])
        differ = int(np.count_nonzero(np.asarray(det, dtype=np.int64) != slicer))
        edge = cycle + DETECTOR_TO_EDGE
        self._schedule(edge, DISAGREE, differ)
        self._schedule(edge, COMPARED, self.syms)

    def _fec(self, cycle, payload):
        if payload is None:
            return
        edge = cycle + PAYLOAD_TO_EDGE
        for lane in range(self.lanes):
            if not payload["valid"][lane]:
                continue
            self._schedule(edge, fec_slot(lane, "codewords"), 1)
            self._schedule(edge, fec_slot(lane, "corrected"), int(bool(payload["corrected"][lane])))
            self._schedule(edge, fec_slot(lane, "uncorrectable"), int(bool(payload["uncorrectable"][lane])))
            self._schedule(edge, fec_slot(lane, "bits"), int(payload["change_count"][lane]))

    def _prbs(self, cycle, command):
        # the payload of the previous cycle is checked in this one
        payload = self.last_payload
        words = []
        if payload is not None:
            words = [payload["payload"][lane] for lane in range(self.lanes) if payload["valid"][lane]]
        errors, checked = self.checker.cycle(words, self.cfg, bool(command & CMD_PRBS_RESYNC))
        edge = cycle - 1 + PAYLOAD_TO_EDGE
        self._schedule(edge, PRBS_ERRORS, errors)
        self._schedule(edge, PRBS_BITS, checked)

    def _histogram(self, cycle, eq, dec):
        # the level comes from the slicer word one cycle after the sample
        if self.hist_waiting is not None:
            edge, position, where = self.hist_waiting
            level = int(np.asarray(dec)[position])
            self.hist_pending.setdefault(edge, []).append((level, where))
            self.hist_waiting = None
        word = cycle - EQ_CYCLE
        decim = self.cfg >> 12 & 0xF
        if word < 0 or not self.cfg >> 8 & 1 or word % (1 << decim):
            return
        position = self.taken % self.syms
        self.taken += 1
        where = hist_bin(np.asarray(eq)[position], signed8(self.cfg >> 16), self.cfg >> 24 & 7)
        self.hist_waiting = (cycle + HIST_TO_EDGE, position, where)

    # views for tests
    def counters(self):
        return {"live": list(self.live), "snapshot": list(self.snap)}
