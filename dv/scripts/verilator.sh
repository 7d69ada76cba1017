#!/usr/bin/env bash
# =============================================================================
# verilator.sh : build and run the top-level testbench in Verilator
# =============================================================================
# Usage: dv/scripts/verilator.sh BUILD_DIR TEST SEED [PLUSARGS...]
# BUILD_DIR is relative to the repository root. JOBS sets the build jobs.
# FULL=1 builds the full-size configuration.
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
  random | target2 | maint_random) group=traffic ;;
  regs | regs_channels | regs_header | commit_wait | recommit_misses) group=regs ;;
  stash_* | stash2_* | cap_* | capture_*) group=stash ;;
  bw_* | reset_mid_traffic) group=combined ;;
  target4 | partition_masks | maint_ops | maint_ring_set | maint_commit_unc | maint_full_clean | maint_reset | \
    maint_ecc | maint_scopes | maint_commit_multi | maint_regs_busy | maint_age | maint_commit_race)
    group=maint
    ;;
  *) group=directed ;;
esac

# Tests at full size, and any test with FULL=1, have a build of their own
case "$test" in
  target4 | maint_full_clean | stash_target1) FULL=1 ;;
esac
if [[ "${FULL:-0}" == 1 ]]; then
  group="${group}_full"
fi
if [[ "${STEP:-all}" == group ]]; then
  echo "$group"
  exit 0
fi
# The combined group holds the tests that use both the stash and the
# directed helpers
keep=("${group%_full}")
[[ "${group%_full}" == combined ]] && keep=(stash directed)
skip=()
for other in traffic regs directed stash maint; do
  [[ " ${keep[*]} " == *" $other "* ]] || skip+=("+define+HLY_TB_SKIP_${other^^}")
done

flist=dv/tb/hly_tb.f
[[ "${FULL:-0}" == 1 ]] && flist=dv/tb/hly_tb_full.f
obj="$build/verilator/$group"
cov_flags=()
if [[ "${COVERAGE:-0}" == 1 ]]; then
  obj="$build/verilator/${group}_cov"
  cov_flags=(--coverage-line --coverage-user)
fi
mkdir -p "$obj"

# The generated model is large, so it is split into many files and built
# without optimization to keep the build short. Verilator would join the files
# into one per build job, and one compiler run then takes more than 13 GiB, so
# they are joined into OUTPUT_GROUPS (16) files instead.
[[ "${STEP:-all}" == run ]] || verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -Wno-MULTIDRIVEN --x-assign unique --x-initial unique --top-module hly_tb -Mdir "$obj" \
  -j "${JOBS:-2}" --output-groups "${OUTPUT_GROUPS:-16}" --output-split 20000 --output-split-cfuncs 2000 \
  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" "${cov_flags[@]}" \
  "${skip[@]}" -f "$flist" >"$obj/build.log" 2>&1 \
  || { tail -n 30 "$obj/build.log"; exit 1; }
[[ "${STEP:-all}" == build ]] && exit 0

"$obj/Vhly_tb" +TEST="$test" +verilator+seed+"$seed" +verilator+rand+reset+2 \
  +verilator+coverage+file+"${COVERAGE_FILE:-$build/verilator/coverage_$test.dat}" "$@"
