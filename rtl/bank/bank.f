rtl/bank/gw_bank_pkg.sv
rtl/bank/gw_data_ecc.sv
rtl/bank/gw_data_merge.sv
rtl/bank/gw_data_atomic.sv
rtl/bank/gw_data_queue.sv
rtl/bank/gw_data_array.sv
rtl/bank/gw_tag_ecc.sv
rtl/bank/gw_repl.sv
rtl/bank/gw_protocol.sv
rtl/bank/gw_atomic_store.sv
rtl/bank/gw_trk_pkg.sv
rtl/bank/gw_trk_entry.sv
rtl/bank/gw_trk_admit.sv
rtl/bank/gw_trk_chain.sv
rtl/bank/gw_trk_snoop.sv
rtl/bank/gw_trk_wait.sv
rtl/bank/gw_trk_issue.sv
rtl/bank/gw_trk_checks.sv
rtl/bank/gw_tracker.sv
rtl/bank/gw_pipe_write.sv
rtl/bank/gw_pipe_commit.sv
rtl/bank/gw_bank_pipe.sv
rtl/bank/gw_bank_errors.sv
rtl/bank/gw_bank.sv
