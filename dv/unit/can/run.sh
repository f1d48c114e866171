#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/coverage.sh

seeds=(1 2 3 4)
frames=600
passed=0
failed=0

# The two builds compile side by side with one job each.
build_one() {
  local name=$1 spc=$2 lanes=$3
  mkdir -p "build/can-$name"
  verilator $coverage_flags --binary --timing --assert -j 1 -Wno-fatal \
    --x-assign unique --x-initial unique \
    -GSPC="$spc" -GDECISION_LANES="$lanes" \
    -Irtl -Mdir "build/can-$name/obj" --top-module tb_can \
    rtl/lvt_pkg.sv rtl/lvt_dec_can.sv dv/unit/can/can_tb_pkg.sv dv/unit/can/tb_can.sv \
    >"build/can-$name/build.log" 2>&1
}

build_one large 16 3 &
large_pid=$!
build_one small 8 2 &
small_pid=$!
wait "$large_pid"
large_status=$?
wait "$small_pid"
small_status=$?

for build in large small; do
  status=$large_status
  [ "$build" = small ] && status=$small_status
  dir="build/can-$build"
  if [ "$status" -ne 0 ]; then
    echo "$build: build failed, see $dir/build.log"
    failed=$((failed + ${#seeds[@]}))
    continue
  fi
  for seed in "${seeds[@]}"; do
    log="$dir/seed$seed.log"
    if "$dir/obj/Vtb_can" +verilator+seed+"$seed" +verilator+rand+reset+2 +frames="$frames" \
        $(coverage_file "can-$build-$seed") >"$log" 2>&1 && grep -q "tb_can PASS" "$log"; then
      passed=$((passed + 1))
      echo "$build seed $seed: pass"
    else
      failed=$((failed + 1))
      echo "$build seed $seed: FAIL, see $log"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
