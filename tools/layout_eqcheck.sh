#!/usr/bin/env bash
# =============================================================================
# layout_eqcheck.sh : eqcheck of the layout netlist, unit by unit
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
parallel=${EQ_JOBS:-2}

for file in "$synth/ref/$top.v" "$synth/ref/$top.v.boxes" "$netlist"; do
  [[ -f $file ]] || { echo "missing $file" >&2; exit 1; }
done

# -----------------------------------------------------------------------------
# Inputs
# -----------------------------------------------------------------------------

# eqcheck refuses inputs in its working folder and paths through links, so
# real copies go one folder below it.
rm -rf "$out"
mkdir -p "$out/in" "$out/jobs"
out=$(cd "$out" && pwd -P)
cp "$synth"/ref/*.v "$synth"/ref/*.v.boxes "$synth"/ref/*.found "$out/in/"

# Each module of the netlist goes to a file of its own
awk -v dir="$out/in" '
  /^module / {
    name = $2
    sub(/\(.*/, "", name)
    file = dir "/net." name ".v"
  }
  file != "" { print > file }
  /^endmodule/ { close(file); file = "" }
' "$netlist"
[[ -f $out/in/net.$top.v ]] || { echo "no module $top in $netlist" >&2; exit 1; }

# Units of the netlist, by instance: the reference names a unit with
# parameters module__hash, and synthesis gives it a name of its own.
instances() {
  local file=$1 pattern=$2
  awk -v pattern="$pattern" '
    $1 ~ pattern && $2 != "(" && $2 != "#(" {
      name = $2
      sub(/^\\/, "", name)
      print name, $1
    }
  ' "$file" | sort
}
unit_pattern="^($(sed -nE 's/^module (hly_\w+)\(.*/\1/p' "$out/in/$top.v.boxes" | paste -sd'|'))$"
net_pattern="^($(ls "$out/in" | sed -nE 's/^net\.(.*)\.v$/\1/p' | grep -vx "$top" | paste -sd'|'))$"
instances "$out/in/$top.v" "$unit_pattern" >"$out/ref_units.txt"
instances "$out/in/net.$top.v" "$net_pattern" >"$out/net_units.txt"
join "$out/ref_units.txt" "$out/net_units.txt" >"$out/units.txt"
if [[ $(wc -l <"$out/units.txt") -ne $(wc -l <"$out/ref_units.txt") ]]; then
  echo "units of the reference without a module in the netlist:" >&2
  join -v 1 "$out/ref_units.txt" "$out/net_units.txt" >&2
  exit 1
fi

# The top's logic is compared with the units as boxes, so its copy of the
# netlist takes the reference's names for them.
rename=""
while read -r instance ref_module net_module; do
  rename+="s/^(\\s*)$net_module /\\1$ref_module /;"
done <"$out/units.txt"
sed -E "$rename" "$out/in/net.$top.v" >"$out/in/glue.$top.v"

# A unit input bit that no cell of the unit reads can be left on a wire
# without a driver in the routed top. Such bits are tied to 0 in both top
# netlists once the unit's netlist is seen not to read them, and the unit's
# own proof covers the rest.
python3 "$(dirname "$0")/../syn/glue_cuts.py" "$out/in/$top.v" "$out/in/$top.v.boxes" \
  "$out/in/glue.$top.v" "$out/units.txt" "$out/in" "$out/in/cut.$top.v" "$out/in/cutglue.$top.v" \
  >"$out/glue_cuts.txt"

libs=""
for lib in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+="${libs:+, }'$lib_dir/asap7sc7p5t_$lib'"
done

# -----------------------------------------------------------------------------
# Jobs
# -----------------------------------------------------------------------------

# Where a reference's findings name an x (a case without default, an
# undriven net), that x may take any value in the netlist, as it may in
# synthesis.
#
# Every job starts from two cycles of reset. Without it the checker found no
# relation between the registers of a slice whose netlist may power up in a
# state the RTL cannot reach, so the claim is equivalence after reset.
write_job() {
  local name=$1 ref_top=$2 net_top=$3 candidate=$4 reference=${5:-in/$1.v}
  local golden_x=free
  if grep -qE '^(x|undriven|full_case|parallel_case) ' "$out/in/$name.found"; then
    golden_x=dont_care
  fi
  cat >"$out/jobs/$name.yaml" <<JOB
input_paths:
  - ['$reference', 'in/$name.v.boxes']
  - [$candidate, 'in/$name.v.boxes']
verilog_design1_top: '$ref_top'
verilog_design2_top: '$net_top'
liberty_files: [$libs]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['i_clk']
reset: {i_rst_n: 0}
reset_cycles: 2
report_json: 'jobs/$name.json'
log_file: 'jobs/$name.log'
budget_wall_s: $wall
budget_rss_gb: $memory
threads: $threads
JOB
}

write_job "$top" "$top" "$top" "'in/cutglue.$top.v'" "in/cut.$top.v"
while read -r instance ref_module net_module; do
  ref_top=$(sed -nE "s/^\/\/ $ref_module: (\w+) .*/\1/p" "$out/in/$top.v.boxes")
  write_job "$ref_module" "${ref_top:-$ref_module}" "$net_module" "'in/net.$net_module.v'"
done <"$out/units.txt"

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------

run_job() {
  local name=$1 start rc
  start=$(date +%s)
  set +e
  (cd "$out" && /usr/bin/time -f '%M' -o "jobs/$name.kb" \
    eqcheck --config "jobs/$name.yaml" >"jobs/$name.out" 2>&1)
  rc=$?
  set -e
  echo "$name $rc $(($(date +%s) - start)) $(tail -n 1 "$out/jobs/$name.kb")" >"$out/jobs/$name.result"
}

echo "equivalence of $netlist, $(wc -l <"$out/units.txt") units and the top, logs in $out/jobs"
start=$(date +%s)

# The largest units go first, so that the small ones fill the gaps
order=$(
  echo "$(stat -c %s "$out/in/glue.$top.v") $top"
  while read -r instance ref_module net_module; do
    echo "$(stat -c %s "$out/in/net.$net_module.v") $ref_module"
  done <"$out/units.txt"
)
for name in $(echo "$order" | sort -rn | awk '{print $2}'); do
  while [[ $(jobs -rp | wc -l) -ge $parallel ]]; do
    wait -n || true
  done
  run_job "$name" &
done
wait

# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------

verdict() {
  case $1 in
    0) echo "equivalent" ;;
    1) echo "NOT EQUIVALENT" ;;
    2) echo "NO ANSWER" ;;
    *) echo "REFUSED OR FAILED ($1)" ;;
  esac
}

worst=0
{
  printf '%-34s %-26s %7s %7s %7s  %s\n' "reference" "netlist module" "wall_s" "cpu_s" "peak_gb" "verdict"
  for result in "$out"/jobs/*.result; do
    read -r name rc seconds kb <"$result"
    net_module=$(awk -v name="$name" '$2 == name {print $3}' "$out/units.txt")
    cpu=$(grep -oE '"cpu_s":[0-9.]+' "$out/jobs/$name.json" 2>/dev/null | cut -d: -f2)
    printf '%-34s %-26s %7d %7.0f %7.1f  %s\n' "$name" "${net_module:-$top}" "$seconds" \
      "${cpu:-0}" "$(awk -v kb="${kb:-0}" 'BEGIN {print kb / 1048576}')" "$(verdict "$rc")"
    if [[ $rc -ne 0 ]]; then
      grep -h 'Verdict' "$out/jobs/$name.log" 2>/dev/null | tail -n 1 | cut -c1-200 | sed 's/^/    /'
      case $rc in
        1) worst=1 ;;
        2) [[ $worst -eq 1 ]] || worst=2 ;;
        *) [[ $worst -ne 0 ]] || worst=$rc ;;
      esac
    fi
  done
  expected=$(($(wc -l <"$out/units.txt") + 1))
  found=$(ls "$out"/jobs/*.result | wc -l)
  if [[ $found -ne $expected ]]; then
    echo "only $found of $expected jobs left a result"
    [[ $worst -ne 0 ]] || worst=5
  fi
  tail -n 1 "$out/glue_cuts.txt"
  echo "eq_wall_s $(($(date +%s) - start))"
  echo "result: $(verdict "$worst")"
} >"$out/summary.txt"
cat "$out/summary.txt"
exit "$worst"
