# =============================================================================
# synth.tcl : gatesyn synthesis of the cache for ASAP7
# =============================================================================

# Inputs from the environment: SYNTH_OUT, SYNTH_TOP, SYNTH_FLIST,
# SYNTH_MACROS, SYNTH_SDC, SYNTH_PARAMS, SYNTH_PLATFORM, SYNTH_THREADS
foreach key {OUT TOP FLIST MACROS SDC PARAMS PLATFORM THREADS} {
  if {![info exists ::env(SYNTH_$key)]} {
    error "synth.tcl: SYNTH_$key is not set"
  }
  set $key $::env(SYNTH_$key)
}

# -----------------------------------------------------------------------------
# File lists
# -----------------------------------------------------------------------------

proc read_list {path} {
  set files {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim [regsub {(//|#).*$} $line ""]]
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[read_list $nested]
    } elseif {$line ne ""} {
      lappend files $line
    }
  }
  close $channel
  return $files
}

set sources [read_list $FLIST]
set macros  [lmap model [read_list $MACROS] {file rootname [file tail $model]}]

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

# Slow corner, RVT. The macros come last because their time unit is ns.
set lib_dir $PLATFORM/lib/NLDM
set lef_dir $PLATFORM/lef

set_thread_count $THREADS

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

set read_words [list -top $TOP]
foreach param [split $PARAMS ","] {
  if {$param ne ""} {
    lappend read_words -parameter $param
  }
}
read_rtl {*}$read_words $sources

# Units stay modules, so the reports give area and flops by unit
set units {}
foreach source $sources {
  set channel [open $source r]
  set text [read $channel]
  close $channel
  if {[regexp -line "^\\s*module\\s+$TOP\\y" $text]} {
    foreach {match unit} [regexp -all -inline -line {^\s*(hly_\w+)\s+(?:#\s*\(|u_\w+\s*\()} $text] {
      if {$unit ni $units} {
        lappend units $unit
      }
    }
  }
}
if {$units eq ""} {
  error "synth.tcl: no unit of $TOP found"
}
puts "units: $units"
set_keep_hierarchy $units

read_sdc $SDC

synthesize -goal balanced

# -----------------------------------------------------------------------------
# Results
# -----------------------------------------------------------------------------

report_results    > $OUT/results.txt
report_estimate   > $OUT/estimate.txt
report_cell_usage > $OUT/cells.txt
write_netlist $OUT/$TOP.v
