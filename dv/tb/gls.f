+incdir+dv/tb
+define+GW_TB_SETS=512
dv/tb/gw_tb_ifs.sv
dv/tb/gw_tb_life_probe.sv
dv/tb/gw_tb_pkg.sv
dv/tb/tb.sv
