[tasks]
n2_step
n2_step_bmc
n2_cover
n2_life

[options]
n2_step: mode prove
n2_step_bmc: mode bmc
n2_step_bmc: depth 24
n2_cover: mode cover
n2_cover: depth 24
n2_life: mode bmc
n2_life: depth 43
timeout 1800

[engines]
n2_step: abc pdr
n2_step_bmc: abc bmc3
n2_cover: smtbmc yices
n2_life: abc bmc3

[script]
n2_step: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=2 -G PROGRESS=1 -G STEP_BOUND=8 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n2_step_bmc: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=2 -G PROGRESS=1 -G STEP_BOUND=8 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n2_cover: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=2 -G PROGRESS=1 -G STEP_BOUND=8 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
# A hand-off needs three entries
n2_cover: chformal -cover -remove tracker_formal/u_dut.c_hand_off
n2_life: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=2 -G PROGRESS=1 -G LIFE_BOUND=40 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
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
