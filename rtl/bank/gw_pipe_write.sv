// Bank pipeline row write and bypass

module gw_pipe_write
  import gw_pkg::*;
  import gw_bank_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS,
    parameter int BANK_ID = 0,
    localparam int SET_BITS = $clog2(SETS),
    localparam int TAG_WIDTH = LINE_ADDR_WIDTH - BANK_ID_WIDTH - SET_BITS,
    localparam int TAG_DATA_WIDTH = TAG_WIDTH + PART_WIDTH,
    localparam int WAY_TAG_WIDTH = TAG_DATA_WIDTH + secded_check_bits(TAG_DATA_WIDTH),
    localparam int NODES = WAYS - 1,
    localparam int ROW_WIDTH = WAYS * (TAG_DATA_WIDTH + $bits(way_state_t) + NUM_CORES + 1) + NODES,
    localparam int TAG_ROW_WIDTH = WAYS * WAY_TAG_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // Initialization sweep, and the set of the pass behind
    input logic                i_init_done,
    input logic [SET_BITS-1:0] i_init_set,
    input logic [SET_BITS-1:0] i_next_set,

    // Pass in the write stage
    input logic                           i_valid,
    input logic                           i_commit,
    input logic                           i_drop,
    input logic       [     SET_BITS-1:0] i_set,
    // verilator lint_off UNUSEDSIGNAL
    input issue_t                         i_op,
    input action_t                        i_act,
    // verilator lint_on UNUSEDSIGNAL
    input result_t                        i_res,
    input logic       [    ROW_WIDTH-1:0] i_row,
    input logic       [TAG_ROW_WIDTH-1:0] i_tag_row,
    input logic       [WAY_TAG_WIDTH-1:0] i_new_tag,
    input logic                           i_upd,
    input logic       [ WAY_ID_WIDTH-1:0] i_upd_way,
    input way_state_t                     i_upd_state,
    input sharers_t                       i_upd_sharers,
    input logic                           i_install,
    input way_mask_t                      i_ded_inval,
    input way_mask_t                      i_ded_retire,
    input way_mask_t                      i_poison,
    input logic                           i_single,
    input logic                           i_occ_dec,
    input part_t                          i_occ_dec_part,
    input logic                           i_move,
    input logic       [ WAY_ID_WIDTH-1:0] i_move_way,
    input logic       [        NODES-1:0] i_touched_plru,

    // Row write, one address copy for each array
    output logic                          o_wr_valid,
    output logic      [     SET_BITS-1:0] o_wr_tag_set,
    output logic      [     SET_BITS-1:0] o_wr_state_set,
    output logic      [     SET_BITS-1:0] o_wr_sharer_set,
    output logic      [    ROW_WIDTH-1:0] o_wr_row,
    output logic      [TAG_ROW_WIDTH-1:0] o_wr_tag_row,
    output way_mask_t                     o_wr_poison,

    // Writes that the earlier stages take in place of their rows
    output logic                     o_byp_valid,
    output logic [     SET_BITS-1:0] o_byp_set,
    output logic                     o_prev_valid,
    output logic [     SET_BITS-1:0] o_prev_set,
    output logic [    ROW_WIDTH-1:0] o_prev_row,
    output logic [TAG_ROW_WIDTH-1:0] o_prev_tag_row,

    // Pass results and refill reads
    output logic       o_res_valid,
    output result_t    o_res,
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

  // The tag function reads only its own bits of the line address
  // verilator lint_off UNUSEDSIGNAL
  function automatic tag_t addr_tag(line_addr_t addr);
    return addr[LINE_ADDR_WIDTH-1-:TAG_WIDTH];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [MAX_SET_BITS-1:0] wide_set(set_t set);
    return MAX_SET_BITS'(set);
  endfunction

  // The write takes its tree bits from the touch, not from the row
  // verilator lint_off UNUSEDSIGNAL
  row_t      s6_row;
  // verilator lint_on UNUSEDSIGNAL
  tag_row_t  s6_tag_row;
  logic      wr_valid;
  set_t      wr_set;
  logic      byp_valid;
  set_t      byp_set;
  row_t      wr_row;
  tag_row_t  wr_tag_row;
  way_mask_t wr_poison;
  logic      wr_prev_valid_r;
  set_t      wr_prev_set_r;
  row_t      wr_prev_row_r;
  tag_row_t  wr_prev_tag_row_r;
  set_t      wr_tag_set_r;
  set_t      wr_state_set_r;
  set_t      wr_sharer_set_r;

  assign s6_row     = i_row;
  assign s6_tag_row = i_tag_row;

  // Apply the pass to its row
  always_comb begin
    wr_row.tags       = s6_row.tags;
    wr_row.plru       = i_touched_plru;
    wr_row.prefetched = s6_row.prefetched;
    wr_row.states     = s6_row.states;
    wr_row.sharers    = s6_row.sharers;
    for (int w = 0; w < WAYS; w++) begin
      if (i_ded_inval[w]) begin
        wr_row.states[w]     = '0;
        wr_row.prefetched[w] = 1'b0;
      end
      if (i_ded_retire[w]) begin
        wr_row.states[w]       = '0;
        wr_row.states[w].dirty = 1'b1;
        wr_row.sharers[w]      = '0;
        wr_row.prefetched[w]   = 1'b0;
      end
    end
    if (i_upd) begin
      wr_row.states[i_upd_way]     = i_upd_state;
      wr_row.sharers[i_upd_way]    = i_upd_sharers;
      wr_row.prefetched[i_upd_way] = i_act.prefetched;
    end
    if (i_install) begin
      wr_row.tags[i_upd_way] = {i_op.part, addr_tag(i_op.addr)};
    end

    // Empty the source way of a move
    if (i_move) begin
      wr_row.states[i_move_way]     = '0;
      wr_row.sharers[i_move_way]    = '0;
      wr_row.prefetched[i_move_way] = 1'b0;
    end
    if (!i_init_done) begin
      wr_row.tags       = '0;
      wr_row.plru       = '0;
      wr_row.prefetched = '0;
      wr_row.states     = '0;
      wr_row.sharers    = '0;
    end
  end

  // Build the encoded row from the rows encoded in stage 5. A sweep write
  // is all zeros, which is also its code.
  always_comb begin
    wr_tag_row = s6_tag_row;
    wr_poison  = i_poison;
    if (i_install) begin
      wr_tag_row[i_upd_way] = i_new_tag;
      wr_poison[i_upd_way]  = 1'b0;
    end
    if (!i_init_done) begin
      wr_tag_row = '0;
      wr_poison  = '0;
    end
  end

  assign wr_valid = !i_init_done || i_commit;
  assign wr_set   = wr_tag_set_r;

  // Register the write address a stage early, one copy for each array, so
  // that no gate drives the address pins of all three
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_tag_set_r    <= '0;
      wr_state_set_r  <= '0;
      wr_sharer_set_r <= '0;
    end else if (i_init_done || i_init_set == set_t'(SETS - 1)) begin
      wr_tag_set_r    <= i_next_set;
      wr_state_set_r  <= i_next_set;
      wr_sharer_set_r <= i_next_set;
    end else begin
      wr_tag_set_r    <= i_init_set + 1'b1;
      wr_state_set_r  <= i_init_set + 1'b1;
      wr_sharer_set_r <= i_init_set + 1'b1;
    end
  end

  // Bypass committed writes alone. No operation issues before the sweep ends,
  // so the sweep's writes never meet one, and its select stays off the wide
  // set compares of the bypass.
  assign byp_valid = i_commit;
  assign byp_set   = i_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_prev_valid_r <= 1'b0;
    end else begin
      wr_prev_valid_r <= byp_valid;
    end
    wr_prev_set_r     <= byp_set;
    wr_prev_row_r     <= wr_row;
    wr_prev_tag_row_r <= wr_tag_row;
  end

  // Results and refill reads. A dropped prefetch leaves as a commit that
  // frees its entry with nothing claimed.
  assign o_res_valid = i_valid;

  always_comb begin
    o_res = i_res;
    if (i_drop) begin
      o_res.kind      = RES_COMMIT;
      o_res.next      = NX_FREE;
      o_res.claim     = 1'b0;
      o_res.vic_valid = 1'b0;
      o_res.vic_hold  = 1'b0;
      o_res.refill    = 1'b0;
    end
  end

  assign o_rd_valid     = i_commit && i_res.refill && !i_res.no_fetch;
  assign o_rd_entry     = i_op.entry;
  assign o_rd_addr      = i_op.addr;
  assign o_rd_part      = i_op.part;
  assign o_miss         = o_rd_valid && i_op.op != OP_MNT_LOAD && i_op.op != OP_PREFETCH;
  assign o_miss_part    = i_op.part;

  assign o_occ_inc      = i_commit && i_install;
  assign o_occ_inc_part = i_op.part;
  assign o_occ_dec      = i_commit && i_occ_dec;
  assign o_occ_dec_part = i_occ_dec_part;

  // Only a Load's displacement registers a victim on a Load pass
  assign o_lock_replaced = i_commit && i_op.op == OP_MNT_LOAD && i_res.vic_valid;

  // Errors of a committed pass, the most severe first
  always_comb begin
    way_mask_t ded;
    ded         = i_ded_inval | i_ded_retire;
    o_err_valid = 1'b0;
    o_err       = '0;
    o_err.addr  = i_op.addr;
    if (i_commit) begin
      if (ded != '0) begin
        o_err_valid = 1'b1;
        o_err.kind  = ERR_TAG_FATAL;
        o_err.info  = 16'({2'(BANK_ID), wide_set(i_set), way_index(ded)});
      end else if (i_act.mem_err) begin
        o_err_valid = 1'b1;
        o_err.kind  = ERR_MEM_READ;
      end else if (i_act.proto_err) begin
        o_err_valid = 1'b1;
        o_err.kind = ERR_PROTOCOL;
        o_err.info = proto_info(i_op.src[CORE_ID_WIDTH-1:0], PROTO_CHANNEL_REQ, i_op.op[2:0],
                                PROTO_CAUSE_OWNER);
      end else if (i_act.putm_lost) begin
        o_err_valid = 1'b1;
        o_err.kind  = ERR_DATA_UNCORR;
      end else if (i_single) begin
        o_err_valid = 1'b1;
        o_err.kind  = ERR_TAG_CORR;
        o_err.info  = 16'({2'(BANK_ID), wide_set(i_set), 4'd0});
      end
    end
  end

  // Training and counting events. A miss names the requester's partition,
  // a first use the partition in the line's tag.
  logic      demand;
  logic      first_use;
  logic      pf_fill;
  pf_event_t pf_event;
  logic      pf_event_valid_r;
  pf_event_t pf_event_r;

  assign demand = i_op.pass == PASS_REQ && int'(i_op.src) < NUM_CORES &&
      (i_op.op == OP_READ_SHARED || i_op.op == OP_READ_UNIQUE || i_op.op == OP_UPGRADE);
  assign first_use = i_commit && demand && !i_act.miss && i_upd && s6_row.prefetched[i_upd_way];
  assign pf_fill = i_commit && i_op.op == OP_PREFETCH && i_install;

  always_comb begin
    pf_event      = '0;
    pf_event.kind = PF_EV_MISS;
    pf_event.addr = i_op.addr;
    pf_event.core = i_op.src[CORE_ID_WIDTH-1:0];
    pf_event.part = i_op.part;
    if (first_use) begin
      pf_event.kind = PF_EV_USE;
      pf_event.part = s6_row.tags[i_upd_way][TAG_DATA_WIDTH-1-:PART_WIDTH];
    end else if (pf_fill) begin
      pf_event.kind = PF_EV_FILL;
      pf_event.core = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_event_valid_r <= 1'b0;
    end else begin
      pf_event_valid_r <= (i_commit && demand && i_act.miss) || first_use || pf_fill;
    end
    pf_event_r <= pf_event;
  end

  assign o_pf_event_valid = pf_event_valid_r;
  assign o_pf_event       = pf_event_r;

  assign o_wr_valid      = wr_valid;
  assign o_wr_tag_set    = wr_tag_set_r;
  assign o_wr_state_set  = wr_state_set_r;
  assign o_wr_sharer_set = wr_sharer_set_r;
  assign o_wr_row        = wr_row;
  assign o_wr_tag_row    = wr_tag_row;
  assign o_wr_poison     = wr_poison;
  assign o_byp_valid     = byp_valid;
  assign o_byp_set       = byp_set;
  assign o_prev_valid    = wr_prev_valid_r;
  assign o_prev_set      = wr_prev_set_r;
  assign o_prev_row      = wr_prev_row_r;
  assign o_prev_tag_row  = wr_prev_tag_row_r;

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS

  // Prefetches
  a_prefetch_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_drop |-> i_valid && !i_commit && i_op.op == OP_PREFETCH && i_op.pass == PASS_REQ);

  a_prefetch_fill :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && i_act.prefetched |->
    i_op.op == OP_PREFETCH && i_op.pass == PASS_FILL && i_install && i_upd &&
    !i_act.touch && !i_act.rsp && i_upd_state == way_state_t'{valid: 1'b1, dirty: 1'b0, dir: DIR_I} &&
    i_upd_sharers == '0);

  a_prefetch_no_miss :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_op.op == OP_PREFETCH |-> !o_miss);

  c_prefetch_fill :
  cover property (@(posedge i_clk) i_rst_n && pf_fill);

  c_prefetch_fill_error :
  cover property (@(posedge i_clk) i_rst_n && i_commit && i_op.op == OP_PREFETCH &&
    i_op.pass == PASS_FILL && i_act.mem_err);

  c_prefetch_first_use :
  cover property (@(posedge i_clk) i_rst_n && first_use);

  a_stash_no_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rd_valid |-> i_op.op != OP_IO_STASH_FULL);

  a_move_other_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_commit && i_move |-> i_upd && i_install && i_upd_way != i_move_way);

  a_write_set :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wr_valid |-> wr_tag_set_r == (i_init_done ? i_set : i_init_set) &&
    wr_state_set_r == wr_tag_set_r && wr_sharer_set_r == wr_tag_set_r);

  // Directory of every written way is consistent
  always_ff @(posedge i_clk) begin
    if (i_rst_n && wr_valid && i_init_done) begin
      for (int w = 0; w < WAYS; w++) begin
        a_dir_x_one_owner :
        assert (!(wr_row.states[w].valid && wr_row.states[w].dir == DIR_X) || $onehot(
            wr_row.sharers[w]
        ))
        else $error("set %0d way %0d in X without one owner", wr_set, w);
        a_dir_i_no_sharers :
        assert (!(wr_row.states[w].valid && wr_row.states[w].dir == DIR_I) ||
                wr_row.sharers[w] == '0)
        else $error("set %0d way %0d in I with sharers", wr_set, w);
        a_prefetched_clean :
        assert (!wr_row.prefetched[w] || (wr_row.states[w].valid && !wr_row.states[w].dirty &&
                                          wr_row.states[w].dir == DIR_I))
        else $error("set %0d way %0d prefetched but not clean in I", wr_set, w);
        a_dir_s_sharers :
        assert (!(wr_row.states[w].valid && wr_row.states[w].dir == DIR_S) ||
                wr_row.sharers[w] != '0)
        else $error("set %0d way %0d in S without sharers", wr_set, w);
      end
    end
  end
`endif

endmodule
