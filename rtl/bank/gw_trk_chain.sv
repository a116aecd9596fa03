// Tracker line CAM and chains

module gw_trk_chain
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Allocation of this cycle
    input logic                         i_adm_go,
    input trk_id_t                      i_adm_entry,
    input logic     [      ENTRIES-1:0] i_adm_onehot,
    input adm_msg_t                     i_adm_msg,
    input logic     [ADM_SRC_WIDTH-1:0] i_adm_src,
    input part_t                        i_adm_part,
    input logic                         i_adm_pf,

    // Entries
    // verilator lint_off UNUSEDSIGNAL
    input entry_t      [ENTRIES-1:0] i_state,
    input entry_cond_t [ENTRIES-1:0] i_cond,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [ENTRIES-1:0] i_free_sel,

    // Pass result
    input logic    i_res_valid,
    // verilator lint_off UNUSEDSIGNAL
    input result_t i_res,
    // verilator lint_on UNUSEDSIGNAL

    // CAM stage, the entry allocated in the previous cycle
    output trk_id_t                      o_cam_id,
    output logic     [      ENTRIES-1:0] o_cam_onehot,
    output adm_msg_t                     o_cam_msg,
    output logic     [ADM_SRC_WIDTH-1:0] o_cam_src,
    output part_t                        o_cam_part,
    output logic                         o_cam_chain,
    output logic                         o_cam_head,
    output logic                         o_cam_drop,
    output logic     [      ENTRIES-1:0] o_link_req,
    output logic     [      ENTRIES-1:0] o_link_vic_cam,

    // Steal and hand records of a victim line registered in the previous cycle
    output logic    [ENTRIES-1:0] o_steal,
    output logic    [ENTRIES-1:0] o_link_vic_steal,
    output trk_id_t               o_steal_id,
    output logic    [ENTRIES-1:0] o_hand_rec,
    output trk_id_t               o_holder_id,

    // Successors of the entry that frees and of released victim lines
    output logic    [ENTRIES-1:0] o_link_vic_hand,
    output trk_id_t               o_hand_succ,
    output logic    [ENTRIES-1:0] o_wake_req,
    output logic    [ENTRIES-1:0] o_wake_vic,

    // Busy ways of a set
    input  logic      [MAX_SET_BITS-1:0] i_busy_set,
    input  trk_id_t                      i_busy_entry,
    input  logic     [     ENTRIES-1:0]  i_hold_set,
    input  logic     [     ENTRIES-1:0]  i_set_after,
    input  logic                         i_set_spent,
    output way_mask_t                    o_busy_mask,
    output way_mask_t                    o_withheld_mask,
    output logic                         o_set_reserved,
    output logic                         o_set_closed
);

  logic                         cam_valid_r;
  trk_id_t                      cam_id_r;
  logic     [      ENTRIES-1:0] cam_onehot_r;
  adm_msg_t                     cam_msg_r;
  logic     [ADM_SRC_WIDTH-1:0] cam_src_r;
  part_t                        cam_part_r;
  logic                         cam_pf_r;
  logic                         cam_busy;

  logic     [      ENTRIES-1:0] vic_release;
  logic     [      ENTRIES-1:0] match_req;
  logic     [      ENTRIES-1:0] match_vic;
  logic                         vic_reg;

  logic                         reg_pend_r;
  logic     [      ENTRIES-1:0] reg_holder_r;
  trk_id_t                      reg_holder_id_r;
  logic     [      ENTRIES-1:0] reg_same_r;
  logic                         reg_act;
  logic     [      ENTRIES-1:0] steal;
  logic     [      ENTRIES-1:0] is_pf;

  // verilator lint_off UNUSEDSIGNAL
  entry_t                       free_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                         free_succ_v;
  trk_id_t                      free_succ;
  logic                         free_hand_v;
  trk_id_t                      free_hand;
  logic                         free_same;
  logic     [      ENTRIES-1:0] hand_target;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      vic_release[e] = i_cond[e].vic_release;
    end
  end

  // Hold the allocated entry for the CAM stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cam_valid_r <= 1'b0;
    end else begin
      cam_valid_r <= i_adm_go;
    end
    cam_id_r     <= i_adm_entry;
    cam_onehot_r <= i_adm_onehot;
    cam_msg_r    <= i_adm_msg;
    cam_src_r    <= i_adm_src;
    cam_part_r   <= i_adm_part;
    cam_pf_r     <= i_adm_pf;
  end

  assign o_cam_id = cam_id_r;
  assign o_cam_onehot = cam_onehot_r;
  assign o_cam_msg = cam_msg_r;
  assign o_cam_src = cam_src_r;
  assign o_cam_part = cam_part_r;

  assign vic_reg = i_res_valid && i_res.kind == RES_COMMIT && i_res.vic_valid && i_res.vic_hold;

  // Match the tails of the line, leaving out a tail that frees and a holder
  // that releases in this cycle
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      match_req[e] = i_cond[e].req_tail && i_state[e].addr == cam_msg_r.addr && !cam_onehot_r[e] &&
          !i_free_sel[e];
      match_vic[e] = i_cond[e].vic_tail && i_state[e].vic_addr == cam_msg_r.addr && !vic_release[e];
    end
  end

  // Link behind a request tail first, then behind a victim holder. A new
  // entry of a victim line that registers in this cycle becomes a head, and
  // the holder takes it over in the next cycle. A prefetch is never linked.
  // Where it would be, it is done at once and frees with no pass.
  always_comb begin
    o_link_req     = '0;
    o_link_vic_cam = '0;
    cam_busy       = (match_req | match_vic) != '0;
    if (cam_valid_r && !cam_pf_r) begin
      if (match_req != '0) begin
        o_link_req = match_req;
      end else if (match_vic != '0) begin
        o_link_vic_cam = match_vic;
      end
    end
    o_cam_chain = (o_link_req | o_link_vic_cam) != '0;
    o_cam_drop  = cam_valid_r && cam_pf_r && cam_busy;
    o_cam_head  = cam_valid_r && !cam_busy;
  end

  // Register the entries of a newly held victim line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reg_pend_r <= 1'b0;
    end else begin
      reg_pend_r <= vic_reg;
    end
    reg_holder_r    <= ENTRIES'(decode(i_res.entry));
    reg_holder_id_r <= i_res.entry;
    for (int e = 0; e < ENTRIES; e++) begin
      reg_same_r[e] <= i_state[e].valid && i_state[e].addr == i_res.vic_addr &&
          i_res.entry != trk_id_t'(e);
    end
  end

  // Act on them unless the holder already lets the line go
  assign reg_act = reg_pend_r && (reg_holder_r & vic_release) == '0;

  // Take over an uncommitted head, except a prefetch. A prefetch head only
  // records the holder, so that its successors go to the holder when it
  // frees, and gives up its pass.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      is_pf[e]      = i_state[e].op == OP_PREFETCH;
      steal[e]      = reg_act && reg_same_r[e] && i_cond[e].open_head && !is_pf[e];
      o_hand_rec[e] = reg_act && reg_same_r[e] && i_cond[e].head &&
          (!i_cond[e].open_head || is_pf[e]);
    end
    o_steal          = steal;
    o_steal_id       = encode(entry_vec_t'(steal));
    o_link_vic_steal = (steal != '0) ? reg_holder_r : '0;
    o_holder_id      = reg_holder_id_r;
  end

  // Read the successor and holder of the entry that frees
  always_comb begin
    free_state  = select_entry(entry_vec_t'(i_free_sel), entries_t'(i_state));
    free_succ_v = free_state.req_succ_v;
    free_succ   = free_state.req_succ;
    free_hand_v = free_state.hand_v;
    free_hand   = free_state.hand;
    free_same   = (i_free_sel & reg_same_r) != '0;
  end

  // Hand the successor to the victim holder of the line, or let it run
  always_comb begin
    hand_target = '0;
    if (free_hand_v && !vic_release[free_hand]) begin
      hand_target = ENTRIES'(decode(free_hand));
    end else if (reg_act && free_same) begin
      hand_target = reg_holder_r;
    end
    o_link_vic_hand = free_succ_v ? hand_target : '0;
    o_hand_succ     = free_succ;
    o_wake_req      = (free_succ_v && hand_target == '0) ? ENTRIES'(decode(free_succ)) : '0;
  end

  // Wake the successors of released victim lines
  always_comb begin
    o_wake_vic = '0;
    for (int f = 0; f < ENTRIES; f++) begin
      if (vic_release[f] && i_state[f].vic_succ_v) begin
        o_wake_vic = o_wake_vic | ENTRIES'(decode(i_state[f].vic_succ));
      end
    end
  end

  // Busy ways of the set the pipeline asks for
  always_comb begin
    o_busy_mask = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_state[e].valid && i_state[e].claim && i_state[e].set == i_busy_set &&
          trk_id_t'(e) != i_busy_entry) begin
        o_busy_mask[i_state[e].way] = 1'b1;
      end
    end
  end

  // Ways that waiting set and way operations withhold, and whether the set
  // is reserved for a waiting miss older than the asker and closed to its
  // claims. An entry that holds a claim is never held back, because the
  // operation or the miss may be waiting on it.
  always_comb begin
    logic asker_claims;
    logic set_reserved;
    o_withheld_mask = '0;
    asker_claims = 1'b0;
    set_reserved = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_state[e].valid && i_state[e].withhold && i_state[e].set == i_busy_set &&
          trk_id_t'(e) != i_busy_entry) begin
        o_withheld_mask[i_state[e].mway] = 1'b1;
      end
      if (i_hold_set[e] && i_state[e].set == i_busy_set && trk_id_t'(e) != i_busy_entry) begin
        set_reserved = 1'b1;
      end
      if (trk_id_t'(e) == i_busy_entry && i_state[e].claim) begin
        asker_claims = 1'b1;
      end
    end
    o_set_reserved = set_reserved && i_set_after[i_busy_entry] && !asker_claims;
    o_set_closed   = o_set_reserved && i_set_spent;
    if (asker_claims) begin
      o_withheld_mask = '0;
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_one_request_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cam_valid_r |-> $onehot0(match_req));

  a_one_victim_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cam_valid_r |-> $onehot0(match_vic));

  a_one_steal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(steal));

  a_free_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_free_sel));

  a_hand_holder_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_link_vic_hand & o_link_vic_cam) == '0 && (o_link_vic_hand & o_link_vic_steal) == '0);

  a_steal_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    steal != '0 |-> (o_link_vic_steal & o_link_vic_cam) == '0);

  for (genvar e = 0; e < ENTRIES; e++) begin : g_relations
    a_hand_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state[e].valid && i_state[e].hand_v |-> i_state[i_state[e].hand].vic_hold &&
      i_state[i_state[e].hand].vic_addr == i_state[e].addr);

    a_vic_succ_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state[e].vic_succ_v |-> i_state[i_state[e].vic_succ].valid &&
      i_state[i_state[e].vic_succ].addr == i_state[e].vic_addr);

    a_req_succ_line :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_state[e].valid && i_state[e].req_succ_v |-> i_state[i_state[e].req_succ].valid &&
      i_state[i_state[e].req_succ].addr == i_state[e].addr);
  end
`endif

endmodule
