rtl/gw_pkg.sv
rtl/common/gw_age_arbiter.sv
dv/unit/age_arbiter/tb.sv
