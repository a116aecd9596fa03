rtl/gw_pkg.sv
-f rtl/common/macro_models.f
rtl/common/gw_ram_pkg.sv
rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_2p.sv
rtl/common/gw_fifo.sv
rtl/top/gw_wb_buffer.sv
rtl/top/gw_mem_if.sv
dv/formal/mem_if/gw_mem_if_check.sv
dv/unit/mem_if/tb.sv
