#!/usr/bin/env bash
set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

declare -A params=(
  [large]="-GNUM_CHANNELS=16 -GSPC=16 -GNUM_SLOTS=4 -GNUM_STATES=8 -GNUM_COUNTERS=4 -GNUM_TIMERS=2 -GNUM_CONDITIONS=8 -GDECISION_LANES=3"
  [small]="-GNUM_CHANNELS=4 -GSPC=8 -GNUM_SLOTS=2 -GNUM_STATES=4 -GNUM_COUNTERS=2 -GNUM_TIMERS=1 -GNUM_CONDITIONS=4 -GDECISION_LANES=2"
)
seed=${SEED:-7}

# The reference model compares field slices with int counts, and lvt_pkg names a field
# "abort", which only clashes with a C++ library name.
waivers="-Wno-WIDTHEXPAND -Wno-SYMRSVDWORD"
passed=0
failed=0

for build in large small; do
  dir=build/regs-$build
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -j 2 --x-assign unique --x-initial unique \
      --timescale 1ns/1ps $waivers --top-module tb_regs ${params[$build]} -Irtl --Mdir "$dir/obj" \
      rtl/lvt_pkg.sv rtl/lvt_regs_pkg.sv rtl/lvt_regs_check.sv rtl/lvt_regs_cfg.sv rtl/lvt_regs.sv \
      dv/unit/regs/tb_regs.sv >"$dir/build.log" 2>&1; then
    echo "regs $build: build failed (see $dir/build.log)"
    failed=$((failed + 1))
    continue
  fi
  "$dir/obj/Vtb_regs" +verilator+rand+reset+2 +verilator+seed+$seed >"$dir/run.log" 2>&1
  status=$?
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed$' "$dir/run.log" | tail -n 1)
  if [ $status -ne 0 ] || [ -z "$line" ]; then
    echo "regs $build: run failed (see $dir/run.log)"
    failed=$((failed + 1))
    continue
  fi
  echo "regs $build: $line"
  passed=$((passed + ${line%% passed*}))
  count=${line##*, }
  failed=$((failed + ${count%% failed}))
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
