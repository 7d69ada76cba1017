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
tools_dir=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$1"
export SYNTH_OUT=$(cd "$1" && pwd) SYNTH_TOP=$2 SYNTH_FLIST=$3 SYNTH_MACROS=$4 SYNTH_SDC=$5 \
  SYNTH_PARAMS=$6
export SYNTH_PLATFORM=${SYNTH_PLATFORM:-$FLOW_HOME/platforms/asap7}
export SYNTH_THREADS=${SYNTH_THREADS:-2}
export SYNTH_MACRO_NAMES=$(grep -v '^\s*\(#\|//\|$\)' "$SYNTH_MACROS" | xargs -n1 basename \
  | sed 's/\.s\?v$//' | xargs)
out=$SYNTH_OUT
rm -f "$out"/{results,estimate,cells,sta_slack,sta_setup,sta_ends,sta_hold,run,summary}.txt \
  "$out/$SYNTH_TOP.v"

# Synthesis
echo "synthesis of $SYNTH_TOP ($SYNTH_PARAMS), log $out/synth.log"
start=$(date +%s)
/usr/bin/time -f 'synth_peak_kb %M' -o "$out/time.txt" gatesyn "$tools_dir/synth.tcl" \
  >"$out/synth.log" 2>&1 \
  || { tail -n 20 "$out/synth.log"; echo "synthesis failed" >&2; exit 1; }
echo "synth_wall_s $(($(date +%s) - start))" >"$out/run.txt"
cat "$out/time.txt" >>"$out/run.txt"

# Static timing
echo "static timing, log $out/sta.log"
start=$(date +%s)
laypnr -exit "$tools_dir/sta.tcl" >"$out/sta.log" 2>&1 \
  || { tail -n 20 "$out/sta.log"; echo "static timing failed" >&2; exit 1; }
echo "sta_wall_s $(($(date +%s) - start))" >>"$out/run.txt"

python3 "$tools_dir/synth_report.py" "$out" "$SYNTH_TOP" | tee "$out/summary.txt"
