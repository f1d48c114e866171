#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/coverage.sh

seeds=(1 2 3 4)
phases=100
status_dir=build/dec-status
mkdir -p "$status_dir"
rm -f "$status_dir"/*

# The decoder testbench holds the I2C bit recovery testbench, so each build is
# one compile. Both builds compile side by side with one job each, at -O0
# because compile time outweighs run time here.
build_one() {
  local build=$1 params=$2 dir="build/dec-$1"
  mkdir -p "$dir"
  rm -f "$dir"/seed*.log
  verilator $coverage_flags --binary --timing --assert -j 1 -Wno-fatal \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --x-assign unique --x-initial unique \
    -Irtl -Mdir "$dir/obj" --top-module tb_dec $params \
    rtl/lvt_pkg.sv rtl/lvt_dec_uart.sv rtl/lvt_dec_lin.sv rtl/lvt_dec_can.sv rtl/lvt_dec_async.sv \
    rtl/lvt_dec_i2c.sv rtl/lvt_dec_sync.sv rtl/lvt_bist_pkg.sv rtl/lvt_fe_reg.sv rtl/lvt_bitrec_i2c.sv \
    dv/unit/dec/dec_tb_pkg.sv dv/unit/dec/tb_bitrec_i2c.sv dv/unit/dec/tb_dec.sv \
    >"$dir/build.log" 2>&1
  echo $? >"$status_dir/build-$build"
}

run_seed() {
  local build=$1 seed=$2 log="build/dec-$1/seed$2.log"
  "build/dec-$build/obj/Vtb_dec" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +phases="$phases" +i2c_address_stops +lin_idle_markers $(coverage_file "dec-$build-$seed") >"$log" 2>&1 && grep -q "tb_bitrec_i2c PASS" "$log" \
    && grep -q "tb_dec PASS" "$log"
  echo $? >"$status_dir/run-$build-$seed"
}

build_one large "-GSPC=16 -GDECISION_LANES=3" &
build_one small "-GSPC=8 -GDECISION_LANES=2" &
wait

# Seeds two at a time
for build in large small; do
  [ "$(cat "$status_dir/build-$build")" = 0 ] || continue
  for ((index = 0; index < ${#seeds[@]}; index += 2)); do
    run_seed "$build" "${seeds[index]}" &
    [ $((index + 1)) -lt ${#seeds[@]} ] && run_seed "$build" "${seeds[index + 1]}" &
    wait
  done
done

passed=0
failed=0
for build in large small; do
  if [ "$(cat "$status_dir/build-$build")" != 0 ]; then
    echo "$build: build failed, see build/dec-$build/build.log"
    failed=$((failed + ${#seeds[@]}))
    continue
  fi
  for seed in "${seeds[@]}"; do
    if [ "$(cat "$status_dir/run-$build-$seed" 2>/dev/null)" = 0 ]; then
      passed=$((passed + 1))
      echo "$build seed $seed: pass"
    else
      failed=$((failed + 1))
      echo "$build seed $seed: FAIL, see build/dec-$build/seed$seed.log"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
