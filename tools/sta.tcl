# =============================================================================
# sta.tcl : laypnr static timing of the synthesized netlist
# =============================================================================

# laypnr -exit tools/sta.tcl, with these in the environment:
#   STA_OUT      result folder, holding the netlist TOP.v
#   STA_TOP      top module
#   STA_SDC      constraints
#   STA_MACROS   macro names, separated by blanks
#   STA_PLATFORM ASAP7 platform folder of the flow

foreach key {STA_OUT STA_TOP STA_SDC STA_MACROS STA_PLATFORM} {
  if {![info exists ::env($key)]} {
    error "sta.tcl: $key is not set"
  }
}
set out $::env(STA_OUT)
set lib_dir "$::env(STA_PLATFORM)/lib/NLDM"
set lef_dir "$::env(STA_PLATFORM)/lef"
set macros $::env(STA_MACROS)

# -----------------------------------------------------------------------------
# Libraries and design, slow corner
# -----------------------------------------------------------------------------

read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro $macros {
  read_lef $lef_dir/$macro.lef
}
foreach lib {
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
} {
  read_liberty $lib_dir/$lib
}
foreach macro $macros {
  read_liberty $lib_dir/$macro.lib
}

read_verilog $out/$::env(STA_TOP).v
link_design $::env(STA_TOP)
read_sdc $::env(STA_SDC)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Nets past the slew, load and fan-out limits get the buffers that layout
# would give them; the clock stays ideal and wires come from the load model
repair_design

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

# The slack commands answer in seconds
proc in_ps {seconds} {
  return [format %.1f [expr {$seconds * 1e12}]]
}

sta::redirect_file_begin $out/sta_slack.txt
puts "setup_wns [in_ps [sta::worst_slack_cmd max]]"
puts "hold_wns [in_ps [sta::worst_slack_cmd min]]"
puts "setup_tns [in_ps [sta::total_negative_slack_cmd max]]"
sta::redirect_file_end

sta::redirect_file_begin $out/sta_setup.txt
report_checks -path_delay max -group_path_count 10 -format full -digits 1
sta::redirect_file_end

sta::redirect_file_begin $out/sta_ends.txt
report_checks -path_delay max -group_path_count 100000 -format end -slack_max 0 -digits 1
sta::redirect_file_end

sta::redirect_file_begin $out/sta_hold.txt
report_checks -path_delay min -group_path_count 3 -format full -digits 1
sta::redirect_file_end
