#!/usr/bin/env bash
# Usage: [JOBS=4] bash dv/mutants/run.sh [id ...]   (every row of dv/mutants/mutants.tsv when no id is given)
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
limit=${TIME_LIMIT:-900}
parallel=${JOBS:-1}

if [ ! -s "$table" ]; then
  echo "no mutant table at $table"
  exit 1
fi
if [ -f "$waived" ] && [ "$(grep -cv '^[[:space:]]*$' "$waived")" -gt 2 ]; then
  echo "$waived lists more than two mutants"
  exit 1
fi

# SELECTION
rows=$(grep -v '^#' "$table" | tail -n +2)
if [ $# -gt 0 ]; then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
  if [ "$(printf '%s\n' "$rows" | grep -c .)" -ne $# ]; then
    echo "unknown mutant id in: $*"
    exit 1
  fi
fi
if [ -z "$rows" ]; then
  echo "no mutants selected"
  exit 1
fi

# Copies come from the commit, never the working tree, so edits in progress stay out of the run.
commit=$(git rev-parse HEAD)
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  git archive "$commit" | tar -x -C "$1"
}

# Waits until fewer than JOBS background rows are running.
throttle() {
  while [ "$(jobs -rp | wc -l)" -ge "$parallel" ]; do
    wait -n
  done
}

run_test() {
  (cd "$1" && timeout --kill-after=30 "$limit" bash -c "$2") >"$1/test.log" 2>&1
}

# The top-level make rule and the unit scripts report a failed compile or lint
# with these lines, and neither counts as a kill.
build_failed() {
  grep -qiE 'build fail|fail build|fail lint|Vtb_top\] Error' "$1/test.log"
}

parse_builds() {
  for build in large small; do
    (cd "$1" && slang -q -f rtl/$build.f --top lvt_top_$build) >>"$1/parse.log" 2>&1 || return 1
  done
}

mkdir -p build/mutants

# BASELINE
# A test that fails without a fault would kill every mutant, so each test is
# first run once on an unmutated copy.
baseline_run() {
  local dir=build/mutants/base-$(printf '%s' "$1" | md5sum | cut -c1-8)
  copy_tree "$dir"
  if run_test "$dir" "$1"; then
    echo pass >"$dir/result"
  else
    echo fail >"$dir/result"
  fi
}

tests=$(printf '%s\n' "$rows" | cut -f9 | sort -u)
while IFS= read -r test; do
  throttle
  baseline_run "$test" &
done <<<"$tests"
wait

baseline_bad=""
while IFS= read -r test; do
  dir=build/mutants/base-$(printf '%s' "$test" | md5sum | cut -c1-8)
  if [ "$(cat "$dir/result" 2>/dev/null)" = pass ]; then
    echo "baseline pass: $test"
  else
    echo "baseline FAIL: $test (see $dir/test.log)"
    baseline_bad="$baseline_bad|$test"
  fi
done <<<"$tests"

# MUTANTS
mutant_run() {
  local id=$1 file=$3 line=$4 old=$7 new=$8 test=$9
  local dir target at status result
  dir=build/mutants/$id

  if [[ "$baseline_bad|" == *"|$test|"* ]]; then
    result="not run (baseline fails)"
  else
    copy_tree "$dir"
    target="$dir/$file"
    at=$(OLD="$old" AT="$line" awk '$0 == ENVIRON["OLD"] {
        distance = NR - ENVIRON["AT"]; if (distance < 0) distance = -distance
        if (best == "" || distance < best) { best = distance; found = NR } }
      END { print found }' "$target" 2>/dev/null)
    if [ -z "$at" ]; then
      result="line gone"
    else
      NEW="$new" AT="$at" awk 'NR == ENVIRON["AT"] { print ENVIRON["NEW"]; next } { print }' \
        "$target" >"$target.mutant" && mv "$target.mutant" "$target"
      if ! parse_builds "$dir"; then
        result="build error"
      else
        run_test "$dir" "$test"
        status=$?
        if [ $status -eq 124 ] || [ $status -eq 137 ]; then
          result="time-out"
        elif build_failed "$dir"; then
          result="build error"
        elif [ $status -eq 0 ]; then
          result="survived"
        else
          result="killed"
        fi
      fi
    fi
  fi

  echo "$result" >"build/mutants/$id.result"
}

echo "commit $commit, $parallel jobs"
while IFS=$'\t' read -r id unit file line class operator old new test; do
  rm -f "build/mutants/$id.result"
  throttle
  mutant_run "$id" "$unit" "$file" "$line" "$class" "$operator" "$old" "$new" "$test" &
done < <(printf '%s\n' "$rows")
wait

killed=0
survived=0
other=0
failing=0
while IFS=$'\t' read -r id unit file line class operator old new test; do
  result=$(cat "build/mutants/$id.result" 2>/dev/null || echo "no result")
  case "$result" in
    killed)
      killed=$((killed + 1))
      ;;
    survived)
      survived=$((survived + 1))
      if [ -f "$waived" ] && cut -f1 "$waived" | grep -qx "$id"; then
        result="survived (waived)"
      else
        failing=$((failing + 1))
      fi
      ;;
    *)
      other=$((other + 1))
      case "$result" in
        time-out | "not run"* | "no result") failing=$((failing + 1)) ;;
      esac
      ;;
  esac
  printf '%-4s %-10s %-26s %-17s %s\n' "$id" "$unit" "$file:$line" "$operator" "$result"
done < <(printf '%s\n' "$rows")

echo "$killed killed, $survived survived, $other other"
[ "$failing" -eq 0 ]
