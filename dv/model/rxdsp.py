"""Whole-lane cycle model built from the unit models.

RxdspModel.step takes what the testbench presented on the top-level inputs in
one cycle and returns what the outputs show in that cycle.
"""

from collections import deque

import numpy as np

from dv.model import cdr as cdr_model
from dv.model import frontend as fe
from dv.model import timing_corr
from dv.model import tx
from dv.model.chase import ChaseModel
from dv.model.cwlock import CwLockModel
from dv.model.demap import DETECTOR_DELAY, Demap
from dv.model.mlsd import Mlsd, decide_words
from dv.model import seq as sequencer
from dv.model import adapt
from dv.model.adapt import AdaptModel
from dv.model.mon import MonModel

LATENCY = 48
PATH_LATENCY = {"large": 37 + timing_corr.LATENCY["large"], "small": 38 + timing_corr.LATENCY["small"]}
# deeper than every pipeline behind the equalizer (detector, demapper,
# aligner, decoder, delay line), so a replay of these cycles rebuilds the back end
WARM_CYCLES = 80



class ResetSync:
    """Asynchronous assertion, release at the second edge."""

    def __init__(self):
        self.q1 = False
        self.q2 = False

    def step(self, value):
        if not value:
            self.q1 = self.q2 = False
            return False
        out = self.q2
        self.q2 = self.q1
        self.q1 = True
        return out


class BatchMlsd(Mlsd):
    """Mlsd that decides the words waiting in its pipeline in one batch when
    the oldest of them is due. decide_words treats every word on its own, so
    the outputs are exactly those of Mlsd."""

    def reset(self):
        super().reset()
        self.waiting = []

    def _settle(self):
        if not self.waiting:
            return
        words = np.stack([item[0] for item in self.waiting])
        previous = np.stack([item[1] for item in self.waiting])
        expect = np.stack([item[2] for item in self.waiting])
        shift = np.array([item[3] for item in self.waiting])
        symbols, reliabilities = decide_words(words, previous, expect, shift, self.block_count)
        index = 0
        for slot, entry in enumerate(self.pipeline):
            if entry is None:
                self.pipeline[slot] = (symbols[index], reliabilities[index])
                index += 1
        self.waiting = []

    def step(self, eq, expect, rel_shift, rst_n=1):
        if not rst_n:
            if self.pipeline[0] is None:
                self._settle()
            shown = self.pipeline[0]
            self.reset()
            return shown
        eq = np.asarray(eq, dtype=np.int64)
        self.waiting.append((eq, self.held, np.asarray(expect, dtype=np.int64), int(rel_shift)))
        self.held = eq.copy()
        self.pipeline.append(None)
        if self.pipeline[0] is None:
            self._settle()
        return self.pipeline.pop(0)


class RxdspModel:
    """detector=False leaves out the detector and everything after it, which
    the front-end tests do not observe and which costs most of the time.

    With lazy set, the detector and the back end start in the first cycle in
    which the hunt, the output or a hunt restart is enabled. Until then the
    back end cannot leave its reset state or show anything, so the model
    keeps only the inputs of the last WARM_CYCLES cycles and replays them when
    it starts, which gives the state that running all along would have. The
    one longer memory is the parity of the word count since the data-path
    reset (small build), so the replay keeps the same parity."""

    def __init__(self, build, detector=False, lazy=False):
        self.build = build
        self.detector = detector
        self.backend_on = not lazy
        self.warm = deque(maxlen=WARM_CYCLES)
        self.since_release = 0
        self.regs = fe.RegModel(build)
        self.cap = fe.CapModel(build)
        self.target = fe.TargetModel()
        self.ffe = fe.FfeModel(build)
        self.cdr = cdr_model.CdrModel(build)
        self.cdr_regs = cdr_model.CdrRegisters(build)
        self.regs.attach(self.cdr_regs)
        self.slice_error = timing_corr.SliceErrorModel(build)
        self.tc = timing_corr.TimingCorrModel(build)
        self.tc_regs = timing_corr.TcRegisters()
        self.regs.attach(self.tc_regs)
        self.seq = sequencer.SeqModel()
        self.adapt = AdaptModel(build)
        self.regs.windows.extend([self.seq, self.adapt])
        self.mon = MonModel(build)
        self.regs.attach(self.mon)
        self.los = sequencer.LosModel(fe.BUILDS[build]["syms"])
        self.hw_sync = ResetSync()
        self.dp_sync = ResetSync()
        self.cw_status = {"state": 0, "offset": 0, "epoch": 0, "moves": 0, "losses": 0,
                          "coset": tx.COSET_B << 16 | tx.COSET_A, "progress": 0}
        self.dec_shown = {"chase": 0, "precode": 0}
        self.mlsd = BatchMlsd(build) if detector else None
        self.demap = Demap(build, DETECTOR_DELAY + timing_corr.LATENCY[build]) if detector else None
        self.lanes = fe.BUILDS[build]["lanes"]
        if detector:
            self.cwlock = CwLockModel(build, extra_delay=timing_corr.LATENCY[build])
            self.chase = [ChaseModel() for _ in range(self.lanes)]
        self.out_delay = LATENCY - PATH_LATENCY[build]
        self.delay = deque([None] * (self.out_delay - 1))
        self.out_q = self._empty_output()

    def _empty_output(self):
        return {"valid": [0] * self.lanes, "corrected": [0] * self.lanes,
                "uncorrectable": [0] * self.lanes, "payload": [None] * self.lanes,
                "change_count": [0] * self.lanes}

    def step(self, rst_n, adc, apb=None):
        """One cycle. apb is None or a dict with psel, penable, pwrite, paddr,
        pwdata, pstrb as presented in this cycle."""
        hw = self.hw_sync.step(rst_n)
        access = apb is not None and apb["psel"] and apb["penable"] and hw
        if not hw:
            self.regs.reset()
            self.seq.reset()
        dp = self.dp_sync.step(hw and not self.regs.dp_reset)

        # sequencer, from the register outputs of the units in this cycle
        manual = self._manual()
        los = self.los.outputs()
        phase_lock = bool(self.cdr.phase_lock) and dp
        eye_lock = bool(self.cdr.eye_lock) and dp
        cw_locked = self.detector and dp and self.cwlock.outputs()["locked"] == 1
        seq_shown = self.seq.snapshot(manual, los, dp)
        control = self.seq.step(manual, phase_lock, eye_lock, cw_locked, los, dp)
        self.regs.auto_mode = self.seq.auto

        # adaptation outputs are registers, so they are read before any unit steps
        self.adapt.context(self.seq.auto, control.adapt_run, control.start_load, control.hunt_enable)
        adapted = self.adapt.outputs()
        # what reads would return, needed only by an access phase
        adapt_shown = self.adapt.shown(dp) if access else None
        cap_cfg = self.regs.cap_config((adapted["offsets"], adapted["gains"]))
        det_cfg = self.regs.det_config()
        det_cfg.h0, det_cfg.h1, det_cfg.levels = adapted["h0"], adapted["h1"], adapted["levels"]

        cap_valid = self.cap.trim_valid
        sample, cap_status = self.cap.step(adc, cap_cfg, dp)
        window_log2, threshold = self.seq.los_config()
        self.los.step(sample, cap_valid, window_log2, threshold, dp)
        table = self.target.step(det_cfg, dp)
        ffe_ctl = self.regs.ffe_ctl()
        eq, dec, err, ffe_status = self.ffe.step(sample, ffe_ctl, table, hw, dp, update=adapted["update"])
        error = self.slice_error.step(eq, dec, table, dp)
        cdr_cfg = self.cdr_regs.config(bool(control.cdr_enable), self.regs.command,
                                       restart=bool(control.cdr_restart), eye_arm=bool(control.eye_arm),
                                       settle=bool(control.settle))
        spacing = int(table[2][0] - table[1][0])
        votes = self.tc.votes()
        det_in = self.tc.step(eq, dec, error, self.tc_regs.config(), dp, slope=adapted["slopes"], hw_rst_n=hw)
        code, cdr_status = self.cdr.step(dec, err, error, spacing, cdr_cfg, hw, dp, eye_sample=det_in,
                                         table=table)
        self.adapt.step(sample, dec, err, ffe_status["active"], ffe_ctl.swap,
                        cdr_cfg.enable and not cdr_cfg.hold, hw, dp, votes=votes)

        out = {"hw_rst_n": hw, "dp_rst_n": dp, "code": code, "pready": hw,
               "cap": sample, "eq": eq, "dec": dec, "err": err, "cdr": cdr_status,
               "ffe": ffe_status, "seq": seq_shown, "control": control, "los": los, "adapt": adapted,
               "swap": ffe_ctl.swap, "error": error, "det_in": det_in, "votes": votes}
        if self.detector:
            dec_cfg = self.regs.dec_config()
            dec_cfg["hunt_enable"] = bool(control.hunt_enable)
            dec_cfg["output_enable"] = bool(control.output_enable)
            dec_cfg["hunt_restart"] = dec_cfg["hunt_restart"] or bool(control.hunt_restart)
            inputs = (det_in, table, det_cfg.rel_shift, dp, dec_cfg)
            if not self.backend_on and (dec_cfg["hunt_enable"] or dec_cfg["output_enable"]
                                        or dec_cfg["hunt_restart"] or dec_cfg["chase_enable"]
                                        or dec_cfg["precode_enable"]):
                earlier = list(self.warm)
                if all(item[3] for item in earlier) and (len(earlier) - self.since_release) % 2:
                    earlier = earlier[1:]
                for item in earlier:
                    self._detect(*item)
                self.backend_on = True
            if self.backend_on:
                out.update(self._detect(*inputs))
            else:
                self.warm.append(inputs)
                self.since_release = self.since_release + 1 if dp else 0
                out.update({"payload": self.out_q, "locked": 0})

        write = None
        if access:
            status = {"dp_reset_active": not dp, "ffe": ffe_status, "cdr": cdr_status,
                      "cap": cap_status, "cw": self.cw_status, "dec": self.dec_shown, "seq": seq_shown,
                      "adapt": adapt_shown}
            if apb["pwrite"]:
                write = (apb["paddr"], apb["pwdata"], apb["pstrb"])
                out["pslverr"] = self.regs.write_error(apb["paddr"], apb["pwdata"], apb["pstrb"])
            else:
                out["prdata"], out["pslverr"] = self.regs.read(apb["paddr"], status)

        # the monitor is read above and takes the taps of the cycle at its end
        det = out["det"][0] if "det" in out else None
        self.mon.observe(eq, dec, det, out.get("payload") if self.detector else None, dp)
        self.regs.step(write)
        return out


    def _manual(self):
        enable = self.regs.values[fe.ADDR_ENABLE]
        return sequencer.SeqManual(cdr_enable=bool(enable & fe.ENABLE_CDR),
                                   hunt_enable=bool(enable & fe.ENABLE_HUNT),
                                   output_enable=bool(enable & fe.ENABLE_OUTPUT),
                                   eye_arm=bool(enable & fe.ENABLE_EYE_ARM),
                                   adapt_run=enable >> fe.ENABLE_ADAPT_SHIFT & adapt.ALL_GROUPS,
                                   start_load=bool(self.regs.command & fe.CMD_START_LOAD))

    def _detect(self, eq, table, rel_shift, dp, dec_cfg):
        symbols, reliabilities = self.mlsd.step(eq, table, rel_shift, dp)
        pair_offset = self.cwlock.outputs()["pair_offset"]
        chase_mode = self.demap.chase_mode
        # the demapper's reset is asynchronous, so its modes read zero from the first reset cycle
        self.dec_shown = {"chase": self.demap.chase_mode if dp else 0, "precode": self.demap.mode if dp else 0}
        bits, bit_rel = self.demap.step(symbols, reliabilities, dec_cfg["precode_enable"], pair_offset, dp,
                                        dec_cfg["chase_enable"])
        found = {"det": (symbols, reliabilities), "bits": (bits, bit_rel)}
        found.update(self._back_end(bits, bit_rel, dec_cfg, dp, chase_mode))
        return found

    def _back_end(self, bits, bit_rel, dec_cfg, dp, chase_mode):
        """Codeword lock, decoders, delay line and output register."""
        shown = self.out_q
        if not dp:
            self.cwlock.reset()
            for lane in self.chase:
                lane.reset()
            self.delay = deque([None] * (self.out_delay - 1))
            self.out_q = self._empty_output()
            self.cw_status = dict(self.cw_status, state=0, offset=0, epoch=0, moves=0, losses=0, progress=0)
            return {"payload": self.out_q, "locked": 0}

        # every output below is a register, so all are read before stepping
        results = [dict(lane.head()) for lane in self.chase]
        lock = self.cwlock.outputs()
        word = np.column_stack([bits[:, 0], bits[:, 1], bit_rel[:, 0], bit_rel[:, 1]])
        self.cwlock.step(word, dec_cfg, results, chase_mode)
        for lane, codeword in zip(self.chase, lock["cw"]):
            lane.step(codeword["valid"], codeword["epoch"], codeword["chase_enable"],
                      codeword["bits"], codeword["rel"])
        status = lock["status"]
        self.cw_status = dict(self.cw_status, state=status["state"], offset=status["offset"],
                              epoch=status["epoch"], moves=status["move_count"],
                              losses=status["loss_count"],
                              progress=status["candidate"] | status["confirm_count"] << 8
                              | status["window_errors"] << 16 | status["syndrome_run"] << 24)

        # delay line, then the output register
        self.delay.append(results)
        delayed = self.delay.popleft()
        out = self._empty_output()
        if delayed is not None:
            for lane, result in enumerate(delayed):
                valid = int(bool(result["valid"] and lock["locked"] and dec_cfg["output_enable"]
                                 and result["epoch"] == lock["epoch"]))
                out["valid"][lane] = valid
                out["corrected"][lane] = int(valid and result["corrected"])
                out["uncorrectable"][lane] = int(valid and result["uncorrectable"])
                out["change_count"][lane] = int(valid and result.get("change_count", 0))
                out["payload"][lane] = result["data"]
        self.out_q = out
        return {"payload": shown, "locked": lock["locked"], "cw": lock["cw"], "results": results}


def run_batch(build, records):
    """Steps the model over recorded cycles and returns its outputs per cycle."""
    model = RxdspModel(build)
    return [model.step(r["rst_n"], r["adc"], r.get("apb")) for r in records]


def code_steps(codes):
    """Code moves between consecutive cycles, modulo 64, in -32..31."""
    codes = np.asarray(codes, dtype=np.int64)
    return (np.diff(codes) + 32) % 64 - 32
