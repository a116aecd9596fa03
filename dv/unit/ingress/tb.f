rtl/gw_pkg.sv
-f rtl/common/common.f
rtl/top/gw_ingress_core.sv
rtl/top/gw_core_ingress.sv
dv/formal/ingress/gw_ingress_core_check.sv
dv/unit/ingress/tb.sv
