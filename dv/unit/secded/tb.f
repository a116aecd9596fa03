rtl/gw_pkg.sv
rtl/common/gw_secded_enc.sv
rtl/common/gw_secded_dec.sv
dv/unit/secded/secded_check.sv
dv/unit/secded/tb.sv
