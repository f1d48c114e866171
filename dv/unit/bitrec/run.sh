#!/usr/bin/env bash
set -u
cd "$(dirname "$0")/../../.."
root=$(pwd)
source dv/coverage/coverage.sh
long=${LONG:-0}  # 1 for the full list and lengths
# The default list keeps the corner cases of the specification
short="uart_random:1 spi_random:1 boundary:1 period8:1 period_max:1 can_frames:1 can_error:1
  can_boundary:1 lin:1 lin_fast:1 uart_restart:1 uart_glitch:1 commit_in_flight:1
  proto_return:1"
extra="uart_random:2 uart_random:3 spi_random:2 spi_fast:1 spi_fast:2 boundary:2 sjw_clamp:1
  sjw_clamp:2 reset_idle:1 proto_return:2"
plusargs=""
if [ "$long" = 1 ]; then
  plusargs="+long"
  short="$short $extra"
fi
tests=${TESTS:-$short}
builds=${BUILDS:-"large:16:3 small:8:2"}
jobs=${JOBS:-2}

# Bit recovery files in the order of the large build's list
sources=$(grep -E '^rtl/lvt_(pkg|bitrec[a-z0-9_]*)\.sv$' rtl/large.f | tr '\n' ' ')

# The two builds compile side by side with one job each, because most of the
# compile time sits in one generated file.
build_one() {
  IFS=: read -r name spc lanes <<<"$1"
  dir="$root/build/bitrec-$name"
  mkdir -p "$dir"
  verilator $coverage_flags --binary --timing --assert -j 1 -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 \
    --x-assign unique --x-initial unique \
    -GSPC="$spc" -GDECISION_LANES="$lanes" \
    -Irtl --top-module tb_bitrec --Mdir "$dir/obj" -o tb_bitrec \
    $sources \
    dv/unit/bitrec/bitrec_tb_pkg.sv dv/unit/bitrec/tb_bitrec.sv >"$dir/build.log" 2>&1
}

run_one() {
  name=$1 test=$2 seed=$3
  dir="$root/build/bitrec-$name"
  log="$dir/$test-$seed.log"
  if "$dir/obj/tb_bitrec" +test="$test" +seed="$seed" +verilator+seed+"$seed" \
      +verilator+rand+reset+2 $plusargs $(coverage_file "bitrec-$name-$test-$seed") >"$log" 2>&1 && grep -q "^PASS" "$log"; then
    echo "pass $name $test $seed"
  else
    echo "FAIL $name $test $seed (see $log)"
  fi
}
export -f run_one
export root plusargs

pids=""
for build in $builds; do
  build_one "$build" &
  pids="$pids $!"
done
built=""
failed=0
set -- $pids
for build in $builds; do
  name=${build%%:*}
  if wait "$1"; then
    built="$built $name"
  else
    echo "BUILD FAIL $name (see $root/build/bitrec-$name/build.log)"
    failed=$((failed + 1))
  fi
  shift
done

# Two runs at a time, longest first
jobs_file=$(mktemp)
for name in $built; do
  for entry in $tests; do
    echo "$name ${entry%%:*} ${entry##*:}"
  done
done | awk '$2 == "period_max" {print; next} {rest = rest $0 "\n"} END {printf "%s", rest}' >"$jobs_file"
results=$(xargs -P "$jobs" -L 1 bash -c 'run_one "$@"' _ <"$jobs_file")
rm -f "$jobs_file"
echo "$results"
passed=$(grep -c "^pass" <<<"$results")
failed=$((failed + $(grep -c "^FAIL" <<<"$results")))
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
