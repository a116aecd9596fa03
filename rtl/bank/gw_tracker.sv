// Bank transaction tracker

module gw_tracker
  import gw_pkg::*;
  import gw_bank_pkg::*;
#(
    parameter int BANK_ID = 0,
    parameter int FREE_BOUND = 100000
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Configuration
    input part_t [NUM_CORES-1:0]                  i_core_part,
    input part_t                                  i_io_part,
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
    output trk_id_t                  o_adm_entry,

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

    // Busy ways of a set, for the pipeline
    input  logic      [MAX_SET_BITS-1:0] i_busy_set,
    input  trk_id_t                      i_busy_entry,
    output way_mask_t                    o_busy_mask,

    // Pass results, and heads whose pass must give up their line
    input  logic                      i_res_valid,
    input  result_t                   i_res,
    output logic    [TRK_ENTRIES-1:0] o_stolen,

    // Way released this cycle
    output logic                    o_release_valid,
    output logic [MAX_SET_BITS-1:0] o_release_set,

    // Partitions with a miss waiting for a memory token
    output logic [NUM_PARTS-1:0] o_tok_wait,
    // A maintenance line operation has ended
    output logic                 o_mnt_done,

    // Errors
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int N = TRK_ENTRIES;

  typedef enum logic [2:0] {
    PH_CHAIN = 3'd0,
    PH_READY = 3'd1,
    PH_WAIT = 3'd2,
    PH_SNOOP = 3'd3,
    PH_MISS = 3'd4,
    PH_ACK = 3'd5,
    PH_DONE = 3'd6,
    PH_RELINK = 3'd7
  } phase_e;

  typedef enum logic [1:0] {
    W_TOKEN = 2'd0,
    W_SET = 2'd1,
    W_RSP = 2'd2,
    W_WB = 2'd3
  } wait_e;

  // Lowest set bit of an entry vector
  function automatic trk_id_t lowest(logic [N-1:0] vec);
    trk_id_t idx;
    idx = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = TRK_ID_WIDTH'(i);
      end
    end
    return idx;
  endfunction

  // Rotating priority from a start index
  function automatic trk_id_t rotate_pick(logic [N-1:0] vec, trk_id_t start);
    logic [N-1:0] upper;
    for (int i = 0; i < N; i++) begin
      upper[i] = vec[i] && (i >= int'(start));
    end
    return (upper != '0) ? lowest(upper) : lowest(vec);
  endfunction

  function automatic logic [CORE_ID_WIDTH-1:0] lowest_core(logic [NUM_CORES-1:0] vec);
    logic [CORE_ID_WIDTH-1:0] idx;
    idx = '0;
    for (int i = NUM_CORES - 1; i >= 0; i--) begin
      if (vec[i]) begin
        idx = CORE_ID_WIDTH'(i);
      end
    end
    return idx;
  endfunction

  // Entry fields
  logic       [            N-1:0]                    valid_r;
  logic       [            N-1:0]                    valid_nxt;
  phase_e                                            phase_r          [N];
  phase_e                                            phase_nxt        [N];
  logic       [            N-1:0][ADM_SRC_WIDTH-1:0] src_r;
  logic       [            N-1:0]                    quota_r;
  part_t      [            N-1:0]                    part_r;
  bank_op_e                                          op_r             [N];
  line_addr_t [            N-1:0]                    addr_r;
  core_txn_t  [            N-1:0]                    txn_r;
  logic       [            N-1:0]                    by_way_r;
  logic       [            N-1:0][ WAY_ID_WIDTH-1:0] mway_r;
  logic       [            N-1:0][             31:0] stamp_r;
  logic       [            N-1:0]                    timeout_seen_r;
  logic       [            N-1:0]                    timeout_seen_nxt;

  // Chains
  logic       [            N-1:0]                    in_chain_r;
  logic       [            N-1:0]                    in_chain_nxt;
  logic       [            N-1:0]                    req_succ_v_r;
  logic       [            N-1:0]                    req_succ_v_nxt;
  trk_id_t    [            N-1:0]                    req_succ_r;
  trk_id_t    [            N-1:0]                    req_succ_nxt;
  logic       [            N-1:0]                    vic_hold_r;
  logic       [            N-1:0]                    vic_hold_nxt;
  logic       [            N-1:0]                    vic_succ_v_r;
  logic       [            N-1:0]                    vic_succ_v_nxt;
  trk_id_t    [            N-1:0]                    vic_succ_r;
  trk_id_t    [            N-1:0]                    vic_succ_nxt;

  // Eviction
  logic       [            N-1:0]                    evicting_r;
  logic       [            N-1:0]                    evicting_nxt;
  line_addr_t [            N-1:0]                    vic_addr_r;
  line_addr_t [            N-1:0]                    vic_addr_nxt;
  part_t      [            N-1:0]                    vic_part_r;
  part_t      [            N-1:0]                    vic_part_nxt;
  logic       [            N-1:0]                    vic_wb_r;
  logic       [            N-1:0]                    vic_wb_nxt;
  logic       [            N-1:0][WB_SLOT_WIDTH-1:0] wb_slot_r;
  logic       [            N-1:0][WB_SLOT_WIDTH-1:0] wb_slot_nxt;
  logic       [            N-1:0]                    vic_read_r;
  logic       [            N-1:0]                    vic_read_nxt;
  logic       [            N-1:0]                    vic_data_r;
  logic       [            N-1:0]                    vic_data_nxt;
  logic       [            N-1:0]                    wbc_pend_r;
  logic       [            N-1:0]                    wbc_pend_nxt;

  // Way claim
  logic       [            N-1:0]                    claim_r;
  logic       [            N-1:0]                    claim_nxt;
  logic       [            N-1:0][ MAX_SET_BITS-1:0] set_r;
  logic       [            N-1:0][ MAX_SET_BITS-1:0] set_nxt;
  logic       [            N-1:0][ WAY_ID_WIDTH-1:0] way_r;
  logic       [            N-1:0][ WAY_ID_WIDTH-1:0] way_nxt;

  // Follow-ups and waits
  logic       [            N-1:0]                    fu_pend_r;
  logic       [            N-1:0]                    fu_pend_nxt;
  pass_e                                             pass_r           [N];
  pass_e                                             pass_nxt         [N];
  wait_e                                             wait_r           [N];
  wait_e                                             wait_nxt         [N];

  // Snoops
  logic       [            N-1:0][    NUM_CORES-1:0] snp_pend_r;
  logic       [            N-1:0][    NUM_CORES-1:0] snp_pend_nxt;
  logic       [            N-1:0][    NUM_CORES-1:0] snp_wait_r;
  logic       [            N-1:0][    NUM_CORES-1:0] snp_wait_nxt;
  fwd_op_e                                           snp_op_r         [N];
  fwd_op_e                                           snp_op_nxt       [N];
  logic       [            N-1:0]                    snp_recall_r;
  logic       [            N-1:0]                    snp_recall_nxt;
  logic       [            N-1:0]                    snp_data_r;
  logic       [            N-1:0]                    snp_data_nxt;
  logic       [            N-1:0]                    owner_kept_r;
  logic       [            N-1:0]                    owner_kept_nxt;

  // Refill, PutM data, data commands, grant
  logic       [            N-1:0]                    refill_r;
  logic       [            N-1:0]                    refill_nxt;
  logic       [            N-1:0][              1:0] fill_beats_r;
  logic       [            N-1:0][              1:0] fill_beats_nxt;
  logic       [            N-1:0]                    fill_err_r;
  logic       [            N-1:0]                    fill_err_nxt;
  logic       [            N-1:0][              1:0] putm_beats_r;
  logic       [            N-1:0][              1:0] putm_beats_nxt;
  logic       [            N-1:0][              1:0] dc_pend_r;
  logic       [            N-1:0][              1:0] dc_pend_nxt;
  logic       [            N-1:0]                    data_err_r;
  logic       [            N-1:0]                    data_err_nxt;
  logic       [            N-1:0]                    err_grant_r;
  logic       [            N-1:0]                    err_grant_nxt;
  logic       [            N-1:0]                    stolen_r;
  logic       [            N-1:0]                    stolen_nxt;
  logic       [            N-1:0]                    nodata_pend_r;
  logic       [            N-1:0]                    nodata_pend_nxt;
  rspdn_op_e                                         nodata_op_r      [N];
  rspdn_op_e                                         nodata_op_nxt    [N];

  // Shared pool use per partition and by the I/O port
  logic       [    NUM_PARTS-1:0][  QUOTA_WIDTH-1:0] pool_count_r;
  logic       [    NUM_PARTS-1:0][  QUOTA_WIDTH-1:0] pool_count_nxt;
  logic       [  QUOTA_WIDTH-1:0]                    io_count_r;
  logic       [  QUOTA_WIDTH-1:0]                    io_count_nxt;

  logic       [             31:0]                    now_r;

  // ---------------------------------------------------------------------
  // Admission

  logic       [  ADM_SOURCES-1:0]                    adm_valid;
  adm_msg_t   [  ADM_SOURCES-1:0]                    adm_msg;
  part_t      [  ADM_SOURCES-1:0]                    adm_part;
  logic       [  ADM_SOURCES-1:0]                    adm_ok;
  logic       [  ADM_SOURCES-1:0]                    adm_grant;
  logic                                              adm_go;
  logic       [ADM_SRC_WIDTH-1:0]                    adm_src;
  trk_id_t                                           adm_entry;
  adm_msg_t                                          adm_sel_msg;
  part_t                                             adm_sel_part;
  logic                                              adm_quota;
  logic       [TRK_POOL_SIZE-1:0]                    pool_free;
  logic                                              pool_any;
  trk_id_t                                           pool_pick;

  logic                                              cam_adm_r;
  trk_id_t                                           cam_adm_entry_r;
  line_addr_t                                        cam_line_r;
  logic       [            N-1:0]                    cam_onehot_r;

  // Gather the sources
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      adm_valid[c] = i_adm_core_valid[c];
      adm_msg[c]   = i_adm_core[c];
      adm_part[c]  = i_core_part[c];
    end
    adm_valid[ADM_SRC_IO]    = i_adm_io_valid;
    adm_msg[ADM_SRC_IO]      = i_adm_io;
    adm_part[ADM_SRC_IO]     = i_io_part;
    adm_valid[ADM_SRC_MAINT] = i_adm_maint_valid;
    adm_msg[ADM_SRC_MAINT]   = i_adm_maint;
    adm_part[ADM_SRC_MAINT]  = '0;
  end

  // Find free entries
  always_comb begin
    for (int i = 0; i < TRK_POOL_SIZE; i++) begin
      pool_free[i] = !valid_r[TRK_POOL_BASE+i];
    end
    pool_any  = pool_free != '0;
    pool_pick = '0;
    for (int i = TRK_POOL_SIZE - 1; i >= 0; i--) begin
      if (pool_free[i]) begin
        pool_pick = TRK_ID_WIDTH'(TRK_POOL_BASE + i);
      end
    end
  end

  // Check that each source has an entry it may take
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      adm_ok[c] = !valid_r[2*c] || !valid_r[2*c+1] ||
          (pool_any && pool_count_r[adm_part[c]] < i_slot_quota[adm_part[c]]);
    end
    adm_ok[ADM_SRC_IO] = pool_any &&
        (pool_count_r[i_io_part] < i_slot_quota[i_io_part] || io_count_r == '0);
    adm_ok[ADM_SRC_MAINT] = pool_any;
  end

  gw_age_arbiter #(
      .N(ADM_SOURCES)
  ) u_adm_arbiter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (adm_valid & adm_ok & {ADM_SOURCES{i_init_done}}),
      .i_update(1'b1),
      .o_grant (adm_grant)
  );

  assign adm_go = adm_grant != '0;

  // Choose the entry for the granted source
  always_comb begin
    adm_src      = '0;
    adm_sel_msg  = '0;
    adm_sel_part = '0;
    for (int s = ADM_SOURCES - 1; s >= 0; s--) begin
      if (adm_grant[s]) begin
        adm_src      = ADM_SRC_WIDTH'(s);
        adm_sel_msg  = adm_msg[s];
        adm_sel_part = adm_part[s];
      end
    end
    adm_entry = pool_pick;
    adm_quota = 1'b1;
    if (int'(adm_src) < NUM_CORES) begin
      if (!valid_r[2*adm_src]) begin
        adm_entry = TRK_ID_WIDTH'(2 * adm_src);
        adm_quota = 1'b0;
      end else if (!valid_r[2*adm_src+1]) begin
        adm_entry = TRK_ID_WIDTH'(2 * adm_src + 1);
        adm_quota = 1'b0;
      end
    end else if (int'(adm_src) == ADM_SRC_MAINT) begin
      adm_quota = 1'b0;
    end
  end

  assign o_adm_core_grant  = adm_grant[NUM_CORES-1:0];
  assign o_adm_io_grant    = adm_grant[ADM_SRC_IO];
  assign o_adm_maint_grant = adm_grant[ADM_SRC_MAINT];
  assign o_adm_entry       = adm_entry;

  // ---------------------------------------------------------------------
  // Chain stage: link behind the last entry of the line or become its head

  logic                         cam_valid;
  trk_id_t                      cam_entry;
  line_addr_t                   cam_line;
  logic       [          N-1:0] match_req;
  logic       [          N-1:0] match_vic;
  logic                         tail_found;
  logic                         tail_vic;
  trk_id_t                      tail;
  logic                         cam_link;
  logic                         cam_to_victim;
  logic                         cam_head;
  logic                         new_push;
  logic                         new_pop;
  logic                         new_empty;
  logic                         new_full;
  trk_id_t                      new_head;
  // The queue holds every entry at most once, so its count is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic       [$clog2(N+1)-1:0] new_count;
  // verilator lint_on UNUSEDSIGNAL

  logic       [          N-1:0] req_release;
  logic       [          N-1:0] vic_release;

  // Victim registered by this cycle's pass result
  logic                         vic_reg;
  line_addr_t                   vic_reg_addr;

  assign vic_reg = i_res_valid && i_res.kind == RES_COMMIT && i_res.vic_valid && i_res.vic_hold;
  assign vic_reg_addr = i_res.vic_addr;

  assign cam_valid = cam_adm_r;
  assign cam_entry = cam_adm_entry_r;
  // Take the line from a copy made at admission, to keep the entry mux off
  // the compare path
  assign cam_line = cam_line_r;

  // Compare with every request line and victim line; a request chain of the
  // line comes first, so a victim holder takes at most one chain
  always_comb begin
    for (int e = 0; e < N; e++) begin
      match_req[e] = valid_r[e] && in_chain_r[e] && !req_succ_v_r[e] &&
          addr_r[e] == cam_line && !cam_onehot_r[e];
      match_vic[e] = valid_r[e] && vic_hold_r[e] && !vic_succ_v_r[e] && vic_addr_r[e] == cam_line;
    end
    // A tail that releases its line this cycle is passed over
    tail_vic = (match_req & ~req_release) == '0 && (match_vic & ~vic_release) != '0;
    tail_found = (match_req & ~req_release) != '0 || (match_vic & ~vic_release) != '0;
    tail = tail_vic ? lowest(match_vic & ~vic_release) : lowest(match_req & ~req_release);
    cam_link = cam_valid && tail_found;
    cam_to_victim = cam_valid && !cam_link && vic_reg && vic_reg_addr == cam_line;
    cam_head = cam_valid && !cam_link && !cam_to_victim;
  end

  // New work waits here for issue
  assign new_push = cam_head && op_r[cam_entry] != OP_PUTM;

  gw_fifo #(
      .WIDTH(TRK_ID_WIDTH),
      .DEPTH(N)
  ) u_new_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (new_push),
      .i_data (cam_entry),
      .o_full (new_full),
      .i_pop  (new_pop),
      .o_data (new_head),
      .o_empty(new_empty),
      .o_count(new_count)
  );

  // A new victim takes over the chain of a head that has not committed
  logic    [N-1:0] steal_match;
  logic            steal_found;
  trk_id_t         steal_head;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      steal_match[e] = vic_reg && valid_r[e] && in_chain_r[e] && phase_r[e] != PH_CHAIN &&
          pass_r[e] == PASS_REQ && (phase_r[e] == PH_READY || phase_r[e] == PH_WAIT) &&
          addr_r[e] == vic_reg_addr && trk_id_t'(e) != i_res.entry;
    end
    steal_found = steal_match != '0;
    steal_head  = lowest(steal_match);
  end

  // ---------------------------------------------------------------------
  // Issue: follow-ups and replays first, then new work

  logic    [N-1:0] fu_ready;
  trk_id_t         fu_pick;
  trk_id_t         fu_ptr_r;
  logic            fu_any;
  trk_id_t         issue_entry;
  logic            issue_fu;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      fu_ready[e] = fu_pend_r[e] && (op_r[e] != OP_PUTM || putm_beats_r[e] == 2'b11);
    end
    fu_any = fu_ready != '0;
    fu_pick = rotate_pick(fu_ready, fu_ptr_r);
    issue_fu = fu_any;
    issue_entry = fu_any ? fu_pick : new_head;
  end

  assign o_issue_valid = fu_any || !new_empty;
  assign new_pop = i_issue_take && !issue_fu;

  always_comb begin
    o_issue = '0;
    o_issue.entry = issue_entry;
    o_issue.pass = issue_fu ? pass_r[issue_entry] : PASS_REQ;
    o_issue.op = op_r[issue_entry];
    o_issue.addr = addr_r[issue_entry];
    o_issue.src = src_r[issue_entry];
    o_issue.txn = txn_r[issue_entry];
    o_issue.part = part_r[issue_entry];
    o_issue.by_way = by_way_r[issue_entry];
    o_issue.way        = (issue_fu && pass_r[issue_entry] != PASS_REQ) ?
        way_r[issue_entry] : mway_r[issue_entry];
    o_issue.snoop_data = snp_data_r[issue_entry];
    o_issue.owner_kept = owner_kept_r[issue_entry];
    o_issue.fill_err = fill_err_r[issue_entry];
    o_issue.err_grant = err_grant_r[issue_entry];
  end

  // ---------------------------------------------------------------------
  // Busy ways of the set read by the pipeline

  always_comb begin
    o_busy_mask = '0;
    for (int e = 0; e < N; e++) begin
      if (valid_r[e] && claim_r[e] && set_r[e] == i_busy_set && trk_id_t'(e) != i_busy_entry) begin
        o_busy_mask[way_r[e]] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Response channel from the cores

  trk_id_t rsp_entry;
  logic    rsp_is_ack;
  logic    rsp_is_data;
  logic    rsp_keeps;
  logic    rsp_match;
  logic    rsp_to_wb;
  logic    rsp_to_lb;
  logic    rsp_take;
  logic    rsp_last;
  logic    ack_event;
  logic    snp_event;
  logic    proto_err;

  assign rsp_entry   = i_rspup.l2_txn.entry;
  assign rsp_is_ack  = i_rspup.op == RSPUP_COMP_ACK;
  assign rsp_is_data = i_rspup.op == RSPUP_SNP_RESP_DATA_I || i_rspup.op == RSPUP_SNP_RESP_DATA_S;
  assign rsp_keeps   = i_rspup.op == RSPUP_SNP_RESP_S || i_rspup.op == RSPUP_SNP_RESP_DATA_S;

  // Match the response with a waiting entry
  always_comb begin
    if (rsp_is_ack) begin
      rsp_match = valid_r[rsp_entry] && phase_r[rsp_entry] == PH_ACK &&
          src_r[rsp_entry] == ADM_SRC_WIDTH'(i_rspup_core);
    end else begin
      rsp_match = valid_r[rsp_entry] && snp_wait_r[rsp_entry][i_rspup_core];
    end
    rsp_to_wb = rsp_match && rsp_is_data && snp_recall_r[rsp_entry] && vic_wb_r[rsp_entry];
    rsp_to_lb = rsp_match && rsp_is_data && !snp_recall_r[rsp_entry];
    if (rsp_to_wb) begin
      o_rspup_ready = !i_wbd_busy;
    end else if (rsp_to_lb) begin
      o_rspup_ready = i_lb_snp_ready;
    end else begin
      o_rspup_ready = 1'b1;
    end
  end

  assign rsp_take = i_rspup_valid && o_rspup_ready;
  assign rsp_last = !rsp_is_data || i_rspup_beat;
  assign ack_event = rsp_take && rsp_match && rsp_is_ack;
  assign snp_event = rsp_take && rsp_match && !rsp_is_ack && rsp_last;
  assign proto_err = rsp_take && !rsp_match && rsp_last;

  assign o_lb_snp_valid = i_rspup_valid && rsp_to_lb;
  assign o_lb_snp_entry = rsp_entry;
  assign o_lb_snp_beat = i_rspup_beat;
  assign o_lb_snp_data = i_rspup.data;
  assign o_snp_wbd_valid = i_rspup_valid && rsp_to_wb && !i_wbd_busy;
  assign o_snp_wbd_slot = wb_slot_r[rsp_entry];
  assign o_snp_wbd_beat = i_rspup_beat;
  assign o_snp_wbd_data = i_rspup.data;

  // ---------------------------------------------------------------------
  // Snoop, response and writeback senders

  logic     [            N-1:0] fwd_ready;
  trk_id_t                      fwd_pick;
  trk_id_t                      fwd_ptr_r;
  logic                         fwd_load;
  logic     [CORE_ID_WIDTH-1:0] fwd_core_pick;
  logic                         fwd_valid_r;
  logic     [CORE_ID_WIDTH-1:0] fwd_core_r;
  fwd_msg_t                     fwd_r;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      fwd_ready[e] = valid_r[e] && snp_pend_r[e] != '0 && dc_pend_r[e] == '0;
    end
    fwd_pick = rotate_pick(fwd_ready, fwd_ptr_r);
    fwd_core_pick = lowest_core(snp_pend_r[fwd_pick]);
    fwd_load = (fwd_ready != '0) && (!fwd_valid_r || i_fwd_ready);
  end

  logic       [            N-1:0] nodata_ready;
  trk_id_t                        nodata_pick;
  logic                           nodata_load;
  logic                           nodata_valid_r;
  logic       [CORE_ID_WIDTH-1:0] nodata_core_r;
  rspdn_hdr_t                     nodata_hdr_r;

  always_comb begin
    nodata_ready = nodata_pend_r & valid_r;
    nodata_pick  = lowest(nodata_ready);
    nodata_load  = (nodata_ready != '0) && (!nodata_valid_r || i_nodata_ready);
  end

  logic    [N-1:0] wbc_ready;
  trk_id_t         wbc_pick;
  logic            wbc_go;

  always_comb begin
    wbc_ready = wbc_pend_r & valid_r;
    wbc_pick  = lowest(wbc_ready);
    wbc_go    = wbc_ready != '0;
  end

  // Register the senders
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r       <= 1'b0;
      fwd_core_r        <= '0;
      fwd_r             <= '0;
      fwd_ptr_r         <= '0;
      nodata_valid_r    <= 1'b0;
      nodata_core_r     <= '0;
      nodata_hdr_r      <= '0;
      o_wb_commit_valid <= 1'b0;
      o_wb_commit_slot  <= '0;
      o_wb_commit_drop  <= 1'b0;
      o_wb_commit_addr  <= '0;
      o_wb_commit_part  <= '0;
    end else begin
      if (fwd_load) begin
        fwd_valid_r        <= 1'b1;
        fwd_core_r         <= fwd_core_pick;
        fwd_r.op           <= snp_op_r[fwd_pick];
        fwd_r.addr         <= snp_recall_r[fwd_pick] ? vic_addr_r[fwd_pick] : addr_r[fwd_pick];
        fwd_r.l2_txn.bank  <= BANK_ID_WIDTH'(BANK_ID);
        fwd_r.l2_txn.entry <= fwd_pick;
        fwd_ptr_r          <= fwd_pick + 1'b1;
      end else if (i_fwd_ready) begin
        fwd_valid_r <= 1'b0;
      end
      if (nodata_load) begin
        nodata_valid_r            <= 1'b1;
        nodata_core_r             <= src_r[nodata_pick][CORE_ID_WIDTH-1:0];
        nodata_hdr_r.op           <= nodata_op_r[nodata_pick];
        nodata_hdr_r.txn          <= txn_r[nodata_pick];
        nodata_hdr_r.l2_txn.bank  <= BANK_ID_WIDTH'(BANK_ID);
        nodata_hdr_r.l2_txn.entry <= nodata_pick;
        nodata_hdr_r.err          <= 1'b0;
      end else if (i_nodata_ready) begin
        nodata_valid_r <= 1'b0;
      end
      o_wb_commit_valid <= wbc_go;
      if (wbc_go) begin
        o_wb_commit_slot <= wb_slot_r[wbc_pick];
        o_wb_commit_drop <= !vic_data_r[wbc_pick];
        o_wb_commit_addr <= vic_addr_r[wbc_pick];
        o_wb_commit_part <= vic_part_r[wbc_pick];
      end
    end
  end

  assign o_fwd_valid    = fwd_valid_r;
  assign o_fwd_core     = fwd_core_r;
  assign o_fwd          = fwd_r;
  assign o_nodata_valid = nodata_valid_r;
  assign o_nodata_core  = nodata_core_r;
  assign o_nodata_hdr   = nodata_hdr_r;

  // ---------------------------------------------------------------------
  // Ends of evictions, waits and entries

  logic    [N-1:0] evict_end;
  logic    [N-1:0] fill_go;
  logic    [N-1:0] snoop_end;
  logic    [N-1:0] free_ready;
  trk_id_t         free_pick;
  logic            free_go;
  logic    [N-1:0] level_ready;
  trk_id_t         level_pick;
  logic            level_go;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      evict_end[e] = valid_r[e] && evicting_r[e] && !wbc_pend_r[e] &&
          snp_pend_r[e] == '0 && snp_wait_r[e] == '0 && !vic_read_r[e];
      fill_go[e] = valid_r[e] && phase_r[e] == PH_MISS && !evicting_r[e] &&
          refill_r[e] && fill_beats_r[e] == 2'b11;
      snoop_end[e] = valid_r[e] && phase_r[e] == PH_SNOOP &&
          snp_pend_r[e] == '0 && snp_wait_r[e] == '0;
      free_ready[e] = valid_r[e] && phase_r[e] == PH_DONE && dc_pend_r[e] == '0 &&
          !nodata_pend_r[e] && !wbc_pend_r[e] && !evicting_r[e];
      case (wait_r[e])
        W_TOKEN: level_ready[e] = i_tok_avail[part_r[e]];
        W_RSP:   level_ready[e] = i_rsp_slot_avail[src_r[e][CORE_ID_WIDTH-1:0]];
        W_WB:    level_ready[e] = i_wb_slot_avail;
        default: level_ready[e] = 1'b0;
      endcase
      level_ready[e] = level_ready[e] && valid_r[e] && phase_r[e] == PH_WAIT;
    end
    free_pick  = lowest(free_ready);
    free_go    = free_ready != '0;
    level_pick = lowest(level_ready);
    level_go   = level_ready != '0;
  end

  // A head that frees hands its successor to the victim holder of its line
  logic    [N-1:0] hand_match;
  logic            hand_found;
  trk_id_t         hand_holder;
  logic            hand_to_reg;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      hand_match[e] = free_go && valid_r[e] && vic_hold_r[e] && !vic_release[e] &&
          vic_addr_r[e] == addr_r[free_pick] && trk_id_t'(e) != free_pick;
    end
    hand_found  = hand_match != '0;
    hand_holder = lowest(hand_match);
    hand_to_reg = free_go && !hand_found && vic_reg && vic_reg_addr == addr_r[free_pick];
  end

  // Line releases of this cycle, seen by the chain stage
  always_comb begin
    for (int e = 0; e < N; e++) begin
      req_release[e] = free_go && free_pick == trk_id_t'(e);
      vic_release[e] = vic_hold_r[e] &&
          ((wbc_go && wbc_pick == trk_id_t'(e)) || (evict_end[e] && !vic_wb_r[e]));
    end
  end

  assign o_stolen = stolen_r;

  // Successors of victim lines released this cycle
  logic [N-1:0] vic_woken;

  always_comb begin
    vic_woken = '0;
    for (int e = 0; e < N; e++) begin
      if (vic_release[e] && vic_succ_v_r[e]) begin
        vic_woken[vic_succ_r[e]] = 1'b1;
      end
    end
  end

  assign o_release_valid = free_go && claim_r[free_pick];
  assign o_release_set   = set_r[free_pick];

  // Report the partitions whose misses wait for a token
  always_comb begin
    o_tok_wait = '0;
    for (int e = 0; e < N; e++) begin
      if (valid_r[e] && phase_r[e] == PH_WAIT && wait_r[e] == W_TOKEN) begin
        o_tok_wait[part_r[e]] = 1'b1;
      end
    end
  end

  // Report a freed maintenance entry a cycle later
  logic mnt_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_done_r <= 1'b0;
    end else begin
      mnt_done_r <= free_go && int'(src_r[free_pick]) == ADM_SRC_MAINT;
    end
  end

  assign o_mnt_done = mnt_done_r;

  // ---------------------------------------------------------------------
  // Timeout sweep

  trk_id_t sweep_r;
  logic    timeout_hit;

  assign timeout_hit = i_trk_timeout != '0 && valid_r[sweep_r] && !timeout_seen_r[sweep_r] &&
      (now_r - stamp_r[sweep_r]) >= i_trk_timeout && !proto_err;

  // ---------------------------------------------------------------------
  // Entry next state

  logic res_commit;
  assign res_commit = i_res_valid && i_res.kind == RES_COMMIT;

  always_comb begin
    valid_nxt        = valid_r;
    phase_nxt        = phase_r;
    in_chain_nxt     = in_chain_r;
    req_succ_v_nxt   = req_succ_v_r;
    req_succ_nxt     = req_succ_r;
    vic_hold_nxt     = vic_hold_r;
    vic_succ_v_nxt   = vic_succ_v_r;
    vic_succ_nxt     = vic_succ_r;
    evicting_nxt     = evicting_r;
    vic_addr_nxt     = vic_addr_r;
    vic_part_nxt     = vic_part_r;
    vic_wb_nxt       = vic_wb_r;
    wb_slot_nxt      = wb_slot_r;
    vic_read_nxt     = vic_read_r;
    vic_data_nxt     = vic_data_r;
    wbc_pend_nxt     = wbc_pend_r;
    claim_nxt        = claim_r;
    set_nxt          = set_r;
    way_nxt          = way_r;
    fu_pend_nxt      = fu_pend_r;
    pass_nxt         = pass_r;
    wait_nxt         = wait_r;
    snp_pend_nxt     = snp_pend_r;
    snp_wait_nxt     = snp_wait_r;
    snp_op_nxt       = snp_op_r;
    snp_recall_nxt   = snp_recall_r;
    snp_data_nxt     = snp_data_r;
    owner_kept_nxt   = owner_kept_r;
    refill_nxt       = refill_r;
    fill_beats_nxt   = fill_beats_r;
    fill_err_nxt     = fill_err_r;
    putm_beats_nxt   = putm_beats_r;
    dc_pend_nxt      = dc_pend_r;
    data_err_nxt     = data_err_r;
    err_grant_nxt    = err_grant_r;
    nodata_pend_nxt  = nodata_pend_r;
    nodata_op_nxt    = nodata_op_r;
    stolen_nxt       = stolen_r;
    timeout_seen_nxt = timeout_seen_r;

    // Take the issued entry out of the follow-up set
    if (i_issue_take && issue_fu) begin
      fu_pend_nxt[issue_entry] = 1'b0;
    end

    // Allocate
    if (adm_go) begin
      valid_nxt[adm_entry]        = 1'b1;
      phase_nxt[adm_entry]        = PH_READY;
      in_chain_nxt[adm_entry]     = 1'b0;
      req_succ_v_nxt[adm_entry]   = 1'b0;
      vic_hold_nxt[adm_entry]     = 1'b0;
      vic_succ_v_nxt[adm_entry]   = 1'b0;
      evicting_nxt[adm_entry]     = 1'b0;
      vic_wb_nxt[adm_entry]       = 1'b0;
      vic_read_nxt[adm_entry]     = 1'b0;
      vic_data_nxt[adm_entry]     = 1'b0;
      wbc_pend_nxt[adm_entry]     = 1'b0;
      claim_nxt[adm_entry]        = 1'b0;
      fu_pend_nxt[adm_entry]      = 1'b0;
      pass_nxt[adm_entry]         = PASS_REQ;
      snp_pend_nxt[adm_entry]     = '0;
      snp_wait_nxt[adm_entry]     = '0;
      snp_recall_nxt[adm_entry]   = 1'b0;
      snp_data_nxt[adm_entry]     = 1'b0;
      owner_kept_nxt[adm_entry]   = 1'b0;
      refill_nxt[adm_entry]       = 1'b0;
      fill_beats_nxt[adm_entry]   = '0;
      fill_err_nxt[adm_entry]     = 1'b0;
      putm_beats_nxt[adm_entry]   = '0;
      dc_pend_nxt[adm_entry]      = '0;
      data_err_nxt[adm_entry]     = 1'b0;
      err_grant_nxt[adm_entry]    = 1'b0;
      nodata_pend_nxt[adm_entry]  = 1'b0;
      stolen_nxt[adm_entry]       = 1'b0;
      timeout_seen_nxt[adm_entry] = 1'b0;
    end

    // Apply the pass result
    if (i_res_valid) begin
      case (i_res.kind)
        RES_RELINK: begin
          // The victim holder may have released the line since the pass
          // decided, and then the entry runs again
          stolen_nxt[i_res.entry] = 1'b0;
          if (stolen_r[i_res.entry] && !vic_woken[i_res.entry]) begin
            phase_nxt[i_res.entry] = PH_CHAIN;
          end else begin
            phase_nxt[i_res.entry]   = PH_READY;
            fu_pend_nxt[i_res.entry] = 1'b1;
          end
        end
        RES_REPLAY: begin
          phase_nxt[i_res.entry]   = PH_READY;
          fu_pend_nxt[i_res.entry] = 1'b1;
        end
        RES_WAIT_TOKEN: begin
          phase_nxt[i_res.entry] = PH_WAIT;
          wait_nxt[i_res.entry]  = W_TOKEN;
        end
        RES_WAIT_RSP: begin
          phase_nxt[i_res.entry] = PH_WAIT;
          wait_nxt[i_res.entry]  = W_RSP;
        end
        RES_WAIT_WB: begin
          phase_nxt[i_res.entry] = PH_WAIT;
          wait_nxt[i_res.entry]  = W_WB;
        end
        RES_WAIT_SET: begin
          set_nxt[i_res.entry] = i_res.set;
          // A way released during the pass, or now, wakes it at once
          if (i_res.set_released || (o_release_valid && o_release_set == i_res.set)) begin
            phase_nxt[i_res.entry]   = PH_READY;
            fu_pend_nxt[i_res.entry] = 1'b1;
          end else begin
            phase_nxt[i_res.entry] = PH_WAIT;
            wait_nxt[i_res.entry]  = W_SET;
          end
        end
        default: begin
          if (i_res.claim) begin
            claim_nxt[i_res.entry] = 1'b1;
            set_nxt[i_res.entry]   = i_res.set;
            way_nxt[i_res.entry]   = i_res.way;
          end
          if (i_res.nodata) begin
            nodata_pend_nxt[i_res.entry] = 1'b1;
            nodata_op_nxt[i_res.entry]   = i_res.nodata_op;
          end
          err_grant_nxt[i_res.entry] = i_res.err_grant;
          case (i_res.next)
            NX_ACK:  phase_nxt[i_res.entry] = PH_ACK;
            NX_SNOOP: begin
              phase_nxt[i_res.entry]      = PH_SNOOP;
              snp_pend_nxt[i_res.entry]   = i_res.snoop_mask;
              snp_wait_nxt[i_res.entry]   = i_res.snoop_mask;
              snp_op_nxt[i_res.entry]     = i_res.snoop_op;
              snp_recall_nxt[i_res.entry] = 1'b0;
              snp_data_nxt[i_res.entry]   = 1'b0;
              owner_kept_nxt[i_res.entry] = 1'b0;
            end
            NX_MISS, NX_EVICT: begin
              phase_nxt[i_res.entry]  = PH_MISS;
              refill_nxt[i_res.entry] = i_res.refill;
            end
            NX_REPLAY: begin
              phase_nxt[i_res.entry]   = PH_READY;
              fu_pend_nxt[i_res.entry] = 1'b1;
              pass_nxt[i_res.entry]    = PASS_REQ;
            end
            default: phase_nxt[i_res.entry] = PH_DONE;
          endcase
          if (i_res.vic_valid) begin
            evicting_nxt[i_res.entry]   = 1'b1;
            vic_hold_nxt[i_res.entry]   = i_res.vic_hold;
            vic_succ_v_nxt[i_res.entry] = 1'b0;
            vic_addr_nxt[i_res.entry]   = i_res.vic_addr;
            vic_part_nxt[i_res.entry]   = i_res.vic_part;
            vic_wb_nxt[i_res.entry]     = i_res.vic_wb;
            wb_slot_nxt[i_res.entry]    = i_res.wb_slot;
            vic_read_nxt[i_res.entry]   = i_res.vic_read;
            vic_data_nxt[i_res.entry]   = i_res.vic_read;
            snp_pend_nxt[i_res.entry]   = i_res.recall_mask;
            snp_wait_nxt[i_res.entry]   = i_res.recall_mask;
            snp_op_nxt[i_res.entry]     = FWD_SNP_INV;
            snp_recall_nxt[i_res.entry] = 1'b1;
          end
        end
      endcase
    end

    // Link or start the chain
    if (cam_link) begin
      in_chain_nxt[cam_entry] = 1'b1;
      phase_nxt[cam_entry]    = PH_CHAIN;
      if (tail_vic) begin
        vic_succ_v_nxt[tail] = 1'b1;
        vic_succ_nxt[tail]   = cam_entry;
      end else begin
        req_succ_v_nxt[tail] = 1'b1;
        req_succ_nxt[tail]   = cam_entry;
      end
    end else if (cam_to_victim) begin
      in_chain_nxt[cam_entry]     = 1'b1;
      phase_nxt[cam_entry]        = PH_CHAIN;
      vic_succ_v_nxt[i_res.entry] = 1'b1;
      vic_succ_nxt[i_res.entry]   = cam_entry;
    end else if (cam_head) begin
      in_chain_nxt[cam_entry] = 1'b1;
      phase_nxt[cam_entry]    = PH_READY;
      if (!new_push) begin
        fu_pend_nxt[cam_entry] = 1'b1;
        pass_nxt[cam_entry]    = PASS_REQ;
      end
    end

    // Count data commands
    for (int e = 0; e < N; e++) begin
      dc_pend_nxt[e] = dc_pend_r[e] +
          2'(res_commit && i_res.data_cmd && i_res.entry == trk_id_t'(e)) -
          2'(i_done_valid && i_done_entry == trk_id_t'(e));
    end
    if (i_done_valid) begin
      if (i_done_kind == DC_READ_WB) begin
        vic_read_nxt[i_done_entry] = 1'b0;
      end
      if (i_done_err && i_done_kind == DC_READ_RSP) begin
        data_err_nxt[i_done_entry] = 1'b1;
      end
    end

    // Line buffer beats
    if (i_fill_take) begin
      fill_beats_nxt[i_fill_entry][i_fill_beat] = 1'b1;
      fill_err_nxt[i_fill_entry] = fill_err_r[i_fill_entry] || i_fill_err;
    end
    if (i_putm_take) begin
      putm_beats_nxt[i_putm_entry][i_putm_beat] = 1'b1;
    end

    // Snoop responses and CompAck
    if (snp_event) begin
      snp_wait_nxt[rsp_entry][i_rspup_core] = 1'b0;
      if (rsp_is_data) begin
        if (snp_recall_r[rsp_entry]) begin
          vic_data_nxt[rsp_entry] = vic_data_r[rsp_entry] || vic_wb_r[rsp_entry];
        end else begin
          snp_data_nxt[rsp_entry] = 1'b1;
        end
      end
      if (rsp_keeps && !snp_recall_r[rsp_entry]) begin
        owner_kept_nxt[rsp_entry] = 1'b1;
      end
    end
    if (ack_event) begin
      if (data_err_r[rsp_entry]) begin
        phase_nxt[rsp_entry]   = PH_READY;
        fu_pend_nxt[rsp_entry] = 1'b1;
        pass_nxt[rsp_entry]    = PASS_UNLIST;
      end else begin
        phase_nxt[rsp_entry] = PH_DONE;
      end
    end

    // Snoops sent
    if (fwd_load) begin
      snp_pend_nxt[fwd_pick][fwd_core_pick] = 1'b0;
    end
    if (nodata_load) begin
      nodata_pend_nxt[nodata_pick] = 1'b0;
    end

    // Evictions end: commit the writeback slot, then release the victim
    for (int e = 0; e < N; e++) begin
      if (evict_end[e]) begin
        if (vic_wb_r[e]) begin
          wbc_pend_nxt[e] = 1'b1;
          vic_wb_nxt[e]   = 1'b0;
        end else begin
          evicting_nxt[e] = 1'b0;
          vic_hold_nxt[e] = 1'b0;
          if (phase_r[e] == PH_MISS && !refill_r[e]) begin
            phase_nxt[e] = PH_DONE;
          end
        end
      end
    end
    if (wbc_go) begin
      wbc_pend_nxt[wbc_pick] = 1'b0;
      evicting_nxt[wbc_pick] = 1'b0;
      vic_hold_nxt[wbc_pick] = 1'b0;
      if (phase_r[wbc_pick] == PH_MISS && !refill_r[wbc_pick]) begin
        phase_nxt[wbc_pick] = PH_DONE;
      end
    end

    // Refill and snoops complete
    for (int e = 0; e < N; e++) begin
      if (fill_go[e]) begin
        phase_nxt[e]   = PH_READY;
        fu_pend_nxt[e] = 1'b1;
        pass_nxt[e]    = PASS_FILL;
        refill_nxt[e]  = 1'b0;
      end
      if (snoop_end[e]) begin
        phase_nxt[e]   = PH_READY;
        fu_pend_nxt[e] = 1'b1;
        pass_nxt[e]    = PASS_SNOOP_DONE;
      end
    end

    // Wake waiting entries
    if (level_go) begin
      phase_nxt[level_pick]   = PH_READY;
      fu_pend_nxt[level_pick] = 1'b1;
    end
    for (int e = 0; e < N; e++) begin
      if (o_release_valid && valid_r[e] && phase_r[e] == PH_WAIT && wait_r[e] == W_SET &&
          set_r[e] == o_release_set) begin
        phase_nxt[e]   = PH_READY;
        fu_pend_nxt[e] = 1'b1;
      end
    end

    // Release lines to their successors
    for (int e = 0; e < N; e++) begin
      if (req_release[e] && req_succ_v_r[e] && hand_found) begin
        vic_succ_v_nxt[hand_holder] = 1'b1;
        vic_succ_nxt[hand_holder]   = req_succ_r[e];
      end else if (req_release[e] && req_succ_v_r[e] && hand_to_reg) begin
        vic_succ_v_nxt[i_res.entry] = 1'b1;
        vic_succ_nxt[i_res.entry]   = req_succ_r[e];
      end else if (req_release[e] && req_succ_v_r[e]) begin
        phase_nxt[req_succ_r[e]]   = PH_READY;
        fu_pend_nxt[req_succ_r[e]] = 1'b1;
        pass_nxt[req_succ_r[e]]    = PASS_REQ;
      end
      // A successor taken over while queued or in flight simply carries on
      if (vic_release[e] && vic_succ_v_r[e] && stolen_r[vic_succ_r[e]] &&
          !(i_res_valid && i_res.kind == RES_RELINK && i_res.entry == vic_succ_r[e])) begin
        stolen_nxt[vic_succ_r[e]] = 1'b0;
        vic_succ_v_nxt[e]         = 1'b0;
      end else if (vic_release[e] && vic_succ_v_r[e]) begin
        phase_nxt[vic_succ_r[e]]   = PH_READY;
        fu_pend_nxt[vic_succ_r[e]] = 1'b1;
        pass_nxt[vic_succ_r[e]]    = PASS_REQ;
        vic_succ_v_nxt[e]          = 1'b0;
      end
    end

    // Take over the chain of an uncommitted head of the new victim line,
    // after any wake-up of this cycle
    if (steal_found) begin
      vic_succ_v_nxt[i_res.entry] = 1'b1;
      vic_succ_nxt[i_res.entry]   = steal_head;
      if ((phase_r[steal_head] == PH_WAIT || fu_pend_r[steal_head]) &&
          !(i_issue_take && issue_entry == steal_head)) begin
        phase_nxt[steal_head]   = PH_CHAIN;
        fu_pend_nxt[steal_head] = 1'b0;
      end else begin
        stolen_nxt[steal_head] = 1'b1;
      end
    end

    // Free
    if (free_go) begin
      valid_nxt[free_pick]      = 1'b0;
      claim_nxt[free_pick]      = 1'b0;
      in_chain_nxt[free_pick]   = 1'b0;
      req_succ_v_nxt[free_pick] = 1'b0;
      fu_pend_nxt[free_pick]    = 1'b0;
    end

    if (timeout_hit) begin
      timeout_seen_nxt[sweep_r] = 1'b1;
    end
  end

  // Count shared entries per partition
  always_comb begin
    pool_count_nxt = pool_count_r;
    io_count_nxt   = io_count_r;
    if (adm_go && adm_quota) begin
      pool_count_nxt[adm_sel_part] = pool_count_nxt[adm_sel_part] + 1'b1;
    end
    if (adm_go && adm_grant[ADM_SRC_IO]) begin
      io_count_nxt = io_count_nxt + 1'b1;
    end
    if (free_go && quota_r[free_pick]) begin
      pool_count_nxt[part_r[free_pick]] = pool_count_nxt[part_r[free_pick]] - 1'b1;
    end
    if (free_go && int'(src_r[free_pick]) == ADM_SRC_IO) begin
      io_count_nxt = io_count_nxt - 1'b1;
    end
  end

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r         <= '0;
      in_chain_r      <= '0;
      req_succ_v_r    <= '0;
      vic_hold_r      <= '0;
      vic_succ_v_r    <= '0;
      evicting_r      <= '0;
      vic_wb_r        <= '0;
      vic_read_r      <= '0;
      vic_data_r      <= '0;
      wbc_pend_r      <= '0;
      claim_r         <= '0;
      fu_pend_r       <= '0;
      snp_pend_r      <= '0;
      snp_wait_r      <= '0;
      snp_recall_r    <= '0;
      snp_data_r      <= '0;
      owner_kept_r    <= '0;
      refill_r        <= '0;
      fill_beats_r    <= '0;
      fill_err_r      <= '0;
      putm_beats_r    <= '0;
      dc_pend_r       <= '0;
      data_err_r      <= '0;
      err_grant_r     <= '0;
      nodata_pend_r   <= '0;
      stolen_r        <= '0;
      timeout_seen_r  <= '0;
      pool_count_r    <= '0;
      io_count_r      <= '0;
      cam_adm_r       <= 1'b0;
      cam_adm_entry_r <= '0;
      fu_ptr_r        <= '0;
      sweep_r         <= '0;
      now_r           <= '0;
      for (int e = 0; e < N; e++) begin
        phase_r[e]     <= PH_DONE;
        pass_r[e]      <= PASS_REQ;
        wait_r[e]      <= W_TOKEN;
        snp_op_r[e]    <= FWD_SNP_SHARED;
        nodata_op_r[e] <= RSPDN_WB_ACK;
      end
    end else begin
      valid_r         <= valid_nxt;
      phase_r         <= phase_nxt;
      in_chain_r      <= in_chain_nxt;
      req_succ_v_r    <= req_succ_v_nxt;
      vic_hold_r      <= vic_hold_nxt;
      vic_succ_v_r    <= vic_succ_v_nxt;
      evicting_r      <= evicting_nxt;
      vic_wb_r        <= vic_wb_nxt;
      vic_read_r      <= vic_read_nxt;
      vic_data_r      <= vic_data_nxt;
      wbc_pend_r      <= wbc_pend_nxt;
      claim_r         <= claim_nxt;
      fu_pend_r       <= fu_pend_nxt;
      pass_r          <= pass_nxt;
      wait_r          <= wait_nxt;
      snp_pend_r      <= snp_pend_nxt;
      snp_wait_r      <= snp_wait_nxt;
      snp_op_r        <= snp_op_nxt;
      snp_recall_r    <= snp_recall_nxt;
      snp_data_r      <= snp_data_nxt;
      owner_kept_r    <= owner_kept_nxt;
      refill_r        <= refill_nxt;
      fill_beats_r    <= fill_beats_nxt;
      fill_err_r      <= fill_err_nxt;
      putm_beats_r    <= putm_beats_nxt;
      dc_pend_r       <= dc_pend_nxt;
      data_err_r      <= data_err_nxt;
      err_grant_r     <= err_grant_nxt;
      nodata_pend_r   <= nodata_pend_nxt;
      nodata_op_r     <= nodata_op_nxt;
      stolen_r        <= stolen_nxt;
      timeout_seen_r  <= timeout_seen_nxt;
      pool_count_r    <= pool_count_nxt;
      io_count_r      <= io_count_nxt;
      cam_adm_r       <= adm_go;
      cam_adm_entry_r <= adm_entry;
      now_r           <= now_r + 1'b1;
      if (i_issue_take && issue_fu) begin
        fu_ptr_r <= issue_entry + 1'b1;
      end
      if (!proto_err) begin
        sweep_r <= sweep_r + 1'b1;
      end
    end
  end

  // Entry data, written at allocation and by pass results
  always_ff @(posedge i_clk) begin
    cam_line_r   <= adm_sel_msg.addr;
    cam_onehot_r <= N'(1) << adm_entry;
    if (adm_go) begin
      src_r[adm_entry]    <= adm_src;
      quota_r[adm_entry]  <= adm_quota;
      part_r[adm_entry]   <= adm_sel_part;
      op_r[adm_entry]     <= adm_sel_msg.op;
      addr_r[adm_entry]   <= adm_sel_msg.addr;
      txn_r[adm_entry]    <= adm_sel_msg.txn;
      by_way_r[adm_entry] <= adm_sel_msg.by_way;
      mway_r[adm_entry]   <= adm_sel_msg.way;
      stamp_r[adm_entry]  <= now_r;
    end
    req_succ_r <= req_succ_nxt;
    vic_succ_r <= vic_succ_nxt;
    vic_addr_r <= vic_addr_nxt;
    vic_part_r <= vic_part_nxt;
    wb_slot_r  <= wb_slot_nxt;
    set_r      <= set_nxt;
    way_r      <= way_nxt;
  end

  // Errors: protocol errors first, the timeout sweep waits a cycle
  always_comb begin
    o_err_valid = proto_err || timeout_hit;
    o_err       = '0;
    if (proto_err) begin
      o_err.kind = ERR_PROTOCOL;
      o_err.addr = '0;
      o_err.info = proto_info(i_rspup_core, PROTO_CHANNEL_RSPUP, i_rspup.op, PROTO_CAUSE_NO_TXN);
    end else begin
      o_err.kind = ERR_TRK_TIMEOUT;
      o_err.addr = addr_r[sweep_r];
      o_err.info = 16'({2'(BANK_ID), sweep_r});
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  logic [N-1:0] holds_req;

  always_comb begin
    for (int e = 0; e < N; e++) begin
      holds_req[e] = valid_r[e] && in_chain_r[e] &&
          (phase_r[e] == PH_SNOOP || phase_r[e] == PH_MISS || phase_r[e] == PH_ACK ||
           (phase_r[e] == PH_DONE && claim_r[e]));
    end
  end

  // One committed owner per line and one claim per way
  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int e = 0; e < N; e++) begin
        for (int f = e + 1; f < N; f++) begin
          a_one_owner_req :
          assert (!(holds_req[e] && holds_req[f] && addr_r[e] == addr_r[f]))
          else $error("entries %0d and %0d both own line %h", e, f, addr_r[e]);
          a_one_owner_vic :
          assert (!(vic_hold_r[e] && vic_hold_r[f] && vic_addr_r[e] == vic_addr_r[f]))
          else $error("entries %0d and %0d both hold victim %h", e, f, vic_addr_r[e]);
          a_one_owner_mixed :
          assert (!(holds_req[e] && vic_hold_r[f] && addr_r[e] == vic_addr_r[f]) &&
                  !(holds_req[f] && vic_hold_r[e] && addr_r[f] == vic_addr_r[e]))
          else $error("entries %0d and %0d both own a line as request and victim", e, f);
          a_one_claim_per_way :
          assert (!(valid_r[e] && valid_r[f] && claim_r[e] && claim_r[f] &&
                    set_r[e] == set_r[f] && way_r[e] == way_r[f]))
          else $error("entries %0d and %0d claim set %0d way %0d", e, f, set_r[e], way_r[e]);
        end
        a_entry_bound :
        assert (!valid_r[e] || (now_r - stamp_r[e]) < FREE_BOUND)
        else $error("entry %0d not freed within %0d cycles", e, FREE_BOUND);
      end
    end
  end

  a_fwd_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fwd_valid && !i_fwd_ready |=> o_fwd_valid && $stable(
      o_fwd
  ) && $stable(
      o_fwd_core
  ));

  a_nodata_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_nodata_valid && !i_nodata_ready |=> o_nodata_valid && $stable(
      o_nodata_hdr
  ));

  a_new_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) new_push |-> !new_full);

  a_relink_first_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid && i_res.kind == RES_RELINK |-> pass_r[i_res.entry] == PASS_REQ);

  a_hand_free_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    hand_found |-> !vic_succ_v_r[hand_holder]);

  a_steal_free_successor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    steal_found |-> !cam_to_victim && !hand_to_reg);

  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(adm_grant));

  a_grant_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) adm_go |-> !valid_r[adm_entry]);

  a_issue_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_issue_take |-> o_issue_valid && valid_r[issue_entry]);

  a_result_valid_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> valid_r[i_res.entry]);

  a_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> dc_pend_r[i_done_entry] != '0);

  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_fill_take |-> valid_r[i_fill_entry] && refill_r[i_fill_entry]);

  a_no_admission_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !adm_go);
`endif

endmodule
