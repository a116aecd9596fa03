[tasks]
rd_bmc rd bmc
rd_cover rd cover
wr_bmc wr bmc
wr_cover wr cover

[options]
bmc: mode bmc
cover: mode cover
rd: depth 14
wr: depth 11

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
rd: read_slang -DSYNTHESIS -DFORMAL --top io_rd_formal gw_pkg.sv gw_ram_pkg.sv gw_ram_2p.sv gw_fifo.sv gw_age_arbiter.sv gw_io_rd.sv gw_io_rd_check.sv io_rd_formal.sv gw_fifo_formal_check.sv
rd: prep -top io_rd_formal
wr: read_slang -DSYNTHESIS -DFORMAL --top io_wr_formal gw_pkg.sv gw_ram_pkg.sv gw_ram_2p.sv gw_fifo.sv gw_age_arbiter.sv gw_io_wr.sv gw_io_wr_check.sv io_wr_formal.sv gw_fifo_formal_check.sv
wr: prep -top io_wr_formal
memory_map
opt -fast

[files]
../../../rtl/gw_pkg.sv
../../../rtl/common/gw_ram_pkg.sv
../../../rtl/common/gw_ram_2p.sv
../../../rtl/common/gw_fifo.sv
../../../rtl/common/gw_age_arbiter.sv
../../../rtl/top/gw_io_rd.sv
../../../rtl/top/gw_io_wr.sv
gw_io_rd_check.sv
gw_io_wr_check.sv
io_rd_formal.sv
io_wr_formal.sv
../common/gw_fifo_formal_check.sv
