#!/usr/bin/env bash
# Builds the sequencer unit testbench for both builds and runs it on fixed seeds.
# LONG=1 adds a counter run to its full limit of 2^24 events in the large build.
set -u
cd "$(dirname "$0")/../../.."
source dv/coverage/coverage.sh

build_root="${1:-build}"
seeds="1 2 3"
configs=60
words=300
passed=0
failed=0
start=$(date +%s)

params_of() {
  case "$1" in
    large) echo "-GNUM_SLOTS=4 -GSPC=16 -GNUM_STATES=8 -GNUM_COUNTERS=4 -GNUM_TIMERS=2 -GNUM_CONDITIONS=8" ;;
    small) echo "-GNUM_SLOTS=2 -GSPC=8 -GNUM_STATES=4 -GNUM_COUNTERS=2 -GNUM_TIMERS=1 -GNUM_CONDITIONS=4" ;;
  esac
}

# Unrolling the table loops makes a C++ model that takes minutes to compile, so keep them
# rolled. The model compiles without optimization, which costs less than it saves.
build() {
  local dir="$build_root/seq-$1"
  mkdir -p "$dir"
  # shellcheck disable=SC2046
  verilator $coverage_flags --binary --timing --assert -j 1 -Wno-fatal --unroll-count 4 \
    --x-assign unique --x-initial unique \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -Irtl -Mdir "$dir/obj" --top-module tb_seq $(params_of "$1") \
    rtl/lvt_pkg.sv rtl/lvt_bist_pkg.sv rtl/lvt_seq_pkg.sv rtl/lvt_seq_slot_ctrl.sv \
    rtl/lvt_seq_table.sv \
    rtl/lvt_seq_first.sv rtl/lvt_seq_count.sv rtl/lvt_seq_observe.sv rtl/lvt_seq.sv \
    dv/unit/seq/seq_tb_pkg.sv \
    dv/unit/seq/tb_seq.sv \
    >"$dir/build.log" 2>&1
}

# The two builds compile side by side, one core each
build large &
large_job=$!
build small &
small_job=$!
wait $large_job
large_status=$?
wait $small_job
small_status=$?

for build in large small; do
  dir="$build_root/seq-$build"
  status=$large_status
  [ "$build" = small ] && status=$small_status
  if [ "$status" -ne 0 ]; then
    echo "$build: build failed, see $dir/build.log"
    failed=$((failed + $(echo $seeds | wc -w)))
    continue
  fi
  for seed in $seeds; do
    log="$dir/seed$seed.log"
    if "$dir/obj/Vtb_seq" +verilator+seed+"$seed" +verilator+rand+reset+2 \
        +configs="$configs" +words="$words" $(coverage_file "seq-$build-$seed") >"$log" 2>&1 && grep -q "tb_seq PASS" "$log"; then
      passed=$((passed + 1))
      echo "$build seed $seed: pass ($(grep -m1 'words checked' "$log"))"
    else
      failed=$((failed + 1))
      echo "$build seed $seed: FAIL, see $log"
    fi
  done
done

if [ "${LONG:-0}" = 1 ]; then
  log="$build_root/seq-large/full_count.log"
  long_start=$(date +%s)
  if [ "$large_status" -eq 0 ] && "$build_root/seq-large/obj/Vtb_seq" +verilator+seed+1 \
      +configs=0 +full_count $(coverage_file seq-large-full) >"$log" 2>&1 && grep -q "tb_seq PASS" "$log"; then
    passed=$((passed + 1))
    echo "large full count: pass in $(($(date +%s) - long_start)) s ($(grep -m1 'full count' "$log"))"
  else
    failed=$((failed + 1))
    echo "large full count: FAIL, see $log"
  fi
fi

echo "$passed passed, $failed failed in $(($(date +%s) - start)) s"
[ "$failed" -eq 0 ]
