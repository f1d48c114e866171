#!/usr/bin/env bash
# Usage: bash dv/mutants/unit.sh UNIT BUILD [-GNAME=VALUE ...] [+plusarg ...]
set -u
cd "$(dirname "$0")/../.."

unit=${1:?unit}
build=${2:?build}
shift 2
defines=""
plusargs=""
for arg in "$@"; do
  case "$arg" in
    -G*) defines="$defines $arg" ;;
    *) plusargs="$plusargs $arg" ;;
  esac
done

# BUILD PARAMETERS
case "$unit:$build" in
  front:large) params="-GNUM_CHANNELS=16 -GSPC=16 -GNUM_SLOTS=4" ;;
  front:small) params="-GNUM_CHANNELS=4 -GSPC=8 -GNUM_SLOTS=2" ;;
  bitrec:large | dec:large | can:large) params="-GSPC=16 -GDECISION_LANES=3" ;;
  bitrec:small | dec:small | can:small) params="-GSPC=8 -GDECISION_LANES=2" ;;
  tree:large) params="-GNUM_SLOTS=4 -GSPC=16 -GDECISION_LANES=3 -GNUM_CONDITIONS=8" ;;
  tree:small) params="-GNUM_SLOTS=2 -GSPC=8 -GDECISION_LANES=2 -GNUM_CONDITIONS=4" ;;
  seq:large) params="-GNUM_SLOTS=4 -GSPC=16 -GNUM_STATES=8 -GNUM_COUNTERS=4 -GNUM_TIMERS=2 -GNUM_CONDITIONS=8" ;;
  seq:small) params="-GNUM_SLOTS=2 -GSPC=8 -GNUM_STATES=4 -GNUM_COUNTERS=2 -GNUM_TIMERS=1 -GNUM_CONDITIONS=4" ;;
  regs:large) params="-GNUM_CHANNELS=16 -GSPC=16 -GNUM_SLOTS=4 -GNUM_STATES=8 -GNUM_COUNTERS=4 -GNUM_TIMERS=2 -GNUM_CONDITIONS=8 -GDECISION_LANES=3" ;;
  regs:small) params="-GNUM_CHANNELS=4 -GSPC=8 -GNUM_SLOTS=2 -GNUM_STATES=4 -GNUM_COUNTERS=2 -GNUM_TIMERS=1 -GNUM_CONDITIONS=4 -GDECISION_LANES=2" ;;
  *)
    echo "unknown unit or build: $unit $build"
    exit 2
    ;;
esac

# SOURCES AND PASS LINES
# The lists follow the unit scripts in dv/unit.
options=""
case "$unit" in
  front)
    top=tb_front
    options="dv/unit/front/waivers.vlt"
    sources="rtl/lvt_pkg.sv rtl/lvt_rst_sync.sv rtl/lvt_front_scan.sv rtl/lvt_glitch.sv
      rtl/lvt_qualifier.sv rtl/lvt_front.sv dv/unit/front/tb_front_pkg.sv dv/unit/front/tb_front.sv"
    pass='^PASS$'
    ;;
  bitrec)
    top=tb_bitrec
    sources="$(grep -E '^rtl/lvt_(pkg|bitrec[a-z0-9_]*)\.sv$' rtl/large.f | tr '\n' ' ')
      dv/unit/bitrec/bitrec_tb_pkg.sv dv/unit/bitrec/tb_bitrec.sv"
    pass='^PASS '
    ;;
  dec)
    top=tb_dec
    sources="rtl/lvt_pkg.sv rtl/lvt_dec_uart.sv rtl/lvt_dec_lin.sv rtl/lvt_dec_can.sv
      rtl/lvt_dec_async.sv rtl/lvt_dec_i2c.sv rtl/lvt_dec_sync.sv rtl/lvt_bist_pkg.sv rtl/lvt_fe_reg.sv
      rtl/lvt_bitrec_i2c.sv dv/unit/dec/dec_tb_pkg.sv dv/unit/dec/tb_bitrec_i2c.sv dv/unit/dec/tb_dec.sv"
    pass='^tb_dec PASS'
    ;;
  can)
    top=tb_can
    sources="rtl/lvt_pkg.sv rtl/lvt_dec_can.sv dv/unit/can/can_tb_pkg.sv dv/unit/can/tb_can.sv"
    pass='^tb_can PASS'
    ;;
  tree)
    top=tb_tree
    options="-Wno-SYMRSVDWORD"
    sources="rtl/lvt_pkg.sv rtl/lvt_cmp.sv rtl/lvt_cond.sv rtl/lvt_tree.sv
      dv/unit/tree/tree_tb_pkg.sv dv/unit/tree/tb_tree.sv"
    pass='^TEST PASSED'
    ;;
  seq)
    top=tb_seq
    options="--unroll-count 4"
    sources="rtl/lvt_pkg.sv rtl/lvt_bist_pkg.sv rtl/lvt_seq_pkg.sv rtl/lvt_seq_slot_ctrl.sv
      rtl/lvt_seq_table.sv rtl/lvt_seq_first.sv rtl/lvt_seq_count.sv rtl/lvt_seq_observe.sv rtl/lvt_seq.sv
      dv/unit/seq/seq_tb_pkg.sv dv/unit/seq/tb_seq.sv"
    pass='^tb_seq PASS'
    ;;
  regs)
    top=tb_regs
    options="-Wno-WIDTHEXPAND -Wno-SYMRSVDWORD --timescale 1ns/1ps"
    sources="rtl/lvt_pkg.sv rtl/lvt_regs_pkg.sv rtl/lvt_regs_check.sv rtl/lvt_regs_cfg.sv
      rtl/lvt_regs.sv dv/unit/regs/tb_regs.sv"
    pass='^[0-9]+ passed, 0 failed$'
    ;;
esac

# BUILD
# One compile per unit, build and parameter set, without C++ optimization
dir=build/mutant-$unit-$build$(printf '%s' "$defines" | md5sum | cut -c1-6)
mkdir -p "$dir"
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -j 1 -Wno-fatal -Wno-lint -Wno-style \
    --x-assign unique --x-initial unique $options $params $defines \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    -Irtl --top-module "$top" --Mdir "$dir/obj" -o sim $sources >"$dir/build.log" 2>&1; then
  echo "build fail: $unit $build (see $dir/build.log)"
  exit 1
fi

# RUN
# A comma list in +test= runs each test in turn, and the first failure stops the row.
seed=1
tests=""
others=""
for arg in $plusargs; do
  case "$arg" in
    +seed=*) seed=${arg#+seed=} ;;
  esac
  case "$arg" in
    +test=*) tests=${arg#+test=} ;;
    *) others="$others $arg" ;;
  esac
done

run_one() {
  local args="$1" log status
  log="$dir/run$(printf '%s' "$args" | md5sum | cut -c1-6).log"
  # shellcheck disable=SC2086
  "$dir/obj/sim" +verilator+rand+reset+2 +verilator+seed+"$seed" $args >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -qE "$pass" "$log" && ! grep -qE 'Assertion failed|%Error|FAIL' "$log"; then
    echo "pass: $unit $build$defines $args"
    return 0
  fi
  grep -m 5 -E 'FAIL|Error|Assertion|MISMATCH|mismatch' "$log"
  echo "FAIL: $unit $build$defines $args (status $status, see $log)"
  return 1
}

if [ -z "$tests" ]; then
  run_one "$others"
  exit
fi
for test in ${tests//,/ }; do
  run_one "+test=$test$others" || exit 1
done
