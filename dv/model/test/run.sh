#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${BUILD_DIR:-${root}/build/model-test}"
mkdir -p "${build}"
cd "${build}"

# Width warnings are expected in class code that mixes int and bit fields.
# The cases run in a few seconds unoptimized, and -O0 halves the C++ build.
verilator --binary --timing -j 2 -Wno-fatal -Wno-WIDTH -Wno-SYMRSVDWORD \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
  --x-assign unique --x-initial unique \
  +incdir+"${root}/dv/model" \
  "${root}/rtl/lvt_pkg.sv" \
  "${root}/dv/model/lvt_model_pkg.sv" \
  "${root}/dv/model/test/lvt_model_test.sv" \
  --top-module lvt_model_test -o lvt_model_test >build.log 2>&1 || {
  cat build.log
  echo "0 passed, 1 failed"
  exit 1
}

./obj_dir/lvt_model_test +verilator+rand+reset+2 +verilator+seed+1 | tee run.log
grep -q "^0 failed\|, 0 failed$" run.log
