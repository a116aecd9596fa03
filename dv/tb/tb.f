-f rtl/gw_l2.f
-f rtl/common/macro_models.f
+incdir+dv/tb
dv/tb/gw_tb_ifs.sv
dv/tb/gw_tb_life_probe.sv
dv/tb/gw_tb_pkg.sv
dv/tb/gw_tb_data_probe.sv
dv/tb/gw_tb_cover.sv
dv/tb/tb.sv
