rtl/maint/hly_maint.sv
