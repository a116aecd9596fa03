[tasks]
n2_bmc

[options]
n2_bmc: mode bmc
n2_bmc: depth 58
timeout 900

[engines]
n2_bmc: abc bmc3

[script]
n2_bmc: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=2 -G PROGRESS=1 -G LIFE_BOUND=50 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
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
../../../rtl/bank/gw_trk_issue.sv
../../../rtl/bank/gw_trk_checks.sv
../../../rtl/bank/gw_tracker.sv
gw_trk_props.sv
tracker_formal.sv
