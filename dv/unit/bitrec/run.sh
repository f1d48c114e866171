#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
jobs=${JOBS:-2}
tests=${TESTS:-"uart_random:1 uart_random:2 uart_random:3 spi_random:1 spi_random:2 spi_fast:1 spi_fast:2 boundary:1 boundary:2 period8:1 sjw_clamp:1 sjw_clamp:2 period_max:1"}
passed=0
failed=0

for build in large:16:3 small:8:2; do
  IFS=: read -r name spc lanes <<<"$build"
  dir="$root/build/bitrec-$name"
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -j "$jobs" -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique \
      -GSPC="$spc" -GDECISION_LANES="$lanes" \
      -Irtl --top-module tb_bitrec --Mdir "$dir/obj" -o tb_bitrec \
      rtl/lvt_pkg.sv rtl/lvt_bitrec_nco.sv rtl/lvt_bitrec_spi.sv rtl/lvt_bitrec.sv \
      dv/unit/bitrec/bitrec_tb_pkg.sv dv/unit/bitrec/tb_bitrec.sv >"$dir/build.log" 2>&1; then
    echo "BUILD FAIL $name (see $dir/build.log)"
    failed=$((failed + 1))
    continue
  fi
  for entry in $tests; do
    test=${entry%%:*}
    seed=${entry##*:}
    log="$dir/$test-$seed.log"
    if "$dir/obj/tb_bitrec" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
        +verilator+rand+reset+2 >"$log" 2>&1 && grep -q "^PASS" "$log"; then
      passed=$((passed + 1))
      echo "pass $name $test $seed"
    else
      failed=$((failed + 1))
      echo "FAIL $name $test $seed (see $log)"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
