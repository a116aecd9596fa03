// Formal harness of the tracker's line ownership

module tracker_formal
  import gw_pkg::*;
  import gw_bank_pkg::*;
#(
    parameter int ENTRIES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CORES-1:0] i_adm_core_valid,
    input adm_msg_t [NUM_CORES-1:0] i_adm_core,
    input logic i_adm_io_valid,
    input adm_msg_t i_adm_io,
    input logic i_adm_maint_valid,
    input adm_msg_t i_adm_maint,

    input logic i_putm_take,
    input trk_id_t i_putm_entry,
    input logic i_putm_beat,
    input logic i_fill_take,
    input trk_id_t i_fill_entry,
    input logic i_fill_beat,
    input logic i_fill_err,

    input logic i_rspup_valid,
    input logic [CORE_ID_WIDTH-1:0] i_rspup_core,
    input rspup_msg_t i_rspup,
    input logic i_rspup_beat,
    input logic i_lb_snp_ready,
    input logic i_wbd_busy,
    input logic i_fwd_ready,
    input logic i_nodata_ready,

    input logic i_done_valid,
    input trk_id_t i_done_entry,
    input data_cmd_e i_done_kind,
    input logic i_done_err,

    input logic [NUM_PARTS-1:0] i_tok_avail,
    input logic [NUM_CORES-1:0] i_rsp_slot_avail,
    input logic i_wb_slot_avail,
    input logic i_report_ready,

    input logic i_issue_take,
    input logic [MAX_SET_BITS-1:0] i_busy_set,
    input trk_id_t i_busy_entry,
    input logic i_res_valid,
    input result_t i_res
);

  logic started_r;
  logic issue_valid;
  issue_t issue;
  logic [ENTRIES-1:0] flight_r;
  pass_e pass_r[ENTRIES];
  logic [ENTRIES-1:0] stolen_seen_r;
  logic [1:0] dc_count_r[ENTRIES];
  logic [TRK_ENTRIES-1:0] stolen;

  // Outputs the proof does not look at
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_CORES-1:0] core_grant;
  logic io_grant;
  logic maint_grant;
  trk_id_t adm_entry;
  logic rspup_ready;
  logic lb_snp_valid;
  trk_id_t lb_snp_entry;
  logic lb_snp_beat;
  beat_t lb_snp_data;
  logic snp_wbd_valid;
  logic [WB_SLOT_WIDTH-1:0] snp_wbd_slot;
  logic snp_wbd_beat;
  beat_t snp_wbd_data;
  logic fwd_valid;
  logic [CORE_ID_WIDTH-1:0] fwd_core;
  fwd_msg_t fwd;
  logic nodata_valid;
  logic [CORE_ID_WIDTH-1:0] nodata_core;
  rspdn_hdr_t nodata_hdr;
  logic wb_commit_valid;
  logic [WB_SLOT_WIDTH-1:0] wb_commit_slot;
  logic wb_commit_drop;
  line_addr_t wb_commit_addr;
  part_t wb_commit_part;
  logic wb_commit_paid;
  way_mask_t busy_mask;
  logic release_valid;
  logic [MAX_SET_BITS-1:0] release_set;
  logic err_valid;
  err_evt_t err;
  logic report_valid;
  err_evt_t report;
  logic [NUM_PARTS-1:0] tok_wait;
  logic mnt_done;
  logic io_done_valid;
  trk_id_t io_done_entry;
  logic io_done_err;
  // verilator lint_on UNUSEDSIGNAL

  gw_tracker #(
      .ENTRIES (ENTRIES),
      .RESERVED(0)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (started_r),
      .i_core_part      ('0),
      .i_io_part        ('0),
      .i_slot_quota     ({NUM_PARTS{QUOTA_WIDTH'(ENTRIES)}}),
      .i_trk_timeout    ('0),
      .i_adm_core_valid (i_adm_core_valid),
      .i_adm_core       (i_adm_core),
      .o_adm_core_grant (core_grant),
      .i_adm_io_valid   (i_adm_io_valid),
      .i_adm_io         (i_adm_io),
      .o_adm_io_grant   (io_grant),
      .i_adm_maint_valid(i_adm_maint_valid),
      .i_adm_maint      (i_adm_maint),
      .o_adm_maint_grant(maint_grant),
      .o_adm_entry      (adm_entry),
      .i_putm_take      (i_putm_take),
      .i_putm_entry     (i_putm_entry),
      .i_putm_beat      (i_putm_beat),
      .i_fill_take      (i_fill_take),
      .i_fill_entry     (i_fill_entry),
      .i_fill_beat      (i_fill_beat),
      .i_fill_err       (i_fill_err),
      .i_rspup_valid    (i_rspup_valid),
      .i_rspup_core     (i_rspup_core),
      .i_rspup          (i_rspup),
      .i_rspup_beat     (i_rspup_beat),
      .o_rspup_ready    (rspup_ready),
      .o_lb_snp_valid   (lb_snp_valid),
      .o_lb_snp_entry   (lb_snp_entry),
      .o_lb_snp_beat    (lb_snp_beat),
      .o_lb_snp_data    (lb_snp_data),
      .i_lb_snp_ready   (i_lb_snp_ready),
      .o_snp_wbd_valid  (snp_wbd_valid),
      .o_snp_wbd_slot   (snp_wbd_slot),
      .o_snp_wbd_beat   (snp_wbd_beat),
      .o_snp_wbd_data   (snp_wbd_data),
      .i_wbd_busy       (i_wbd_busy),
      .o_fwd_valid      (fwd_valid),
      .o_fwd_core       (fwd_core),
      .o_fwd            (fwd),
      .i_fwd_ready      (i_fwd_ready),
      .o_nodata_valid   (nodata_valid),
      .o_nodata_core    (nodata_core),
      .o_nodata_hdr     (nodata_hdr),
      .i_nodata_ready   (i_nodata_ready),
      .o_wb_commit_valid(wb_commit_valid),
      .o_wb_commit_slot (wb_commit_slot),
      .o_wb_commit_drop (wb_commit_drop),
      .o_wb_commit_addr (wb_commit_addr),
      .o_wb_commit_part (wb_commit_part),
      .o_wb_commit_paid (wb_commit_paid),
      .i_done_valid     (i_done_valid),
      .i_done_entry     (i_done_entry),
      .i_done_kind      (i_done_kind),
      .i_done_err       (i_done_err),
      .i_tok_avail      (i_tok_avail),
      .i_rsp_slot_avail (i_rsp_slot_avail),
      .i_wb_slot_avail  (i_wb_slot_avail),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .i_issue_take     (i_issue_take),
      .i_busy_set       (i_busy_set),
      .i_busy_entry     (i_busy_entry),
      .o_busy_mask      (busy_mask),
      .i_res_valid      (i_res_valid),
      .i_res            (i_res),
      .o_stolen         (stolen),
      .o_release_valid  (release_valid),
      .o_release_set    (release_set),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_report_valid   (report_valid),
      .o_report         (report),
      .i_report_ready   (i_report_ready),
      .o_tok_wait       (tok_wait),
      .o_mnt_done       (mnt_done),
      .o_io_done_valid  (io_done_valid),
      .o_io_done_entry  (io_done_entry),
      .o_io_done_err    (io_done_err)
  );

  // Start in reset
  // The harness alone relies on an initial value, to mark the first cycle.
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep every line in a two-line space
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      assume (i_adm_core[c].addr[LINE_ADDR_WIDTH-1:1] == '0);
    end
    assume (i_adm_io.addr[LINE_ADDR_WIDTH-1:1] == '0);
    assume (i_adm_maint.addr[LINE_ADDR_WIDTH-1:1] == '0);
    assume (i_res.vic_addr[LINE_ADDR_WIDTH-1:1] == '0);
  end

  // Track the passes in the pipeline and the data commands of each entry
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!i_rst_n) begin
        flight_r[e]      <= 1'b0;
        stolen_seen_r[e] <= 1'b0;
        dc_count_r[e]    <= '0;
        pass_r[e]        <= PASS_REQ;
      end else begin
        if (i_issue_take && int'(issue.entry) == e) begin
          flight_r[e]      <= 1'b1;
          pass_r[e]        <= issue.pass;
          stolen_seen_r[e] <= stolen[e];
        end else if (i_res_valid && int'(i_res.entry) == e) begin
          flight_r[e]      <= 1'b0;
          stolen_seen_r[e] <= 1'b0;
        end else if (stolen[e]) begin
          stolen_seen_r[e] <= 1'b1;
        end
        dc_count_r[e] <= dc_count_r[e] +
            2'(i_res_valid && int'(i_res.entry) == e && i_res.kind == RES_COMMIT && i_res.data_cmd) -
            2'(i_done_valid && int'(i_done_entry) == e);
      end
    end
  end

  // Behave as the pipeline: take only what is offered, answer only passes in
  // flight, relink a stolen first pass, finish only counted data commands
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!i_issue_take || issue_valid);
      assume (!i_res_valid || i_res.kind inside {RES_COMMIT, RES_RELINK, RES_WAIT_TOKEN, RES_WAIT_SET,
                                                 RES_WAIT_RSP, RES_WAIT_WB, RES_REPLAY});
      assume (!i_res_valid || i_res.next inside {NX_FREE, NX_ACK, NX_SNOOP, NX_MISS, NX_EVICT, NX_REPLAY});
      assume (!i_res_valid || (int'(i_res.entry) < ENTRIES && flight_r[i_res.entry]));
      assume (!i_res_valid || !(pass_r[i_res.entry] == PASS_REQ && stolen_seen_r[i_res.entry]) ||
              i_res.kind == RES_RELINK);
      assume (!i_done_valid || (int'(i_done_entry) < ENTRIES && dc_count_r[i_done_entry] != '0));
      assume (!i_fill_take || int'(i_fill_entry) < ENTRIES);
      assume (!i_putm_take || int'(i_putm_entry) < ENTRIES);
      assume (!i_rspup_valid || int'(i_rspup.l2_txn.entry) < ENTRIES);
    end
  end

endmodule
