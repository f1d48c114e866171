#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"
source dv/coverage/coverage.sh

declare -A counts=(
  [large]="16 16 4 8 4 2 8 3"
  [small]="4 8 2 4 2 1 4 2"
)
names="NUM_CHANNELS SPC NUM_SLOTS NUM_STATES NUM_COUNTERS NUM_TIMERS NUM_CONDITIONS DECISION_LANES"
seed=${SEED:-7}
builds=${BUILDS:-"large small"}

# The reference model compares field slices with int counts, and lvt_pkg names a field
# "abort", which only clashes with a C++ library name.
waivers="-Wno-WIDTHEXPAND -Wno-SYMRSVDWORD"
passed=0
failed=0

# The testbench compiles slowly at any optimization level and runs for seconds, so the C++
# is built without optimization, and the two builds compile side by side on one job each.
build_tb() {
  local build=$1 dir=build/regs-$1 params="" name count
  set -- ${counts[$build]}
  for name in $names; do
    params="$params -G$name=$1"
    shift
  done
  mkdir -p "$dir"
  verilator $coverage_flags --binary --timing --assert -j 1 --x-assign unique --x-initial unique \
    --timescale 1ns/1ps $waivers --top-module tb_regs $params -Irtl \
    --Mdir "$dir/obj" -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    rtl/lvt_pkg.sv rtl/lvt_regs_pkg.sv rtl/lvt_regs_check.sv rtl/lvt_regs_cfg.sv \
    rtl/lvt_regs.sv dv/unit/regs/tb_regs.sv >"$dir/build.log" 2>&1
}

# RUN ONE TEST
# Adds the last "N passed, M failed" line of a run to the totals. A run that crashes,
# times out or prints no such line counts as one failure.
run_test() {
  local label=$1 log=$2 line count
  shift 2
  timeout 120 "$@" >"$log" 2>&1
  local status=$?
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$log" | tail -n 1)
  if [ $status -ne 0 ] || [ -z "$line" ]; then
    echo "$label: run failed with status $status (see $log)"
    failed=$((failed + 1))
    return
  fi
  echo "$label: $line"
  passed=$((passed + ${line%% passed*}))
  count=${line##*, }
  failed=$((failed + ${count%% failed}))
}

# REGISTER TABLES FROM THE HEADER
mkdir -p build/regs-header
if ! gcc -std=c99 -O2 -Wall -Wextra -Werror -pedantic -Isw -o build/regs-header/table \
    dv/unit/regs/regs_header_table.c >build/regs-header/gcc.log 2>&1; then
  echo "header table: gcc failed (see build/regs-header/gcc.log)"
  failed=$((failed + 1))
fi
for build in $builds; do
  if [ -x build/regs-header/table ]; then
    build/regs-header/table ${counts[$build]} >build/regs-header/$build.txt || rm -f build/regs-header/$build.txt
  fi
done

# TESTBENCH BUILDS
for build in $builds; do
  build_tb $build &
  eval "pid_$build=$!"
done

for build in $builds; do
  dir=build/regs-$build
  eval "pid=\$pid_$build"
  if ! wait "$pid"; then
    echo "regs $build: build failed (see $dir/build.log)"
    failed=$((failed + 1))
    continue
  fi
  run_test "regs $build" "$dir/run.log" \
    "$dir/obj/Vtb_regs" +verilator+rand+reset+2 +verilator+seed+$seed $(coverage_file "regs-$build")
  if [ -s build/regs-header/$build.txt ]; then
    run_test "header $build" "$dir/header.log" \
      "$dir/obj/Vtb_regs" +verilator+rand+reset+2 +verilator+seed+$seed \
      +HEADER=build/regs-header/$build.txt $(coverage_file "regs-$build-header")
  else
    echo "header $build: no register table"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
