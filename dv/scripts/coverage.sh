#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line, branch and cover-point coverage in Verilator
# =============================================================================
# Usage: dv/scripts/coverage.sh BUILD_DIR
# Runs the entries of dv/tests.list named in dv/coverage.list (or the list
# COVERAGE_LIST) with their own seeds and plusargs. JOBS sets the runs at once,
# BUILD_JOBS the jobs of each group's build.
set -uo pipefail
build=${1:-build}
cd "$(dirname "$0")/../.."
jobs=${JOBS:-$(nproc)}
out="$build/coverage"
known=dv/known_issues.list
list=${COVERAGE_LIST:-dv/coverage.list}
rm -rf "$out"
mkdir -p "$out/dat" "$out/logs"

# -----------------------------------------------------------------------------
# Runs of the coverage list
# -----------------------------------------------------------------------------

names=()
declare -A test_of seed_of limit_of args_of group_of
while read -r name; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  entry=$(awk -v n="$name" '$1 == n' dv/tests.list)
  [[ -n "$entry" ]] || { echo "coverage: $name is not an entry of dv/tests.list"; exit 1; }
  read -r _ flist _ seed limit rest <<<"$entry"
  [[ "$flist" == dv/tb/hly_tb.f ]] || { echo "coverage: $name is not a top-level test"; exit 1; }
  plusargs=()
  test=""
  for arg in $rest; do
    case "$arg" in
      +TEST=*) test=${arg#+TEST=} ;;
      @random=* | @errors=*) ;;
      *) plusargs+=("$arg") ;;
    esac
  done
  names+=("$name")
  test_of[$name]=$test
  seed_of[$name]=$seed
  limit_of[$name]=$limit
  args_of[$name]="${plusargs[*]}"
  group_of[$name]=$(STEP=group dv/scripts/verilator.sh "$build" "$test")
done < <(sed 's/#.*//' "$list")
[[ ${#names[@]} -gt 0 ]] || { echo "coverage: $list names no test"; exit 1; }

# -----------------------------------------------------------------------------
# Builds, one per test group, in parallel
# -----------------------------------------------------------------------------

# Each build's compiler takes about 2 GiB a job, so COV_BUILDS (3) builds run at
# once to stay inside the machine's memory
declare -A built
build_failed=0
for name in "${names[@]}"; do
  group=${group_of[$name]}
  [[ -n "${built[$group]:-}" ]] && continue
  built[$group]=$name
  while (($(jobs -rp | wc -l) >= ${COV_BUILDS:-3})); do
    wait -n || build_failed=1
  done
  echo "coverage: build $group"
  COVERAGE=1 STEP=build JOBS=${BUILD_JOBS:-2} dv/scripts/verilator.sh "$build" "${test_of[$name]}" \
    >"$out/logs/build_$group.log" 2>&1 &
done
while true; do
  wait -n
  rc=$?
  [[ $rc -eq 127 ]] && break
  [[ $rc -eq 0 ]] || build_failed=1
done
if [[ $build_failed -ne 0 ]]; then
  tail -n 30 "$out"/logs/build_*.log
  echo "coverage: a build failed"
  exit 1
fi

# Verilator models run several times slower than the simulator
run_one() {
  local name=$1 start rc
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout $((limit_of[$name] * ${TIME_SCALE:-4})) env COVERAGE=1 STEP=run \
    COVERAGE_FILE="$out/dat/$name.dat" dv/scripts/verilator.sh "$build" "${test_of[$name]}" \
    "${seed_of[$name]}" ${args_of[$name]} >"$out/logs/$name.log" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))" >"$out/logs/$name.result"
}

for name in "${names[@]}"; do
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  run_one "$name" &
done
wait

failed=0
for name in "${names[@]}"; do
  read -r rc took <"$out/logs/$name.result" || { rc=255; took=0; }
  if [[ $rc -eq 0 ]] && grep -q "^TEST PASSED" "$out/logs/$name.log"; then
    printf '%-32s pass  %4ds\n' "$name" "$took"
  elif awk '!/^#/ {print $1}' "$known" | grep -qx "$name"; then
    printf '%-32s FAIL  %4ds (known issue, rc %d)\n' "$name" "$took" "$rc"
  else
    printf '%-32s FAIL  %4ds (rc %d, log %s)\n' "$name" "$took" "$rc" "$out/logs/$name.log"
    tail -n 10 "$out/logs/$name.log" | sed 's/^/    /'
    failed=1
  fi
done

# -----------------------------------------------------------------------------
# Merge and report
# -----------------------------------------------------------------------------

dats=("$out"/dat/*.dat)
[[ -e "${dats[0]}" ]] || { echo "coverage: no coverage data written"; exit 1; }
verilator_coverage --write "$out/merged.dat" "${dats[@]}" || exit 1
verilator_coverage --annotate "$out/annotate" --annotate-min 1 "$out/merged.dat" >/dev/null || exit 1

shortfall_known=0
awk '!/^#/ {print $1}' "$known" | grep -qx coverage && shortfall_known=1
python3 dv/scripts/coverage_report.py --dat "$out/merged.dat" --exclude dv/coverage_exclude.list \
  --out "$out" --target 90 --known "$shortfall_known" --covers dv/tb/hly_tb_cover.sv \
  --known-list "$known" || failed=1

[[ $failed -eq 0 ]]
