#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : run the test list and count the results
# =============================================================================
# Usage: run_tests.sh LIST BUILD_DIR [NAME_FILTER]
# SIM_CMD holds the simulator command, and SIM_RANDOM the option that starts the
# registers of one module from random values (RANDOM_SEED and RANDOM_MODULE are
# replaced), which a list entry asks for with @random=MODULE. A test passes when the simulator exits
# 0 and its log holds the line "TEST PASSED". Tests named in the first column of
# dv/known_issues.list (name, then the reason) are run and reported, and do not
# fail the run.
set -u
list=$1
build=$2
filter=${3:-}
mkdir -p "$build/tests"
known=$(dirname "$0")/../known_issues.list
passed=0
failed=0
known_failed=0
failed_names=()
while read -r name flist top seed limit args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  [[ -n "$filter" && "$name" != $filter ]] && continue
  log="$build/tests/$name.log"
  opts=()
  for arg in $args; do
    if [[ "$arg" == @random=* ]]; then
      rnd=${SIM_RANDOM//RANDOM_SEED/$seed}
      rnd=${rnd//RANDOM_MODULE/${arg#@random=}}
      # shellcheck disable=SC2206
      opts+=($rnd)
    else
      opts+=("$arg")
    fi
  done
  start=$(date +%s)
  # shellcheck disable=SC2086
  timeout "$limit" $SIM_CMD -f "$flist" --top "$top" --seed "$seed" "${opts[@]}" >"$log" 2>&1
  rc=$?
  took=$(( $(date +%s) - start ))
  if [[ $rc -eq 0 ]] && grep -q "^TEST PASSED" "$log"; then
    printf '%-40s pass  %4ds\n' "$name" "$took"
    passed=$((passed + 1))
  elif awk '!/^#/ {print $1}' "$known" 2>/dev/null | grep -qx "$name"; then
    printf '%-40s FAIL  %4ds (known issue, rc %d)\n' "$name" "$took" "$rc"
    known_failed=$((known_failed + 1))
  else
    printf '%-40s FAIL  %4ds (rc %d, log %s)\n' "$name" "$took" "$rc" "$log"
    tail -n 15 "$log" | sed 's/^/    /'
    failed=$((failed + 1))
    failed_names+=("$name")
  fi
done <"$list"
echo "known issues failing: $known_failed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
