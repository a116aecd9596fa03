+define+GW_TB_SETS=512
-f dv/tb/tb.f
