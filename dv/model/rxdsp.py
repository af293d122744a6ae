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
from dv.model.mlsd import Mlsd

LATENCY = 48
PATH_LATENCY = {"large": 36 + timing_corr.LATENCY, "small": 37 + timing_corr.LATENCY}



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


class RxdspModel:
    """detector=False leaves out the detector and everything after it, which
    the front-end tests do not observe and which costs most of the time."""

    def __init__(self, build, detector=False):
        self.build = build
        self.detector = detector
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
        self.hw_sync = ResetSync()
        self.dp_sync = ResetSync()
        self.cw_status = {"state": 0, "offset": 0, "epoch": 0, "moves": 0, "losses": 0,
                          "coset": tx.COSET_B << 16 | tx.COSET_A}
        self.mlsd = Mlsd(build) if detector else None
        self.demap = Demap(build, DETECTOR_DELAY + timing_corr.LATENCY) if detector else None
        self.lanes = fe.BUILDS[build]["lanes"]
        if detector:
            self.cwlock = CwLockModel(build, extra_delay=timing_corr.LATENCY)
            self.chase = [ChaseModel() for _ in range(self.lanes)]
        self.out_delay = LATENCY - PATH_LATENCY[build]
        self.delay = deque([None] * (self.out_delay - 1))
        self.out_q = self._empty_output()

    def _empty_output(self):
        return {"valid": [0] * self.lanes, "corrected": [0] * self.lanes,
                "uncorrectable": [0] * self.lanes, "payload": [None] * self.lanes}

    def step(self, rst_n, adc, apb=None):
        """One cycle. apb is None or a dict with psel, penable, pwrite, paddr,
        pwdata, pstrb as presented in this cycle."""
        hw = self.hw_sync.step(rst_n)
        if not hw:
            self.regs.reset()
        dp = self.dp_sync.step(hw and not self.regs.dp_reset)

        sample, cap_status = self.cap.step(adc, self.regs.cap_config(), dp)
        table = self.target.step(self.regs.det_config(), dp)
        eq, dec, err, ffe_status = self.ffe.step(sample, self.regs.ffe_ctl(), table, hw, dp)
        error = self.slice_error.step(eq, dec, table, dp)
        cdr_cfg = self.cdr_regs.config(bool(self.regs.values[fe.ADDR_ENABLE] & 1), self.regs.command)
        spacing = int(table[2][0] - table[1][0])
        code, cdr_status = self.cdr.step(dec, err, error, spacing, cdr_cfg, hw, dp)
        det_in = self.tc.step(eq, dec, error, self.tc_regs.config(), dp)

        out = {"hw_rst_n": hw, "dp_rst_n": dp, "code": code, "pready": hw,
               "cap": sample, "eq": eq, "dec": dec, "err": err, "cdr": cdr_status,
               "ffe": ffe_status, "error": error, "det_in": det_in}
        if self.detector:
            dec_cfg = self.regs.dec_config()
            det_cfg = self.regs.det_config()
            symbols, reliabilities = self.mlsd.step(det_in, table, det_cfg.rel_shift, dp)
            pair_offset = self.cwlock.outputs()["pair_offset"]
            bits, bit_rel = self.demap.step(symbols, reliabilities, dec_cfg["precode_enable"],
                                            pair_offset, dp)
            out["det"] = (symbols, reliabilities)
            out["bits"] = (bits, bit_rel)
            out.update(self._back_end(bits, bit_rel, dec_cfg, dp))

        write = None
        if apb is not None and apb["psel"] and apb["penable"] and hw:
            status = {"dp_reset_active": not dp, "ffe": ffe_status, "cdr": cdr_status,
                      "cap": cap_status, "cw": self.cw_status}
            if apb["pwrite"]:
                write = (apb["paddr"], apb["pwdata"], apb["pstrb"])
                out["pslverr"] = self.regs.write_error(apb["paddr"])
            else:
                out["prdata"], out["pslverr"] = self.regs.read(apb["paddr"], status)
        self.regs.step(write)
        return out


    def _back_end(self, bits, bit_rel, dec_cfg, dp):
        """Codeword lock, decoders, delay line and output register."""
        shown = self.out_q
        if not dp:
            self.cwlock.reset()
            for lane in self.chase:
                lane.reset()
            self.delay = deque([None] * (self.out_delay - 1))
            self.out_q = self._empty_output()
            self.cw_status = dict(self.cw_status, state=0, offset=0, epoch=0, moves=0, losses=0)
            return {"payload": self.out_q, "locked": 0}

        # every output below is a register, so all are read before stepping
        results = [dict(lane.pipe[0]) for lane in self.chase]
        lock = self.cwlock.outputs()
        word = np.column_stack([bits[:, 0], bits[:, 1], bit_rel[:, 0], bit_rel[:, 1]])
        self.cwlock.step(word, dec_cfg, results)
        for lane, codeword in zip(self.chase, lock["cw"]):
            lane.step(codeword["valid"], codeword["epoch"], codeword["chase_enable"],
                      codeword["bits"], codeword["rel"])
        status = lock["status"]
        self.cw_status = dict(self.cw_status, state=status["state"], offset=status["offset"],
                              epoch=status["epoch"], moves=status["move_count"],
                              losses=status["loss_count"])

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
