#!/usr/bin/env bash
# =============================================================================
# verilator.sh : build and run the top-level testbench in Verilator
# =============================================================================
# Usage: dv/scripts/verilator.sh BUILD_DIR TEST SEED [PLUSARGS...]
# BUILD_DIR is relative to the repository root. JOBS sets the build jobs.
# Set COVERAGE=1 to collect line and branch coverage into BUILD_DIR.
set -euo pipefail
build=${1:?build folder}
test=${2:?test name}
seed=${3:-1}
shift $(( $# < 3 ? $# : 3 ))
cd "$(dirname "$0")/../.."

obj="$build/verilator/obj"
mkdir -p "$obj"
cov_flags=()
[[ "${COVERAGE:-0}" == 1 ]] && cov_flags=(--coverage-line --coverage-user)

# The generated model is large, so it is split into many files and built
# without optimization to keep the build short.
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-MULTIDRIVEN --x-assign unique --x-initial unique --top-module hly_tb -Mdir "$obj" \
  -j "${JOBS:-2}" --output-split 20000 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" "${cov_flags[@]}" \
  -f dv/tb/hly_tb.f >"$build/verilator/build.log" 2>&1 \
  || { tail -n 30 "$build/verilator/build.log"; exit 1; }

"$obj/Vhly_tb" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"$build/verilator/coverage_$test.dat" "$@"
