rtl/gw_pkg.sv
-f rtl/common/common.f
rtl/bank/gw_bank_pkg.sv
rtl/bank/gw_tracker.sv
dv/unit/tracker/tb.sv
