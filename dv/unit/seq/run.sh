#!/usr/bin/env bash
# Builds the sequencer unit testbench for both builds and runs it on fixed seeds.
set -u
cd "$(dirname "$0")/../../.."

build_root="${1:-build}"
seeds="1 2 3"
configs=150
words=300
passed=0
failed=0

for build in large small; do
  case "$build" in
    large) params="-GNUM_SLOTS=4 -GSPC=16 -GNUM_STATES=8 -GNUM_COUNTERS=4 -GNUM_TIMERS=2 -GNUM_CONDITIONS=8" ;;
    small) params="-GNUM_SLOTS=2 -GSPC=8 -GNUM_STATES=4 -GNUM_COUNTERS=2 -GNUM_TIMERS=1 -GNUM_CONDITIONS=4" ;;
  esac
  dir="$build_root/seq-$build"
  mkdir -p "$dir"
  # Unrolling the table loops makes a C++ model that takes minutes to compile, so keep them rolled.
  if ! verilator --binary --timing --assert -j 2 -Wno-fatal --unroll-count 4 \
      --x-assign unique --x-initial unique \
      -Irtl -Mdir "$dir/obj" --top-module tb_seq $params \
      rtl/lvt_pkg.sv rtl/lvt_seq_slot_ctrl.sv rtl/lvt_seq_table.sv rtl/lvt_seq_first.sv \
      rtl/lvt_seq.sv dv/unit/seq/seq_tb_pkg.sv dv/unit/seq/tb_seq.sv \
      >"$dir/build.log" 2>&1; then
    echo "$build: build failed, see $dir/build.log"
    failed=$((failed + $(echo $seeds | wc -w)))
    continue
  fi
  for seed in $seeds; do
    log="$dir/seed$seed.log"
    if "$dir/obj/Vtb_seq" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +configs="$configs" +words="$words" >"$log" 2>&1 && grep -q "tb_seq PASS" "$log"; then
      passed=$((passed + 1))
      echo "$build seed $seed: pass ($(grep -m1 'words checked' "$log"))"
    else
      failed=$((failed + 1))
      echo "$build seed $seed: FAIL, see $log"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
