-f rtl/gw_l2.f
-f rtl/common/macro_models.f
+incdir+dv/tb
dv/formal/tracker/gw_trk_props.sv
dv/formal/ingress/gw_ingress_core_check.sv
dv/formal/mem_if/gw_mem_if_check.sv
dv/formal/io_port/gw_io_rd_check.sv
dv/formal/io_port/gw_io_wr_check.sv
dv/tb/gw_tb_ifs.sv
dv/tb/gw_tb_life_probe.sv
dv/tb/gw_tb_pkg.sv
dv/tb/gw_tb_data_probe.sv
dv/tb/gw_tb_cover.sv
dv/tb/tb.sv
