rtl/gw_pkg.sv
-f rtl/common/common.f
-f rtl/bank/bank.f
dv/formal/tracker/gw_trk_props.sv
dv/unit/tracker/tb.sv
