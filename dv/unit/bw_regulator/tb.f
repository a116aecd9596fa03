rtl/gw_pkg.sv
rtl/top/gw_bw_regulator.sv
dv/unit/bw_regulator/tb.sv
