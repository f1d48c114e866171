#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
tb_dir="$root/dv/unit/tree"
source "$root/dv/coverage/coverage.sh"
words=${WORDS:-4000}
seeds=${SEEDS:-"1 2 3"}
directed="and_one_slot and_two_slots abort range_early can_format i2c_format multi_byte can_range_bounds"
builds=${BUILDS:-"large small"}

declare -A params=(
  [large]="-GNUM_SLOTS=4 -GSPC=16 -GDECISION_LANES=3 -GNUM_CONDITIONS=8"
  [small]="-GNUM_SLOTS=2 -GSPC=8 -GDECISION_LANES=2 -GNUM_CONDITIONS=4"
)

passed=0
failed=0
failures=()

# Each build compiles on one core as a single C++ file, side by side, which
# costs the least compute for a design of this size.
build() {
  local name=$1
  local dir="$root/build/tree-$name"
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  verilator $coverage_flags --binary --timing -j 1 --assert \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-SYMRSVDWORD \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 VM_PARALLEL_BUILDS=0" \
    -I"$root/rtl" --Mdir "$dir" -o tb_tree --top-module tb_tree ${params[$name]} \
    "$root/rtl/lvt_pkg.sv" \
    "$root/rtl/lvt_cmp.sv" \
    "$root/rtl/lvt_cond.sv" \
    "$root/rtl/lvt_tree.sv" \
    "$tb_dir/tree_tb_pkg.sv" \
    "$tb_dir/tb_tree.sv" >"$dir/build.log" 2>&1
  echo $? >"$dir/build.status"
}

run_one() {
  local name=$1 test=$2 seed=$3
  local dir="$root/build/tree-$name"
  local log="$dir/$test-$seed.log"
  if "$dir/tb_tree" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$test" +seed="$seed" +words="$words" $(coverage_file "tree-$name-$test-$seed") >"$log" 2>&1 &&
    grep -q "TEST PASSED" "$log" && ! grep -q "%Error" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name $test seed $seed ($log)")
  fi
  grep "^tree " "$log" | sed "s/^/$name: /"
}

for name in $builds; do
  rm -f "$root/build/tree-$name/build.status"
  build "$name" &
done
wait

for name in $builds; do
  if [ "$(cat "$root/build/tree-$name/build.status" 2>/dev/null)" != 0 ]; then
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
