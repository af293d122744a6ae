#!/usr/bin/env bash
# symbiyosys proofs: every task of every formal/*.sby, anything but PASS fails
set -uo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
export TMPDIR=/tmp
jobs=${FORMAL_JOBS:-2}
out="$root/build/formal"
mkdir -p "$out"

for tool in sby yosys yosys-abc yices-smt2 bitwuzla; do
  command -v "$tool" > /dev/null || { echo "formal: missing tool: $tool"; exit 1; }
done
env time -f "" true 2> /dev/null || { echo "formal: missing tool: GNU time"; exit 1; }

# one proof per task, or per file when it has no tasks
proofs=()
for file in "$root"/formal/*.sby; do
  name=$(basename "$file" .sby)
  tasks=$(awk '/^\[tasks\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print $1}' "$file")
  if [ -z "$tasks" ]; then
    proofs+=("$name:")
  else
    for task in $tasks; do proofs+=("$name:$task"); done
  fi
done
[ "${#proofs[@]}" -gt 0 ] || { echo "formal: no proofs found"; exit 1; }

# a task that does not start leaves no status of an earlier run behind
run_one() {
  local name=${1%%:*} task=${1#*:}
  local label=$name${task:+_$task}
  rm -rf "$out/$label" "$out/$label.time" "$out/$label.rc"
  (cd "$root/formal" && env time -f "%U %S" -o "$out/$label.time" \
    sby -f -j 1 -d "$out/$label" "$name.sby" $task > "$out/$label.log" 2>&1)
  echo "$?" > "$out/$label.rc"
}

for proof in "${proofs[@]}"; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  run_one "$proof" &
done
wait

# one line per proof: status, method and CPU time
status=0
for proof in "${proofs[@]}"; do
  name=${proof%%:*}
  task=${proof#*:}
  label=$name${task:+_$task}
  dir="$out/$label"
  result=$(awk 'NR == 1 {print $1}' "$dir/status" 2> /dev/null)
  result=${result:-ERROR}
  rc=$(cat "$out/$label.rc" 2> /dev/null)
  [ "$result" = "PASS" ] && [ "$rc" != "0" ] && result="ERROR (sby exit ${rc:-missing})"
  config="$dir/config.sby"
  mode=$(awk '$1 == "mode" {print $2}' "$config" 2> /dev/null)
  depth=$(awk '$1 == "depth" {print $2}' "$config" 2> /dev/null)
  engine=$(awk '/^\[engines\]/ {on = 1; next} /^\[/ {on = 0} on && NF {print; exit}' "$config" 2> /dev/null)
  case "$mode:$engine" in
    prove:abc\ pdr*) method="unbounded, abc pdr" ;;
    prove:smtbmc*) method="unbounded, k-induction depth $depth, $engine" ;;
    cover:*) method="cover, depth $depth, $engine" ;;
    bmc:*) method="bounded, depth $depth, $engine" ;;
    *) method="unknown method" ;;
  esac
  cpu=$(awk 'NF == 2 && $1 ~ /^[0-9.]+$/ {printf "%.1f", $1 + $2}' "$out/$label.time" 2> /dev/null)
  echo "formal: $name ${task:-proof}: $result ($method, ${cpu:-?} s CPU)"
  [ "$result" = "PASS" ] || status=1
done

[ "$status" -eq 0 ] && echo "formal: passed" || echo "formal: FAILED (logs in build/formal)"
exit "$status"
