// ============================================================================
// host.f : host port
// ============================================================================

rtl/host/hly_host_pkg.sv
rtl/host/hly_host_skid.sv
rtl/host/hly_host_ax.sv
rtl/host/hly_host_rd.sv
rtl/host/hly_host_rob.sv
rtl/host/hly_host_wr.sv
rtl/host/hly_host_mux.sv
rtl/host/hly_host_port.sv
