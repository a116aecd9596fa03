rtl/common/gw_secded_enc.sv
rtl/common/gw_secded_dec.sv
rtl/common/gw_fifo.sv
rtl/common/gw_age_arbiter.sv
rtl/common/gw_ram_pkg.sv
rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_2p.sv
rtl/common/gw_regfile.sv
