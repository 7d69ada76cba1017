#!/usr/bin/env bash
# =============================================================================
# run.sh : run each mutant against its test in a copy of the repository
# =============================================================================
# Usage: dv/mutants/run.sh [ID...]   (default every row of mutants.tsv)
# Run from the repository root. The committed tree is taken once, at the
# start, into BUILD/tree (default build/mutants), and each mutant is applied
# to its own copy of that snapshot, so commits made during a run change no
# row. The product files are never changed. A mutant is killed when its test
# fails, including by the testbench's cycle watchdog. A mutant that does not
# build, a wall-clock time-out and a test that fails without the mutant are
# not kills. The notes column settles a row that no test can kill:
# "equivalent" runs the row's proof in dv/mutants/eqy instead of the test,
# and "waived: reason" lets the row survive. At most two rows may be waived.
# EXCLUDE lists ids that are left out of a run without IDs.
set -u
export PYTHONDONTWRITEBYTECODE=1

root=$(pwd)
build=${BUILD:-build/mutants}
[[ $build == /* ]] || build=$root/$build
jobs=${JOBS:-4}
ids=("$@")
mkdir -p "$build"

# Snapshot of the committed tree and of the table
tree=$build/tree
commit=$(git -C "$root" rev-parse HEAD) || exit 1
rm -rf "$tree"
mkdir -p "$tree"
git -C "$root" archive "$commit" | tar -x -C "$tree" || exit 1
table=$build/mutants.tsv
cp "${TABLE:-dv/mutants/mutants.tsv}" "$table" || exit 1
echo "tree of commit $commit"

# Copy of the snapshot, in which one file is then changed
make_copy() {
  local dir=$1
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -R "$tree" "$dir/repo"
}

# New compile errors of the product RTL against the unchanged copy
build_errors() {
  (cd "$1" && slang --top hly_llc -f rtl/common/macros/macros.f -f rtl/hly_llc.f -q 2>&1) |
    grep ' error: ' | sed 's/:[0-9]*:[0-9]*: / /' | LC_ALL=C sort
}

# One test of the copy's own list, through its test runner: prints "rc seconds"
run_test() {
  local dir=$1 name=$2 log=$3 rc took
  JOBS=1 make -C "$dir/repo" --no-print-directory -s test BUILD="$dir/build" TESTS="$name" \
    >/dev/null 2>&1
  if read -r rc took <"$dir/build/tests/$name.result" 2>/dev/null; then
    cp "$dir/build/tests/$name.log" "$log"
    echo "$rc $took"
  else
    echo "255 0"
  fi
}

passes() {
  [[ $1 -eq 0 ]] && grep -q '^TEST PASSED' "$2"
}

# Processor seconds of the finished children, from the output of the times
# builtin. It is written to a file, because a forked copy counts no children.
cpu_seconds() {
  awk 'NR == 2 {
    split($1, user, /[ms]/)
    split($2, sys, /[ms]/)
    printf "%d", user[1] * 60 + user[2] + sys[1] * 60 + sys[2]
  }' "$1"
}

# -----------------------------------------------------------------------------
# Rows to run
# -----------------------------------------------------------------------------

rows=$(grep '^M' "$table")
for id in "${ids[@]}" ${EXCLUDE:-}; do
  printf '%s\n' "$rows" | cut -f1 | grep -qx "$id" || { echo "$id is not a row of the table"; exit 1; }
done
if ((${#ids[@]})); then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v list=" ${ids[*]} " 'index(list, " " $1 " ")')
elif [[ -n ${EXCLUDE:-} ]]; then
  rows=$(printf '%s\n' "$rows" | awk -F'\t' -v list=" ${EXCLUDE//[[:space:]]/ } " '!index(list, " " $1 " ")')
fi
[[ -n $rows ]] || { echo "no rows to run"; exit 1; }
tests=$(printf '%s\n' "$rows" | cut -f6 | LC_ALL=C sort -u)

# -----------------------------------------------------------------------------
# Reference: the unchanged tree and each test without a mutant
# -----------------------------------------------------------------------------

make_copy "$build/base"
build_errors "$build/base/repo" >"$build/base/errors"
for test in $tests; do
  (
    result=$(run_test "$build/base" "$test" "$build/base/$test.log")
    read -r rc took <<<"$result"
    passes "$rc" "$build/base/$test.log" && touch "$build/base/$test.pass"
    times >"$build/base/$test.times"
    echo "reference $test rc $rc ${took}s, $(cpu_seconds "$build/base/$test.times")s cpu"
  ) &
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
done
wait

# -----------------------------------------------------------------------------
# Mutants
# -----------------------------------------------------------------------------

run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 notes=$7
  local dir=$build/$id rc took status result start=$SECONDS
  make_copy "$dir"
  used=$(cd "$dir/repo" && python3 -c '
import sys
sys.path.insert(0, "dv/mutants")
from mutate import apply
print(apply(sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]))
' "$file" "$line" "$old" "$new")
  if [[ $used == 0 ]]; then
    status=gone
  elif ! diff -q <(build_errors "$dir/repo") "$build/base/errors" >/dev/null; then
    status=no-build
  elif [[ $notes == equivalent* ]]; then
    # The proof takes the snapshot itself and applies the row again
    if (cd "$tree" && TREE="$tree" TABLE="$table" BUILD="$dir/proof" JOBS=4 dv/mutants/eqy/prove.sh "$id") \
      >"$dir/proof.log" 2>&1; then
      status=equivalent
    else
      status=not-proved
    fi
  elif [[ ! -f $build/base/$test.pass ]]; then
    status=no-reference
  else
    result=$(run_test "$dir" "$test" "$dir/test.log")
    read -r rc took <<<"$result"
    if [[ $rc -eq 124 ]]; then
      status=time-out
    elif passes "$rc" "$dir/test.log"; then
      status=survived
      [[ $notes == waived:* ]] && status=waived
    else
      status=killed
    fi
  fi
  echo "$status" >"$dir/status"
  times >"$dir/times"
  printf '%s  %-12s %-28s %-40s %5ds %5ds cpu\n' "$id" "$status" "$test" "$file:$used" \
    $((SECONDS - start)) "$(cpu_seconds "$dir/times")"
  [[ $status == gone || $status == no-build ]] || rm -rf "$dir/repo" "$dir/build"
}

while IFS=$'\t' read -r id file line old new test notes; do
  run_row "$id" "$file" "$line" "$old" "$new" "$test" "${notes:-}" &
  while (($(jobs -rp | wc -l) >= jobs)); do wait -n; done
done <<<"$rows"
wait

# -----------------------------------------------------------------------------
# Count
# -----------------------------------------------------------------------------

passed=0
failed=0
waived=$(grep -c $'^M[^\t]*\t.*\twaived:' "$table")
if ((waived > 2)); then
  echo "$waived rows waived in $table, at most 2 allowed"
fi
for id in $(printf '%s\n' "$rows" | cut -f1); do
  if ((waived > 2)); then
    failed=$((failed + 1))
  elif [[ $(cat "$build/$id/status" 2>/dev/null) =~ ^(killed|equivalent|waived)$ ]]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
