rtl/gw_pkg.sv
-f rtl/common/macro_models.f
rtl/common/gw_ram_pkg.sv
rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_2p.sv
dv/unit/ram/ram_1p_check.sv
dv/unit/ram/ram_2p_check.sv
dv/unit/ram/tb.sv
