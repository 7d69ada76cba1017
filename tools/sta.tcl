# =============================================================================
# sta.tcl : laypnr static timing of the synthesized netlist
# =============================================================================

# Inputs from the environment as for synth.tcl
set out      $::env(SYNTH_OUT)
set lib_dir  $::env(SYNTH_PLATFORM)/lib/NLDM
set lef_dir  $::env(SYNTH_PLATFORM)/lef
set macros   $::env(SYNTH_MACRO_NAMES)

# -----------------------------------------------------------------------------
# Libraries and design, slow corner
# -----------------------------------------------------------------------------

read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
foreach lib {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
             SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $lib_dir/asap7sc7p5t_$lib
}
foreach macro $macros {
  read_lef $lef_dir/$macro.lef
  read_liberty $lib_dir/$macro.lib
}

read_verilog $out/$::env(SYNTH_TOP).v
link_design $::env(SYNTH_TOP)
read_sdc $::env(SYNTH_SDC)
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Nets over the slew, load and fan-out limits get the buffers that layout
# would give them. The clock stays ideal.
repair_design

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------

set channel [open $out/sta_slack.txt w]
puts $channel [format "setup_wns %.1f" [worst_slack -max]]
puts $channel [format "setup_tns %.1f" [total_negative_slack -max]]
puts $channel [format "hold_wns  %.1f" [worst_slack -min]]
close $channel

report_checks -path_delay max -group_path_count 10 -format full -digits 1 > $out/sta_setup.txt
report_checks -path_delay max -group_path_count 100000 -slack_max 0 -format end -digits 1 \
  > $out/sta_ends.txt
report_checks -path_delay min -format full -digits 1 > $out/sta_hold.txt
