[tasks]
n2_prove
n3_prove
n3_cover
n4_prove
n4_load_prove

[options]
n2_prove: mode prove
n2_prove: depth 3
n3_prove: mode prove
n3_prove: depth 3
n3_cover: mode cover
n3_cover: depth 14
n4_prove: mode prove
n4_prove: depth 3
n4_load_prove: mode prove
n4_load_prove: depth 3
n2_prove: timeout 300
n3_prove: timeout 300
n3_cover: timeout 300
n4_prove: timeout 900
n4_load_prove: timeout 3600

[engines]
n2_prove: smtbmc yices
n3_prove: smtbmc yices
n3_cover: smtbmc yices
n4_prove: smtbmc boolector
n4_load_prove: smtbmc boolector

[script]
n2_prove: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=2 -G LINE_BITS=2 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n3_prove: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=3 -G LINE_BITS=2 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n4_prove: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=4 -G LINE_BITS=2 -G DISPLACE=0 -G PREFETCH=0 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n4_load_prove: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=4 -G LINE_BITS=2 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
n3_cover: read_slang -DSYNTHESIS -DFORMAL -G ENTRIES=3 -G LINE_BITS=2 --top tracker_formal gw_pkg.sv gw_bank_pkg.sv gw_trk_pkg.sv gw_fifo.sv gw_age_arbiter.sv gw_trk_admit.sv gw_trk_chain.sv gw_trk_entry.sv gw_trk_snoop.sv gw_trk_wait.sv gw_trk_issue.sv gw_trk_checks.sv gw_tracker.sv gw_trk_props.sv tracker_formal.sv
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
