#!/usr/bin/env bash
# =============================================================================
# synth.sh : gatesyn synthesis, laypnr static timing, summary
# =============================================================================

# tools/synth.sh OUT TOP FLIST MACRO_FLIST SDC PARAMS
set -euo pipefail

if [[ $# -ne 6 ]]; then
  echo "usage: tools/synth.sh OUT TOP FLIST MACRO_FLIST SDC PARAMS" >&2
  exit 2
fi
out=$1 top=$2 flist=$3 macro_flist=$4 sdc=$5 params=$6
platform=${SYNTH_PLATFORM:-$FLOW_HOME/platforms/asap7}
threads=${SYNTH_THREADS:-2}
tools_dir=$(cd "$(dirname "$0")" && pwd)

mkdir -p "$out"
rm -f "$out"/{results,setup_slack,paths,estimate,cells,memories,sta_slack,sta_setup,sta_hold,run}.txt \
  "$out/$top.v"
macros=$(grep -v '^\s*\(#\|//\|$\)' "$macro_flist" | xargs -n1 basename | sed 's/\.s\?v$//' | xargs)

# Synthesis
echo "synthesis of $top ($params), log $out/synth.log"
start=$(date +%s)
/usr/bin/time -f 'synth_peak_kb %M' -o "$out/time.txt" \
  gatesyn "$tools_dir/synth.tcl" OUT="$out" TOP="$top" FLIST="$flist" MACROS="$macro_flist" \
  SDC="$sdc" PARAMS="$params" PLATFORM="$platform" THREADS="$threads" >"$out/synth.log" 2>&1 \
  || { tail -n 20 "$out/synth.log"; cat "$out/time.txt"; echo "synthesis failed" >&2; exit 1; }
echo "synth_wall_s $(($(date +%s) - start))" >"$out/run.txt"
cat "$out/time.txt" >>"$out/run.txt"

# Static timing
echo "static timing, log $out/sta.log"
start=$(date +%s)
STA_OUT="$out" STA_TOP="$top" STA_SDC="$sdc" STA_MACROS="$macros" STA_PLATFORM="$platform" \
  laypnr -exit "$tools_dir/sta.tcl" >"$out/sta.log" 2>&1 \
  || { tail -n 20 "$out/sta.log"; echo "static timing failed" >&2; exit 1; }
echo "sta_wall_s $(($(date +%s) - start))" >>"$out/run.txt"

python3 "$tools_dir/synth_report.py" "$out" | tee "$out/summary.txt"
