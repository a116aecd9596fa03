[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL --top ingress_formal gw_pkg.sv gw_ram_pkg.sv gw_ram_2p.sv gw_fifo.sv gw_ingress_core.sv gw_ingress_core_check.sv ingress_formal.sv gw_fifo_formal_check.sv
prep -top ingress_formal
memory_map
opt -fast

[files]
../../../rtl/gw_pkg.sv
../../../rtl/common/gw_ram_pkg.sv
../../../rtl/common/gw_ram_2p.sv
../../../rtl/common/gw_fifo.sv
../../../rtl/top/gw_ingress_core.sv
gw_ingress_core_check.sv
ingress_formal.sv
../common/gw_fifo_formal_check.sv
