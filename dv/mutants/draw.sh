#!/usr/bin/env bash
# =============================================================================
# draw.sh : draw RTL lines and add their faults to mutants.tsv
# =============================================================================
# Usage: dv/mutants/draw.sh [-x FILE]... [COUNT [UNIT...]]
# COUNT defaults to 30, half in control logic, and the units to all of them.
# Each -x FILE (a path such as rtl/mem/hly_mem_coal.sv) leaves that file out
# of the draw and out of the unit sizes. Run from the repository root. Lines
# are drawn from the committed tree. Lines already in the table are not drawn
# again, and existing rows are never changed.
set -euo pipefail
export PYTHONDONTWRITEBYTECODE=1

excluded=()
while getopts x: option; do
  case $option in
    x) excluded+=("$OPTARG") ;;
    *) exit 2 ;;
  esac
done
shift $((OPTIND - 1))

count=${1:-30}
shift || true
here=$(pwd)/dv/mutants
table=$here/mutants.tsv
seed=$here/draw.seed
units=("$@")
((${#units[@]})) ||
  units=(rtl/host rtl/xbar rtl/mem rtl/slice rtl/regs rtl/common rtl/stash rtl/ring rtl/maint rtl/top)
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Table header
if [[ ! -f $table ]]; then
  cat >"$table" <<'EOF'
# mutants.tsv : deliberate one-line RTL faults for testing the tests
# Every row is a bug planted on purpose in a copy of the RTL by run.sh. The
# product files never carry these changes.
# id	file	line	old	new	test
EOF
fi

# Module files of the units, in a fixed order
mkdir "$work/tree"
git archive HEAD rtl | tar -x -C "$work/tree"
cd "$work/tree"
find "${units[@]}" -maxdepth 1 -name '*.sv' ! -name '*_pkg.sv' | LC_ALL=C sort >"$work/all"
for file in "${excluded[@]}"; do
  grep -qxF "$file" "$work/all" || { echo "draw.sh: $file is not a module file of the units" >&2; exit 1; }
done
grep -vxF -f <(printf '%s\n' "${excluded[@]}") "$work/all" >"$work/files" || true

# Candidate lines: "file<TAB>line<TAB>class", class control or other
python3 - "$work/files" "$table" "$here" >"$work/candidates" <<'EOF'
import re, sys
sys.path.insert(0, sys.argv[3])
from mutate import candidates

files = open(sys.argv[1]).read().split()
drawn = set()
for row in open(sys.argv[2]):
    if row.startswith("#") or not row.strip():
        continue
    cols = row.rstrip("\n").split("\t")
    drawn.add((cols[1], cols[2]))
for path in files:
    for line, kind in candidates(path):
        if (path, str(line)) not in drawn:
            print(f"{path}\t{line}\t{kind}")
EOF

# Shares of the units, in proportion to their candidate lines and at least
# two each in a full draw, half of every share from control logic
python3 - "$work/candidates" "$count" "${units[@]}" >"$work/shares" <<'EOF'
import sys
rows = [r.split("\t") for r in open(sys.argv[1]).read().splitlines()]
count, units = int(sys.argv[2]), sys.argv[3:]
sizes = {u: sum(r[0].startswith(u + "/") for r in rows) for u in units}
total = sum(sizes.values())
have = {(u, c): sum(r[0].startswith(u + "/") and r[2] == c for r in rows)
        for u in units for c in ("control", "other")}
low = 2 if count >= 2 * len(units) else 0
share = {u: min(sizes[u], max(low, round(count * sizes[u] / total))) for u in units}
while sum(share.values()) != count:
    step = 1 if sum(share.values()) < count else -1
    pool = [u for u in units
            if (step > 0 and share[u] < sizes[u]) or (step < 0 and share[u] > low)]
    pick = max(pool, key=lambda u: (count * sizes[u] / total - share[u]) * step)
    share[pick] += step

# Control half
# A unit short of control lines takes other lines instead, and the rounding
# and that shortfall go to units with control lines to spare.
control = {u: min(share[u] // 2, have[(u, "control")]) for u in units}
for u in units:
    control[u] = max(control[u], share[u] - have[(u, "other")])
while sum(control.values()) < (count + 1) // 2:
    pool = [u for u in units if control[u] < min(share[u], have[(u, "control")])]
    if not pool:
        break
    control[max(pool, key=lambda u: (share[u] - 2 * control[u], sizes[u]))] += 1
for u in units:
    print(u, control[u], share[u] - control[u])
EOF

# Draw each unit's share
while read -r unit control other; do
  for class in control other; do
    n=$control
    [[ $class == other ]] && n=$other
    ((n > 0)) || continue
    awk -F'\t' -v u="$unit/" -v c="$class" 'index($1, u) == 1 && $3 == c' "$work/candidates" |
      shuf -n "$n" --random-source="$seed"
  done
done <"$work/shares" >"$work/drawn"

# Fault and test for each drawn line, appended with the next ids
python3 - "$work/drawn" "$table" "$here" <<'EOF'
import sys
sys.path.insert(0, sys.argv[3])
from mutate import fault, test_for

table = sys.argv[2]
last = 0
for row in open(table):
    if row.startswith("M"):
        last = max(last, int(row.split("\t")[0][1:]))
with open(table, "a") as out:
    for row in open(sys.argv[1]):
        path, line, _ = row.rstrip("\n").split("\t")
        text = open(path).read().split("\n")[int(line) - 1]
        old, new = fault(path, int(line), text)
        last += 1
        out.write(f"M{last:03d}\t{path}\t{line}\t{old}\t{new}\t{test_for(path)}\n")
EOF

echo "$(grep -c '^M' "$table") rows in dv/mutants/mutants.tsv"
