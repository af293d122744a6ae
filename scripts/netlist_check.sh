#!/usr/bin/env bash
# usage: netlist_check.sh <netlist of the small build> [steps]
# steps: cells icarus verilator (default all three, in that order)
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath "${1:?usage: netlist_check.sh <netlist> [steps]}")
shift
steps=${*:-cells icarus verilator}
out="$root/build/netlist"
name=$(basename "$netlist" .v)
cells="$out/${name}_cells.v"
memory_kb=${NETLIST_MEMORY_KB:-10485760}
seconds=${NETLIST_SECONDS:-7200}
cores=${NETLIST_CORES:-2-7}
export TMPDIR=/tmp
mkdir -p "$out"

: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow scripts}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
lib_files="$lib_dir/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz
  $lib_dir/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz $lib_dir/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib
  $lib_dir/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz"
known="pready_o pslverr_o prdata_o pi_code_o payload_valid_o payload_corrected_o payload_uncorrectable_o"

# every step runs under the memory and time caps and prints its peak and wall time
capped() {
  local label=$1
  shift
  (ulimit -v "$memory_kb"; env time -f "$label: %e s wall, %M KB peak, exit %x" -o "$out/$label.time" \
    timeout "$seconds" taskset -c "$cores" "$@")
  local status=$?
  cat "$out/$label.time"
  return $status
}

failed=()
for step in $steps; do
  case $step in
    cells)
      capped cells python3 "$root/syn/netlist_cells.py" "$netlist" "$cells" $lib_files || failed+=(cells) ;;
    icarus)
      capped icarus python3 "$root/syn/netlist_check.py" "$cells" avr_rxdsp --flow-home "$FLOW_HOME" \
        --no-models --idle psel_i penable_i --known $known --work "$out/icarus" || failed+=(icarus) ;;
    verilator)
      capped verilator "$root/.venv/bin/python" "$root/dv/tests/top/run_netlist.py" "$cells" \
        --out "$out/top" --jobs 2 || failed+=(verilator) ;;
    *)
      echo "netlist_check: unknown step $step"
      failed+=("$step") ;;
  esac
done

if [ "${#failed[@]}" -gt 0 ]; then
  echo "netlist check FAILED: ${failed[*]}"
  exit 1
fi
echo "netlist check passed: $steps"
