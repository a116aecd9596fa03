[tasks]
n3_one_step
n4_one_step
n5_one_step
n32_prove
n32_bmc

[options]
n3_one_step: mode prove
n3_one_step: depth 2
n4_one_step: mode prove
n4_one_step: depth 2
n5_one_step: mode prove
n5_one_step: depth 2
n32_prove: mode prove
n32_prove: depth 2
n32_bmc: mode bmc
n32_bmc: depth 10
timeout 3600

[engines]
n3_one_step: smtbmc yices
n4_one_step: smtbmc yices
n5_one_step: smtbmc yices
n32_prove: smtbmc boolector
n32_bmc: abc bmc3

[script]
n3_one_step: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=3 -G LINE_CHECK=1 -G ONE_STEP=1 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n4_one_step: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=4 -G LINE_CHECK=1 -G ONE_STEP=1 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n5_one_step: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=5 -G LINE_CHECK=1 -G ONE_STEP=1 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n32_prove: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=32 -G RESERVED=2 -G LINE_CHECK=1 -G ONE_STEP=1 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n32_bmc: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=32 -G RESERVED=2 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
# A bounded check needs no invariants, so only the owner rule is kept
n32_bmc: chformal -assert -remove tracker_formal/u_dut.u_props.* tracker_formal/a_*
n32_bmc: chformal -cover -remove tracker_formal/u_dut.c_*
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
