// ============================================================================
// host_tb.f : host port testbench
// ============================================================================

-f rtl/common/common.f
-f rtl/common/macros/macros.f
-f rtl/host/host.f
dv/bfm/hly_mem_img_pkg.sv
dv/model/hly_model_pkg.sv
dv/model/hly_model.c
dv/bfm/hly_axi_host_pkg.sv
dv/bfm/hly_axi_host_bfm.sv
+incdir+dv/unit/host
dv/unit/host/tb_host.sv
