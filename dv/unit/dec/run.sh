#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."

seeds=(1 2 3 4)
phases=100
passed=0
failed=0

for build in large small; do
  case "$build" in
    large) params="-GSPC=16 -GDECISION_LANES=3" ;;
    small) params="-GSPC=8 -GDECISION_LANES=2" ;;
  esac
  dir="build/dec-$build"
  mkdir -p "$dir"
  rm -f "$dir"/seed*.log "$dir"/i2c_seed*.log
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal \
      --x-assign unique --x-initial unique \
      -Irtl -Mdir "$dir/obj" --top-module tb_dec $params \
      rtl/lvt_pkg.sv rtl/lvt_dec_uart.sv rtl/lvt_dec_lin.sv rtl/lvt_dec_can.sv rtl/lvt_dec_async.sv rtl/lvt_dec_i2c.sv rtl/lvt_dec_sync.sv \
      rtl/lvt_fe_reg.sv dv/unit/dec/dec_tb_pkg.sv dv/unit/dec/tb_dec.sv \
      >"$dir/build.log" 2>&1; then
    echo "$build: build failed, see $dir/build.log"
    failed=$((failed + ${#seeds[@]}))
    continue
  fi
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal \
      --x-assign unique --x-initial unique \
      -Irtl -Mdir "$dir/i2c" --top-module tb_bitrec_i2c $params \
      rtl/lvt_pkg.sv rtl/lvt_bitrec_i2c.sv dv/unit/dec/tb_bitrec_i2c.sv \
      >"$dir/build_i2c.log" 2>&1; then
    echo "$build: I2C bit recovery build failed, see $dir/build_i2c.log"
    failed=$((failed + ${#seeds[@]}))
  else
    for seed in "${seeds[@]}"; do
      log="$dir/i2c_seed$seed.log"
      if "$dir/i2c/Vtb_bitrec_i2c" +verilator+seed+"$seed" +verilator+rand+reset+2 \
          >"$log" 2>&1 && grep -q "tb_bitrec_i2c PASS" "$log"; then
        passed=$((passed + 1))
        echo "$build I2C bit recovery seed $seed: pass"
      else
        failed=$((failed + 1))
        echo "$build I2C bit recovery seed $seed: FAIL, see $log"
      fi
    done
  fi
  for seed in "${seeds[@]}"; do
    log="$dir/seed$seed.log"
    if "$dir/obj/Vtb_dec" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +phases="$phases" >"$log" 2>&1 && grep -q "tb_dec PASS" "$log"; then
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
