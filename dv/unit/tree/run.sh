#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
tb_dir="$root/dv/unit/tree"
words=${WORDS:-20000}
seeds=${SEEDS:-"1 2 3 4 5 6 7 8"}
directed="and_one_slot and_two_slots abort range_early"
builds=${BUILDS:-"large small"}

passed=0
failed=0
failures=()

build() {
  local name=$1
  shift
  local dir="$root/build/tree-$name"
  mkdir -p "$dir"
  verilator --binary --timing -j 2 --assert \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-SYMRSVDWORD \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -I"$root/rtl" --Mdir "$dir" -o tb_tree --top-module tb_tree "$@" \
    "$root/rtl/lvt_pkg.sv" \
    "$root/rtl/lvt_cmp.sv" \
    "$root/rtl/lvt_cond.sv" \
    "$root/rtl/lvt_tree.sv" \
    "$tb_dir/tree_tb_pkg.sv" \
    "$tb_dir/tb_tree.sv" >"$dir/build.log" 2>&1
}

run_one() {
  local name=$1 test=$2 seed=$3
  local dir="$root/build/tree-$name"
  local log="$dir/$test-$seed.log"
  if "$dir/tb_tree" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$test" +seed="$seed" +words="$words" >"$log" 2>&1 &&
    grep -q "TEST PASSED" "$log" && ! grep -q "%Error" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name $test seed $seed ($log)")
  fi
  grep "^tree " "$log" | sed "s/^/$name: /"
}

for spec in "large:-GNUM_SLOTS=4 -GSPC=16 -GDECISION_LANES=3 -GNUM_CONDITIONS=8" \
  "small:-GNUM_SLOTS=2 -GSPC=8 -GDECISION_LANES=2 -GNUM_CONDITIONS=4"; do
  name=${spec%%:*}
  case " $builds " in *" $name "*) ;; *) continue ;; esac
  # shellcheck disable=SC2086
  if ! build "$name" ${spec#*:}; then
    echo "$name: build failed, see build/tree-$name/build.log"
    failed=$((failed + 1))
    failures+=("$name build")
    continue
  fi
  for test in $directed; do
    run_one "$name" "$test" 1
  done
  for seed in $seeds; do
    run_one "$name" random "$seed"
  done
done

for f in "${failures[@]+"${failures[@]}"}"; do
  echo "FAILED: $f"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
