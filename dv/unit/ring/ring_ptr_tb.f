-f rtl/ring/ring.f
dv/unit/ring/tb_ring_ptr.sv
