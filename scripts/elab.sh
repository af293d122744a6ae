#!/usr/bin/env bash
# yosys elaboration of every shipped build: no latch, loop, undriven or multiply driven net
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
status=0
declare -A build_name=([large]=BUILD_LARGE [small]=BUILD_SMALL)
mkdir -p "$root/build/elab"

for build in "$@"; do
  log="$root/build/elab/$build.log"
  echo "elab: $build"
  if (cd "$root/rtl" && yosys -q -l "$log" -p "
      read_slang -D SYNTHESIS -F avr_rxdsp.f --top avr_rxdsp -G BUILD=avr_pkg::${build_name[$build]}
      hierarchy -check -top avr_rxdsp
      proc
      flatten
      opt_clean
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
      check -assert
    "); then
    echo "elab: $build passed"
  else
    echo "elab: $build FAILED (see build/elab/$build.log)"
    status=1
  fi
done
exit "$status"
