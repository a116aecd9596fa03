// Bank transaction tracker

module gw_tracker
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int BANK_ID    = 0,
    parameter int FREE_BOUND = 100000,
    parameter int ENTRIES    = TRK_ENTRIES,
    parameter int RESERVED   = TRK_RESERVED_PER_CORE,
    parameter int PF_FREE    = PF_FREE_AFTER
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Configuration
    input part_t [NUM_CORES-1:0]                  i_core_part,
    input part_t                                  i_io_part,
    input part_t                                  i_mnt_part,
    input logic  [NUM_PARTS-1:0][QUOTA_WIDTH-1:0] i_slot_quota,
    input logic  [         31:0]                  i_trk_timeout,

    // Admission
    input  logic     [NUM_CORES-1:0] i_adm_core_valid,
    input  adm_msg_t [NUM_CORES-1:0] i_adm_core,
    output logic     [NUM_CORES-1:0] o_adm_core_grant,
    input  logic                     i_adm_io_valid,
    input  adm_msg_t                 i_adm_io,
    output logic                     o_adm_io_grant,
    input  logic                     i_adm_maint_valid,
    input  adm_msg_t                 i_adm_maint,
    output logic                     o_adm_maint_grant,
    input  logic                     i_adm_pf_valid,
    input  pf_req_t                  i_adm_pf,
    output logic                     o_adm_pf_take,
    output trk_id_t                  o_adm_entry,

    // Operand slots of atomics: the slot offered, its allocation, and the
    // entry that frees
    input  logic                     i_at_free,
    input  logic [AT_SLOT_WIDTH-1:0] i_at_slot,
    input  logic [     AT_SLOTS-1:0] i_at_ready,
    output logic                     o_at_alloc,
    output logic                     o_free_valid,
    output trk_id_t                  o_free_entry,

    // PutM and refill beats taken by the line buffer
    input logic    i_putm_take,
    input trk_id_t i_putm_entry,
    input logic    i_putm_beat,
    input logic    i_fill_take,
    input trk_id_t i_fill_entry,
    input logic    i_fill_beat,
    input logic    i_fill_err,

    // Response channel from the cores
    input  logic                           i_rspup_valid,
    input  logic       [CORE_ID_WIDTH-1:0] i_rspup_core,
    input  rspup_msg_t                     i_rspup,
    input  logic                           i_rspup_beat,
    output logic                           o_rspup_ready,

    // Snoop data into the line buffer
    output logic    o_lb_snp_valid,
    output trk_id_t o_lb_snp_entry,
    output logic    o_lb_snp_beat,
    output beat_t   o_lb_snp_data,
    input  logic    i_lb_snp_ready,

    // Recall data into a writeback slot, behind the data array
    output logic                      o_snp_wbd_valid,
    output logic  [WB_SLOT_WIDTH-1:0] o_snp_wbd_slot,
    output logic                      o_snp_wbd_beat,
    output beat_t                     o_snp_wbd_data,
    input  logic                      i_wbd_busy,

    // Snoops
    output logic                         o_fwd_valid,
    output logic     [CORE_ID_WIDTH-1:0] o_fwd_core,
    output fwd_msg_t                     o_fwd,
    input  logic                         i_fwd_ready,

    // Responses without data
    output logic                           o_nodata_valid,
    output logic       [CORE_ID_WIDTH-1:0] o_nodata_core,
    output rspdn_hdr_t                     o_nodata_hdr,
    input  logic                           i_nodata_ready,

    // Writeback slot commits
    output logic                           o_wb_commit_valid,
    output logic       [WB_SLOT_WIDTH-1:0] o_wb_commit_slot,
    output logic                           o_wb_commit_drop,
    output line_addr_t                     o_wb_commit_addr,
    output part_t                          o_wb_commit_part,
    output logic                           o_wb_commit_paid,

    // Data command completion
    input logic      i_done_valid,
    input trk_id_t   i_done_entry,
    input data_cmd_e i_done_kind,
    input logic      i_done_err,

    // Resources that waiting entries watch
    input logic [NUM_PARTS-1:0] i_tok_avail,
    input logic [NUM_CORES-1:0] i_rsp_slot_avail,
    input logic                 i_wb_slot_avail,

    // Pipeline issue
    output logic   o_issue_valid,
    output issue_t o_issue,
    input  logic   i_issue_take,

    // Busy and withheld ways of a set, for the pipeline
    input  logic      [MAX_SET_BITS-1:0] i_busy_set,
    input  trk_id_t                      i_busy_entry,
    output way_mask_t                    o_busy_mask,
    output way_mask_t                    o_withheld_mask,
    output logic                         o_set_reserved,
    output logic                         o_set_closed,

    // Resources reserved for waiting entries
    output logic [NUM_CORES-1:0]                o_rsp_block,
    output logic [NUM_CORES-1:0][NUM_CORES-1:0] o_rsp_ahead,
    output logic [NUM_PARTS-1:0]                o_tok_block,
    output logic                                o_wb_block,

    // Pass results, and heads whose pass must give up their line
    input  logic                      i_res_valid,
    input  result_t                   i_res,
    output logic    [TRK_ENTRIES-1:0] o_stolen,

    // Way released this cycle
    output logic                    o_release_valid,
    output logic [MAX_SET_BITS-1:0] o_release_set,

    // Protocol errors, and timeout reports held until taken
    output logic     o_err_valid,
    output err_evt_t o_err,
    output logic     o_report_valid,
    output err_evt_t o_report,
    input  logic     i_report_ready,

    // Partitions with a miss waiting for a memory token
    output logic [NUM_PARTS-1:0] o_tok_wait,
    // A maintenance line operation has ended, and a Load ended short
    output logic                 o_mnt_done,
    output logic                 o_mnt_short,

    // An I/O line operation has ended
    output logic    o_io_done_valid,
    output trk_id_t o_io_done_entry,
    output logic    o_io_done_err
);

  // Entry state and events
  entry_t      [      ENTRIES-1:0] state;
  entry_cond_t [      ENTRIES-1:0] cond;
  entry_evt_t  [      ENTRIES-1:0] evt;
  entry_bus_t                      bus;
  logic        [      ENTRIES-1:0] vic_release;
  logic        [      ENTRIES-1:0] entry_valid;

  // Admission
  logic                            adm_go;
  trk_id_t                         adm_entry;
  logic        [      ENTRIES-1:0] adm_onehot;
  logic        [ADM_SRC_WIDTH-1:0] adm_src;
  adm_msg_t                        adm_msg;
  part_t                           adm_part;
  logic                            adm_quota;
  logic                            adm_pf;
  logic                            adm_atomic;
  // Read only by the simulation checks
  // verilator lint_off UNUSEDSIGNAL
  logic                            pf_drop;
  logic                            pf_load_block;
  logic                            req_any;
  // verilator lint_on UNUSEDSIGNAL

  // Line CAM and chains
  trk_id_t                         cam_id;
  logic        [      ENTRIES-1:0] cam_onehot;
  adm_msg_t                        cam_msg;
  logic        [ADM_SRC_WIDTH-1:0] cam_src;
  part_t                           cam_part;
  logic                            cam_chain;
  logic                            cam_head;
  logic                            cam_drop;
  logic        [      ENTRIES-1:0] link_req;
  logic        [      ENTRIES-1:0] link_vic_cam;
  logic        [      ENTRIES-1:0] steal;
  logic        [      ENTRIES-1:0] link_vic_steal;
  trk_id_t                         steal_id;
  logic        [      ENTRIES-1:0] hand_rec;
  trk_id_t                         holder_id;
  logic        [      ENTRIES-1:0] link_vic_hand;
  trk_id_t                         hand_succ;
  logic        [      ENTRIES-1:0] wake_req;
  logic        [      ENTRIES-1:0] wake_vic;

  // Snoops and senders
  logic        [      ENTRIES-1:0] snp_resp;
  logic        [      ENTRIES-1:0] ack;
  logic        [    NUM_CORES-1:0] rsp_core;
  logic                            rsp_data;
  logic                            rsp_keeps;
  logic        [      ENTRIES-1:0] fwd_sent;
  logic        [    NUM_CORES-1:0] fwd_core_sent;
  logic        [      ENTRIES-1:0] nodata_sent;
  logic        [      ENTRIES-1:0] wbc_sent;
  logic                            proto_err;
  logic        [             15:0] proto_err_info;

  // Waits, frees and timeout reports
  logic        [      ENTRIES-1:0] wake_level;
  logic        [      ENTRIES-1:0] hold_rsp;
  logic        [      ENTRIES-1:0] hold_tok;
  logic        [      ENTRIES-1:0] hold_wb;
  logic        [      ENTRIES-1:0] hold_set;
  logic        [      ENTRIES-1:0] set_after;
  logic                            set_spent;
  logic        [      ENTRIES-1:0] free_sel;
  logic        [      ENTRIES-1:0] detach_sel;
  logic                            free_go;
  logic                            free_quota;
  part_t                           free_part;
  logic                            free_io;
  logic                            free_maint;
  logic        [      ENTRIES-1:0] seen;

  // Issue
  logic        [      ENTRIES-1:0] issue_load;

  // Allocation of the previous cycle
  logic        [      ENTRIES-1:0] alloc_r;
  logic                            adm_quota_r;
  logic        [AT_SLOT_WIDTH-1:0] adm_at_slot_r;

  // ---------------------------------------------------------------------
  // Units

  gw_trk_admit #(
      .ENTRIES (ENTRIES),
      .RESERVED(RESERVED),
      .PF_FREE (PF_FREE)
  ) u_admit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_core_part      (i_core_part),
      .i_io_part        (i_io_part),
      .i_mnt_part       (i_mnt_part),
      .i_slot_quota     (i_slot_quota),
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
      .i_pass_start     (o_issue_valid && i_issue_take),
      .i_valid          (entry_valid),
      .i_free           (free_go),
      .i_free_quota     (free_quota),
      .i_free_part      (free_part),
      .i_free_io        (free_io),
      .i_free_maint     (free_maint),
      .i_free_sel       (free_sel),
      .o_go             (adm_go),
      .o_entry          (adm_entry),
      .o_onehot         (adm_onehot),
      .o_src            (adm_src),
      .o_msg            (adm_msg),
      .o_part           (adm_part),
      .o_quota          (adm_quota),
      .o_atomic         (adm_atomic),
      .i_at_free        (i_at_free),
      .o_pf_go          (adm_pf),
      .o_pf_drop        (pf_drop),
      .o_pf_load_block  (pf_load_block),
      .o_req_any        (req_any)
  );

  assign o_adm_entry  = adm_entry;
  assign o_at_alloc   = adm_atomic;
  assign o_free_valid = free_go;
  assign o_free_entry = encode(entry_vec_t'(free_sel));

  // Register the allocation. Its entry and age order take it from these
  // registers and from the CAM stage's copy of the message in the next cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        alloc_r[e] <= adm_go && adm_onehot[e];
      end
    end
    adm_quota_r   <= adm_quota;
    adm_at_slot_r <= i_at_slot;
  end

  gw_trk_chain #(
      .ENTRIES(ENTRIES)
  ) u_chain (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_adm_go        (adm_go),
      .i_adm_entry     (adm_entry),
      .i_adm_onehot    (adm_onehot),
      .i_adm_msg       (adm_msg),
      .i_adm_src       (adm_src),
      .i_adm_part      (adm_part),
      .i_adm_pf        (adm_pf),
      .i_state         (state),
      .i_cond          (cond),
      .i_free_sel      (free_sel | detach_sel),
      .i_res_valid     (i_res_valid),
      .i_res           (i_res),
      .o_cam_id        (cam_id),
      .o_cam_onehot    (cam_onehot),
      .o_cam_msg       (cam_msg),
      .o_cam_src       (cam_src),
      .o_cam_part      (cam_part),
      .o_cam_chain     (cam_chain),
      .o_cam_head      (cam_head),
      .o_cam_drop      (cam_drop),
      .o_link_req      (link_req),
      .o_link_vic_cam  (link_vic_cam),
      .o_steal         (steal),
      .o_link_vic_steal(link_vic_steal),
      .o_steal_id      (steal_id),
      .o_hand_rec      (hand_rec),
      .o_holder_id     (holder_id),
      .o_link_vic_hand (link_vic_hand),
      .o_hand_succ     (hand_succ),
      .o_wake_req      (wake_req),
      .o_wake_vic      (wake_vic),
      .i_busy_set      (i_busy_set),
      .i_busy_entry    (i_busy_entry),
      .i_hold_set      (hold_set),
      .i_set_after     (set_after),
      .i_set_spent     (set_spent),
      .o_busy_mask     (o_busy_mask),
      .o_withheld_mask (o_withheld_mask),
      .o_set_reserved  (o_set_reserved),
      .o_set_closed    (o_set_closed)
  );

  gw_trk_snoop #(
      .BANK_ID(BANK_ID),
      .ENTRIES(ENTRIES)
  ) u_snoop (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_state          (state),
      .i_cond           (cond),
      .i_rspup_valid    (i_rspup_valid),
      .i_rspup_core     (i_rspup_core),
      .i_rspup          (i_rspup),
      .i_rspup_beat     (i_rspup_beat),
      .o_rspup_ready    (o_rspup_ready),
      .o_lb_snp_valid   (o_lb_snp_valid),
      .o_lb_snp_entry   (o_lb_snp_entry),
      .o_lb_snp_beat    (o_lb_snp_beat),
      .o_lb_snp_data    (o_lb_snp_data),
      .i_lb_snp_ready   (i_lb_snp_ready),
      .o_snp_wbd_valid  (o_snp_wbd_valid),
      .o_snp_wbd_slot   (o_snp_wbd_slot),
      .o_snp_wbd_beat   (o_snp_wbd_beat),
      .o_snp_wbd_data   (o_snp_wbd_data),
      .i_wbd_busy       (i_wbd_busy),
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
      .o_snp_resp       (snp_resp),
      .o_ack            (ack),
      .o_rsp_core       (rsp_core),
      .o_rsp_data       (rsp_data),
      .o_rsp_keeps      (rsp_keeps),
      .o_fwd_sent       (fwd_sent),
      .o_fwd_core_sent  (fwd_core_sent),
      .o_nodata_sent    (nodata_sent),
      .o_wbc_sent       (wbc_sent),
      .o_proto_err      (proto_err),
      .o_proto_info     (proto_err_info)
  );

  gw_trk_wait #(
      .BANK_ID(BANK_ID),
      .ENTRIES(ENTRIES)
  ) u_wait (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_state         (state),
      .i_cond          (cond),
      .i_alloc_prev    (alloc_r),
      .i_steal         (steal),
      .i_res_valid     (i_res_valid),
      .i_res_entry     (i_res.entry),
      .i_res_kind      (i_res.kind),
      .i_res_claim     (i_res.claim),
      .i_res_set       (i_res.set),
      .i_tok_avail     (i_tok_avail),
      .i_rsp_slot_avail(i_rsp_slot_avail),
      .i_wb_slot_avail (i_wb_slot_avail),
      .o_hold_rsp      (hold_rsp),
      .o_hold_tok      (hold_tok),
      .o_hold_wb       (hold_wb),
      .o_hold_set      (hold_set),
      .o_set_after     (set_after),
      .o_set_spent     (set_spent),
      .o_rsp_block     (o_rsp_block),
      .o_rsp_ahead     (o_rsp_ahead),
      .o_tok_block     (o_tok_block),
      .o_wb_block      (o_wb_block),
      .i_trk_timeout   (i_trk_timeout),
      .i_err_busy      (!i_report_ready),
      .o_wake_level    (wake_level),
      .o_tok_wait      (o_tok_wait),
      .o_free_sel      (free_sel),
      .o_detach_sel    (detach_sel),
      .o_free          (free_go),
      .o_free_quota    (free_quota),
      .o_free_part     (free_part),
      .o_free_io       (free_io),
      .o_release_valid (o_release_valid),
      .o_release_set   (o_release_set),
      .o_free_maint    (free_maint),
      .o_mnt_done      (o_mnt_done),
      .o_mnt_short     (o_mnt_short),
      .o_io_done_valid (o_io_done_valid),
      .o_io_done_entry (o_io_done_entry),
      .o_io_done_err   (o_io_done_err),
      .o_seen          (seen),
      .o_report_valid  (o_report_valid),
      .o_report        (o_report)
  );

  // ---------------------------------------------------------------------
  // Entries

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    gw_trk_entry #(
        .ENTRIES(ENTRIES)
    ) u_entry (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_evt        (evt[e]),
        .i_bus        (bus),
        .i_vic_release(vic_release),
        .o_state      (state[e]),
        .o_cond       (cond[e])
    );
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      vic_release[e] = cond[e].vic_release;
      entry_valid[e] = state[e].valid;
    end
  end

  // Shared event fields
  always_comb begin
    bus.adm_src       = cam_src;
    bus.adm_quota     = adm_quota_r;
    bus.adm_part      = cam_part;
    bus.adm_msg       = cam_msg;
    bus.adm_at_slot   = adm_at_slot_r;
    bus.at_ready      = i_at_ready;
    bus.cam_id        = cam_id;
    bus.steal_id      = steal_id;
    bus.holder_id     = holder_id;
    bus.hand_succ     = hand_succ;
    bus.res           = i_res;
    bus.res_set_now   = i_res.set_released || (o_release_valid && o_release_set == i_res.set);
    bus.done_kind     = i_done_kind;
    bus.done_err      = i_done_err;
    bus.fill_beat     = i_fill_beat;
    bus.fill_err      = i_fill_err;
    bus.putm_beat     = i_putm_beat;
    bus.rsp_core      = rsp_core;
    bus.rsp_data      = rsp_data;
    bus.rsp_keeps     = rsp_keeps;
    bus.fwd_core      = fwd_core_sent;
    bus.release_valid = o_release_valid;
    bus.release_set   = o_release_set;
  end

  // Events of each entry
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      evt[e].alloc          = alloc_r[e];
      evt[e].cam_chain      = cam_chain && cam_onehot[e];
      evt[e].cam_head       = cam_head && cam_onehot[e];
      evt[e].cam_drop       = cam_drop && cam_onehot[e];
      evt[e].link_req       = link_req[e];
      evt[e].link_vic_cam   = link_vic_cam[e];
      evt[e].link_vic_steal = link_vic_steal[e];
      evt[e].link_vic_hand  = link_vic_hand[e];
      evt[e].hand_rec       = hand_rec[e];
      evt[e].steal          = steal[e];
      evt[e].issue_load     = issue_load[e];
      evt[e].res            = i_res_valid && i_res.entry == trk_id_t'(e);
      evt[e].done           = i_done_valid && i_done_entry == trk_id_t'(e);
      evt[e].fill           = i_fill_take && i_fill_entry == trk_id_t'(e);
      evt[e].putm           = i_putm_take && i_putm_entry == trk_id_t'(e);
      evt[e].snp_resp       = snp_resp[e];
      evt[e].ack            = ack[e];
      evt[e].fwd_sent       = fwd_sent[e];
      evt[e].nodata_sent    = nodata_sent[e];
      evt[e].wbc_sent       = wbc_sent[e];
      evt[e].wake_level     = wake_level[e];
      evt[e].wake_req       = wake_req[e];
      evt[e].wake_vic       = wake_vic[e];
      evt[e].free           = free_sel[e];
      evt[e].detach         = detach_sel[e];
      evt[e].seen           = seen[e];
    end
  end

  always_comb begin
    o_stolen = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      o_stolen[e] = state[e].stolen;
    end
  end

  // ---------------------------------------------------------------------
  // Issue register: follow-ups first, then the new-work queue, then a head
  // the CAM decides in this cycle

  gw_trk_issue #(
      .ENTRIES(ENTRIES)
  ) u_issue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_state      (state),
      .i_cond       (cond),
      .i_hold_rsp   (hold_rsp),
      .i_hold_tok   (hold_tok),
      .i_hold_wb    (hold_wb),
      .i_cam_id     (cam_id),
      .i_cam_onehot (cam_onehot),
      .i_cam_head   (cam_head),
      .i_cam_msg    (cam_msg),
      .i_cam_src    (cam_src),
      .i_cam_part   (cam_part),
      .i_cam_at_slot(adm_at_slot_r),
      .o_issue_valid(o_issue_valid),
      .o_issue      (o_issue),
      .i_issue_take (i_issue_take),
      .o_issue_load (issue_load)
  );

  // ---------------------------------------------------------------------
  // Protocol errors

  always_comb begin
    o_err_valid = proto_err;
    o_err       = '0;
    o_err.kind  = ERR_PROTOCOL;
    o_err.info  = proto_err_info;
  end

  // ---------------------------------------------------------------------
  // Simulation checks

`ifndef SYNTHESIS
  gw_trk_checks #(
      .FREE_BOUND(FREE_BOUND),
      .ENTRIES   (ENTRIES),
      .RESERVED  (RESERVED),
      .PF_FREE   (PF_FREE)
  ) u_checks (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (state),
      .i_cond         (cond),
      .i_adm_go       (adm_go),
      .i_adm_entry    (adm_entry),
      .i_pf_go        (adm_pf),
      .i_pf_drop      (pf_drop),
      .i_pf_load_block(pf_load_block),
      .i_req_any      (req_any),
      .i_cam_drop     (cam_drop),
      .i_cam_chain    (cam_chain),
      .i_cam_head     (cam_head),
      .i_cam_id       (cam_id),
      .i_cam_msg      (cam_msg),
      .i_link_req     (link_req),
      .i_link_vic_cam (link_vic_cam),
      .i_steal        (steal),
      .i_steal_id     (steal_id),
      .i_holder_id    (holder_id),
      .i_link_vic_hand(link_vic_hand),
      .i_free_sel     (free_sel),
      .i_res_valid    (i_res_valid),
      .i_res          (i_res),
      .i_done_valid   (i_done_valid),
      .i_done_entry   (i_done_entry),
      .i_io_done_valid(o_io_done_valid),
      .i_io_done_entry(o_io_done_entry)
  );
`endif

  // ---------------------------------------------------------------------
  // One owner per line

`ifdef FORMAL
  logic one_owner;

  always_comb begin
    one_owner = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      for (int f = e + 1; f < ENTRIES; f++) begin
        if ((cond[e].owns_req && cond[f].owns_req && state[e].addr == state[f].addr) ||
            (state[e].vic_hold && state[f].vic_hold && state[e].vic_addr == state[f].vic_addr) ||
            (cond[e].owns_req && state[f].vic_hold && state[e].addr == state[f].vic_addr) ||
            (cond[f].owns_req && state[e].vic_hold && state[f].addr == state[e].vic_addr)) begin
          one_owner = 1'b0;
        end
      end
    end
  end

  // The pipeline relinks a first pass on a line held as another entry's
  // victim, since that way is claimed, and chooses no victim that an entry owns.
  // It drops a prefetch there instead, which takes nothing.
  logic res_first_commit;
  logic res_vic_reg;

  assign res_first_commit = i_res_valid && i_res.kind == RES_COMMIT &&
      state[i_res.entry].pass == PASS_REQ &&
      !(state[i_res.entry].op == OP_PREFETCH && i_res.next == NX_FREE && !i_res.claim);
  assign res_vic_reg = i_res_valid && i_res.kind == RES_COMMIT && i_res.vic_valid;

  always_comb begin
    if (i_rst_n) begin
      for (int f = 0; f < ENTRIES; f++) begin
        if (res_first_commit && trk_id_t'(f) != i_res.entry) begin
          assume (!(state[f].vic_hold && state[f].vic_addr == state[i_res.entry].addr));
        end
        if (res_vic_reg) begin
          assume (!(cond[f].owns_req && state[f].addr == i_res.vic_addr));
          assume (!(state[f].vic_hold && state[f].vic_addr == i_res.vic_addr));
        end
      end
      // Only a victim that the entry holds is another line. A maintenance
      // eviction or a full-line I/O write miss names the entry's own line.
      if (res_vic_reg && i_res.vic_hold) begin
        assume (state[i_res.entry].addr != i_res.vic_addr);
      end
    end
  end

  a_one_owner_proof :
  assert property (@(posedge i_clk) !i_rst_n || one_owner);

  // Reach a steal, a hand-off and the wake of a victim successor
  c_steal :
  cover property (@(posedge i_clk) i_rst_n && steal != '0);

  c_hand_off :
  cover property (@(posedge i_clk) i_rst_n && link_vic_hand != '0);

  c_victim_wake :
  cover property (@(posedge i_clk) i_rst_n && wake_vic != '0);
`endif

  // Keep the entry count within the width of the entry ids and the helpers
  // of gw_trk_pkg
  if (ENTRIES > TRK_ENTRIES) begin : g_entries_check
    $error("gw_tracker is built for at most %0d entries", TRK_ENTRIES);
  end

endmodule
