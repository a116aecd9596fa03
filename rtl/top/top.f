rtl/top/gw_ingress_core.sv
rtl/top/gw_core_ingress.sv
rtl/top/gw_core_egress.sv
rtl/top/gw_wb_buffer.sv
rtl/top/gw_mem_if.sv
rtl/top/gw_ctrl_errors.sv
rtl/top/gw_ctrl_counters.sv
rtl/top/gw_ctrl_regs.sv
rtl/top/gw_bw_regulator.sv
rtl/top/gw_maint.sv
rtl/top/gw_prefetch.sv
rtl/top/gw_l2.sv
rtl/top/gw_io_rd.sv
rtl/top/gw_io_wr.sv
rtl/top/gw_io_port.sv
