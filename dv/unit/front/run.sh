#!/usr/bin/env bash
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root" || exit 1
source dv/coverage/coverage.sh

rtl="dv/unit/front/waivers.vlt rtl/lvt_pkg.sv rtl/lvt_rst_sync.sv rtl/lvt_front_scan.sv rtl/lvt_glitch.sv rtl/lvt_qualifier.sv rtl/lvt_front.sv"
tb="dv/unit/front/tb_front_pkg.sv dv/unit/front/tb_front.sv"
seeds=${SEEDS:-"1 2"}
clocks=${CLOCKS:-20000}
passed=0
failed=0

result() {
  if [ "$1" -eq 0 ]; then
    passed=$((passed + 1))
    echo "PASS $2"
  else
    failed=$((failed + 1))
    echo "FAIL $2"
  fi
}

# LINT
for params in "16 16 4" "4 8 2"; do
  set -- $params
  verilator --lint-only -Wall -Irtl --top-module lvt_front \
    -GNUM_CHANNELS="$1" -GSPC="$2" -GNUM_SLOTS="$3" $rtl > /dev/null
  result $? "lint lvt_front NUM_CHANNELS=$1 SPC=$2"
done
verilator --lint-only -Wall -Irtl --top-module lvt_rst_sync rtl/lvt_rst_sync.sv > /dev/null
result $? "lint lvt_rst_sync"

# SIMULATION
# The two builds compile side by side, one core each, as single C++ files
# without optimization.
build() {
  local build=$1 params
  case $build in
    large) params="-GNUM_CHANNELS=16 -GSPC=16 -GNUM_SLOTS=4" ;;
    small) params="-GNUM_CHANNELS=4 -GSPC=8 -GNUM_SLOTS=2" ;;
  esac
  local dir="build/front-$build"
  mkdir -p "$dir"
  # shellcheck disable=SC2086
  verilator $coverage_flags --binary --timing --assert -j 1 -Wno-fatal -Irtl --top-module tb_front \
    --x-assign unique --x-initial unique $params -GCLOCKS="$clocks" \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 VM_PARALLEL_BUILDS=0" \
    -Mdir "$dir" -o Vtb_front $rtl $tb > "$dir/build.log" 2>&1
  echo $? > "$dir/build.status"
}

for build in large small; do
  rm -f "build/front-$build/build.status"
  build "$build" &
done
wait

for build in large small; do
  dir="build/front-$build"
  if [ "$(cat "$dir/build.status" 2>/dev/null)" != 0 ]; then
    cat "$dir/build.log"
    result 1 "build $build"
    continue
  fi
  for seed in $seeds; do
    log="$dir/seed$seed.log"
    "$dir/Vtb_front" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" $(coverage_file "front-$build-$seed") > "$log" 2>&1
    code=$?
    grep '^front test' "$log"
    if [ $code -eq 0 ] && grep -qx 'PASS' "$log" && ! grep -q 'Assertion failed\|%Error' "$log"; then
      result 0 "$build seed $seed"
    else
      grep -m 10 'FAIL\|Error\|Assertion' "$log"
      result 1 "$build seed $seed"
    fi
  done
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
