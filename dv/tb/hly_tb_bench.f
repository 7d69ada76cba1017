// ============================================================================
// hly_tb_bench.f : bench sources shared by the RTL and netlist builds
// ============================================================================

dv/bfm/hly_mem_img_pkg.sv
dv/bfm/hly_mem_bfm.sv
dv/bfm/hly_apb_bfm.sv
dv/model/hly_model_pkg.sv
dv/model/hly_model.c
dv/tb/hly_regs_map.c
dv/bfm/hly_axi_host_pkg.sv
dv/bfm/hly_axi_host_bfm.sv
dv/bfm/hly_stash_pkg.sv
dv/bfm/hly_stash_bfm.sv
+incdir+dv/tb
