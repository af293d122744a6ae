import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILDS = {"large": 0, "small": 1}


def file_list(unit):
    folder = ROOT / "rtl" / unit
    return [folder / name for name in (folder / f"{unit}.f").read_text().split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--out", default=str(ROOT / "build" / "unit_back"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--chase", action="store_true",
                        help="close the loop through avr_chase instead of the Python decoder")
    args = parser.parse_args()

    rtl = ROOT / "rtl"
    sources = [rtl / "pkg" / "avr_pkg.sv", rtl / "chase" / "avr_bch_pkg.sv",
               rtl / "chase" / "avr_bch_syndrome.sv"]
    sources += file_list("demap") + file_list("cwlock")
    sources.append(Path(__file__).parent / "avr_back_tb.sv")
    top, module = "avr_back_tb", "test_back"
    if args.chase:
        sources = sources[:2] + file_list("chase") + sources[3:]
        sources.append(Path(__file__).parent / "avr_back_chase_tb.sv")
        top, module = "avr_back_chase_tb", "test_back_chase"

    build_dir = Path(args.out) / (args.build + ("_chase" if args.chase else ""))
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=[rtl / "common"],
        hdl_toplevel=top,
        parameters={"BUILD": BUILDS[args.build]},
        build_args=["--assert", "-Wno-fatal", "-j", str(min(args.jobs, 4))],
        build_dir=build_dir,
    )
    results = runner.test(
        test_module=module,
        hdl_toplevel=top,
        test_dir=Path(__file__).parent,
        build_dir=build_dir,
        results_xml=str(build_dir / "results.xml"),
        extra_env={"AVR_BUILD": args.build, "AVR_ROOT": str(ROOT)},
        seed=11,
    )
    tests, failed = get_results(results)
    return tests > 0 and failed == 0


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
