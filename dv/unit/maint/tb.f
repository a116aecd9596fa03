rtl/gw_pkg.sv
rtl/top/gw_maint.sv
dv/unit/maint/tb.sv
