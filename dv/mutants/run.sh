#!/usr/bin/env bash
# Usage: bash dv/mutants/run.sh base HASH | row ID | report [ID ...]   (make mutants runs all three)
set -u
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
waived=dv/mutants/waived.tsv
proved=dv/mutants/proved.tsv
out=build/mutants
limit=${TIME_LIMIT:-1800}

if [ ! -s "$table" ]; then
  echo "no mutant table at $table"
  exit 1
fi
rows=$(grep -v '^#' "$table" | tail -n +2)

test_hash() {
  printf '%s' "$1" | md5sum | cut -c1-8
}

# Copies come from the commit, never the working tree, so edits in progress stay out of the run.
copy_tree() {
  rm -rf "$1"
  mkdir -p "$1"
  git archive "$(git rev-parse HEAD)" | tar -x -C "$1"
}

# The tests on copies are short, so the C++ of every Verilator build in them is
# compiled without optimization, which takes about half the time.
run_test() {
  (cd "$1" && MAKEFLAGS="-- OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    timeout --kill-after=30 "$limit" bash -c "$2") >"$1/test.log" 2>&1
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

# Only the logs of a copy are kept, to keep build/ small.
prune() {
  [ -d "$1/build" ] && find "$1/build" -type f ! -name '*.log' -delete
}

# BASELINE
# A test that fails without a fault would kill every mutant, so each test is
# first run once on an unmutated copy.
baseline() {
  local hash=$1 dir=$out/base-$1 test
  test=$(printf '%s\n' "$rows" | cut -f9 | sort -u | while IFS= read -r line; do
    [ "$(test_hash "$line")" = "$hash" ] && printf '%s\n' "$line"
  done)
  if [ -z "$test" ]; then
    echo "no test with hash $hash"
    return 1
  fi
  copy_tree "$dir"
  if run_test "$dir" "$test"; then
    echo pass >"$out/base-$hash.result"
  else
    echo fail >"$out/base-$hash.result"
  fi
  prune "$dir"
  echo "baseline $(cat "$out/base-$hash.result"): $test"
}

# ONE ROW
mutant() {
  local id=$1 row file line old new test dir target at status result
  row=$(printf '%s\n' "$rows" | awk -F'\t' -v id="$id" '$1 == id')
  if [ -z "$row" ]; then
    echo "unknown mutant id $id"
    return 1
  fi
  IFS=$'\t' read -r _ _ file line _ _ old new test <<<"$row"
  dir=$out/$id

  if [ "$(cat "$out/base-$(test_hash "$test").result" 2>/dev/null)" != pass ]; then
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
    prune "$dir"
  fi
  echo "$result" >"$out/$id.result"
}

# REPORT
# A survivor that is not waived fails, and so does any row that could not be
# judged. A row whose line is gone is listed and counted but does not fail.
report() {
  local selected=$rows killed=0 survived=0 waived_count=0 proved_count=0 gone=0 other=0 failing=0
  if [ $# -gt 0 ]; then
    selected=$(printf '%s\n' "$rows" | awk -F'\t' -v ids=" $* " 'index(ids, " " $1 " ")')
  fi
  if [ -f "$waived" ] && [ "$(grep -cv '^[[:space:]]*$' "$waived")" -gt 2 ]; then
    echo "$waived lists more than two mutants"
    failing=$((failing + 1))
  fi
  while IFS=$'\t' read -r id unit file line class operator old new test; do
    result=$(cat "$out/$id.result" 2>/dev/null || echo "no result")
    case "$result" in
      killed)
        killed=$((killed + 1))
        ;;
      survived)
        if [ -f "$waived" ] && cut -f1 "$waived" | grep -qx "$id"; then
          result="survived (waived)"
          waived_count=$((waived_count + 1))
        elif [ -f "$proved" ] && cut -f1 "$proved" | grep -qx "$id"; then
          result="survived (proved equivalent)"
          proved_count=$((proved_count + 1))
        else
          survived=$((survived + 1))
          failing=$((failing + 1))
        fi
        ;;
      "line gone")
        gone=$((gone + 1))
        ;;
      *)
        other=$((other + 1))
        failing=$((failing + 1))
        ;;
    esac
    printf '%-4s %-10s %-26s %-17s %s\n' "$id" "$unit" "$file:$line" "$operator" "$result"
  done <<<"$selected"
  echo "mutants: $killed killed, $survived survived, $waived_count waived, $proved_count proved equivalent, $gone line gone, $other not judged"
  cpu_time "$selected"
  [ "$failing" -eq 0 ]
}

# CPU time of the selected rows and their baselines, user plus system, from
# the .time files that make writes
cpu_time() {
  local id test files=""
  while IFS=$'\t' read -r id _ _ _ _ _ _ _ test; do
    files="$files $out/$id.time $out/base-$(test_hash "$test").time"
  done <<<"$1"
  # shellcheck disable=SC2086
  printf '%s\n' $files | sort -u | xargs cat 2>/dev/null | awk '{ cpu += $2 + $3; n++ }
    END { if (n) printf "mutant jobs: %d, %.0f s CPU (user + system)\n", n, cpu }'
}

mkdir -p "$out"
command=${1:-}
shift || true
case "$command" in
  base) baseline "$@" ;;
  row) mutant "$@" ;;
  report) report "$@" ;;
  *)
    echo "usage: run.sh base HASH | row ID | report [ID ...]"
    exit 1
    ;;
esac
