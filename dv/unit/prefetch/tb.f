rtl/gw_pkg.sv
-f rtl/common/common.f
rtl/top/gw_prefetch.sv
+incdir+dv/unit/prefetch
dv/unit/prefetch/tb.sv
