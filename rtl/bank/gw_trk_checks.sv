// Tracker simulation checks and trace views

module gw_trk_checks
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int FREE_BOUND = 100000,
    parameter int ENTRIES    = TRK_ENTRIES,
    parameter int RESERVED   = TRK_RESERVED_PER_CORE,
    parameter int PF_FREE    = PF_FREE_AFTER
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries
    // verilator lint_off UNUSEDSIGNAL
    input entry_t      [ENTRIES-1:0] i_state,
    input entry_cond_t [ENTRIES-1:0] i_cond,
    // verilator lint_on UNUSEDSIGNAL

    // Allocation
    input logic    i_adm_go,
    input trk_id_t i_adm_entry,

    // Prefetch head granted, dropped at its quota or held back by the load
    // flag, and whether another source was admissible
    input logic i_pf_go,
    input logic i_pf_drop,
    input logic i_pf_load_block,
    input logic i_req_any,
    input logic i_cam_drop,

    // Line CAM, links, steals and hand-offs
    input logic                   i_cam_chain,
    input logic                   i_cam_head,
    input trk_id_t                i_cam_id,
    // verilator lint_off UNUSEDSIGNAL
    input adm_msg_t               i_cam_msg,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [ENTRIES-1:0] i_link_req,
    input logic     [ENTRIES-1:0] i_link_vic_cam,
    input logic     [ENTRIES-1:0] i_steal,
    input trk_id_t                i_steal_id,
    input trk_id_t                i_holder_id,
    input logic     [ENTRIES-1:0] i_link_vic_hand,

    // Frees, pass results and data command completions
    input logic    [ENTRIES-1:0] i_free_sel,
    input logic                  i_res_valid,
    // verilator lint_off UNUSEDSIGNAL
    input result_t               i_res,
    // verilator lint_on UNUSEDSIGNAL
    input logic                  i_done_valid,
    input trk_id_t               i_done_entry,
    input logic                  i_io_done_valid,
    input trk_id_t               i_io_done_entry
);

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------
  // Names the bank testbench reads for its traces and its idle check

  // verilator lint_off UNUSEDSIGNAL
  logic       [ENTRIES-1:0] valid_r;
  phase_e                   phase_r       [ENTRIES];
  logic       [ENTRIES-1:0] fu_pend_r;
  line_addr_t               addr_r        [ENTRIES];
  logic       [ENTRIES-1:0] req_succ_v_r;
  trk_id_t                  req_succ_r    [ENTRIES];
  logic       [ENTRIES-1:0] vic_succ_v_r;
  trk_id_t                  vic_succ_r    [ENTRIES];
  logic                     steal_found;
  trk_id_t                  steal_head;
  line_addr_t               vic_reg_addr;
  logic                     hand_found;
  trk_id_t                  free_pick;
  trk_id_t                  hand_holder;
  logic                     cam_valid;
  trk_id_t                  cam_entry;
  line_addr_t               cam_line;
  logic                     cam_link;
  logic                     tail_vic;
  trk_id_t                  tail;
  logic                     cam_to_victim;
  logic                     pf_busy_drop;
  trk_id_t                  pf_busy_entry;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      valid_r[e]      = i_state[e].valid;
      phase_r[e]      = i_state[e].phase;
      fu_pend_r[e]    = i_state[e].fu_pend;
      addr_r[e]       = i_state[e].addr;
      req_succ_v_r[e] = i_state[e].req_succ_v;
      req_succ_r[e]   = i_state[e].req_succ;
      vic_succ_v_r[e] = i_state[e].vic_succ_v;
      vic_succ_r[e]   = i_state[e].vic_succ;
    end
    steal_found   = i_steal != '0;
    steal_head    = i_steal_id;
    vic_reg_addr  = i_state[i_holder_id].vic_addr;
    hand_found    = i_link_vic_hand != '0;
    free_pick     = encode(entry_vec_t'(i_free_sel));
    hand_holder   = encode(entry_vec_t'(i_link_vic_hand));
    cam_valid     = i_cam_chain || i_cam_head;
    cam_entry     = i_cam_id;
    cam_line      = i_cam_msg.addr;
    cam_link      = i_cam_chain;
    tail_vic      = i_link_vic_cam != '0;
    tail          = encode(entry_vec_t'(i_link_req | i_link_vic_cam));
    cam_to_victim = 1'b0;
    pf_busy_drop  = i_cam_drop;
    pf_busy_entry = i_cam_id;
  end

  // ---------------------------------------------------------------------
  // Assertions

  // Compare an entry with the others only in the cycle it gains a line or a
  // claim. Ownership starts empty at reset and changes only there, so this
  // checks the same rule as comparing every pair in every cycle, which costs
  // the simulator far more time and memory.
  logic [ENTRIES-1:0] owns_req_q;
  logic [ENTRIES-1:0] vic_hold_q;
  logic [ENTRIES-1:0] claim_q;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      owns_req_q[e] <= i_rst_n && i_cond[e].owns_req;
      vic_hold_q[e] <= i_rst_n && i_state[e].vic_hold;
      claim_q[e]    <= i_rst_n && i_state[e].valid && i_state[e].claim;
    end
  end

  logic owner_clash;
  logic claim_clash;

  always_comb begin
    owner_clash = 1'b0;
    claim_clash = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_cond[e].owns_req && !owns_req_q[e]) begin
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e && ((i_cond[f].owns_req && i_state[f].addr == i_state[e].addr) ||
                         (i_state[f].vic_hold && i_state[f].vic_addr == i_state[e].addr))) begin
            owner_clash = 1'b1;
          end
        end
      end
      if (i_state[e].vic_hold && !vic_hold_q[e]) begin
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e && ((i_cond[f].owns_req && i_state[f].addr == i_state[e].vic_addr) ||
                         (i_state[f].vic_hold && i_state[f].vic_addr == i_state[e].vic_addr))) begin
            owner_clash = 1'b1;
          end
        end
      end
      if (i_state[e].valid && i_state[e].claim && !claim_q[e]) begin
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e && i_state[f].valid && i_state[f].claim && i_state[f].set == i_state[e].set &&
              i_state[f].way == i_state[e].way) begin
            claim_clash = 1'b1;
          end
        end
      end
    end
  end

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !owner_clash)
  else $error("two entries own one line");

  a_one_claim_per_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !claim_clash)
  else $error("two entries claim one way");

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        a_entry_bound :
        assert (!i_state[e].valid || i_state[e].age < FREE_BOUND)
        else $error("entry %0d not freed within %0d cycles", e, FREE_BOUND);
      end
    end
  end

  // Life bound of the interface specification, checked only when the
  // testbench enables it and gives the environment's response times
  logic                          bound_on;
  longint unsigned               bound_unit;
  longint unsigned               ahead_at_alloc[ENTRIES];
  logic            [ENTRIES-1:0] set_waited;
  logic            [ENTRIES-1:0] set_delayed;

  initial begin
    longint unsigned snoop_time;
    longint unsigned ack_time;
    longint unsigned read_time;
    longint unsigned write_time;
    longint unsigned credit_time;
    longint unsigned fwd_time;
    longint unsigned ready_time;
    longint unsigned token_time;
    logic            given;
    bound_on   = $test$plusargs("GW_TRK_BOUND");
    bound_unit = 0;
    if (bound_on) begin
      given = $value$plusargs("GW_T_SNP=%d", snoop_time);
      given &= $value$plusargs("GW_T_ACK=%d", ack_time);
      given &= $value$plusargs("GW_T_RD=%d", read_time);
      given &= $value$plusargs("GW_T_WR=%d", write_time);
      given &= $value$plusargs("GW_T_CREDIT=%d", credit_time);
      given &= $value$plusargs("GW_T_FWD=%d", fwd_time);
      given &= $value$plusargs("GW_T_READY=%d", ready_time);
      given &= $value$plusargs("GW_T_TOKEN=%d", token_time);
      if (!given) begin
        $fatal(1, "GW_TRK_BOUND given without all eight GW_T_ response times");
      end
      bound_unit = 64'(8) * (64'(ENTRIES) + 48) + 2 * snoop_time + 2 * fwd_time + ack_time +
          read_time + write_time + 3 * ready_time + token_time + 16 * credit_time;
    end
  end

  // Mark a miss that waits on its set. Every entry live beside such a miss is
  // allowed the longer bound of a set wait.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      set_waited[e] = i_state[e].valid && !i_state[e].by_way && i_state[e].phase == PH_WAIT &&
          i_state[e].wait_kind == W_SET;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_adm_go && i_adm_entry == trk_id_t'(e)) begin
        ahead_at_alloc[e] <= 64'($countones(valid_r));
        set_delayed[e]    <= set_waited != '0;
      end else if (set_waited != '0) begin
        set_delayed[e] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n && bound_on) begin
      for (int e = 0; e < ENTRIES; e++) begin
        a_life_bound :
        assert (!i_state[e].valid ||
                longint'(i_state[e].age) < (ahead_at_alloc[e] + 4) * bound_unit +
                (i_state[e].by_way ? 64'(6) * (64'(ENTRIES) + 3) * bound_unit : 64'(0)) +
                (set_delayed[e] || set_waited[e] ?
                 (ahead_at_alloc[e] + 1) * 64'(SET_NEWER_CLAIMS + 6) * 64'(7) *
                 (64'(ENTRIES) + 3) * bound_unit : 64'(0)))
        else $error("entry %0d still live at age %0d, over its bound", e, i_state[e].age);
      end
    end
  end

  // Count the passes of a Load as the progress rule does. A replay is held
  // back by a withheld way, and a set wait after the first by the set
  // reservation, so neither counts.
  localparam int unsigned LOAD_PASSES = 8;

  int unsigned               load_passes   [ENTRIES];
  logic        [ENTRIES-1:0] load_set_seen;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!i_rst_n || (i_adm_go && i_adm_entry == trk_id_t'(e))) begin
        load_passes[e]   <= 0;
        load_set_seen[e] <= 1'b0;
      end else if (i_res_valid && i_res.entry == trk_id_t'(e) &&
                   i_state[e].op == OP_MNT_LOAD && i_res.kind != RES_REPLAY &&
                   !(i_res.kind == RES_WAIT_SET && load_set_seen[e])) begin
        load_passes[e]   <= load_passes[e] + 1;
        load_set_seen[e] <= load_set_seen[e] || i_res.kind == RES_WAIT_SET;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        a_load_passes :
        assert (!i_state[e].valid || i_state[e].op != OP_MNT_LOAD || load_passes[e] <= LOAD_PASSES)
        else $error("Load entry %0d made %0d passes", e, load_passes[e]);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Prefetches

  localparam int POOL_BASE = NUM_CORES * RESERVED;
  localparam int unsigned PF_PASSES = 3;

  int unsigned pf_passes[ENTRIES];
  int          pool_free_now;
  logic        pf_res;
  logic        pf_linked;

  always_comb begin
    pool_free_now = 0;
    for (int e = POOL_BASE; e < ENTRIES; e++) begin
      pool_free_now += int'(!i_state[e].valid);
    end
    pf_res = i_res_valid && i_state[i_res.entry].op == OP_PREFETCH;
    pf_linked = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (i_state[e].valid && i_state[e].op == OP_PREFETCH &&
          (i_state[e].phase == PH_CHAIN || i_steal[e])) begin
        pf_linked = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!i_rst_n || (i_adm_go && i_adm_entry == trk_id_t'(e))) begin
        pf_passes[e] <= 0;
      end else if (pf_res && i_res.entry == trk_id_t'(e)) begin
        pf_passes[e] <= pf_passes[e] + 1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int e = 0; e < ENTRIES; e++) begin
        a_pf_passes :
        assert (!i_state[e].valid || i_state[e].op != OP_PREFETCH || pf_passes[e] <= PF_PASSES)
        else $error("prefetch entry %0d made %0d passes", e, pf_passes[e]);
      end
    end
  end

  a_pf_grant_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_go |-> !i_req_any)
  else $error("prefetch granted while another source was admissible");

  a_pf_free_after :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_go |-> pool_free_now - 1 >= PF_FREE)
  else $error("prefetch granted with %0d shared entries free", pool_free_now);

  a_pf_quota_drop_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_pf_go && i_pf_drop));

  a_pf_never_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pf_linked && !(i_cam_chain && i_state[i_cam_id].op == OP_PREFETCH))
  else $error("prefetch entry linked on a chain");

  // The pipeline drops a prefetch instead of refusing or replaying it, and
  // it sends nothing to a core
  a_pf_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pf_res |-> i_res.kind == RES_COMMIT && i_res.next inside {NX_FREE, NX_MISS} &&
    !i_res.nodata && i_res.snoop_mask == '0)
  else $error("prefetch entry %0d got result %0d next %0d", i_res.entry, i_res.kind, i_res.next);

  a_pf_miss_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pf_res && i_res.next == NX_MISS |-> i_state[i_res.entry].pass == PASS_REQ && i_res.claim &&
    i_res.refill && !i_res.no_fetch);

  c_pf_grant :
  cover property (@(posedge i_clk) i_rst_n && i_pf_go);

  c_pf_quota_drop :
  cover property (@(posedge i_clk) i_rst_n && i_pf_drop);

  c_pf_busy_drop :
  cover property (@(posedge i_clk) i_rst_n && i_cam_drop);

  c_pf_load_block :
  cover property (@(posedge i_clk) i_rst_n && i_pf_load_block);

  a_result_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_res_valid |-> i_state[i_res.entry].valid);

  a_io_done_frees :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_io_done_valid |-> i_free_sel[i_io_done_entry] && i_state[i_io_done_entry].valid &&
    int'(i_state[i_io_done_entry].src) == ADM_SRC_IO && !i_state[i_io_done_entry].wbc_pend);

  a_done_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> i_state[i_done_entry].dc_pend != '0);
`endif

endmodule
