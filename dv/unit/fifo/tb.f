rtl/gw_pkg.sv
rtl/common/gw_fifo.sv
dv/unit/fifo/fifo_check.sv
dv/unit/fifo/tb.sv
