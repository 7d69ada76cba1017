#!/usr/bin/env bash
# =============================================================================
# layout_eqcheck.sh : eqcheck of the routed netlist against the RTL
# =============================================================================

# tools/layout_eqcheck.sh OUT SYNTH_DIR NETLIST TOP
set -euo pipefail

if [[ $# -ne 4 ]]; then
  echo "usage: tools/layout_eqcheck.sh OUT SYNTH_DIR NETLIST TOP" >&2
  exit 2
fi
out=$1 synth=$2 netlist=$3 top=$4
platform=${SYNTH_PLATFORM:-$FLOW_HOME/platforms/asap7}
lib_dir=$platform/lib/NLDM
wall=${EQ_WALL_S:-3000}
memory=${EQ_MEM_GB:-8}
threads=${EQ_THREADS:-4}

for file in "$synth/ref.v" "$synth/ref.v.boxes" "$netlist"; do
  [[ -f $file ]] || { echo "missing $file" >&2; exit 1; }
done

# Inputs
# eqcheck refuses inputs in its working folder and paths through links, so
# real copies go one folder below it.
rm -rf "$out"
mkdir -p "$out/in"
out=$(cd "$out" && pwd -P)
cp "$synth/ref.v" "$synth/ref.v.boxes" "$out/in/"
cp "$netlist" "$out/in/netlist.v"
if [[ -d $synth/stages ]]; then
  cp -r "$synth/stages" "$out/in/stages"
fi
libs=""
for lib in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+="${libs:+, }'$lib_dir/asap7sc7p5t_$lib'"
done

# Job
# Where the reference's findings name an x (a read past the end of an
# array, an undriven net, a case without default), that x may take any value
# in the netlist, as it may in synthesis.
golden_x=free
if [[ -f $synth/ref.found ]] && grep -qE '^(x|undriven|full_case|parallel_case) ' "$synth/ref.found"; then
  golden_x=dont_care
  echo "reference findings name x, golden_x is dont_care:"
  grep -E '^(x|undriven|full_case|parallel_case) ' "$synth/ref.found" | sed 's/^/  /'
fi
cat >"$out/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/netlist.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
hints: ['in/stages']
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $wall
budget_rss_gb: $memory
threads: $threads
JOB

echo "equivalence of $netlist, log $out/eqcheck.log"
start=$(date +%s)
set +e
(cd "$out" && /usr/bin/time -f 'eq_peak_kb %M' -o time.txt eqcheck --config job.yaml >run.log 2>&1)
rc=$?
set -e
echo "eq_wall_s $(($(date +%s) - start))" >"$out/run.txt"
cat "$out/time.txt" >>"$out/run.txt"
tail -n 15 "$out/run.log"
cat "$out/run.txt"
case $rc in
  0) echo "equivalent" ;;
  1) echo "NOT EQUIVALENT" ;;
  2) echo "NO ANSWER (undecided or out of budget)" ;;
  *) echo "eqcheck could not run (exit $rc)" ;;
esac
exit "$rc"
