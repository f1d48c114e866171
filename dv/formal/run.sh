#!/usr/bin/env bash
# Runs the SymbiYosys proofs, two at a time, and prints one line per proof.
# Usage: dv/formal/run.sh [LIST]    (LIST defaults to dv/formal/proofs.list)
set -u
cd "$(dirname "$0")/../.."

list=${1:-dv/formal/proofs.list}
work=build/formal
limit=${FORMAL_TIMEOUT:-600}
jobs=${FORMAL_JOBS:-2}
mkdir -p "$work"

for tool in sby yosys yosys-abc yices-smt2 bitwuzla timeout; do
  command -v "$tool" > /dev/null || { echo "formal: FAIL, $tool is not on PATH"; exit 1; }
done
[ -f "$list" ] || { echo "formal: FAIL, no list $list"; exit 1; }

# ONE PROOF
# A proof passes only when sby ends with PASS. A time-out, an error or an
# unknown result fails it.
run_one() {
  local sby=$1 task=$2 seconds
  local dir=$work/${sby}_$task
  local TIMEFORMAT='%R %U %S'
  # sby reads the [files] paths from the directory of the sby file
  { time { (cd dv/formal && timeout "$limit" sby -f -d "../../$dir" "$sby.sby" "$task") \
    > "$dir.log" 2>&1; }; } 2> "$dir.time"
  seconds=$(awk '{ printf "%.0f s, %.0f s of CPU", $1, $2 + $3 }' "$dir.time")
  if grep -q "DONE (PASS" "$dir.log"; then
    result=PASS
  elif ! grep -q "DONE (" "$dir.log"; then
    result="FAIL (no result, time-out after $limit s or crash, see $dir.log)"
  else
    result="FAIL ($(grep -o 'DONE ([A-Z]*' "$dir.log" | tail -n 1 | cut -c7-))"
  fi
  echo "$result|$seconds" > "$dir.result"
}

# PROOF DETAILS
# Mode, engine and depth are read back from the task's own lines of the sby file.
describe() {
  local sby=dv/formal/$1.sby task=$2 mode depth engine
  mode=$(awk -v t="$task:" '$1 == t && $2 == "mode" { print $3 } $1 == "mode" { print $2 }' "$sby" | head -n 1)
  depth=$(awk -v t="$task:" '$1 == t && $2 == "depth" { print $3 } $1 == "depth" { print $2 }' "$sby" | head -n 1)
  engine=$(awk '/^\[engines\]/ { on = 1; next } /^\[/ { on = 0 } on && NF' "$sby" |
    awk -v t="$task:" '$1 == t { $1 = ""; print; exit } $1 !~ /:$/ { print; exit }' | sed 's/^ *//')
  if [ "$mode" = bmc ]; then
    echo "$engine|bounded, depth ${depth:-20}"
  elif [[ "$engine" == abc* ]]; then
    echo "$engine|unbounded"
  else
    echo "$engine|unbounded (k-induction, k = ${depth:-20})"
  fi
}

mapfile -t proofs < <(grep -v -e '^[[:space:]]*#' -e '^[[:space:]]*$' "$list")
[ ${#proofs[@]} -gt 0 ] || { echo "formal: FAIL, $list lists no proof"; exit 1; }
started=$(date +%s)
running=0
for line in "${proofs[@]}"; do
  read -r sby task _ <<< "$line"
  rm -f "$work/${sby}_$task.result"
  run_one "$sby" "$task" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

failed=0
printf '%-6s %-7s %-34s %-16s %-31s %s\n' proof task property engine depth "result, wall and CPU time"
for line in "${proofs[@]}"; do
  read -r sby task property <<< "$line"
  IFS='|' read -r engine depth <<< "$(describe "$sby" "$task")"
  if [ -f "$work/${sby}_$task.result" ]; then
    IFS='|' read -r result seconds < "$work/${sby}_$task.result"
  else
    result="FAIL (no result)"
    seconds=-
  fi
  [ "$result" = PASS ] || failed=$((failed + 1))
  printf '%-6s %-7s %-34s %-16s %-31s %s, %s\n' "$sby" "$task" "$property" "$engine" "$depth" "$result" "$seconds"
done
times > "$work/run.cpu"
cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; i++) { split($i, part, /[ms]/); total += part[1] * 60 + part[2] } printf "%d", total }' "$work/run.cpu")
echo "formal: ${#proofs[@]} proofs, $failed failed, $(( $(date +%s) - started )) s wall and $cpu s of CPU with $jobs jobs"
[ $failed -eq 0 ]
