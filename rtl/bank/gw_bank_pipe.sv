// Bank lookup pipeline

module gw_bank_pipe
  import gw_pkg::*;
  import gw_bank_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS,
    parameter int BANK_ID = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    output logic o_init_done,

    input way_mask_t [NUM_PARTS-1:0] i_way_mask,
    input way_mask_t                 i_way_lock,

    // Issue from the tracker
    input  logic   i_issue_valid,
    input  issue_t i_issue,
    output logic   o_issue_take,

    // Busy and withheld ways of the set in the second stage
    output logic      [MAX_SET_BITS-1:0] o_busy_set,
    output trk_id_t                      o_busy_entry,
    input  way_mask_t                    i_busy_mask,
    input  way_mask_t                    i_withheld_mask,
    input  logic                         i_set_reserved,
    input  logic                         i_set_closed,
    input  logic                         i_release_valid,
    input  logic      [MAX_SET_BITS-1:0] i_release_set,

    // Pass results to the tracker, and heads that must give up their line
    output logic                      o_res_valid,
    output result_t                   o_res,
    input  logic    [TRK_ENTRIES-1:0] i_stolen,

    // Data commands
    output logic                           o_cmd_valid,
    output data_cmd_t                      o_cmd,
    input  logic      [CMD_FREE_WIDTH-1:0] i_cmd_free,

    // Resources reserved for waiting entries
    input logic [NUM_CORES-1:0]                i_rsp_block,
    input logic [NUM_CORES-1:0][NUM_CORES-1:0] i_rsp_ahead,
    input logic [NUM_PARTS-1:0]                i_tok_block,
    input logic                                i_wb_block,

    // Memory tokens
    input  logic  [NUM_PARTS-1:0] i_tok_avail,
    input  logic  [NUM_PARTS-1:0] i_tok_own,
    output logic                  o_tok_spend,
    output part_t                 o_tok_part,

    // Response slots
    input  logic       [     NUM_CORES-1:0] i_rsp_slot_avail,
    input  logic       [RSP_SLOT_WIDTH-1:0] i_rsp_slot_id,
    output logic                            o_rsp_slot_alloc,
    output logic       [ CORE_ID_WIDTH-1:0] o_rsp_slot_core,
    output rspdn_hdr_t                      o_rsp_slot_hdr,

    // Writeback slots
    input  logic                     i_wb_slot_avail,
    input  logic [WB_SLOT_WIDTH-1:0] i_wb_slot_id,
    output logic                     o_wb_slot_alloc,

    // Refill reads
    output logic       o_rd_valid,
    output trk_id_t    o_rd_entry,
    output line_addr_t o_rd_addr,
    output part_t      o_rd_part,

    // Events
    output logic     o_err_valid,
    output err_evt_t o_err,
    output logic     o_occ_inc,
    output part_t    o_occ_inc_part,
    output logic     o_occ_dec,
    output part_t    o_occ_dec_part,
    output logic     o_miss,
    output part_t    o_miss_part,
    output logic     o_lock_replaced,

    // Prefetch training and counting event
    output logic      o_pf_event_valid,
    output pf_event_t o_pf_event
);

  localparam int SET_BITS = $clog2(SETS);
  localparam int TAG_WIDTH = LINE_ADDR_WIDTH - BANK_ID_WIDTH - SET_BITS;
  localparam int TAG_DATA_WIDTH = TAG_WIDTH + PART_WIDTH;
  localparam int TAG_CHECK_WIDTH = secded_check_bits(TAG_DATA_WIDTH);
  localparam int WAY_TAG_WIDTH = TAG_DATA_WIDTH + TAG_CHECK_WIDTH;
  localparam int NODES = WAYS - 1;
  localparam int STATE_WIDTH = $bits(way_state_t);
  localparam int STATE_ROW_WIDTH = WAYS * STATE_WIDTH + NODES + WAYS;
  localparam int SHARER_ROW_WIDTH = WAYS * NUM_CORES;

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

  // ---------------------------------------------------------------------
  // Initialization sweep and row writes

  logic     init_done_r;
  set_t     init_set_r;
  logic     wr_valid;
  logic     byp_valid;
  set_t     byp_set;
  row_t     wr_row;
  tag_row_t wr_tag_row;
  logic     wr_prev_valid;
  set_t     wr_prev_set;
  row_t     wr_prev_row;
  tag_row_t wr_prev_tag_row;
  set_t     wr_tag_set;
  set_t     wr_state_set;
  set_t     wr_sharer_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_set_r  <= '0;
    end else if (!init_done_r) begin
      init_set_r <= init_set_r + 1'b1;
      if (init_set_r == set_t'(SETS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign o_init_done = init_done_r;

  // ---------------------------------------------------------------------
  // Stage registers

  logic                           s2_valid_r;
  issue_t                         s2_op_r;
  logic                           s2_rel_r;

  logic                           s3_valid_r;
  issue_t                         s3_op_r;
  logic                           s3_rel_r;
  tag_row_t                       s3_tag_row_r;
  row_t                           s3_row_r;
  way_mask_t                      s3_busy_r;

  logic                           s4_valid_r;
  issue_t                         s4_op_r;
  logic                           s4_rel_r;
  row_t                           s4_row_r;
  way_mask_t                      s4_single_r;
  way_mask_t                      s4_double_r;
  way_mask_t                      s4_busy_r;

  way_mask_t                      s3_withheld_r;
  way_mask_t                      s4_withheld_r;
  logic                           s3_reserved_r;
  logic                           s4_reserved_r;
  logic                           s3_closed_r;
  logic                           s4_closed_r;

  // Pass in the commit stage, and the one in the write stage
  logic                           s5_valid;
  set_t                           s5_set;
  tags_t                          s5_tags;
  way_mask_t                      s5_poison;
  logic                           s5_claim;
  way_mask_t                      s5_claim_mask;
  logic                           s6_valid;
  logic                           s6_commit;
  logic                           s6_drop;
  logic                           s6_claim;
  way_mask_t                      s6_claim_mask;
  set_t                           s6_set;
  // The write stage uses a few fields of the operation and of its decision
  // verilator lint_off UNUSEDSIGNAL
  issue_t                         s6_op;
  action_t                        s6_act;
  // verilator lint_on UNUSEDSIGNAL
  result_t                        s6_res;
  row_t                           s6_row;
  tag_row_t                       s6_tag_row;
  logic       [WAY_TAG_WIDTH-1:0] s6_new_tag;
  logic                           s6_upd;
  logic       [ WAY_ID_WIDTH-1:0] s6_upd_way;
  way_state_t                     s6_upd_state;
  sharers_t                       s6_upd_sharers;
  logic                           s6_install;
  way_mask_t                      s6_ded_inval;
  way_mask_t                      s6_ded_retire;
  way_mask_t                      s6_poison;
  logic                           s6_single;
  logic                           s6_occ_dec;
  part_t                          s6_occ_dec_part;
  logic                           s6_move;
  logic       [ WAY_ID_WIDTH-1:0] s6_move_way;
  plru_t                          touched_plru;
  way_mask_t                      wr_poison;

  // Merge the claim made in the cycle before by the operation ahead
  function automatic way_mask_t merge_claim(way_mask_t busy, set_t set, logic claim,
                                            set_t claim_set, way_mask_t claim_mask);
    return (claim && claim_set == set) ? busy | claim_mask : busy;
  endfunction

  function automatic logic released(set_t set, logic release_valid,
                                    logic [MAX_SET_BITS-1:0] release_set);
    return release_valid && release_set == wide_set(set);
  endfunction

  // ---------------------------------------------------------------------
  // Stage 1: issue and array read

  logic [2:0] in_flight;

  assign in_flight = 3'(s2_valid_r) + 3'(s3_valid_r) + 3'(s4_valid_r) + 3'(s5_valid);

  // Issue only while the data command queue can take every pass ahead
  assign o_issue_take = i_issue_valid && init_done_r && (32'(i_cmd_free) > 32'(in_flight));

  tag_row_t ram_tag_rd;
  logic [STATE_ROW_WIDTH-1:0] ram_state_rd;
  logic [SHARER_ROW_WIDTH-1:0] ram_sharer_rd;
  logic [STATE_ROW_WIDTH-1:0] wr_state_data;
  logic [SHARER_ROW_WIDTH-1:0] wr_sharer_data;
  set_t rd_set;

  assign rd_set         = addr_set(i_issue.addr);
  assign wr_state_data  = {wr_row.prefetched, wr_row.plru, wr_row.states};
  assign wr_sharer_data = wr_row.sharers;

  gw_ram_2p #(
      .DEPTH(SETS),
      .WIDTH(WAYS * WAY_TAG_WIDTH)
  ) u_tag_ram (
      .i_clk    (i_clk),
      .i_rd_en  (o_issue_take),
      .i_rd_addr(rd_set),
      .o_rd_data(ram_tag_rd),
      .i_wr_en  (wr_valid),
      .i_wr_addr(wr_tag_set),
      .i_wr_data(wr_tag_row)
  );

  gw_ram_2p #(
      .DEPTH(SETS),
      .WIDTH(STATE_ROW_WIDTH)
  ) u_state_ram (
      .i_clk    (i_clk),
      .i_rd_en  (o_issue_take),
      .i_rd_addr(rd_set),
      .o_rd_data(ram_state_rd),
      .i_wr_en  (wr_valid),
      .i_wr_addr(wr_state_set),
      .i_wr_data(wr_state_data)
  );

  gw_ram_2p #(
      .DEPTH(SETS),
      .WIDTH(SHARER_ROW_WIDTH)
  ) u_sharer_ram (
      .i_clk    (i_clk),
      .i_rd_en  (o_issue_take),
      .i_rd_addr(rd_set),
      .o_rd_data(ram_sharer_rd),
      .i_wr_en  (wr_valid),
      .i_wr_addr(wr_sharer_set),
      .i_wr_data(wr_sharer_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= o_issue_take;
    end
    s2_op_r  <= i_issue;
    s2_rel_r <= released(rd_set, i_release_valid, i_release_set);
  end

  // ---------------------------------------------------------------------
  // Stage 2: array outputs and the busy ways of the set

  set_t      s2_set;
  row_t      s2_row;
  tag_row_t  s2_tag_row;
  way_mask_t s2_busy;

  assign s2_set       = addr_set(s2_op_r.addr);
  assign s2_busy      = merge_claim(i_busy_mask, s2_set, s6_claim, s6_set, s6_claim_mask);
  assign o_busy_set   = wide_set(s2_set);
  assign o_busy_entry = s2_op_r.entry;

  // Take rows written since the read
  always_comb begin
    s2_tag_row        = ram_tag_rd;
    s2_row            = '0;
    s2_row.states     = ram_state_rd[WAYS*STATE_WIDTH-1:0];
    s2_row.plru       = ram_state_rd[WAYS*STATE_WIDTH+:NODES];
    s2_row.prefetched = ram_state_rd[STATE_ROW_WIDTH-1-:WAYS];
    s2_row.sharers    = ram_sharer_rd;
    if (byp_valid && byp_set == s2_set) begin
      s2_tag_row = wr_tag_row;
      s2_row     = wr_row;
    end else if (wr_prev_valid && wr_prev_set == s2_set) begin
      s2_tag_row = wr_prev_tag_row;
      s2_row     = wr_prev_row;
    end
  end

  // Merge into the busy ways the claims of the write stage and of the commit
  // stage. Each later stage merges only the commit stage's claim, and only
  // into its next register, so the decision reads the busy ways from a
  // register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
    s3_op_r      <= s2_op_r;
    s3_rel_r     <= s2_rel_r || released(s2_set, i_release_valid, i_release_set);
    s3_tag_row_r <= s2_tag_row;
    s3_row_r     <= s2_row;
    s3_busy_r    <= merge_claim(s2_busy, s2_set, s5_claim, s5_set, s5_claim_mask);
  end

  // ---------------------------------------------------------------------
  // Stage 3: tag correction

  set_t      s3_set;
  tags_t     s3_tags;
  way_mask_t s3_single;
  way_mask_t s3_double;
  tag_row_t  enc_row;

  assign s3_set = addr_set(s3_op_r.addr);

  // Correct the row as read, and encode the row of stage 5 for the write
  gw_tag_ecc #(
      .TAG_DATA_WIDTH(TAG_DATA_WIDTH)
  ) u_tag_ecc (
      .i_dec_row   (s3_tag_row_r),
      .o_dec_tags  (s3_tags),
      .o_dec_single(s3_single),
      .o_dec_double(s3_double),
      .i_enc_tags  (s5_tags),
      .i_enc_poison(s5_poison),
      .o_enc_row   (enc_row)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s4_valid_r <= 1'b0;
    end else begin
      s4_valid_r <= s3_valid_r;
    end
    s4_op_r   <= s3_op_r;
    s4_rel_r  <= s3_rel_r || released(s3_set, i_release_valid, i_release_set);
    s4_busy_r <= merge_claim(s3_busy_r, s3_set, s5_claim, s5_set, s5_claim_mask);
    if (byp_valid && byp_set == s3_set) begin
      s4_row_r    <= wr_row;
      s4_single_r <= '0;
      s4_double_r <= wr_poison;
    end else begin
      s4_row_r      <= s3_row_r;
      s4_row_r.tags <= s3_tags;
      s4_single_r   <= s3_single;
      s4_double_r   <= s3_double;
    end
  end

  // ---------------------------------------------------------------------
  // Stage 4: way compare and protocol decision

  set_t                          s4_set;
  way_mask_t                     s4_held;
  way_mask_t                     s4_hit_vec;
  logic                          s4_hit;
  logic                          s4_hit_locked;
  logic       [WAY_ID_WIDTH-1:0] s4_way;
  way_state_t                    s4_state;
  sharers_t                      s4_sharers;
  way_mask_t                     s4_retired;
  way_mask_t                     s4_ded_inval;
  way_mask_t                     s4_ded_retire;
  way_mask_t                     s4_unusable;
  way_mask_t                     s4_own_empty;
  action_t                       s4_act;

  assign s4_set = addr_set(s4_op_r.addr);
  assign s4_hit_locked = (s4_hit_vec & i_way_lock) != '0;

  // A follow-up pass holds its own way, which the busy mask leaves out
  assign s4_held = (s4_op_r.pass != PASS_REQ) ? s4_busy_r | (way_mask_t'(1) << s4_op_r.way) :
      s4_busy_r;

  // Compare tags and pick the target way
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      s4_hit_vec[w] = s4_row_r.states[w].valid && !s4_double_r[w] &&
          s4_row_r.tags[w][TAG_WIDTH-1:0] == addr_tag(s4_op_r.addr);
      s4_retired[w] = !s4_row_r.states[w].valid && s4_row_r.states[w].dirty;
      s4_ded_inval[w] = s4_double_r[w] && s4_row_r.states[w].valid && !s4_held[w] &&
          !s4_row_r.states[w].dirty && s4_row_r.states[w].dir == DIR_I &&
          s4_row_r.sharers[w] == '0;
      s4_ded_retire[w] = s4_double_r[w] && s4_row_r.states[w].valid && !s4_held[w] &&
          !s4_ded_inval[w];
    end
    if (s4_op_r.pass != PASS_REQ || s4_op_r.by_way) begin
      s4_way = s4_op_r.way;
      s4_hit = s4_op_r.pass != PASS_REQ || (s4_row_r.states[s4_way].valid && !s4_double_r[s4_way]);
    end else begin
      s4_way = way_index(s4_hit_vec);
      s4_hit = s4_hit_vec != '0;
    end
    s4_state   = s4_row_r.states[s4_way];
    s4_sharers = s4_row_r.sharers[s4_way];
  end

  gw_protocol u_protocol (
      .i_pass       (s4_op_r.pass),
      .i_op         (s4_op_r.op),
      .i_src        (s4_op_r.src),
      .i_by_way     (s4_op_r.by_way),
      .i_hit        (s4_hit),
      .i_hit_locked (s4_hit_locked),
      .i_state      (s4_state),
      .i_sharers    (s4_sharers),
      .i_set_retired((s4_retired | s4_ded_retire) != '0),
      .i_snoop_data (s4_op_r.snoop_data),
      .i_owner_kept (s4_op_r.owner_kept),
      .i_fill_err   (s4_op_r.fill_err),
      .o_act        (s4_act)
  );

  // Ways that the commit stage must not choose as a victim. A Load replay
  // keeps its own emptied way despite a double-bit tag error, because its
  // install writes a fresh code and no other pass can free the way.
  assign s4_own_empty = (s4_op_r.claimed && !s4_row_r.states[s4_op_r.way].valid) ?
      way_mask_t'(1) << s4_op_r.way : '0;
  assign s4_unusable = s4_retired | s4_ded_retire | (s4_double_r & ~s4_ded_inval & ~s4_own_empty) |
      s4_withheld_r | {WAYS{s4_reserved_r}};

  // Carry the withheld ways and the set reservation to the commit stage
  always_ff @(posedge i_clk) begin
    s3_withheld_r <= i_withheld_mask;
    s4_withheld_r <= s3_withheld_r;
    s3_reserved_r <= i_set_reserved;
    s4_reserved_r <= s3_reserved_r;
    s3_closed_r   <= i_set_closed;
    s4_closed_r   <= s3_closed_r;
  end

  // ---------------------------------------------------------------------
  // Stage 5: claimed-way check, victim choice and commit

  gw_pipe_commit #(
      .SETS   (SETS),
      .BANK_ID(BANK_ID)
  ) u_commit (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_way_mask       (i_way_mask),
      .i_way_lock       (i_way_lock),
      .i_valid          (s4_valid_r),
      .i_op             (s4_op_r),
      .i_set            (s4_set),
      .i_rel            (s4_rel_r),
      .i_row            (s4_row_r),
      .i_busy           (s4_busy_r),
      .i_act            (s4_act),
      .i_way            (s4_way),
      .i_unusable       (s4_unusable),
      .i_retired        (s4_retired | s4_ded_retire),
      .i_ded_inval      (s4_ded_inval),
      .i_ded_retire     (s4_ded_retire),
      .i_double         (s4_double_r),
      .i_single         (s4_single_r),
      .i_withheld       (s4_withheld_r),
      .i_reserved       (s4_reserved_r),
      .i_closed         (s4_closed_r),
      .o_s5_valid       (s5_valid),
      .o_s5_set         (s5_set),
      .o_s5_tags        (s5_tags),
      .o_s5_poison      (s5_poison),
      .o_s5_claim       (s5_claim),
      .o_s5_claim_mask  (s5_claim_mask),
      .i_enc_row        (enc_row),
      .i_byp_valid      (byp_valid),
      .i_byp_set        (byp_set),
      .i_wr_row         (wr_row),
      .i_wr_tag_row     (wr_tag_row),
      .i_wr_poison      (wr_poison),
      .i_release_valid  (i_release_valid),
      .i_release_set    (i_release_set),
      .i_stolen         (i_stolen),
      .i_rsp_block      (i_rsp_block),
      .i_rsp_ahead      (i_rsp_ahead),
      .i_tok_block      (i_tok_block),
      .i_wb_block       (i_wb_block),
      .o_cmd_valid      (o_cmd_valid),
      .o_cmd            (o_cmd),
      .i_tok_avail      (i_tok_avail),
      .i_tok_own        (i_tok_own),
      .o_tok_spend      (o_tok_spend),
      .o_tok_part       (o_tok_part),
      .i_rsp_slot_avail (i_rsp_slot_avail),
      .i_rsp_slot_id    (i_rsp_slot_id),
      .o_rsp_slot_alloc (o_rsp_slot_alloc),
      .o_rsp_slot_core  (o_rsp_slot_core),
      .o_rsp_slot_hdr   (o_rsp_slot_hdr),
      .i_wb_slot_avail  (i_wb_slot_avail),
      .i_wb_slot_id     (i_wb_slot_id),
      .o_wb_slot_alloc  (o_wb_slot_alloc),
      .o_s6_valid       (s6_valid),
      .o_s6_commit      (s6_commit),
      .o_s6_drop        (s6_drop),
      .o_s6_claim       (s6_claim),
      .o_s6_claim_mask  (s6_claim_mask),
      .o_s6_set         (s6_set),
      .o_s6_op          (s6_op),
      .o_s6_act         (s6_act),
      .o_s6_res         (s6_res),
      .o_s6_row         (s6_row),
      .o_s6_tag_row     (s6_tag_row),
      .o_s6_new_tag     (s6_new_tag),
      .o_s6_upd         (s6_upd),
      .o_s6_upd_way     (s6_upd_way),
      .o_s6_upd_state   (s6_upd_state),
      .o_s6_upd_sharers (s6_upd_sharers),
      .o_s6_install     (s6_install),
      .o_s6_ded_inval   (s6_ded_inval),
      .o_s6_ded_retire  (s6_ded_retire),
      .o_s6_poison      (s6_poison),
      .o_s6_single      (s6_single),
      .o_s6_occ_dec     (s6_occ_dec),
      .o_s6_occ_dec_part(s6_occ_dec_part),
      .o_s6_move        (s6_move),
      .o_s6_move_way    (s6_move_way),
      .o_touched_plru   (touched_plru)
  );

  // ---------------------------------------------------------------------
  // Stage 6: set row write and events

  gw_pipe_write #(
      .SETS   (SETS),
      .BANK_ID(BANK_ID)
  ) u_write (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done_r),
      .i_init_set      (init_set_r),
      .i_next_set      (s5_set),
      .i_valid         (s6_valid),
      .i_commit        (s6_commit),
      .i_drop          (s6_drop),
      .i_set           (s6_set),
      .i_op            (s6_op),
      .i_act           (s6_act),
      .i_res           (s6_res),
      .i_row           (s6_row),
      .i_tag_row       (s6_tag_row),
      .i_new_tag       (s6_new_tag),
      .i_upd           (s6_upd),
      .i_upd_way       (s6_upd_way),
      .i_upd_state     (s6_upd_state),
      .i_upd_sharers   (s6_upd_sharers),
      .i_install       (s6_install),
      .i_ded_inval     (s6_ded_inval),
      .i_ded_retire    (s6_ded_retire),
      .i_poison        (s6_poison),
      .i_single        (s6_single),
      .i_occ_dec       (s6_occ_dec),
      .i_occ_dec_part  (s6_occ_dec_part),
      .i_move          (s6_move),
      .i_move_way      (s6_move_way),
      .i_touched_plru  (touched_plru),
      .o_wr_valid      (wr_valid),
      .o_wr_tag_set    (wr_tag_set),
      .o_wr_state_set  (wr_state_set),
      .o_wr_sharer_set (wr_sharer_set),
      .o_wr_row        (wr_row),
      .o_wr_tag_row    (wr_tag_row),
      .o_wr_poison     (wr_poison),
      .o_byp_valid     (byp_valid),
      .o_byp_set       (byp_set),
      .o_prev_valid    (wr_prev_valid),
      .o_prev_set      (wr_prev_set),
      .o_prev_row      (wr_prev_row),
      .o_prev_tag_row  (wr_prev_tag_row),
      .o_res_valid     (o_res_valid),
      .o_res           (o_res),
      .o_rd_valid      (o_rd_valid),
      .o_rd_entry      (o_rd_entry),
      .o_rd_addr       (o_rd_addr),
      .o_rd_part       (o_rd_part),
      .o_err_valid     (o_err_valid),
      .o_err           (o_err),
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

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_cmd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cmd_valid |-> i_cmd_free != '0);

  a_no_issue_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_issue_take);
`endif

endmodule
