[tasks]
n4_bmc
n4_cover

[options]
n4_bmc: mode bmc
n4_bmc: depth 14
n4_cover: mode cover
n4_cover: depth 14

[engines]
n4_bmc: abc bmc3
n4_cover: smtbmc yices

[script]
read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=4 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_tracker.sv tracker_formal.sv
prep -top tracker_formal

[files]
../../../rtl/gw_pkg.sv
../../../rtl/bank/gw_bank_pkg.sv
../../../rtl/bank/gw_trk_pkg.sv
../../../rtl/common/gw_fifo.sv
../../../rtl/common/gw_age_arbiter.sv
../../../rtl/bank/gw_trk_admit.sv
../../../rtl/bank/gw_trk_chain.sv
../../../rtl/bank/gw_trk_entry.sv
../../../rtl/bank/gw_trk_snoop.sv
../../../rtl/bank/gw_trk_wait.sv
../../../rtl/bank/gw_tracker.sv
tracker_formal.sv
