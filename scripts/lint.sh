#!/usr/bin/env bash
# verilator -Wall and slang on every shipped build, plus the verible format check
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root/rtl"
status=0
declare -A build_value=([large]=0 [small]=1)
declare -A build_name=([large]=BUILD_LARGE [small]=BUILD_SMALL)

for build in "$@"; do
  echo "lint: verilator $build"
  verilator --lint-only -Wall lint/waivers.vlt -F avr_rxdsp.f --top-module avr_rxdsp \
    -GBUILD="${build_value[$build]}" || status=1
  echo "lint: slang $build"
  slang --quiet -F avr_rxdsp.f --top avr_rxdsp -G BUILD="avr_pkg::${build_name[$build]}" || status=1
done

echo "lint: verible format"
files=$(find . -name '*.sv' | sort)
verible-verilog-format --verify $files || { echo "lint: files need verible-verilog-format"; status=1; }

[ "$status" -eq 0 ] && echo "lint: passed" || echo "lint: FAILED"
exit "$status"
