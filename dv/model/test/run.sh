#!/usr/bin/env bash
set -euo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../../.." && pwd)"
build="${BUILD_DIR:-${root}/build/model-test}"
mkdir -p "${build}"
cd "${build}"

# Width warnings are expected in class code that mixes int and bit fields.
# The cases run in a few seconds unoptimized, and -O0 halves the C++ build.
compile() {
  local top="$1"
  verilator --binary --timing -j 2 -Wno-fatal -Wno-WIDTH -Wno-SYMRSVDWORD \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --x-assign unique --x-initial unique \
    +incdir+"${root}/dv/model" \
    "${root}/rtl/lvt_pkg.sv" \
    "${root}/dv/model/lvt_model_pkg.sv" \
    "${root}/dv/model/test/${top}.sv" \
    --Mdir "obj_${top}" --top-module "${top}" -o "${top}" >"build-${top}.log" 2>&1 || {
    cat "build-${top}.log"
    echo "0 passed, 1 failed"
    exit 1
  }
}

compile lvt_model_test
compile lvt_model_bist_test

"./obj_lvt_model_test/lvt_model_test" +verilator+rand+reset+2 +verilator+seed+1 | tee run.log
"./obj_lvt_model_bist_test/lvt_model_bist_test" +verilator+rand+reset+2 +verilator+seed+1 |
  tee run-bist.log
grep -q "^0 failed\|, 0 failed$" run.log
grep -q ", 0 failed$" run-bist.log
