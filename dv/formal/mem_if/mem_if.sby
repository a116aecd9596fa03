[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 10
cover: mode cover
cover: depth 12

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top mem_if_formal gw_pkg.sv gw_ram_pkg.sv fakeregfile_128x64.sv fakeregfile_64x64.sv fakeregfile_32x46.sv gw_ram_2p.sv gw_fifo.sv gw_wb_buffer.sv gw_mem_if.sv gw_mem_if_check.sv mem_if_formal.sv gw_fifo_formal_check.sv
prep -top mem_if_formal
memory_map
opt -fast

[files]
../../../rtl/gw_pkg.sv
../../../rtl/common/gw_ram_pkg.sv
../../../rtl/common/macro_models/fakeregfile_128x64.sv
../../../rtl/common/macro_models/fakeregfile_64x64.sv
../../../rtl/common/macro_models/fakeregfile_32x46.sv
../../../rtl/common/gw_ram_2p.sv
../../../rtl/common/gw_fifo.sv
../../../rtl/top/gw_wb_buffer.sv
../../../rtl/top/gw_mem_if.sv
gw_mem_if_check.sv
mem_if_formal.sv
../common/gw_fifo_formal_check.sv
