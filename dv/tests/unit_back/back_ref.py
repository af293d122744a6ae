"""Cycle reference of avr_demap and avr_cwlock, written from their documents."""

from collections import deque

import numpy as np

from model import bch, tx
from model.demap import Demap

PAIR_SYMS = 160
STREAM_SHIFT = 12
HUNT, CONFIRM, LOCKED = 0, 1, 2
SIZES = {"large": (160, 3, 2), "small": (80, 4, 1)}
COUNT_MAX = 0xFFFF


def empty_codeword():
    return {"valid": 0, "epoch": 0, "chase_enable": 0,
            "bits": np.zeros(bch.N, dtype=np.uint8),
            "rel": np.zeros(bch.N, dtype=np.int64)}


class BackModel:
    def __init__(self, build):
        self.syms, self.depth, self.lanes = SIZES[build]
        self.demap = Demap(build)
        self.words = {}
        self.cycle = 0
        self.state = HUNT
        self.offset = 0
        self.epoch = 0
        self.candidate = 0
        self.armed = False
        self.confirm = 0
        self.window = deque()
        self.run = 0
        self.moves = 0
        self.losses = 0
        self.move_cycles = [0]
        self.tested = None
        self.shown = [empty_codeword() for _ in range(self.lanes)]
        self.held = empty_codeword()

    # stream access
    def pair(self, start_word, offset):
        x = offset % self.syms + STREAM_SHIFT + np.arange(PAIR_SYMS)
        bits = np.empty((PAIR_SYMS, 2), dtype=np.uint8)
        rel = np.empty((PAIR_SYMS, 2), dtype=np.int64)
        # words before the first one after reset are the cleared registers
        blank = (np.zeros((self.syms, 2), dtype=np.uint8), np.zeros((self.syms, 2), dtype=np.int64))
        for p in range(PAIR_SYMS):
            word_bits, word_rel = self.words.get(start_word + x[p] // self.syms, blank)
            bits[p] = word_bits[x[p] % self.syms]
            rel[p] = word_rel[x[p] % self.syms]
        return bits, rel

    def codewords(self, start_word, offset):
        bits, rel = self.pair(start_word, offset)
        out = []
        for lane, pattern in ((0, tx.COSET_A), (1, tx.COSET_B)):
            words = tx.remove_coset(bits[lane::2].reshape(-1), pattern)
            out.append((words, rel[lane::2].reshape(-1)))
        return out

    def status(self):
        return {"state": self.state, "offset": self.offset, "epoch": self.epoch,
                "moves": self.moves, "losses": self.losses,
                "locked": int(self.state == LOCKED)}

    def step(self, det_sym, det_rel, precode, chase, hunt_enable, restart, results):
        """Outputs seen in this cycle, then the state of the next one."""
        c = self.cycle
        bits_o = self.demap.step(det_sym, det_rel, precode, self.offset)
        self.words[c - 24] = (np.array(bits_o[0]), np.array(bits_o[1]))
        out = {"bits": bits_o[0], "bit_rel": bits_o[1], "cw": self.shown, **self.status()}

        # hunt result of last cycle's launch
        zero = False
        if self.tested is not None:
            candidate, start_word = self.tested
            zero = all(bch.syndrome(words) == 0 for words, _ in self.codewords(start_word, candidate))

        if self.syms == PAIR_SYMS:
            pair_start = True
        else:
            pair_start = (c + 1) % 2 == self.candidate // 80
        launch = (self.armed and self.state == HUNT and hunt_enable and not restart
                  and pair_start)
        hit = zero and self.state == HUNT and hunt_enable and not restart

        # results in lane order
        state = self.state
        confirm, window, run, loss = self.confirm, deque(self.window), self.run, False
        if not restart:
            for lane in range(self.lanes):
                result = results[lane]
                if state == HUNT:
                    break
                if not (result["valid"] and result["epoch"] == self.epoch):
                    continue
                if state == CONFIRM:
                    if result["uncorrectable"]:
                        state, confirm = HUNT, 0
                    elif confirm == 31:
                        state, confirm = LOCKED, 0
                        window, run = deque(), 0
                    else:
                        confirm += 1
                else:
                    window.append(int(result["uncorrectable"]))
                    if len(window) > 64:
                        window.popleft()
                    run = 0 if result["syndrome_zero"] else run + 1
                    if sum(window) == 8 or run == 64:
                        state, window, run, loss = HUNT, deque(), 0, True

        # aligner output of the next cycle, from this cycle's values
        valid = int(not any(c - self.depth + 2 <= m <= c for m in self.move_cycles))
        start_word = c - 23 - self.depth
        if self.syms == PAIR_SYMS or (c + 1) % 2 == self.offset // 80:
            made = []
            for words, rel in self.codewords(start_word, self.offset):
                made.append({"valid": valid, "epoch": self.epoch, "chase_enable": int(chase),
                             "bits": words, "rel": rel})
            if self.lanes == 2:
                self.shown = made
            else:
                self.shown = [made[0]]
                self.held = made[1]
        else:
            self.shown = [dict(self.held)]
            self.held = dict(self.held, valid=0)

        # next state
        old_state = self.state
        candidate = self.candidate
        if launch:
            candidate = (candidate + 1) % PAIR_SYMS
        if restart:
            self.state = HUNT
            candidate = (self.offset + 1) % PAIR_SYMS
            self.confirm, self.window, self.run = 0, deque(), 0
        elif hit:
            self.state = CONFIRM
            self.offset = self.tested[0]
            self.epoch = (self.epoch + 1) % 4
            self.moves = min(self.moves + 1, COUNT_MAX)
            self.move_cycles.append(c + 1)
            self.confirm, self.window, self.run = 0, deque(), 0
        else:
            self.state = state
            self.confirm, self.window, self.run = confirm, window, run
            if state == HUNT and old_state != HUNT:
                candidate = (self.offset + 1) % PAIR_SYMS
            if loss:
                self.losses = min(self.losses + 1, COUNT_MAX)
        self.armed = old_state == HUNT and self.state == HUNT and not restart
        self.tested = (self.candidate, start_word) if launch else None
        self.candidate = candidate
        self.cycle += 1
        return out
