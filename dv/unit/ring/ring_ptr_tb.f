rtl/ring/hly_ring_ptr.sv
dv/unit/ring/tb_ring_ptr.sv
