#!/usr/bin/env bash
# =============================================================================
# layout_synth.sh : gatesyn netlist and eqcheck reference for layout
# =============================================================================

# tools/layout_synth.sh OUT TOP FLIST MACRO_FLIST SDC PARAMS
set -euo pipefail

if [[ $# -ne 6 ]]; then
  echo "usage: tools/layout_synth.sh OUT TOP FLIST MACRO_FLIST SDC PARAMS" >&2
  exit 2
fi
out=$1 top=$2 flist=$3 macro_flist=$4 sdc=$5 params=$6
platform=${SYNTH_PLATFORM:-$FLOW_HOME/platforms/asap7}
threads=${SYNTH_THREADS:-4}
lib_dir=$platform/lib/NLDM
lef_dir=$platform/lef

mkdir -p "$out"
rm -rf "$out/stages" "$out/$top.v" "$out/ref.v" "$out/ref.v.boxes"

# Libraries
# Standard cells come first because the first Liberty file sets the time
# unit (ps); the macro files are in ns.
cell_libs=()
for lib in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cell_libs+=(--lib "$lib_dir/asap7sc7p5t_$lib")
done
macros=$(grep -v '^\s*\(#\|//\|$\)' "$macro_flist" | xargs -n1 basename | sed 's/\.s\?v$//' | xargs)
macro_libs=()
boxes=()
for macro in $macros; do
  macro_libs+=(--lib "$lib_dir/$macro.lib")
  boxes+=(--blackbox "$macro")
done
param_flags=()
for param in ${params//,/ }; do
  param_flags+=(-G "$param")
done

# Netlist
# Same polarity keeps each register as written, which the equivalence
# check pairs one to one.
echo "layout synthesis of $top ($params), log $out/synth.log"
start=$(date +%s)
/usr/bin/time -f 'synth_peak_kb %M' -o "$out/time.txt" \
  gatesyn --top "$top" "${param_flags[@]}" "${cell_libs[@]}" "${macro_libs[@]}" \
  --lef "$lef_dir/asap7_tech_1x_201209.lef" --lef "$lef_dir/asap7sc7p5t_28_R_1x_220121a.lef" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  --sdc "$sdc" --same-polarity --threads "$threads" \
  --stages "$out/stages" --stat "$out/cells.txt" -o "$out/$top.v" \
  -f "$flist" >"$out/synth.log" 2>&1 \
  || { tail -n 20 "$out/synth.log"; echo "layout synthesis failed" >&2; exit 1; }
echo "synth_wall_s $(($(date +%s) - start))" >"$out/run.txt"
cat "$out/time.txt" >>"$out/run.txt"

# Reference
# The macros are black boxes read from their models, so that the check
# compares them at their pins.
echo "equivalence reference, log $out/ref.log"
gatesyn ref --top "$top" "${param_flags[@]}" "${cell_libs[@]}" "${boxes[@]}" \
  --findings "$out/ref.found" -o "$out/ref.v" -f "$macro_flist" -f "$flist" >"$out/ref.log" 2>&1 \
  || { tail -n 20 "$out/ref.log"; echo "reference failed" >&2; exit 1; }
cat "$out/run.txt"
