rtl/gw_pkg.sv
-f rtl/common/macro_models.f
rtl/common/gw_ram_pkg.sv
rtl/common/gw_ram_1p.sv
rtl/common/gw_ram_2p.sv
rtl/common/gw_fifo.sv
rtl/common/gw_secded_enc.sv
rtl/common/gw_secded_dec.sv
rtl/bank/gw_data_ecc.sv
rtl/bank/gw_data_merge.sv
rtl/bank/gw_data_atomic.sv
rtl/bank/gw_data_queue.sv
rtl/bank/gw_data_array.sv
dv/unit/data_array/tb.sv
