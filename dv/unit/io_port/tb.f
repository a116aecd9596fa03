rtl/gw_pkg.sv
-f rtl/common/common.f
-f rtl/common/macro_models.f
rtl/top/gw_io_rd.sv
rtl/top/gw_io_wr.sv
rtl/top/gw_io_port.sv
+incdir+dv/tb
+incdir+dv/unit/io_port
dv/formal/io_port/gw_io_rd_check.sv
dv/formal/io_port/gw_io_wr_check.sv
dv/unit/io_port/bank_if.sv
dv/unit/io_port/stash_if.sv
dv/unit/io_port/tb_pkg.sv
dv/unit/io_port/tb.sv
