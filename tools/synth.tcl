# =============================================================================
# synth.tcl : gatesyn synthesis of the cache for ASAP7
# =============================================================================

# gatesyn tools/synth.tcl KEY=VALUE ..
#   OUT      result folder
#   TOP      top module
#   FLIST    file list of the design (-f nests)
#   MACROS   file list of the macro models; their modules become Liberty cells
#   SDC      constraints
#   PARAMS   top parameters, NAME=VALUE separated by commas
#   PLATFORM ASAP7 platform folder of the flow
#   THREADS  thread count

foreach word $argv {
  if {![regexp {^([A-Z]+)=(.*)$} $word -> key value]} {
    error "synth.tcl: expected KEY=VALUE, got '$word'"
  }
  set arg($key) $value
}
foreach key {OUT TOP FLIST MACROS SDC PLATFORM} {
  if {![info exists arg($key)]} {
    error "synth.tcl: $key is not given"
  }
}
if {![info exists arg(PARAMS)]} {
  set arg(PARAMS) ""
}
if {![info exists arg(THREADS)]} {
  set arg(THREADS) 2
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

proc read_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {(//|#).*$} $line ""]]
    if {$line eq ""} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_list $nested]
    } else {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set sources [read_list $arg(FLIST)]
set macros {}
foreach model [read_list $arg(MACROS)] {
  lappend macros [file rootname [file tail $model]]
}

# -----------------------------------------------------------------------------
# Libraries: slow corner, RVT; macros last because their unit is ns
# -----------------------------------------------------------------------------

set lib_dir "$arg(PLATFORM)/lib/NLDM"
set lef_dir "$arg(PLATFORM)/lef"

set_thread_count $arg(THREADS)

read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} [list \
    $lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
    $lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
    $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
    $lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz]
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_lef -tech $lef_dir/asap7_tech_1x_201209.lef
read_lef -library $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef -library $lef_dir/$macro.lef
}

# -----------------------------------------------------------------------------
# Design
# -----------------------------------------------------------------------------

set read_words [list -top $arg(TOP)]
foreach param [split $arg(PARAMS) ","] {
  if {$param ne ""} {
    lappend read_words -parameter $param
  }
}
read_rtl {*}$read_words $sources

# The modules that the top instantiates stay modules, so area and flops can
# be reported by unit
set top_file ""
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  if {[regexp -line "^\\s*module\\s+$arg(TOP)\\y" $text]} {
    set top_file $source
    break
  }
}
if {$top_file eq ""} {
  error "synth.tcl: no source defines module $arg(TOP)"
}
set units {}
foreach {match unit} [regexp -all -inline -line {^\s*(\w+)\s+(?:#\s*\(|u_\w+\s*\()} $text] {
  if {$unit ni $units && $unit ni $macros} {
    lappend units $unit
  }
}
puts "units: $units"
set_keep_hierarchy $units

read_sdc $arg(SDC)

synthesize -goal balanced

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

file mkdir $arg(OUT)
report_results                                  > $arg(OUT)/results.txt
report_worst_slack -max                         > $arg(OUT)/setup_slack.txt
report_checks -group_path_count 10 -format full > $arg(OUT)/paths.txt
report_estimate                                 > $arg(OUT)/estimate.txt
report_cell_usage                               > $arg(OUT)/cells.txt
report_memories                                 > $arg(OUT)/memories.txt
write_netlist $arg(OUT)/$arg(TOP).v
