"""Cycle model of avr_cwlock: pair aligner, hunt and lock state machine."""

from collections import deque

import numpy as np

from . import bch, tx

HUNT = 0
CONFIRM = 1
LOCKED = 2

PAIR_SYMS = 160
SHIFT = 12
CONFIRM_COUNT = 32
WINDOW = 64
WINDOW_LIMIT = 8
RUN_LIMIT = 64
COUNTER_MAX = 0xFFFF

# align is the number of words in the pair window; the aligner's rotation is
# registered once, so a pair leaves one cycle after the window's last word
# would allow, align + 1 cycles after its first word is on bits_i
BUILDS = {
    "large": {"syms": 160, "lanes": 2, "align": 3},
    "small": {"syms": 80, "lanes": 1, "align": 4},
}

# word columns, the fields of bit_pair_t
MSB, LSB, REL_MSB, REL_LSB = range(4)


def empty_codeword():
    return {
        "valid": 0,
        "epoch": 0,
        "chase_enable": 0,
        "bits": np.zeros(bch.N, dtype=np.uint8),
        "rel": np.zeros(bch.N, dtype=np.int64),
    }


def split_pair(pair, coset_a, coset_b):
    """Codewords A and B, coset removed, from 160 pair symbols (160, 4)."""
    out = []
    for lane, pattern in ((0, coset_a), (1, coset_b)):
        symbols = pair[lane::2]
        bits = np.empty(bch.N, dtype=np.uint8)
        rel = np.empty(bch.N, dtype=np.int64)
        bits[0::2] = symbols[:, MSB]
        bits[1::2] = symbols[:, LSB]
        rel[0::2] = symbols[:, REL_MSB]
        rel[1::2] = symbols[:, REL_LSB]
        bits[bch.K:] ^= tx.coset_bits(pattern)
        out.append((bits, rel))
    return out


class CwLockModel:
    """avr_cwlock as seen at its ports.

    step() takes bits_i of one cycle as an (N, 4) array of msb, lsb,
    rel_msb and rel_lsb, cfg_i as a mapping (hunt_enable, hunt_restart),
    result_i as a list of L result mappings (valid, epoch, syndrome_zero,
    uncorrectable) and chase_mode_i, the demapper's chase mode shown with
    bits_i. It returns the outputs of that cycle. A pair takes the chase mode
    that came with the word holding its first symbol.
    The bits of a codeword with valid low are not specified.
    """

    def __init__(self, build="large", coset_a=tx.COSET_A, coset_b=tx.COSET_B, extra_delay=0):
        """extra_delay counts the cycles by which ADC word j reaches bits_i
        later than in cycle j+24; its parity moves the small build's slots."""
        sizes = BUILDS[build]
        self.build = build
        self.slot_parity = extra_delay % 2
        self.syms = sizes["syms"]
        self.lanes = sizes["lanes"]
        self.align = sizes["align"]
        self.coset_a = coset_a
        self.coset_b = coset_b
        self.reset()

    def reset(self):
        self.cycle = 0
        self.state = HUNT
        self.offset = 0
        self.epoch = 0
        self.candidate = 0
        self.moves = 0
        self.losses = 0
        self.last_move = 0
        self.hunt_before = False
        self.pending = None
        self._clear_counts()
        blank = np.zeros((self.syms, 4), dtype=np.int64)
        self.history = deque([blank] * (self.align - 1),
                             maxlen=self.align - 1)
        self.chase_history = deque([0] * (self.align - 1), maxlen=self.align - 1)
        self.held = empty_codeword()
        self.held_sent = True
        self.cw = [empty_codeword() for _ in range(self.lanes)]
        self.staged = [empty_codeword() for _ in range(self.lanes)]

    def _clear_counts(self):
        self.confirm = 0
        self.window = deque([0] * WINDOW, maxlen=WINDOW)
        self.run = 0

    def outputs(self):
        """The outputs of the current cycle, before step() is called."""
        return self._outputs()

    def _outputs(self):
        status = {
            "state": self.state,
            "offset": self.offset,
            "epoch": self.epoch,
            "move_count": self.moves,
            "loss_count": self.losses,
            "candidate": self.candidate,
            "confirm_count": self.confirm,
            "window_errors": sum(self.window),
            "syndrome_run": self.run,
        }
        return {
            "cw": [dict(cw) for cw in self.cw],
            "pair_offset": self.offset,
            "locked": int(self.state == LOCKED),
            "epoch": self.epoch,
            "status": status,
        }

    def _pair(self, words, offset):
        window = np.concatenate(words)
        base = offset % self.syms + SHIFT
        return window[base:base + PAIR_SYMS]

    def _enter_hunt(self):
        self.state = HUNT
        self.candidate = (self.offset + 1) % PAIR_SYMS
        self._clear_counts()

    def step(self, word, cfg, results=(), chase_mode=0):
        out = self._outputs()
        word = np.asarray(word, dtype=np.int64)
        words = list(self.history) + [word]
        first_word = int(self.offset % self.syms + SHIFT >= self.syms)
        chase_enable = self.chase_history[first_word]
        hunt_enable = bool(cfg.get("hunt_enable", 0))
        restart = bool(cfg.get("hunt_restart", 0))
        nxt = self.cycle + 1

        # aligner, pair staged at the next edge and leaving one cycle later
        self.cw = self.staged
        valid = int(self.last_move <= nxt - self.align)
        lanes = split_pair(self._pair(words, self.offset), self.coset_a,
                           self.coset_b)
        fresh = [{
            "valid": valid,
            "epoch": self.epoch,
            "chase_enable": chase_enable,
            "bits": bits,
            "rel": rel,
        } for bits, rel in lanes]
        if self.lanes == 2:
            self.staged = fresh
        elif (nxt + self.slot_parity) % 2 == self.offset // 80:
            self.staged = [fresh[0]]
            self.held = fresh[1]
            self.held_sent = False
        else:
            copy = dict(self.held)
            copy["valid"] = int(self.held["valid"] and not self.held_sent)
            self.staged = [copy]
            self.held_sent = True

        # lock state machine
        state = self.state
        if restart:
            self._enter_hunt()
            self.pending = None
        elif state == HUNT:
            launch = None
            slot = self.lanes == 2 or ((nxt + self.slot_parity) % 2 == self.candidate // 80)
            if self.hunt_before and hunt_enable and slot:
                h = self.candidate
                test = split_pair(self._pair(words, h), self.coset_a,
                                  self.coset_b)
                synd = [int(bch.syndrome(bits)) for bits, _ in test]
                launch = (h, synd)
                self.candidate = (h + 1) % PAIR_SYMS
            if self.pending is not None and hunt_enable:
                h, synd = self.pending
                if synd[0] == 0 and synd[1] == 0:
                    self.offset = h
                    self.epoch = (self.epoch + 1) % 4
                    self.state = CONFIRM
                    self.moves = min(self.moves + 1, COUNTER_MAX)
                    self.last_move = nxt
                    self._clear_counts()
            self.pending = launch
        else:
            self.pending = None
            for result in list(results)[:self.lanes]:
                if not (result["valid"] and result["epoch"] == self.epoch):
                    continue
                if self.state == CONFIRM:
                    if result["uncorrectable"]:
                        self._enter_hunt()
                        break
                    self.confirm += 1
                    if self.confirm == CONFIRM_COUNT:
                        self.state = LOCKED
                        self._clear_counts()
                else:
                    self.window.append(int(bool(result["uncorrectable"])))
                    self.run = 0 if result["syndrome_zero"] else self.run + 1
                    if sum(self.window) >= WINDOW_LIMIT \
                            or self.run >= RUN_LIMIT:
                        self.losses = min(self.losses + 1, COUNTER_MAX)
                        self._enter_hunt()
                        break
        self.hunt_before = state == HUNT and not restart

        self.history.append(word)
        self.chase_history.append(int(bool(chase_mode)))
        self.cycle = nxt
        return out
