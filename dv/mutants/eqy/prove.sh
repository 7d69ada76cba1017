#!/usr/bin/env bash
# =============================================================================
# prove.sh : prove one mutant equivalent to the committed RTL
# =============================================================================
# Usage: dv/mutants/eqy/prove.sh ID   (from the repository root)
# The committed rtl/ tree, or that of the folder TREE, is copied twice under
# BUILD (default build/mutants/eqy/ID), the row of TABLE (default
# dv/mutants/mutants.tsv) is applied to the second copy, and
# dv/mutants/eqy/ID.eqy compares the two copies.
set -euo pipefail
export PYTHONDONTWRITEBYTECODE=1

id=$1
root=$(pwd)
work=${BUILD:-build/mutants/eqy/$id}
[[ $work == /* ]] || work=$root/$work
config=$root/dv/mutants/eqy/$id.eqy
[[ -f $config ]] || { echo "$id: no $config"; exit 1; }

IFS=$'\t' read -r _ file line old new _ < <(awk -F'\t' -v id="$id" '$1 == id' "${TABLE:-dv/mutants/mutants.tsv}")
[[ -n ${file:-} ]] || { echo "$id: no such row"; exit 1; }
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
for copy in gold gate; do
  if [[ -n ${TREE:-} ]]; then
    cp -R "$TREE/rtl" "$work/$copy/"
  else
    git archive HEAD rtl | tar -x -C "$work/$copy"
  fi
done
used=$(cd "$work/gate" && python3 -c '
import sys
sys.path.insert(0, sys.argv[1])
from mutate import apply
print(apply(sys.argv[2], int(sys.argv[3]), sys.argv[4], sys.argv[5]))
' "$root/dv/mutants" "$file" "$line" "$old" "$new")
[[ $used != 0 ]] || { echo "$id: line gone from $file"; exit 1; }

# Partitions that the first strategy cannot settle go to the next
cp "$config" "$work/"
cd "$work"
status=0
eqy -f -j "${JOBS:-$(nproc)}" -d proof "$id.eqy" >eqy.log 2>&1 || status=$?
if [[ $status -eq 0 && -f proof/PASS ]]; then
  echo "$id: equivalent ($file:$used)"
  rm -rf proof/strategies proof/partitions
else
  grep -h 'Could not prove' eqy.log | head -n 5
  echo "$id: not proved, see ${work#"$root"/}/eqy.log"
  exit 1
fi
