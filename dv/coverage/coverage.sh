# Coverage switch of the unit scripts, sourced by each. With LVT_COVERAGE set to an
# absolute directory, a build adds $coverage_flags and a run adds $(coverage_file NAME),
# which also records the file that the run must leave. Without it both are empty.
coverage_flags=""
if [ -n "${LVT_COVERAGE:-}" ]; then
  mkdir -p "$LVT_COVERAGE"
  coverage_flags="--coverage-line $(cd "$(dirname "${BASH_SOURCE[0]}")" && pwd)/coverage.vlt"
fi

coverage_file() {
  [ -n "${LVT_COVERAGE:-}" ] || return 0
  echo "$1.dat" >>"$LVT_COVERAGE/expected.list"
  echo "+verilator+coverage+file+$LVT_COVERAGE/$1.dat"
}
export -f coverage_file
