#!/usr/bin/env bash
# yosys elaboration of every shipped build: no latch, loop, undriven or multiply driven net
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
declare -A build_name=([large]=BUILD_LARGE [small]=BUILD_SMALL)
mkdir -p "$root/build/elab"

# read_slang has already run proc and opt_expr, so the second proc skips opt_expr
pids=()
for build in "$@"; do
  (cd "$root/rtl" && yosys -q -l "$root/build/elab/$build.log" -p "
      read_slang -D SYNTHESIS -F avr_rxdsp.f --top avr_rxdsp -G BUILD=avr_pkg::${build_name[$build]}
      hierarchy -check -top avr_rxdsp
      proc -noopt
      flatten
      opt_clean
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
      check -assert
    ") > /dev/null 2>&1 &
  pids+=("$!:$build")
done

status=0
for entry in "${pids[@]}"; do
  if wait "${entry%%:*}"; then
    echo "elab: ${entry#*:} passed"
  else
    echo "elab: ${entry#*:} FAILED (see build/elab/${entry#*:}.log)"
    status=1
  fi
done
exit "$status"
