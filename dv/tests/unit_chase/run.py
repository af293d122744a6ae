import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=str(ROOT / "build" / "unit_chase"))
    parser.add_argument("--jobs", type=int, default=4)
    args = parser.parse_args()

    rtl = ROOT / "rtl"
    sources = [rtl / "pkg" / "avr_pkg.sv", rtl / "chase" / "avr_bch_pkg.sv"]
    sources += [rtl / "chase" / name for name in (rtl / "chase" / "chase.f").read_text().split()]

    build_dir = Path(args.out)
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=[rtl / "common"],
        hdl_toplevel="avr_chase",
        build_args=["--assert", "-j", str(min(args.jobs, 4))],
        build_dir=build_dir,
    )
    results = runner.test(
        test_module="test_chase_smoke",
        hdl_toplevel="avr_chase",
        test_dir=Path(__file__).parent,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        seed=11,
    )
    tests, failed = get_results(results)
    return tests > 0 and failed == 0


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
