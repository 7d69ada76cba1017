#!/usr/bin/env bash
# =============================================================================
# verilator.sh : build and run the top-level testbench in Verilator
# =============================================================================
# Usage: dv/scripts/verilator.sh BUILD_DIR TEST SEED [PLUSARGS...]
# BUILD_DIR is relative to the repository root. JOBS sets the build jobs.
# Set COVERAGE=1 to collect line, branch and cover-point coverage into
# COVERAGE_FILE. STEP=build builds the test's group only, STEP=run runs a
# model already built, and STEP=group prints the group's name.
set -euo pipefail
build=${1:?build folder}
test=${2:?test name}
seed=${3:-1}
shift $(( $# < 3 ? $# : 3 ))
cd "$(dirname "$0")/../.."

# One build per test group, with the other groups left out
case "$test" in
  random | target2) group=traffic ;;
  regs | regs_channels | commit_wait | recommit_misses) group=regs ;;
  *) group=directed ;;
esac
if [[ "${STEP:-all}" == group ]]; then
  echo "$group"
  exit 0
fi
skip=()
for other in traffic regs directed; do
  [[ $other == "$group" ]] || skip+=("+define+HLY_TB_SKIP_${other^^}")
done

obj="$build/verilator/$group"
cov_flags=()
if [[ "${COVERAGE:-0}" == 1 ]]; then
  obj="$build/verilator/${group}_cov"
  cov_flags=(--coverage-line --coverage-user)
fi
mkdir -p "$obj"

# The generated model is large, so it is split into many files and built
# without optimization to keep the build short.
[[ "${STEP:-all}" == run ]] || verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-MULTIDRIVEN --x-assign unique --x-initial unique --top-module hly_tb -Mdir "$obj" \
  -j "${JOBS:-2}" --output-split 20000 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" "${cov_flags[@]}" \
  "${skip[@]}" -f dv/tb/hly_tb.f >"$obj/build.log" 2>&1 \
  || { tail -n 30 "$obj/build.log"; exit 1; }
[[ "${STEP:-all}" == build ]] && exit 0

"$obj/Vhly_tb" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"${COVERAGE_FILE:-$build/verilator/coverage_$test.dat}" "$@"
