import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
BUILDS = {"large": 0, "small": 1}
UNITS = {
    "avr_adc_cap": ("test_adc_cap", ["adc_cap/avr_adc_cap.sv"], True),
    "avr_target": ("test_target", ["ffe/avr_target.sv"], False),
    "avr_ffe": ("test_ffe", ["ffe/avr_ffe_group.sv", "ffe/avr_ffe_slicer_group.sv",
                             "ffe/avr_ffe_slicer.sv", "ffe/avr_ffe.sv"], True),
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=sorted(BUILDS), required=True)
    parser.add_argument("--out", default=str(ROOT / "build" / "unit_front"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--units", nargs="*", default=sorted(UNITS))
    args = parser.parse_args()

    passed = True
    for unit in args.units:
        module, files, per_build = UNITS[unit]
        build_dir = Path(args.out) / args.build / unit
        runner = get_runner("verilator")
        runner.build(
            sources=[ROOT / "rtl" / "pkg" / "avr_pkg.sv"] + [ROOT / "rtl" / f for f in files],
            includes=[ROOT / "rtl" / "common"],
            hdl_toplevel=unit,
            parameters={"BUILD": BUILDS[args.build]} if per_build else {},
            build_args=["--assert", "-Wno-fatal", "-j", str(min(args.jobs, 4)), "-O2"],
            build_dir=build_dir,
        )
        results = runner.test(
            test_module=module,
            hdl_toplevel=unit,
            test_dir=Path(__file__).parent,
            build_dir=build_dir,
            results_xml=str(build_dir / "results.xml"),
            extra_env={"AVR_BUILD": args.build},
            seed=1,
        )
        tests, failed = get_results(Path(results))
        passed = passed and tests > 0 and failed == 0
    return passed


if __name__ == "__main__":
    sys.exit(0 if main() else 1)
