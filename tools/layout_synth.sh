#!/usr/bin/env bash
# =============================================================================
# layout_synth.sh : gatesyn netlist and eqcheck references for layout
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
rm -rf "$out/stages" "$out/ref" "$out/$top.v" "$out/ref.v" "$out/ref.v.boxes" "$out/ref.found" \
  "$out/removed.txt"

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Standard cells come first because the first Liberty file sets the time
# unit (ps); the macro files are in ns.
cell_libs=()
for lib in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  cell_libs+=(--lib "$lib_dir/asap7sc7p5t_$lib")
done
macros=$(grep -v '^\s*\(#\|//\|$\)' "$macro_flist" | xargs -n1 basename | sed 's/\.s\?v$//' | xargs)
macro_libs=()
macro_boxes=()
for macro in $macros; do
  macro_libs+=(--lib "$lib_dir/$macro.lib")
  macro_boxes+=(--blackbox "$macro")
done
param_flags=()
for param in ${params//,/ }; do
  param_flags+=(-G "$param")
done

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------

read_list() {
  local line
  while read -r line; do
    line=${line%%#*}
    line=${line%%//*}
    line=$(echo "$line" | xargs)
    if [[ -z $line ]]; then
      continue
    elif [[ $line =~ ^-[fF][[:space:]]+(.+)$ ]]; then
      read_list "${BASH_REMATCH[1]}"
    else
      echo "$line"
    fi
  done <"$1"
}

top_file=$(read_list "$flist" | xargs grep -lE "^\s*module\s+$top\b" | head -n 1)
[[ -n $top_file ]] || { echo "no source defines module $top" >&2; exit 1; }
units=$(grep -oE '^\s*hly_\w+\s+(#\s*\(|u_\w+\s*\()' "$top_file" | awk '{print $1}' | sort -u | xargs)
[[ -n $units ]] || { echo "no units found in $top_file" >&2; exit 1; }
keep_flags=()
unit_boxes=()
for unit in $units; do
  keep_flags+=(--keep "$unit")
  unit_boxes+=(--blackbox "$unit")
done
echo "units kept: $units"

# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

# Same polarity keeps each register as written, which the equivalence
# check pairs one to one. The units keep the ports of the text and are built
# where they stand, so that each can be proved alone.
echo "layout synthesis of $top ($params), log $out/synth.log"
start=$(date +%s)
/usr/bin/time -f 'synth_peak_kb %M' -o "$out/time.txt" \
  gatesyn --top "$top" "${param_flags[@]}" "${cell_libs[@]}" "${macro_libs[@]}" \
  --lef "$lef_dir/asap7_tech_1x_201209.lef" --lef "$lef_dir/asap7sc7p5t_28_R_1x_220121a.lef" \
  --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
  "${keep_flags[@]}" --in-place \
  --sdc "$sdc" --same-polarity --threads "$threads" \
  --stages "$out/stages" --stat "$out/cells.txt" --removed "$out/removed.txt" -o "$out/$top.v" \
  -f "$flist" >"$out/synth.log" 2>&1 \
  || { tail -n 20 "$out/synth.log"; echo "layout synthesis failed" >&2; exit 1; }
echo "synth_wall_s $(($(date +%s) - start))" >"$out/run.txt"
cat "$out/time.txt" >>"$out/run.txt"

# -----------------------------------------------------------------------------
# References
# -----------------------------------------------------------------------------

# The top's own logic is one reference, with the units and the macros as
# black boxes. Each unit with its parameters is another, with the macros as
# black boxes, so that every macro is compared at its pins.
mkdir -p "$out/ref"
echo "equivalence references, logs in $out/ref"
gatesyn ref --top "$top" "${param_flags[@]}" "${cell_libs[@]}" "${macro_boxes[@]}" \
  "${unit_boxes[@]}" --boxes-by-parameters --findings "$out/ref/$top.found" \
  -o "$out/ref/$top.v" -f "$macro_flist" -f "$flist" >"$out/ref/$top.log" 2>&1 \
  || { tail -n 20 "$out/ref/$top.log"; echo "reference of $top failed" >&2; exit 1; }

# A unit with parameters is named module__hash in the boxes file, whose
# comments give the values; a unit without parameters keeps its name.
variants=()
for unit in $units; do
  if grep -qE "^module $unit\(" "$out/ref/$top.v.boxes"; then
    variants+=("$unit:$unit:")
  fi
done
while read -r name module values; do
  rest=$(echo "$values" | sed -E "s/\.[A-Za-z_0-9]+\([0-9]+'s?h[0-9a-f]+\)//g; s/[ ,]//g")
  [[ -z $rest ]] || { echo "parameters of $name not read: $rest" >&2; exit 1; }
  flags=""
  for pair in $(echo "$values" | grep -oE '\.[A-Za-z_0-9]+\([0-9]+'"'"'s?h[0-9a-f]+\)'); do
    [[ $pair =~ ^\.([A-Za-z_0-9]+)\([0-9]+\'s?h([0-9a-f]+)\)$ ]] \
      || { echo "parameter $pair of $name not read" >&2; exit 1; }
    flags+="${BASH_REMATCH[1]}=$((16#${BASH_REMATCH[2]})),"
  done
  variants+=("$name:$module:$flags")
done < <(sed -nE 's|^// (\w+): (\w+) #\((.*)\)$|\1 \2 \3|p' "$out/ref/$top.v.boxes")

for variant in "${variants[@]}"; do
  IFS=: read -r name module flags <<<"$variant"
  unit_params=()
  for param in ${flags//,/ }; do
    unit_params+=(-G "$param")
  done
  echo "  $name: $module ${flags%,}"
  gatesyn ref --top "$module" "${unit_params[@]}" "${cell_libs[@]}" "${macro_boxes[@]}" \
    --findings "$out/ref/$name.found" -o "$out/ref/$name.v" \
    -f "$macro_flist" -f "$flist" >"$out/ref/$name.log" 2>&1 \
    || { tail -n 20 "$out/ref/$name.log"; echo "reference of $name failed" >&2; exit 1; }
done
cat "$out/run.txt"
