rtl/gw_pkg.sv
rtl/top/gw_prefetch.sv
dv/unit/prefetch_smoke/tb.sv
