# =============================================================================
# corner_report.tcl : slack by corner, areas and cell counts
# =============================================================================

# The flow sources this file inside a procedure, so the shared name is global
set ::corner_report $::env(REPORTS_DIR)/6_corners.rpt
set report_path $::corner_report
file delete -force $report_path

proc section {title} {
  set channel [open $::corner_report a]
  puts $channel "== $title"
  close $channel
}

# -----------------------------------------------------------------------------
# Timing by corner
# -----------------------------------------------------------------------------

# Every violating endpoint is listed once, so the total negative slack can be
# summed from the list
foreach corner $::env(CORNERS) {
  section "$corner setup worst"
  report_checks -path_delay max -corner $corner -format end -group_path_count 1 -digits 1 \
    >> $report_path
  section "$corner setup violators"
  report_checks -path_delay max -corner $corner -format end -slack_max 0 \
    -group_path_count 1000000 -digits 1 >> $report_path
  section "$corner hold worst"
  report_checks -path_delay min -corner $corner -format end -group_path_count 1 -digits 1 \
    >> $report_path
  section "$corner setup path"
  report_checks -path_delay max -corner $corner -format full -digits 1 >> $report_path
  section "$corner hold path"
  report_checks -path_delay min -corner $corner -format full -digits 1 >> $report_path
}

# -----------------------------------------------------------------------------
# Port paths by corner
# -----------------------------------------------------------------------------

# The far side's clock is the tree's arrival at the port's reference flop, so
# these paths show it at each corner
set port_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set port_ends   [list input [list -from $port_inputs] output [list -to [all_outputs]]]
foreach corner $::env(CORNERS) {
  foreach {direction ends} $port_ends {
    foreach {kind delay} {setup max hold min} {
      section "$corner $direction $kind path"
      report_checks -path_delay $delay -corner $corner {*}$ends -format full -digits 1 \
        >> $report_path
    }
  }
}

# -----------------------------------------------------------------------------
# Floorplan and cells
# -----------------------------------------------------------------------------

set block [ord::get_db_block]
set dbu   [$block getDbUnitsPerMicron]

proc area_um2 {rect dbu} {
  expr {double([$rect dx]) * [$rect dy] / ($dbu * $dbu)}
}

set die_area  [area_um2 [$block getDieArea] $dbu]
set core_area [area_um2 [$block getCoreArea] $dbu]

# Fillers, taps and end caps are counted apart from the logic
set cells      0
set flops      0
set macros     0
set physical   0
set logic_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area   [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    incr macros
    set logic_area [expr {$logic_area + $area}]
  } elseif {[$master isFiller] || [$master isEndCap]
            || [string match *TAP* [$master getName]]} {
    incr physical
  } else {
    incr cells
    if {[$master isSequential]} {
      incr flops
    }
    set logic_area [expr {$logic_area + $area}]
  }
}

section "floorplan"
set channel [open $report_path a]
puts $channel [format "die_area_um2     %.1f" $die_area]
puts $channel [format "core_area_um2    %.1f" $core_area]
puts $channel [format "utilization_pct  %.1f" [expr {100.0 * $logic_area / $core_area}]]
puts $channel "std_cells        $cells"
puts $channel "flops            $flops"
puts $channel "macros           $macros"
puts $channel "physical_cells   $physical"
close $channel
