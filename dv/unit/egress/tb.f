rtl/gw_pkg.sv
-f rtl/common/common.f
rtl/top/gw_core_egress.sv
dv/unit/egress/tb.sv
