+define+HLY_TB_SETS=512
-f dv/tb/hly_tb.f
