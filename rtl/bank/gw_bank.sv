// L2 bank

module gw_bank
  import gw_pkg::*;
  import gw_bank_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS,
    parameter int BANK_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // Initialization sweep finished
    output logic o_init_done,

    // Partition configuration, registered on entry
    input part_t     [NUM_CORES-1:0]                  i_core_part,
    input part_t                                      i_io_part,
    input way_mask_t [NUM_PARTS-1:0]                  i_way_mask,
    input logic      [NUM_PARTS-1:0][QUOTA_WIDTH-1:0] i_slot_quota,
    input logic      [         31:0]                  i_trk_timeout,
    input way_mask_t                                  i_way_lock,
    input part_t                                      i_mnt_part,

    // Memory tokens, one stock per partition
    input  logic  [NUM_PARTS-1:0] i_tok_avail,
    // Tokens of the stock that were not lent from the spare pool
    input  logic  [NUM_PARTS-1:0] i_tok_own,
    output logic                  o_tok_spend,
    output part_t                 o_tok_part,

    // Admission from the core ingress, one candidate per core
    input  logic     [NUM_CORES-1:0] i_adm_core_valid,
    input  adm_msg_t [NUM_CORES-1:0] i_adm_core,
    output logic     [NUM_CORES-1:0] o_adm_core_grant,

    // Admission from the I/O port and the maintenance engine
    input  logic     i_adm_io_valid,
    input  adm_msg_t i_adm_io,
    output logic     o_adm_io_grant,
    input  logic     i_adm_maint_valid,
    input  adm_msg_t i_adm_maint,
    output logic     o_adm_maint_grant,

    // Head of the bank's prefetch queue, taken when granted or dropped
    input  logic    i_adm_pf_valid,
    input  pf_req_t i_adm_pf,
    output logic    o_adm_pf_take,

    // Entry allocated with any grant of this cycle
    output trk_id_t o_adm_entry,

    // PutM data from the ingress, two beats per granted PutM
    input  logic    i_putm_valid,
    input  trk_id_t i_putm_entry,
    input  logic    i_putm_beat,
    input  beat_t   i_putm_data,
    input  logic    i_putm_atomic,

    // A slot of the operand store is free
    output logic    o_at_free,
    output logic    o_putm_ready,

    // Response channel from the cores, routed by transaction id
    input  logic                           i_rspup_valid,
    input  logic       [CORE_ID_WIDTH-1:0] i_rspup_core,
    input  rspup_msg_t                     i_rspup,
    input  logic                           i_rspup_beat,
    output logic                           o_rspup_ready,

    // Snoops towards the egress
    output logic                         o_fwd_valid,
    output logic     [CORE_ID_WIDTH-1:0] o_fwd_core,
    output fwd_msg_t                     o_fwd,
    input  logic                         i_fwd_ready,

    // Data response slots in the egress response buffer
    input  logic       [     NUM_CORES-1:0] i_rsp_slot_avail,
    input  logic       [RSP_SLOT_WIDTH-1:0] i_rsp_slot_id,
    output logic                            o_rsp_slot_alloc,
    output logic       [ CORE_ID_WIDTH-1:0] o_rsp_slot_core,
    output rspdn_hdr_t                      o_rsp_slot_hdr,

    // Data response beats into a reserved slot
    output logic                       o_rsp_wr_valid,
    output logic  [RSP_SLOT_WIDTH-1:0] o_rsp_wr_slot,
    output logic                       o_rsp_wr_beat,
    output beat_t                      o_rsp_wr_data,
    output logic                       o_rsp_wr_err,
    output logic                       o_rsp_next_valid,
    output logic  [RSP_SLOT_WIDTH-1:0] o_rsp_next_slot,

    // Responses without data (GrantM, WbAck)
    output logic                           o_nodata_valid,
    output logic       [CORE_ID_WIDTH-1:0] o_nodata_core,
    output rspdn_hdr_t                     o_nodata_hdr,
    input  logic                           i_nodata_ready,

    // Refill reads towards the memory interface, never refused
    output logic       o_rd_valid,
    output trk_id_t    o_rd_entry,
    output line_addr_t o_rd_addr,
    output part_t      o_rd_part,

    // Refill data from the memory interface
    input  logic    i_fill_valid,
    input  trk_id_t i_fill_entry,
    input  logic    i_fill_beat,
    input  beat_t   i_fill_data,
    input  logic    i_fill_err,
    output logic    o_fill_ready,

    // Writeback buffer slots
    input  logic                     i_wb_slot_avail,
    input  logic [WB_SLOT_WIDTH-1:0] i_wb_slot_id,
    output logic                     o_wb_slot_alloc,

    // Writeback data beats into a reserved slot, never refused
    output logic                      o_wbd_valid,
    output logic  [WB_SLOT_WIDTH-1:0] o_wbd_slot,
    output logic                      o_wbd_beat,
    output beat_t                     o_wbd_data,

    // I/O line operation data and completion
    output logic       o_io_rd_valid,
    output trk_id_t    o_io_rd_entry,
    output logic       o_io_rd_beat,
    output beat_t      o_io_rd_data,
    output logic       o_io_rd_err,
    output logic       o_io_wd_req_valid,
    output trk_id_t    o_io_wd_req_entry,
    output logic       o_io_wd_req_beat,
    input  beat_t      i_io_wd_data,
    input  beat_strb_t i_io_wd_strb,
    output logic       o_io_done_valid,
    output trk_id_t    o_io_done_entry,
    output logic       o_io_done_err,

    // Writeback slot complete: write it to memory, or free it unwritten
    output logic                           o_wb_commit_valid,
    output logic       [WB_SLOT_WIDTH-1:0] o_wb_commit_slot,
    output logic                           o_wb_commit_drop,
    output line_addr_t                     o_wb_commit_addr,
    output part_t                          o_wb_commit_part,
    output logic                           o_wb_commit_paid,

    // Error reports and partition counters
    output logic     o_err_valid,
    output err_evt_t o_err,
    output logic     o_occ_inc,
    output part_t    o_occ_inc_part,
    output logic     o_occ_dec,
    output part_t    o_occ_dec_part,
    output logic     o_miss,
    output part_t    o_miss_part,

    // Partitions with a miss waiting for a memory token
    output logic [NUM_PARTS-1:0] o_tok_wait,
    // A maintenance line operation has ended, and a Load ended without its
    // line in a locked way
    output logic                 o_mnt_done,
    output logic                 o_mnt_short,
    // A Load displaced a line from a locked way
    output logic                 o_lock_replaced,

    // Prefetch training and counting event
    output logic      o_pf_event_valid,
    output pf_event_t o_pf_event
);

  // Configuration registers
  part_t     [NUM_CORES-1:0]                  core_part_r;
  part_t                                      io_part_r;
  way_mask_t [NUM_PARTS-1:0]                  way_mask_r;
  logic      [NUM_PARTS-1:0][QUOTA_WIDTH-1:0] slot_quota_r;
  logic      [         31:0]                  trk_timeout_r;
  way_mask_t                                  way_lock_r;
  part_t                                      mnt_part_r;

  // Register the configuration on entry to keep the port delay off the
  // tracker's timeout and quota logic. A write reaches admission a cycle later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_part_r   <= '0;
      io_part_r     <= '0;
      way_mask_r    <= '1;
      slot_quota_r  <= {NUM_PARTS{QUOTA_WIDTH'(TRK_POOL_SIZE)}};
      trk_timeout_r <= '0;
      way_lock_r    <= '0;
      mnt_part_r    <= '0;
    end else begin
      core_part_r   <= i_core_part;
      io_part_r     <= i_io_part;
      way_mask_r    <= i_way_mask;
      slot_quota_r  <= i_slot_quota;
      trk_timeout_r <= i_trk_timeout;
      way_lock_r    <= i_way_lock;
      mnt_part_r    <= i_mnt_part;
    end
  end

  // Pipeline and tracker interface
  logic                           issue_valid;
  issue_t                         issue;
  logic                           issue_take;
  logic      [  MAX_SET_BITS-1:0] busy_set;
  trk_id_t                        busy_entry;
  way_mask_t                      busy_mask;
  way_mask_t                      withheld_mask;
  logic                           set_reserved;
  logic                           set_closed;
  logic                           release_valid;
  logic      [  MAX_SET_BITS-1:0] release_set;
  logic                           res_valid;
  result_t                        res;
  logic      [   TRK_ENTRIES-1:0] stolen;

  // Reservations for waiting entries
  logic [NUM_CORES-1:0]                rsp_block;
  logic [NUM_CORES-1:0][NUM_CORES-1:0] rsp_ahead;
  logic [NUM_PARTS-1:0]                tok_block;
  logic                                wb_block;

  // Data array interface
  logic                           cmd_valid;
  data_cmd_t                      cmd;
  logic      [CMD_FREE_WIDTH-1:0] cmd_free;
  logic                           lb_snp_valid;
  trk_id_t                        lb_snp_entry;
  logic                           lb_snp_beat;
  beat_t                          lb_snp_data;
  logic                           lb_snp_ready;
  logic                           array_wbd_valid;
  logic      [ WB_SLOT_WIDTH-1:0] array_wbd_slot;
  logic                           array_wbd_beat;
  beat_t                          array_wbd_data;
  logic                           snp_wbd_valid;
  logic      [ WB_SLOT_WIDTH-1:0] snp_wbd_slot;
  logic                           snp_wbd_beat;
  beat_t                          snp_wbd_data;
  logic                           done_valid;
  trk_id_t                        done_entry;
  data_cmd_e                      done_kind;
  logic                           done_err;

  // Operand store
  logic                           at_free;
  logic      [ AT_SLOT_WIDTH-1:0] at_slot;
  logic                           at_alloc;
  logic                           trk_free_valid;
  trk_id_t                        trk_free_entry;
  atomic_t   [      AT_SLOTS-1:0] at_fields;
  logic      [      AT_SLOTS-1:0] at_ready;
  logic                           lb_putm_ready;

  // Error sources
  logic                           pipe_err_valid;
  err_evt_t                       pipe_err;
  logic                           trk_err_valid;
  err_evt_t                       trk_err;
  logic                           trk_report_valid;
  err_evt_t                       trk_report;
  logic                           trk_report_ready;
  logic                           array_err_valid;
  err_evt_t                       array_err;

  gw_tracker #(
      .BANK_ID(BANK_ID)
  ) u_tracker (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (o_init_done),
      .i_core_part      (core_part_r),
      .i_io_part        (io_part_r),
      .i_mnt_part       (mnt_part_r),
      .i_slot_quota     (slot_quota_r),
      .i_trk_timeout    (trk_timeout_r),
      .i_adm_core_valid (i_adm_core_valid),
      .i_adm_core       (i_adm_core),
      .o_adm_core_grant (o_adm_core_grant),
      .i_adm_io_valid   (i_adm_io_valid),
      .i_adm_io         (i_adm_io),
      .o_adm_io_grant   (o_adm_io_grant),
      .i_adm_maint_valid(i_adm_maint_valid),
      .i_adm_maint      (i_adm_maint),
      .o_adm_maint_grant(o_adm_maint_grant),
      .i_adm_pf_valid   (i_adm_pf_valid),
      .i_adm_pf         (i_adm_pf),
      .o_adm_pf_take    (o_adm_pf_take),
      .o_adm_entry      (o_adm_entry),
      .i_at_free        (at_free),
      .i_at_slot        (at_slot),
      .i_at_ready       (at_ready),
      .o_at_alloc       (at_alloc),
      .o_free_valid     (trk_free_valid),
      .o_free_entry     (trk_free_entry),
      .i_putm_take      (i_putm_valid && !i_putm_atomic && o_putm_ready),
      .i_putm_entry     (i_putm_entry),
      .i_putm_beat      (i_putm_beat),
      .i_fill_take      (i_fill_valid && o_fill_ready),
      .i_fill_entry     (i_fill_entry),
      .i_fill_beat      (i_fill_beat),
      .i_fill_err       (i_fill_err),
      .i_rspup_valid    (i_rspup_valid),
      .i_rspup_core     (i_rspup_core),
      .i_rspup          (i_rspup),
      .i_rspup_beat     (i_rspup_beat),
      .o_rspup_ready    (o_rspup_ready),
      .o_lb_snp_valid   (lb_snp_valid),
      .o_lb_snp_entry   (lb_snp_entry),
      .o_lb_snp_beat    (lb_snp_beat),
      .o_lb_snp_data    (lb_snp_data),
      .i_lb_snp_ready   (lb_snp_ready),
      .o_snp_wbd_valid  (snp_wbd_valid),
      .o_snp_wbd_slot   (snp_wbd_slot),
      .o_snp_wbd_beat   (snp_wbd_beat),
      .o_snp_wbd_data   (snp_wbd_data),
      .i_wbd_busy       (array_wbd_valid),
      .o_fwd_valid      (o_fwd_valid),
      .o_fwd_core       (o_fwd_core),
      .o_fwd            (o_fwd),
      .i_fwd_ready      (i_fwd_ready),
      .o_nodata_valid   (o_nodata_valid),
      .o_nodata_core    (o_nodata_core),
      .o_nodata_hdr     (o_nodata_hdr),
      .i_nodata_ready   (i_nodata_ready),
      .o_wb_commit_valid(o_wb_commit_valid),
      .o_wb_commit_slot (o_wb_commit_slot),
      .o_wb_commit_drop (o_wb_commit_drop),
      .o_wb_commit_addr (o_wb_commit_addr),
      .o_wb_commit_part (o_wb_commit_part),
      .o_wb_commit_paid (o_wb_commit_paid),
      .i_done_valid     (done_valid),
      .i_done_entry     (done_entry),
      .i_done_kind      (done_kind),
      .i_done_err       (done_err),
      .i_tok_avail      (i_tok_avail),
      .i_rsp_slot_avail (i_rsp_slot_avail),
      .i_wb_slot_avail  (i_wb_slot_avail),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .i_issue_take     (issue_take),
      .i_busy_set       (busy_set),
      .i_busy_entry     (busy_entry),
      .o_busy_mask      (busy_mask),
      .o_withheld_mask  (withheld_mask),
      .o_set_reserved   (set_reserved),
      .o_set_closed     (set_closed),
      .o_rsp_block      (rsp_block),
      .o_rsp_ahead      (rsp_ahead),
      .o_tok_block      (tok_block),
      .o_wb_block       (wb_block),
      .i_res_valid      (res_valid),
      .i_res            (res),
      .o_stolen         (stolen),
      .o_release_valid  (release_valid),
      .o_release_set    (release_set),
      .o_tok_wait       (o_tok_wait),
      .o_mnt_done       (o_mnt_done),
      .o_mnt_short      (o_mnt_short),
      .o_io_done_valid  (o_io_done_valid),
      .o_io_done_entry  (o_io_done_entry),
      .o_io_done_err    (o_io_done_err),
      .o_err_valid      (trk_err_valid),
      .o_err            (trk_err),
      .o_report_valid   (trk_report_valid),
      .o_report         (trk_report),
      .i_report_ready   (trk_report_ready)
  );

  gw_bank_pipe #(
      .SETS   (SETS),
      .BANK_ID(BANK_ID)
  ) u_pipe (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (o_init_done),
      .i_way_mask      (way_mask_r),
      .i_way_lock      (way_lock_r),
      .i_issue_valid   (issue_valid),
      .i_issue         (issue),
      .o_issue_take    (issue_take),
      .o_busy_set      (busy_set),
      .o_busy_entry    (busy_entry),
      .i_busy_mask     (busy_mask),
      .i_withheld_mask (withheld_mask),
      .i_set_reserved  (set_reserved),
      .i_set_closed    (set_closed),
      .i_rsp_block     (rsp_block),
      .i_rsp_ahead     (rsp_ahead),
      .i_tok_block     (tok_block),
      .i_wb_block      (wb_block),
      .i_release_valid (release_valid),
      .i_release_set   (release_set),
      .o_res_valid     (res_valid),
      .o_res           (res),
      .i_stolen        (stolen),
      .o_cmd_valid     (cmd_valid),
      .o_cmd           (cmd),
      .i_cmd_free      (cmd_free),
      .i_tok_avail     (i_tok_avail),
      .i_tok_own       (i_tok_own),
      .o_tok_spend     (o_tok_spend),
      .o_tok_part      (o_tok_part),
      .i_rsp_slot_avail(i_rsp_slot_avail),
      .i_rsp_slot_id   (i_rsp_slot_id),
      .o_rsp_slot_alloc(o_rsp_slot_alloc),
      .o_rsp_slot_core (o_rsp_slot_core),
      .o_rsp_slot_hdr  (o_rsp_slot_hdr),
      .i_wb_slot_avail (i_wb_slot_avail),
      .i_wb_slot_id    (i_wb_slot_id),
      .o_wb_slot_alloc (o_wb_slot_alloc),
      .o_rd_valid      (o_rd_valid),
      .o_rd_entry      (o_rd_entry),
      .o_rd_addr       (o_rd_addr),
      .o_rd_part       (o_rd_part),
      .o_err_valid     (pipe_err_valid),
      .o_err           (pipe_err),
      .o_occ_inc       (o_occ_inc),
      .o_occ_inc_part  (o_occ_inc_part),
      .o_occ_dec       (o_occ_dec),
      .o_occ_dec_part  (o_occ_dec_part),
      .o_miss          (o_miss),
      .o_miss_part     (o_miss_part),
      .o_lock_replaced (o_lock_replaced),
      .o_pf_event_valid(o_pf_event_valid),
      .o_pf_event      (o_pf_event)
  );

  // Take an atomic's operand beat into its slot rather than the line buffer
  gw_atomic_store u_atomic_store (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_free_any   (at_free),
      .o_alloc_slot (at_slot),
      .i_alloc      (at_alloc),
      .i_alloc_entry(o_adm_entry),
      .i_write      (i_putm_valid && i_putm_atomic),
      .i_write_entry(i_putm_entry),
      .i_write_fields(i_putm_data[AT_FIELD_WIDTH-1:0]),
      .i_free       (trk_free_valid),
      .i_free_entry (trk_free_entry),
      .o_fields     (at_fields),
      .o_ready      (at_ready)
  );

  assign o_putm_ready = i_putm_atomic || lb_putm_ready;
  assign o_at_free    = at_free;

  gw_data_array #(
      .SETS          (SETS),
      .CMD_FREE_WIDTH(CMD_FREE_WIDTH)
  ) u_data_array (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cmd_valid    (cmd_valid),
      .i_cmd          (cmd),
      .o_cmd_free     (cmd_free),
      .i_at_fields    (at_fields),
      .i_at_ready     (at_ready),
      .i_lb_fill_valid(i_fill_valid),
      .i_lb_fill_entry(i_fill_entry),
      .i_lb_fill_beat (i_fill_beat),
      .i_lb_fill_data (i_fill_data),
      .o_lb_fill_ready(o_fill_ready),
      .i_lb_snp_valid (lb_snp_valid),
      .i_lb_snp_entry (lb_snp_entry),
      .i_lb_snp_beat  (lb_snp_beat),
      .i_lb_snp_data  (lb_snp_data),
      .o_lb_snp_ready (lb_snp_ready),
      .i_lb_putm_valid(i_putm_valid && !i_putm_atomic),
      .i_lb_putm_entry(i_putm_entry),
      .i_lb_putm_beat (i_putm_beat),
      .i_lb_putm_data (i_putm_data),
      .o_lb_putm_ready(lb_putm_ready),
      .o_rsp_wr_valid (o_rsp_wr_valid),
      .o_rsp_wr_slot  (o_rsp_wr_slot),
      .o_rsp_wr_beat  (o_rsp_wr_beat),
      .o_rsp_wr_data  (o_rsp_wr_data),
      .o_rsp_wr_err   (o_rsp_wr_err),
      .o_rsp_next_valid(o_rsp_next_valid),
      .o_rsp_next_slot(o_rsp_next_slot),
      .o_wbd_valid    (array_wbd_valid),
      .o_wbd_slot     (array_wbd_slot),
      .o_wbd_beat     (array_wbd_beat),
      .o_wbd_data     (array_wbd_data),
      .o_io_rd_valid  (o_io_rd_valid),
      .o_io_rd_entry  (o_io_rd_entry),
      .o_io_rd_beat   (o_io_rd_beat),
      .o_io_rd_data   (o_io_rd_data),
      .o_io_rd_err    (o_io_rd_err),
      .o_io_wd_req_valid(o_io_wd_req_valid),
      .o_io_wd_req_entry(o_io_wd_req_entry),
      .o_io_wd_req_beat(o_io_wd_req_beat),
      .i_io_wd_data   (i_io_wd_data),
      .i_io_wd_strb   (i_io_wd_strb),
      .o_done_valid   (done_valid),
      .o_done_entry   (done_entry),
      .o_done_kind    (done_kind),
      .o_done_err     (done_err),
      .o_err_valid    (array_err_valid),
      .o_err          (array_err)
  );

  // Share the writeback data port, the data array first
  assign o_wbd_valid = array_wbd_valid || snp_wbd_valid;
  assign o_wbd_slot  = array_wbd_valid ? array_wbd_slot : snp_wbd_slot;
  assign o_wbd_beat  = array_wbd_valid ? array_wbd_beat : snp_wbd_beat;
  assign o_wbd_data  = array_wbd_valid ? array_wbd_data : snp_wbd_data;

  // Merge error reports
  // Only the timeout reports wait for their turn, so that a flood of other
  // errors cannot drop them. The other sources keep their older report.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] err_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  gw_bank_errors #(
      .SOURCES(4)
  ) u_errors (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid({trk_report_valid, trk_err_valid, array_err_valid, pipe_err_valid}),
      .i_err  ({trk_report, trk_err, array_err, pipe_err}),
      .o_ready(err_ready),
      .o_valid(o_err_valid),
      .o_err  (o_err)
  );

  assign trk_report_ready = err_ready[3];

`ifndef SYNTHESIS
  a_wbd_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(array_wbd_valid && snp_wbd_valid));

  a_rspup_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rspup_valid && !o_rspup_ready |=> i_rspup_valid && $stable(
      i_rspup
  ));

  a_no_admission_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !o_init_done |-> o_adm_core_grant == '0 && !o_adm_io_grant && !o_adm_maint_grant);
`endif

endmodule
