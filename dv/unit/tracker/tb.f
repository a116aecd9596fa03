rtl/gw_pkg.sv
-f rtl/common/common.f
-f rtl/bank/bank.f
dv/unit/tracker/tb.sv
