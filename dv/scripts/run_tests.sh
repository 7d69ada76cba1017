#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the test list in parallel and count the results
# =============================================================================
# A list entry's @random=MODULE is replaced by the simulator's option that
# starts that module's registers from random values, and @errors=N by the
# option that ends the run at its Nth error or failed assertion in place of
# the Makefile's ERROR_LIMIT. Tests named in the list
# of known issues (KNOWN_ISSUES, default dv/known_issues.list) are reported and
# do not fail the run. An empty KNOWN_ISSUES excuses no failure. When ONLY is
# set, just the entries it names run. An entry named in SKIP runs only when
# the filter names it exactly.
set -u
list=$1
build=$2
filter=${3:-}
jobs=${JOBS:-$(nproc)}
mkdir -p "$build/tests"
known=${KNOWN_ISSUES-$(dirname "$0")/../known_issues.list}

run_one() {
  local name=$1 flist=$2 top=$3 seed=$4 limit=$5
  shift 5
  local log="$build/tests/$name.log"
  local opts=() arg rnd lim start rc
  for arg in "$@"; do
    if [[ "$arg" == @random=* ]]; then
      rnd=${SIM_RANDOM//RANDOM_SEED/$seed}
      rnd=${rnd//RANDOM_MODULE/${arg#@random=}}
      # shellcheck disable=SC2206
      opts+=($rnd)
    elif [[ "$arg" == @errors=* ]]; then
      lim=${SIM_ERRORS//ERROR_COUNT/${arg#@errors=}}
      # shellcheck disable=SC2206
      opts+=($lim)
    else
      opts+=("$arg")
    fi
  done
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$limit" $SIM_CMD -f "$flist" --top "$top" --seed "$seed" "${opts[@]}" >"$log" 2>&1
  rc=$?
  echo "$rc $(($(date +%s) - start))" >"$build/tests/$name.result"
}

# Launch
missing=0
for name in ${ONLY:-} ${SKIP:-}; do
  awk -v n="$name" '$1 == n {found = 1} END {exit !found}' "$list" && continue
  echo "$name is not an entry of $list"
  missing=1
done
names=()
while read -r name flist top seed limit args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$filter" && "$name" != $filter ]] && continue
  [[ -n "${ONLY+set}" && " $ONLY " != *" $name "* ]] && continue
  [[ " ${SKIP:-} " == *" $name "* && "$name" != "$filter" ]] && continue
  names+=("$name")
  rm -f "$build/tests/$name.result"
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_one "$name" "$flist" "$top" "$seed" "$limit" $args &
done <"$list"
wait

# Report in list order
passed=0
failed=0
known_failed=0
for name in "${names[@]}"; do
  log="$build/tests/$name.log"
  read -r rc took <"$build/tests/$name.result" || { rc=255; took=0; }
  if [[ $rc -eq 0 ]] && grep -q "^TEST PASSED" "$log"; then
    printf '%-32s pass  %4ds\n' "$name" "$took"
    passed=$((passed + 1))
  elif [[ -n "$known" ]] && awk '!/^#/ {print $1}' "$known" 2>/dev/null | grep -qx "$name"; then
    printf '%-32s FAIL  %4ds (known issue, rc %d)\n' "$name" "$took" "$rc"
    known_failed=$((known_failed + 1))
  else
    why="rc $rc"
    [[ $rc -eq 124 ]] && why="time-out"
    printf '%-32s FAIL  %4ds (%s, log %s)\n' "$name" "$took" "$why" "$log"

    # First errors, then the end of the log
    grep -i -w -m 4 -E 'error|fatal' "$log" | sed 's/^/    /'
    echo "    ..."
    tail -n 8 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 && $missing -eq 0 ]]
