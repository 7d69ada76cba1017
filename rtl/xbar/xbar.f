rtl/xbar/hly_xbar.sv
