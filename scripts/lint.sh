#!/usr/bin/env bash
# verilator -Wall and slang on every shipped build, plus the verible format check
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root/rtl"
log_dir="$root/build/lint"
mkdir -p "$log_dir"
declare -A build_value=([large]=0 [small]=1)
declare -A build_name=([large]=BUILD_LARGE [small]=BUILD_SMALL)

# the simulation model's split of the shifter levels, which cuts the lint
# time of a build to a third
split="$root/dv/tests/top/avr_rxdsp.vlt"

pids=()
for build in "$@"; do
  verilator --lint-only -Wall lint/waivers.vlt "$split" -F avr_rxdsp.f --top-module avr_rxdsp \
    -GBUILD="${build_value[$build]}" > "$log_dir/verilator-$build.log" 2>&1 &
  pids+=("$!:verilator $build")
  slang --quiet -F avr_rxdsp.f --top avr_rxdsp -G BUILD="avr_pkg::${build_name[$build]}" \
    > "$log_dir/slang-$build.log" 2>&1 &
  pids+=("$!:slang $build")
done

status=0
for entry in "${pids[@]}"; do
  pid=${entry%%:*}
  name=${entry#*:}
  if wait "$pid"; then
    echo "lint: $name passed"
  else
    echo "lint: $name FAILED"
    cat "$log_dir/${name// /-}.log"
    status=1
  fi
done

unformatted=0
while IFS= read -r file; do
  verible-verilog-format --verify "$file" > /dev/null 2>&1 || { echo "lint: needs formatting: $file"; unformatted=1; }
done < <(find . -name '*.sv' | sort)
[ "$unformatted" -eq 0 ] && echo "lint: verible format passed" || status=1

[ "$status" -eq 0 ] && echo "lint: passed" || echo "lint: FAILED"
exit "$status"
