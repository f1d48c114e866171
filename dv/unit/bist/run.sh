#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
tb_dir="$root/dv/unit/bist"
source "$root/dv/coverage/coverage.sh"
seeds=${SEEDS:-"1 2"}
builds=${BUILDS:-"large small"}

declare -A params=(
  [large]="-GSPC=16 -GNUM_SLOTS=4 -GNUM_STATES=8 -GNUM_COUNTERS=4 -GNUM_TIMERS=2 -GNUM_CONDITIONS=8 -GDECISION_LANES=3"
  [small]="-GSPC=8 -GNUM_SLOTS=2 -GNUM_STATES=4 -GNUM_COUNTERS=2 -GNUM_TIMERS=1 -GNUM_CONDITIONS=4 -GDECISION_LANES=2"
)

passed=0
failed=0
failures=()

build() {
  local name=$1
  local dir="$root/build/bist-$name"
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  verilator $coverage_flags --binary --timing -j 1 --assert \
    --x-assign unique --x-initial unique \
    -Wno-fatal -Wno-SYMRSVDWORD \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 VM_PARALLEL_BUILDS=0" \
    -I"$root/rtl" --Mdir "$dir" -o tb_bist --top-module tb_bist ${params[$name]} \
    "$root/rtl/lvt_pkg.sv" \
    "$root/rtl/lvt_bist_pkg.sv" \
    "$root/rtl/lvt_bist_det_pkg.sv" \
    "$root/rtl/lvt_fe_reg.sv" \
    "$root/rtl/lvt_bist_line.sv" \
    "$root/rtl/lvt_bist_field.sv" \
    "$root/rtl/lvt_bist_load.sv" \
    "$root/rtl/lvt_bist_record.sv" \
    "$root/rtl/lvt_bist.sv" \
    "$tb_dir/bist_tb_pkg.sv" \
    "$tb_dir/tb_bist.sv" >"$dir/build.log" 2>&1
  echo $? >"$dir/build.status"
}

run_one() {
  local name=$1 test=$2 seed=$3
  local dir="$root/build/bist-$name"
  local log="$dir/$test-$seed.log"
  if timeout 600 "$dir/tb_bist" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +test="$test" +seed="$seed" $(coverage_file "bist-$name-$test-$seed") >"$log" 2>&1 &&
    grep -q "TEST PASSED" "$log" && ! grep -q "%Error" "$log"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    failures+=("$name $test seed $seed ($log)")
  fi
  grep "^bist " "$log" | sed "s/^/$name: /"
}

for name in $builds; do
  rm -f "$root/build/bist-$name/build.status"
  build "$name" &
done
wait

for name in $builds; do
  if [ "$(cat "$root/build/bist-$name/build.status" 2>/dev/null)" != 0 ]; then
    echo "$name: build failed, see build/bist-$name/build.log"
    failed=$((failed + 1))
    failures+=("$name build")
    continue
  fi
  for seed in $seeds; do
    run_one "$name" all "$seed"
  done
  run_one "$name" full 3
done

for f in "${failures[@]+"${failures[@]}"}"; do
  echo "FAILED: $f"
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
