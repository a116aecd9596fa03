rtl/gw_pkg.sv
-f rtl/common/common.f
-f rtl/bank/bank.f
-f rtl/top/top.f
