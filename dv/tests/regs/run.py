import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILDS = {"large": 0, "small": 1}


def rtl_root():
    return Path(os.environ.get("AVR_RTL_ROOT", ROOT / "rtl"))


def sources():
    rtl = rtl_root()
    return [
        rtl / "pkg" / "avr_pkg.sv",
        rtl / "chase" / "avr_bch_pkg.sv",
        rtl / "regs" / "avr_regs_pkg.sv",
        rtl / "regs" / "avr_regs.sv",
    ]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--out", default=str(ROOT / "build" / "regs"))
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    build_dir = Path(args.out) / args.build
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        includes=[rtl_root() / "common"],
        hdl_toplevel="avr_regs",
        parameters={"BUILD": BUILDS[args.build]},
        build_args=["--assert", "-Wno-fatal", "-j", str(args.jobs)],
        build_dir=build_dir,
    )
    results_xml = runner.test(
        test_module="test_regs",
        hdl_toplevel="avr_regs",
        test_dir=Path(__file__).parent,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        extra_env={"AVR_BUILD": args.build, "AVR_ROOT": str(ROOT)},
        seed=1,
    )
    tests, fails = get_results(results_xml)
    return tests > 0 and fails == 0


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
