"""Whole-lane cycle model built from the unit models.

RxdspModel.step takes what the testbench presented on the top-level inputs in
one cycle and returns what the outputs show in that cycle. The back-end unit
models are composed when they are present in dv/model.
"""

import numpy as np

from dv.model import frontend as fe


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
    def __init__(self, build):
        self.build = build
        self.regs = fe.RegModel(build)
        self.cap = fe.CapModel(build)
        self.target = fe.TargetModel()
        self.ffe = fe.FfeModel(build)
        self.cdr = fe.CdrModel(build)
        self.hw_sync = ResetSync()
        self.dp_sync = ResetSync()
        self.cw_status = {"state": 0, "offset": 0, "epoch": 0, "moves": 0, "losses": 0, "coset": 0}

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
        code, cdr_status = self.cdr.step(dec, err, self.regs.cdr_config(), hw, dp)

        out = {"hw_rst_n": hw, "dp_rst_n": dp, "code": code, "pready": hw,
               "cap": sample, "eq": eq, "dec": dec, "err": err, "cdr": cdr_status,
               "ffe": ffe_status}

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


def run_batch(build, records):
    """Steps the model over recorded cycles and returns its outputs per cycle."""
    model = RxdspModel(build)
    return [model.step(r["rst_n"], r["adc"], r.get("apb")) for r in records]


def code_steps(codes):
    """Code moves between consecutive cycles, modulo 64, in -32..31."""
    codes = np.asarray(codes, dtype=np.int64)
    return (np.diff(codes) + 32) % 64 - 32
