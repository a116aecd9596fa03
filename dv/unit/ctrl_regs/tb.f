rtl/gw_pkg.sv
rtl/top/gw_ctrl_errors.sv
rtl/top/gw_ctrl_counters.sv
rtl/top/gw_ctrl_regs.sv
+incdir+dv/unit/ctrl_regs
dv/unit/ctrl_regs/tb.sv
