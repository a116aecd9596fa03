// Bank pipeline commit stage

module gw_pipe_commit
  import gw_pkg::*;
  import gw_bank_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS,
    parameter int BANK_ID = 0,
    localparam int SET_BITS = $clog2(SETS),
    localparam int TAG_WIDTH = LINE_ADDR_WIDTH - BANK_ID_WIDTH - SET_BITS,
    localparam int TAG_DATA_WIDTH = TAG_WIDTH + PART_WIDTH,
    localparam int TAG_CHECK_WIDTH = secded_check_bits(TAG_DATA_WIDTH),
    localparam int WAY_TAG_WIDTH = TAG_DATA_WIDTH + TAG_CHECK_WIDTH,
    localparam int NODES = WAYS - 1,
    localparam int ROW_WIDTH = WAYS * (TAG_DATA_WIDTH + $bits(way_state_t) + NUM_CORES + 1) + NODES,
    localparam int TAG_ROW_WIDTH = WAYS * WAY_TAG_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    input way_mask_t [NUM_PARTS-1:0] i_way_mask,
    input way_mask_t                 i_way_lock,

    // Pass leaving the decision stage
    input logic                         i_valid,
    input issue_t                       i_op,
    input logic      [    SET_BITS-1:0] i_set,
    input logic                         i_rel,
    input logic      [   ROW_WIDTH-1:0] i_row,
    input way_mask_t                    i_busy,
    input action_t                      i_act,
    input logic      [WAY_ID_WIDTH-1:0] i_way,
    input way_mask_t                    i_unusable,
    input way_mask_t                    i_retired,
    input way_mask_t                    i_ded_inval,
    input way_mask_t                    i_ded_retire,
    input way_mask_t                    i_double,
    input way_mask_t                    i_single,
    input way_mask_t                    i_withheld,
    input logic                         i_reserved,
    input logic                         i_closed,

    // Pass in this stage, for the issue count and the tag encoder
    output logic                                o_s5_valid,
    output logic      [           SET_BITS-1:0] o_s5_set,
    output logic      [WAYS*TAG_DATA_WIDTH-1:0] o_s5_tags,
    output way_mask_t                           o_s5_poison,
    output logic                                o_s5_claim,
    output way_mask_t                           o_s5_claim_mask,
    input  logic      [      TAG_ROW_WIDTH-1:0] i_enc_row,

    // Writes that this stage takes in place of its row
    input logic                          i_byp_valid,
    input logic      [     SET_BITS-1:0] i_byp_set,
    input logic      [    ROW_WIDTH-1:0] i_wr_row,
    input logic      [TAG_ROW_WIDTH-1:0] i_wr_tag_row,
    input way_mask_t                     i_wr_poison,

    // Way releases, and heads that must give up their line
    input logic                    i_release_valid,
    input logic [MAX_SET_BITS-1:0] i_release_set,
    input logic [ TRK_ENTRIES-1:0] i_stolen,

    // Resources reserved for waiting entries
    input logic [NUM_CORES-1:0]                i_rsp_block,
    input logic [NUM_CORES-1:0][NUM_CORES-1:0] i_rsp_ahead,
    input logic [NUM_PARTS-1:0]                i_tok_block,
    input logic                                i_wb_block,

    // Data command, tokens and slots
    output logic                            o_cmd_valid,
    output data_cmd_t                       o_cmd,
    input  logic       [     NUM_PARTS-1:0] i_tok_avail,
    input  logic       [     NUM_PARTS-1:0] i_tok_own,
    output logic                            o_tok_spend,
    output part_t                           o_tok_part,
    input  logic       [     NUM_CORES-1:0] i_rsp_slot_avail,
    input  logic       [RSP_SLOT_WIDTH-1:0] i_rsp_slot_id,
    output logic                            o_rsp_slot_alloc,
    output logic       [ CORE_ID_WIDTH-1:0] o_rsp_slot_core,
    output rspdn_hdr_t                      o_rsp_slot_hdr,
    input  logic                            i_wb_slot_avail,
    input  logic       [ WB_SLOT_WIDTH-1:0] i_wb_slot_id,
    output logic                            o_wb_slot_alloc,

    // Pass in the write stage
    output logic                           o_s6_valid,
    output logic                           o_s6_commit,
    output logic                           o_s6_drop,
    output logic                           o_s6_claim,
    output way_mask_t                      o_s6_claim_mask,
    output logic       [     SET_BITS-1:0] o_s6_set,
    output issue_t                         o_s6_op,
    output action_t                        o_s6_act,
    output result_t                        o_s6_res,
    output logic       [    ROW_WIDTH-1:0] o_s6_row,
    output logic       [TAG_ROW_WIDTH-1:0] o_s6_tag_row,
    output logic       [WAY_TAG_WIDTH-1:0] o_s6_new_tag,
    output logic                           o_s6_upd,
    output logic       [ WAY_ID_WIDTH-1:0] o_s6_upd_way,
    output way_state_t                     o_s6_upd_state,
    output sharers_t                       o_s6_upd_sharers,
    output logic                           o_s6_install,
    output way_mask_t                      o_s6_ded_inval,
    output way_mask_t                      o_s6_ded_retire,
    output way_mask_t                      o_s6_poison,
    output logic                           o_s6_single,
    output logic                           o_s6_occ_dec,
    output part_t                          o_s6_occ_dec_part,
    output logic                           o_s6_move,
    output logic       [ WAY_ID_WIDTH-1:0] o_s6_move_way,
    output logic       [        NODES-1:0] o_touched_plru
);

  typedef logic [SET_BITS-1:0] set_t;
  typedef logic [TAG_WIDTH-1:0] tag_t;
  typedef logic [TAG_DATA_WIDTH-1:0] tag_data_t;
  typedef logic [WAYS-1:0][WAY_TAG_WIDTH-1:0] tag_row_t;
  typedef tag_data_t [WAYS-1:0] tags_t;
  typedef way_state_t [WAYS-1:0] states_t;
  typedef sharers_t [WAYS-1:0] sharer_row_t;
  typedef logic [NODES-1:0] plru_t;

  // Set row as carried through the stages
  typedef struct packed {
    tags_t       tags;
    states_t     states;
    plru_t       plru;
    way_mask_t   prefetched;
    sharer_row_t sharers;
  } row_t;

  // Each field function reads only its own bits of the line address
  // verilator lint_off UNUSEDSIGNAL
  function automatic set_t addr_set(line_addr_t addr);
    return addr[BANK_ID_WIDTH+:SET_BITS];
  endfunction

  function automatic tag_t addr_tag(line_addr_t addr);
    return addr[LINE_ADDR_WIDTH-1-:TAG_WIDTH];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [MAX_SET_BITS-1:0] wide_set(set_t set);
    return MAX_SET_BITS'(set);
  endfunction

  // Replace a carried row when an older operation writes its set
  function automatic row_t bypass(row_t row, set_t set, logic write, set_t write_set,
                                  row_t write_row);
    return (write && write_set == set) ? write_row : row;
  endfunction

  // A set and way operation is not chained with the work on the line its way
  // holds, so it must see every change that an operation ahead makes to that
  // way after its decision read the row. Such a change makes it replay.
  function automatic logic way_written(set_t set, logic [WAY_ID_WIDTH-1:0] way, logic commit,
                                       set_t write_set, logic upd, logic [WAY_ID_WIDTH-1:0] upd_way,
                                       way_mask_t cleared);
    return commit && write_set == set && ((upd && upd_way == way) || cleared[way]);
  endfunction

  function automatic logic released(set_t set, logic release_valid,
                                    logic [MAX_SET_BITS-1:0] release_set);
    return release_valid && release_set == wide_set(set);
  endfunction

  function automatic way_mask_t merge_claim(way_mask_t busy, set_t set, logic claim,
                                            set_t claim_set, way_mask_t claim_mask);
    return (claim && claim_set == set) ? busy | claim_mask : busy;
  endfunction

  logic                           s5_valid_r;
  issue_t                         s5_op_r;
  logic                           s5_rel_r;
  row_t                           s5_row_r;
  way_mask_t                      s5_busy_r;
  logic                           s5_way_written_r;
  action_t                        s5_act_r;
  logic       [ WAY_ID_WIDTH-1:0] s5_way_r;
  way_mask_t                      s5_unusable_r;
  way_mask_t                      s5_ded_inval_r;
  way_mask_t                      s5_ded_retire_r;
  way_mask_t                      s5_double_r;
  logic                           s5_single_r;
  way_mask_t                      s5_way_mask_r;
  way_mask_t                      s5_withheld_r;
  logic                           s5_reserved_r;
  logic                           s5_closed_r;
  logic                           s5_prefetch_r;
  logic                           s5_rsp_blocked_r;
  logic       [    NUM_CORES-1:0] s5_rsp_ahead_r;
  logic                           s5_tok_blocked_r;
  logic                           s5_wb_blocked_r;

  way_mask_t                      s5_vic_wb_r;
  way_mask_t                      s5_live_r;
  logic                           s5_load_none_r;
  way_mask_t                      s5_lock_r;
  way_mask_t                      s5_part_mask_r;

  logic                           s6_valid_r;
  logic                           s6_commit_r;
  logic                           s6_drop_r;
  logic                           s6_claim_r;
  way_mask_t                      s6_claim_mask_r;
  issue_t                         s6_op_r;
  action_t                        s6_act_r;
  result_t                        s6_res_r;
  row_t                           s6_row_r;
  tag_row_t                       s6_tag_row_r;
  logic       [WAY_TAG_WIDTH-1:0] s6_new_tag_r;
  logic                           s6_upd_r;
  logic       [ WAY_ID_WIDTH-1:0] s6_upd_way_r;
  way_state_t                     s6_upd_state_r;
  sharers_t                       s6_upd_sharers_r;
  logic                           s6_install_r;
  logic                           s6_touch_r;
  way_mask_t                      s6_ded_inval_r;
  way_mask_t                      s6_ded_retire_r;
  way_mask_t                      s6_poison_r;
  logic                           s6_single_r;
  logic                           s6_occ_dec_r;
  part_t                          s6_occ_dec_part_r;
  logic                           s6_move_r;
  logic       [ WAY_ID_WIDTH-1:0] s6_move_way_r;

  set_t                           s5_set;
  logic       [CORE_ID_WIDTH-1:0] s5_core;
  way_mask_t                      s5_invalid;
  way_mask_t                      s5_cand;
  logic                           rsp_ok;
  logic                           rsp_new;
  logic                           tok_ok;
  logic                           wb_ok;
  logic                           vic_found;
  logic       [ WAY_ID_WIDTH-1:0] vic_way;
  way_mask_t                      vic_onehot;
  way_state_t                     vic_state;
  sharers_t                       vic_sharers;
  tag_data_t                      vic_tag;
  logic                           vic_valid;
  logic                           vic_live;
  logic                           vic_need_wb;
  logic                           vic_read;
  sharers_t                       vic_recall;
  line_addr_t                     vic_addr;
  way_state_t                     tgt_state;
  tag_data_t                      tgt_tag;
  logic                           ev_need_wb;
  logic                           ev_read;
  line_addr_t                     tgt_line;
  plru_t                          touched_plru;
  res_e                           s5_kind;
  logic                           s5_commit;
  logic                           s5_takes_way;
  result_t                        s5_res;
  data_cmd_t                      s5_cmd;
  way_mask_t                      s5_poison;
  logic                           s5_claim;
  way_mask_t                      s5_claim_mask;
  logic                           s5_upd;
  logic       [ WAY_ID_WIDTH-1:0] s5_upd_way;
  way_mask_t                      s5_cleared;
  logic                           ld_go;
  logic                           ld_disp;
  logic                           ld_copy;
  logic                           ld_fill;
  logic                           ld_short;
  logic                           ld_tok;
  way_mask_t                      ld_src;

  set_t                           s6_set;
  row_t                           wr_row;
  tag_row_t                       enc_row;

  assign s6_set  = addr_set(s6_op_r.addr);
  assign wr_row  = i_wr_row;
  assign enc_row = i_enc_row;

  // Take the row leaving the decision stage with this cycle's write
  row_t s4_row;

  assign s4_row = bypass(i_row, i_set, i_byp_valid, i_byp_set, wr_row);

  // Register the decision, and the reservation checks of this stage so that
  // it only combines them with the resources it finds. The busy ways and the
  // way-written check take the claim and the row change of the pass in this
  // stage here, a cycle before that pass is in the write stage, so that no
  // path runs from the write stage's registers into the decision below.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s5_valid_r <= 1'b0;
    end else begin
      s5_valid_r <= i_valid;
    end
    s5_op_r <= i_op;
    s5_rel_r <= i_rel || released(i_set, i_release_valid, i_release_set);
    s5_row_r <= s4_row;
    s5_busy_r <= merge_claim(i_busy, i_set, s5_claim, s5_set, s5_claim_mask);
    s5_act_r <= i_act;
    s5_way_r <= i_way;
    s5_unusable_r <= i_unusable;
    s5_ded_inval_r <= i_ded_inval;
    s5_ded_retire_r <= i_ded_retire;
    s5_double_r <= (i_byp_valid && i_byp_set == i_set) ? i_wr_poison : i_double;
    s5_way_written_r <= way_written(
        i_set, i_way, s6_commit_r, s6_set, s6_upd_r, s6_upd_way_r,
        s6_ded_inval_r | s6_ded_retire_r | (s6_move_r ? way_mask_t'(1) << s6_move_way_r : '0)
    ) || way_written(
        i_set, i_way, s5_commit, s5_set, s5_upd, s5_upd_way, s5_cleared
    );
    s5_single_r <= i_single != '0;
    s5_way_mask_r <= (i_op.op != OP_MNT_LOAD) ? i_way_mask[i_op.part] & ~i_way_lock :
        i_way_mask[i_op.part] & i_way_lock & (i_op.claimed ? way_mask_t'(1) << i_op.way : '1);
    s5_load_none_r <= i_op.claimed ? !(i_way_mask[i_op.part][i_op.way] && i_way_lock[i_op.way]) :
        (i_way_mask[i_op.part] & i_way_lock & ~i_retired) == '0;
    s5_lock_r <= i_way_lock;
    s5_part_mask_r <= i_way_mask[i_op.part];
    s5_withheld_r <= i_withheld;
    s5_reserved_r <= i_reserved;
    s5_closed_r <= i_closed;
    s5_prefetch_r <= i_op.op == OP_PREFETCH;
    s5_rsp_blocked_r <= !i_op.resv_rsp && i_rsp_block[i_op.src[CORE_ID_WIDTH-1:0]];
    s5_rsp_ahead_r <= i_rsp_ahead[i_op.src[CORE_ID_WIDTH-1:0]];
    // A prefetch never spends a token lent from the spare pool. A token seen
    // as own here is still own in the next cycle, or already spent.
    s5_tok_blocked_r <= !i_op.resv_tok && i_tok_block[i_op.part] ||
        i_op.op == OP_PREFETCH && !i_tok_own[i_op.part];
    s5_wb_blocked_r <= !i_op.resv_wb && i_wb_block;
  end

  // Find the ways whose eviction needs a writeback a stage ahead, so that
  // the victim's need reaches the writeback slot port through one bit
  always_ff @(posedge i_clk) begin
    for (int w = 0; w < WAYS; w++) begin
      s5_vic_wb_r[w] <= s4_row.states[w].valid && !i_ded_inval[w] &&
          (s4_row.states[w].dirty || s4_row.states[w].dir == DIR_X);
      s5_live_r[w] <= s4_row.states[w].valid && !i_ded_inval[w];
    end
  end

  assign s5_set = addr_set(s5_op_r.addr);
  assign s5_core = s5_op_r.src[CORE_ID_WIDTH-1:0];

  // Resources the pass may take. An atomic sent back as a miss answers in
  // the response slot it took the first time.
  assign rsp_new = s5_act_r.rsp && !s5_op_r.rsp_held;
  assign rsp_ok = i_rsp_slot_avail[s5_core] && !s5_rsp_blocked_r &&
      (s5_rsp_ahead_r & i_rsp_slot_avail) == '0;
  assign tok_ok = i_tok_avail[s5_op_r.part] && !s5_tok_blocked_r;
  assign wb_ok = i_wb_slot_avail && !s5_wb_blocked_r;

  // Choose the victim among unclaimed ways of the partition
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s5_invalid[w] = !s5_row_r.states[w].valid || s5_ded_inval_r[w];
    end
    s5_cand = s5_way_mask_r & ~s5_busy_r & ~s5_unusable_r;
  end

  gw_repl u_repl (
      .i_cand      (s5_cand),
      .i_invalid   (s5_invalid),
      .i_plru      (s5_row_r.plru),
      .o_found     (vic_found),
      .o_way       (vic_way),
      .o_onehot    (vic_onehot),
      .i_touch     (s6_touch_r),
      .i_touch_way (s6_upd_way_r),
      .i_touch_plru(s6_row_r.plru),
      .o_touch_plru(touched_plru)
  );

  // Victim fields
  always_comb begin
    vic_state   = s5_row_r.states[vic_way];
    vic_sharers = s5_row_r.sharers[vic_way];
    vic_tag     = s5_row_r.tags[vic_way];
    vic_valid   = vic_state.valid && !s5_ded_inval_r[vic_way];
    vic_live    = (vic_onehot & s5_live_r) != '0;
    vic_need_wb = (vic_onehot & s5_vic_wb_r) != '0;
    vic_read    = vic_valid && vic_state.dirty;
    vic_recall  = (vic_valid && vic_state.dir != DIR_I) ? vic_sharers : '0;
    vic_addr    = {vic_tag[TAG_WIDTH-1:0], s5_set, BANK_ID_WIDTH'(BANK_ID)};
  end

  // Target way of a maintenance eviction
  always_comb begin
    tgt_state = s5_row_r.states[s5_way_r];
    tgt_tag = s5_row_r.tags[s5_way_r];
    ev_need_wb = s5_act_r.evict_data && (tgt_state.dirty || tgt_state.dir == DIR_X);
    ev_read = s5_act_r.evict_data && tgt_state.dirty;
    tgt_line   = s5_op_r.by_way ? {tgt_tag[TAG_WIDTH-1:0], s5_set, BANK_ID_WIDTH'(BANK_ID)} :
        s5_op_r.addr;
  end

  // Outcome of a Load. A valid line in the chosen locked way is displaced
  // alone, and the Load replays its request pass once that eviction ends.
  // Otherwise it moves its line there or refills it. A replay whose claimed
  // way has left WAY_MASK[PART] & WAY_LOCK ends short and leaves it empty.
  assign ld_go    = s5_act_r.load && !s5_load_none_r;
  assign ld_disp  = ld_go && vic_live;
  assign ld_copy  = ld_go && !vic_live && s5_act_r.uses_way;
  assign ld_fill  = ld_go && !vic_live && !s5_act_r.uses_way;
  assign ld_short = s5_act_r.load_short || (s5_act_r.load && s5_load_none_r);
  assign ld_src   = ld_copy ? way_mask_t'(1) << s5_way_r : '0;

  // Take the token of an absent line at its first commit, which is the
  // displacement when there is one, so that the replay is never refused a
  // token after the displacement
  assign ld_tok = ld_go && !s5_act_r.uses_way && !s5_op_r.tok_taken;

  // A hit that would claim its way in a set closed to newer claims is
  // replayed. One that claims nothing (an Evict, a stale PutM) goes ahead.
  assign s5_takes_way = s5_op_r.pass == PASS_REQ && !s5_op_r.by_way && s5_act_r.uses_way &&
      (s5_act_r.claim || s5_act_r.evict);

  // Decide the outcome
  always_comb begin
    s5_kind = RES_COMMIT;
    if (s5_op_r.pass == PASS_REQ && i_stolen[s5_op_r.entry]) begin
      s5_kind = RES_RELINK;
    end else if (s5_op_r.pass == PASS_REQ && s5_act_r.uses_way && s5_busy_r[s5_way_r]) begin
      s5_kind = s5_op_r.by_way ? RES_WAIT_SET : RES_RELINK;
    end else if (s5_op_r.pass == PASS_REQ && !s5_op_r.by_way && s5_act_r.uses_way &&
                 s5_withheld_r[s5_way_r]) begin
      s5_kind = RES_REPLAY;
    end else if (s5_closed_r && s5_takes_way) begin
      s5_kind = RES_REPLAY;
    end else if (s5_op_r.pass == PASS_REQ && s5_op_r.by_way && s5_way_written_r) begin
      s5_kind = RES_REPLAY;
    end else if (rsp_new && !rsp_ok) begin
      s5_kind = RES_WAIT_RSP;
    end else if (s5_act_r.miss) begin
      if (!tok_ok) begin
        s5_kind = RES_WAIT_TOKEN;
      end else if (!vic_found) begin
        s5_kind = RES_WAIT_SET;
      end else if (vic_need_wb && !wb_ok) begin
        s5_kind = RES_WAIT_WB;
      end
    end else if (ld_go) begin
      if (ld_tok && !tok_ok) begin
        s5_kind = RES_WAIT_TOKEN;
      end else if (!vic_found) begin
        s5_kind = RES_WAIT_SET;
      end else if (ld_disp && vic_need_wb && !wb_ok) begin
        s5_kind = RES_WAIT_WB;
      end
    end else if ((s5_act_r.refill_only || s5_act_r.wb_only) && !tok_ok) begin
      s5_kind = RES_WAIT_TOKEN;
    end else if (s5_act_r.wb_only && !wb_ok) begin
      s5_kind = RES_WAIT_WB;
    end else if (s5_act_r.evict && ev_need_wb && !wb_ok) begin
      s5_kind = RES_WAIT_WB;
    end
    s5_commit = s5_valid_r && s5_kind == RES_COMMIT;
  end

  // Build the result for the tracker
  always_comb begin
    s5_res              = '0;
    s5_res.entry        = s5_op_r.entry;
    s5_res.kind         = s5_kind;
    s5_res.next         = ld_disp ? NX_DISP : ld_fill ? NX_MISS : s5_act_r.next;
    s5_res.set          = wide_set(s5_set);
    s5_res.set_released = s5_rel_r || released(s5_set, i_release_valid, i_release_set);
    s5_res.claim        = s5_act_r.claim || s5_act_r.miss || s5_act_r.evict || ld_go;
    s5_res.way          = (s5_act_r.miss || s5_act_r.load) ? vic_way : s5_way_r;
    s5_res.data_cmd     = s5_commit && o_cmd_valid;
    s5_res.nodata       = s5_act_r.nodata;
    s5_res.nodata_op    = s5_act_r.nodata_op;
    s5_res.snoop_mask   = s5_act_r.snoop_mask;
    s5_res.snoop_op     = s5_act_r.snoop_op;
    s5_res.err_grant    = s5_act_r.err_grant;
    s5_res.wb_slot      = i_wb_slot_id;
    s5_res.refill       = s5_act_r.miss || s5_act_r.refill_only || ld_fill;
    s5_res.load_short   = ld_short;
    s5_res.tok_taken    = ld_disp && ld_tok;
    s5_res.no_fetch     = s5_act_r.no_fetch;
    s5_res.vic_addr     = tgt_line;
    s5_res.early        = s5_act_r.early;
    s5_res.rsp_slot     = s5_op_r.rsp_held ? s5_op_r.rsp_slot : i_rsp_slot_id;
    if (s5_act_r.miss || ld_go) begin
      s5_res.vic_valid   = vic_valid;
      s5_res.vic_hold    = vic_valid;
      s5_res.vic_addr    = vic_addr;
      s5_res.vic_part    = vic_tag[TAG_DATA_WIDTH-1-:PART_WIDTH];
      s5_res.vic_read    = vic_read;
      s5_res.vic_wb      = vic_need_wb;
      s5_res.recall_mask = vic_recall;
    end else if (s5_act_r.evict) begin
      s5_res.vic_valid   = 1'b1;
      s5_res.vic_hold    = s5_op_r.by_way;
      s5_res.vic_part    = tgt_tag[TAG_DATA_WIDTH-1-:PART_WIDTH];
      s5_res.vic_read    = ev_read;
      s5_res.vic_wb      = ev_need_wb;
      s5_res.recall_mask = s5_act_r.snoop_mask;
      s5_res.snoop_mask  = '0;
    end else if (s5_act_r.wb_only) begin
      // The entry's own line, written around the array into the slot
      s5_res.vic_valid = 1'b1;
      s5_res.vic_addr  = s5_op_r.addr;
      s5_res.vic_part  = s5_op_r.part;
      s5_res.vic_read  = 1'b1;
      s5_res.vic_wb    = 1'b1;
    end
  end

  // Data command of the pass
  always_comb begin
    s5_cmd            = '0;
    s5_cmd.kind       = s5_act_r.dc_kind;
    s5_cmd.entry      = s5_op_r.entry;
    s5_cmd.set        = wide_set(s5_set);
    s5_cmd.way        = s5_way_r;
    s5_cmd.rsp_en     = s5_act_r.rsp;
    s5_cmd.rsp_slot   = s5_op_r.rsp_held ? s5_op_r.rsp_slot : i_rsp_slot_id;
    s5_cmd.wb_slot    = i_wb_slot_id;
    s5_cmd.addr       = s5_op_r.addr;
    s5_cmd.io_err     = s5_act_r.io_err;
    s5_cmd.clean_base = s5_act_r.clean_base;
    s5_cmd.at_slot    = s5_op_r.at_slot;
    o_cmd_valid       = s5_commit && s5_act_r.dc;
    if ((s5_act_r.miss || ld_disp) && vic_read) begin
      s5_cmd.kind = DC_READ_WB;
      s5_cmd.way  = vic_way;
      s5_cmd.addr = vic_addr;
      o_cmd_valid = s5_commit;
    end else if (ld_copy) begin
      s5_cmd.kind    = DC_COPY;
      s5_cmd.way     = vic_way;
      s5_cmd.src_way = s5_way_r;
      o_cmd_valid    = s5_commit;
    end else if (s5_act_r.evict && ev_read) begin
      s5_cmd.kind = DC_READ_WB;
      s5_cmd.addr = tgt_line;
      o_cmd_valid = s5_commit;
    end
  end

  assign o_cmd = s5_cmd;

  // Claim of the pass, and the ways it changes, for the registers that take
  // them a cycle ahead of the write stage. A move claims its source way as
  // well for the passes behind it, because they read the row before its
  // write and could otherwise choose the line as a victim in its old way.
  assign s5_claim = s5_commit && s5_res.claim;
  assign s5_claim_mask = !s5_claim ? '0 :
      (s5_act_r.miss || s5_act_r.load) ? vic_onehot | ld_src : way_mask_t'(1) << s5_way_r;
  assign s5_upd = s5_act_r.miss || s5_act_r.upd || ld_go;
  assign s5_upd_way = (s5_act_r.miss || s5_act_r.load) ? vic_way : s5_way_r;
  assign s5_cleared = ((s5_ded_inval_r | s5_ded_retire_r) & ~s5_busy_r) | ld_src;

  // Claim slots and tokens
  assign o_tok_spend = s5_commit &&
      (s5_act_r.miss || s5_act_r.refill_only || s5_act_r.wb_only || ld_tok);
  assign o_tok_part = s5_op_r.part;
  assign o_wb_slot_alloc  = s5_commit &&
      (((s5_act_r.miss || ld_disp) && vic_need_wb) || (s5_act_r.evict && ev_need_wb) ||
       s5_act_r.wb_only);
  assign o_rsp_slot_alloc = s5_commit && rsp_new;
  assign o_rsp_slot_core = s5_core;

  always_comb begin
    o_rsp_slot_hdr              = '0;
    o_rsp_slot_hdr.op           = s5_act_r.rsp_op;
    o_rsp_slot_hdr.txn          = s5_op_r.txn;
    o_rsp_slot_hdr.l2_txn.bank  = BANK_ID_WIDTH'(BANK_ID);
    o_rsp_slot_hdr.l2_txn.entry = s5_op_r.entry;
    o_rsp_slot_hdr.err          = s5_act_r.rsp_err;
  end

  // Keep the error of a held way in the written row. Its line is known only
  // to the entry that holds it, so a fresh code over the wrong tag would make
  // the way hit for another line once the entry frees.
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s5_poison[w] = s5_double_r[w] && s5_row_r.states[w].valid &&
          !((s5_ded_inval_r[w] || s5_ded_retire_r[w]) && !s5_busy_r[w]);
    end
  end

  // Encode the tag row and the installed tag a stage ahead of the write
  tag_data_t                       new_tag;
  logic      [TAG_CHECK_WIDTH-1:0] new_check;

  assign new_tag = {s5_op_r.part, addr_tag(s5_op_r.addr)};

  gw_secded_enc #(
      .DATA_WIDTH(TAG_DATA_WIDTH)
  ) u_new_tag_enc (
      .i_data (new_tag),
      .o_check(new_check)
  );

  // Row change carried to the write stage. A prefetch that would be refused
  // or replayed is dropped instead. It commits nothing here, and the write
  // stage turns its result into a free, so that no path from this stage's
  // decision to the tracker grows.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s6_valid_r      <= 1'b0;
      s6_commit_r     <= 1'b0;
      s6_drop_r       <= 1'b0;
      s6_move_r       <= 1'b0;
      s6_claim_r      <= 1'b0;
      s6_claim_mask_r <= '0;
    end else begin
      s6_valid_r      <= s5_valid_r;
      s6_commit_r     <= s5_commit;
      s6_drop_r       <= s5_valid_r && s5_prefetch_r && s5_kind != RES_COMMIT;
      s6_claim_r      <= s5_claim;
      s6_claim_mask_r <= s5_claim_mask;
      s6_move_r       <= s5_commit && ld_copy;
    end
    s6_move_way_r     <= s5_way_r;
    s6_op_r           <= s5_op_r;
    s6_res_r          <= s5_res;
    s6_act_r          <= s5_act_r;
    s6_row_r          <= bypass(s5_row_r, s5_set, i_byp_valid, i_byp_set, wr_row);
    s6_tag_row_r      <= (i_byp_valid && i_byp_set == s5_set) ? i_wr_tag_row : enc_row;
    s6_poison_r       <= (i_byp_valid && i_byp_set == s5_set) ? i_wr_poison : s5_poison;
    s6_new_tag_r      <= {new_check, new_tag};
    s6_ded_inval_r    <= s5_ded_inval_r & ~s5_busy_r;
    s6_ded_retire_r   <= s5_ded_retire_r & ~s5_busy_r;
    s6_single_r       <= s5_single_r;
    s6_install_r      <= s5_act_r.install || ld_copy;
    s6_touch_r        <= s5_act_r.touch || ld_copy;
    s6_occ_dec_r      <= 1'b0;
    s6_occ_dec_part_r <= vic_tag[TAG_DATA_WIDTH-1-:PART_WIDTH];
    if (ld_copy) begin
      s6_upd_r          <= 1'b1;
      s6_upd_way_r      <= vic_way;
      s6_upd_state_r    <= tgt_state;
      s6_upd_sharers_r  <= s5_row_r.sharers[s5_way_r];
      s6_occ_dec_r      <= 1'b1;
      s6_occ_dec_part_r <= tgt_tag[TAG_DATA_WIDTH-1-:PART_WIDTH];
    end else if (s5_act_r.miss || ld_go) begin
      s6_upd_r         <= 1'b1;
      s6_upd_way_r     <= vic_way;
      s6_upd_state_r   <= '0;
      s6_upd_sharers_r <= '0;
      s6_occ_dec_r     <= vic_valid;
    end else begin
      s6_upd_r         <= s5_act_r.upd;
      s6_upd_way_r     <= s5_way_r;
      s6_upd_state_r   <= s5_act_r.upd_state;
      s6_upd_sharers_r <= s5_act_r.upd_sharers;
      if (s5_act_r.evict || s5_act_r.drop) begin
        s6_occ_dec_r      <= (s5_act_r.evict_inval || s5_act_r.drop) && tgt_state.valid;
        s6_occ_dec_part_r <= tgt_tag[TAG_DATA_WIDTH-1-:PART_WIDTH];
      end
    end
  end


  assign o_s5_valid        = s5_valid_r;
  assign o_s5_set          = s5_set;
  assign o_s5_tags         = s5_row_r.tags;
  assign o_s5_poison       = s5_poison;
  assign o_s5_claim        = s5_claim;
  assign o_s5_claim_mask   = s5_claim_mask;
  assign o_s6_valid        = s6_valid_r;
  assign o_s6_commit       = s6_commit_r;
  assign o_s6_drop         = s6_drop_r;
  assign o_s6_claim        = s6_claim_r;
  assign o_s6_claim_mask   = s6_claim_mask_r;
  assign o_s6_set          = s6_set;
  assign o_s6_op           = s6_op_r;
  assign o_s6_act          = s6_act_r;
  assign o_s6_res          = s6_res_r;
  assign o_s6_row          = s6_row_r;
  assign o_s6_tag_row      = s6_tag_row_r;
  assign o_s6_new_tag      = s6_new_tag_r;
  assign o_s6_upd          = s6_upd_r;
  assign o_s6_upd_way      = s6_upd_way_r;
  assign o_s6_upd_state    = s6_upd_state_r;
  assign o_s6_upd_sharers  = s6_upd_sharers_r;
  assign o_s6_install      = s6_install_r;
  assign o_s6_ded_inval    = s6_ded_inval_r;
  assign o_s6_ded_retire   = s6_ded_retire_r;
  assign o_s6_poison       = s6_poison_r;
  assign o_s6_single       = s6_single_r;
  assign o_s6_occ_dec      = s6_occ_dec_r;
  assign o_s6_occ_dec_part = s6_occ_dec_part_r;
  assign o_s6_move         = s6_move_r;
  assign o_s6_move_way     = s6_move_way_r;
  assign o_touched_plru    = touched_plru;

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_commit_way_unclaimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_op_r.pass == PASS_REQ && s5_act_r.uses_way |-> !s5_busy_r[s5_way_r]);

  a_victim_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_valid_r |-> vic_onehot == way_mask_t'(1) << vic_way);

  a_victim_wb :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_valid_r |-> vic_need_wb == (vic_valid && (vic_state.dirty || vic_state.dir == DIR_X)));

  a_victim_unclaimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && (s5_act_r.miss || (ld_go && !s5_op_r.claimed)) |->
    !s5_busy_r[vic_way] && !s5_unusable_r[vic_way]);

  a_withheld_not_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_act_r.miss |-> !s5_withheld_r[vic_way]);

  a_withheld_not_decided :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_op_r.pass == PASS_REQ && !s5_op_r.by_way && s5_act_r.uses_way |->
    !s5_withheld_r[s5_way_r]);

  a_reserved_no_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_reserved_r |-> !s5_act_r.miss);

  a_closed_no_claim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_closed_r && s5_op_r.pass == PASS_REQ && !s5_op_r.by_way |-> !s5_res.claim);

  a_victim_in_mask :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_act_r.miss |-> s5_way_mask_r[vic_way]);

  a_rsp_slot_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_slot_alloc |-> i_rsp_slot_avail[o_rsp_slot_core]);

  a_wb_slot_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wb_slot_alloc |-> i_wb_slot_avail);

  a_token_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tok_spend |-> i_tok_avail[o_tok_part]);

  // Only a full-line write miss takes a slot for its own line, and the
  // tracker marks that slot's commit as paid from the entry's operation
  a_write_miss_pays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_act_r.wb_only |-> s5_op_r.op == OP_IO_WRITE_FULL && o_tok_spend);

  a_no_fetch_stash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_act_r.no_fetch |-> s5_act_r.miss && s5_op_r.op == OP_IO_STASH_FULL);

  a_io_no_rsp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_valid_r && int'(s5_op_r.src) == ADM_SRC_IO |-> !s5_act_r.rsp && !s5_act_r.nodata);

  // The write stage's commit and claim are registered from this stage's
  // and must match the result they are registered with. Only a move adds
  // its source way to the claimed way.
  a_s6_commit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s6_commit_r == (s6_valid_r && s6_res_r.kind == RES_COMMIT) &&
    s6_claim_r == (s6_commit_r && s6_res_r.claim) &&
    s6_claim_mask_r == (s6_claim_r ? (way_mask_t'(1) << s6_res_r.way) |
                        (s6_move_r ? way_mask_t'(1) << s6_move_way_r : '0) : '0));

  // Way locking
  a_miss_victim_unlocked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_act_r.miss |-> !s5_lock_r[vic_way]);

  a_load_target_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && ld_go && !s5_op_r.claimed |->
    s5_lock_r[vic_way] && s5_part_mask_r[vic_way] && !s5_busy_r[vic_way] &&
    !s5_unusable_r[vic_way]);

  a_load_replay_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && ld_go && s5_op_r.claimed |-> vic_way == s5_op_r.way && !vic_live);

  a_move_claims_both :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && ld_copy |-> vic_way != s5_way_r &&
    s5_claim_mask == ((way_mask_t'(1) << vic_way) | (way_mask_t'(1) << s5_way_r)) &&
    s5_res.way == vic_way && !s5_lock_r[s5_way_r]);

  a_load_token_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_tok_spend && s5_op_r.op == OP_MNT_LOAD |-> (ld_fill || ld_disp) && !s5_op_r.tok_taken);

  a_load_fill_has_token :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && ld_fill |-> o_tok_spend || s5_op_r.tok_taken);

  a_load_replay_locked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && ld_go && s5_op_r.claimed |-> s5_lock_r[vic_way] && s5_part_mask_r[vic_way]);

  // Prefetches
  a_prefetch_no_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_valid_r && s5_prefetch_r |->
    !s5_act_r.rsp && !s5_act_r.nodata && !s5_act_r.touch && !o_rsp_slot_alloc &&
    !s5_op_r.resv_rsp && !s5_op_r.resv_tok && !s5_op_r.resv_wb);

  a_prefetch_victim :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && s5_prefetch_r && s5_op_r.pass == PASS_REQ && s5_act_r.miss |->
    o_tok_spend && s5_way_mask_r[vic_way] && !s5_lock_r[vic_way]);

  c_prefetch_drop_hit :
  cover property (@(posedge i_clk) i_rst_n && s5_valid_r && s5_prefetch_r &&
    s5_op_r.pass == PASS_REQ && s5_act_r.uses_way);

  c_prefetch_drop_retired :
  cover property (@(posedge i_clk) i_rst_n && s5_valid_r && s5_prefetch_r &&
    s5_op_r.pass == PASS_REQ && !s5_act_r.uses_way && !s5_act_r.miss);

  c_prefetch_drop_token :
  cover property (@(posedge i_clk) i_rst_n && s5_valid_r && s5_prefetch_r &&
    s5_kind == RES_WAIT_TOKEN);

  c_prefetch_drop_set :
  cover property (@(posedge i_clk) i_rst_n && s5_valid_r && s5_prefetch_r &&
    s5_kind == RES_WAIT_SET);

  c_prefetch_drop_wb :
  cover property (@(posedge i_clk) i_rst_n && s5_valid_r && s5_prefetch_r &&
    s5_kind == RES_WAIT_WB);

  c_prefetch_drop_replay :
  cover property (@(posedge i_clk) i_rst_n && s5_valid_r && s5_prefetch_r &&
    (s5_kind == RES_RELINK || s5_kind == RES_REPLAY));

  c_prefetch_recall :
  cover property (@(posedge i_clk) i_rst_n && s5_commit && s5_prefetch_r &&
    s5_act_r.miss && vic_recall != '0);

  a_io_miss_no_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s5_commit && (s5_act_r.refill_only || s5_act_r.wb_only) |->
    !s5_res.claim && !s5_act_r.miss && !s5_act_r.upd && !s5_act_r.install);

`endif

endmodule
