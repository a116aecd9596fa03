// Tracker chain and ownership invariants

// The simulator evaluates the checks once per cycle, at the falling edge,
// because every entry's age moves each cycle and would rerun the pairwise
// loops in every delta. All inputs are registers, so the result is the same.
// verilator lint_off BLKSEQ
`ifdef FORMAL
`define GW_TRK_PROPS_EVAL always_comb
`else
`define GW_TRK_PROPS_EVAL always @(negedge i_clk)
`endif

module gw_trk_props
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES = TRK_ENTRIES
) (
    input logic                      i_clk,
    input logic                      i_rst_n,
    input entry_t      [ENTRIES-1:0] state,
    input entry_cond_t [ENTRIES-1:0] cond,
    input logic                      issue_valid_r,
    // verilator lint_off UNUSEDSIGNAL
    input issue_t                    issue_r
    // verilator lint_on UNUSEDSIGNAL
);

  function automatic logic live_id(trk_id_t id);
    return int'(id) < ENTRIES;
  endfunction

  // A prefetch head that gave up its pass to a victim holder and waits for
  // the pipeline to drop it
  function automatic logic pf_cut(int f);
    return state[f].op == OP_PREFETCH && state[f].stolen && cond[f].open_head &&
        state[f].phase == PH_READY && !state[f].fu_pend;
  endfunction

  // A prefetch done at its CAM, outside every chain, waiting to free
  function automatic logic pf_dropped(int f);
    entry_t s;
    s = state[f];
    return s.valid && s.op == OP_PREFETCH && !s.in_chain && s.phase == PH_DONE &&
        s.pass == PASS_REQ && !s.req_succ_v && !s.hand_v && !s.vic_hold && !s.evicting &&
        !s.stolen && !s.fu_pend && !s.claim && s.dc_pend == '0 && !s.nodata_pend &&
        !s.wbc_pend && s.snp_pend == '0 && s.snp_wait == '0;
  endfunction

  // An atomic that left its line at its commit and waits for its data
  // command, or to free
  function automatic logic at_detached(int f);
    entry_t s;
    s = state[f];
    return s.valid && s.op == OP_ATOMIC && !s.in_chain && s.phase == PH_DONE && !s.req_succ_v &&
        !s.hand_v && !s.vic_hold && !s.evicting && !s.stolen && !s.fu_pend && !s.claim &&
        !s.early && !s.nodata_pend && !s.wbc_pend && s.snp_pend == '0 && s.snp_wait == '0;
  endfunction
  // Head f of the line that entry h holds as its victim
  function automatic logic vic_head_fits(int h, int f);
    if (!(state[h].vic_hold && cond[f].head && state[f].addr == state[h].vic_addr)) begin
      return 1'b1;
    end
    return (u_chain.reg_pend_r && int'(u_chain.reg_holder_id_r) == h && u_chain.reg_same_r[f] &&
            (cond[f].open_head || (state[f].phase == PH_DONE && !state[f].claim))) ||
        (state[f].stolen && state[h].vic_succ_v && int'(state[h].vic_succ) == f) ||
        ((state[f].phase == PH_DONE && !state[f].claim || pf_cut(f)) && state[f].hand_v &&
         int'(state[f].hand) == h);
  endfunction

  // Holder h of the line of a Load l that evicts without owning its line
  function automatic logic load_holder_fits(int h, int l);
    if (!(state[h].vic_hold && state[l].valid && state[l].evicting && !cond[l].owns_req &&
          state[h].vic_addr == state[l].addr)) begin
      return 1'b1;
    end
    return (state[h].vic_succ_v && int'(state[h].vic_succ) == l) ||
        (u_chain.reg_pend_r && int'(u_chain.reg_holder_id_r) == h && u_chain.reg_same_r[l] &&
         cond[l].open_head);
  endfunction

  // Entries in the new-work queue and the issue register
  logic [ENTRIES-1:0] in_queue;
  logic [ENTRIES-1:0] in_issue;
  logic               queue_ok;

  `GW_TRK_PROPS_EVAL begin
    in_queue = '0;
    in_issue = '0;
    queue_ok = 1'b1;
    for (int i = 0; i < ENTRIES; i++) begin
      // verilator lint_off UNUSEDSIGNAL
      int      slot;
      // verilator lint_on UNUSEDSIGNAL
      trk_id_t id;
      slot = (int'(u_issue.u_new_queue.rd_ptr_r) + i) % ENTRIES;
      id   = u_issue.u_new_queue.mem[slot];
      if (i < int'(u_issue.u_new_queue.count_r)) begin
        if (!live_id(id) || in_queue[id]) begin
          queue_ok = 1'b0;
        end else begin
          in_queue[id] = 1'b1;
        end
      end
    end
    if (int'(u_issue.u_new_queue.count_r) > ENTRIES || int'(u_issue.u_new_queue.rd_ptr_r) >= ENTRIES ||
        int'(u_issue.u_new_queue.wr_ptr_r) >= ENTRIES ||
        int'(u_issue.u_new_queue.wr_ptr_r) != (int'(u_issue.u_new_queue.rd_ptr_r) + int'(u_issue.u_new_queue.count_r)) % ENTRIES ||
        u_issue.u_new_queue.full_r != (int'(u_issue.u_new_queue.count_r) == ENTRIES) ||
        u_issue.u_new_queue.empty_r != (u_issue.u_new_queue.count_r == '0)) begin
      queue_ok = 1'b0;
    end
    if (issue_valid_r && live_id(issue_r.entry)) begin
      in_issue[issue_r.entry] = 1'b1;
    end
  end

  // Per-entry rules
  logic links_live_ok;
  logic evict_ok;
  logic req_succ_ok;
  logic vic_succ_ok;
  logic hand_ok;
  logic stolen_ok;
  logic fu_pend_ok;
  logic queued_ok;
  logic issue_ok;
  logic cam_ok;
  logic reg_ok;
  logic free_ok;
  logic detach_ok;
  logic early_ok;
  logic pf_ok;
  logic load_evict;

  `GW_TRK_PROPS_EVAL begin
    links_live_ok = 1'b1;
    evict_ok      = 1'b1;
    req_succ_ok   = 1'b1;
    vic_succ_ok   = 1'b1;
    hand_ok       = 1'b1;
    stolen_ok     = 1'b1;
    fu_pend_ok    = 1'b1;
    queued_ok     = 1'b1;
    issue_ok      = !issue_valid_r || live_id(issue_r.entry);
    cam_ok        = 1'b1;
    reg_ok        = 1'b1;
    free_ok       = 1'b1;
    detach_ok     = 1'b1;
    early_ok      = 1'b1;
    pf_ok         = 1'b1;

    for (int e = 0; e < ENTRIES; e++) begin
      // verilator lint_off UNUSEDSIGNAL
      entry_t s;
      // verilator lint_on UNUSEDSIGNAL
      s = state[e];

      // Fields that only a live entry holds
      if (!s.valid && (s.in_chain || s.req_succ_v || s.hand_v || s.vic_hold || s.evicting ||
                       s.stolen || s.fu_pend || s.claim || s.dc_pend != '0 || s.nodata_pend ||
                       s.wbc_pend || s.vic_read || s.snp_pend != '0 || s.snp_wait != '0)) begin
        links_live_ok = 1'b0;
      end
      if ((s.vic_hold && !s.evicting) || (s.vic_succ_v && !s.vic_hold)) begin
        links_live_ok = 1'b0;
      end

      // An entry evicts while it misses, or while it is a Load that displaces
      // the line of its claimed way. The Load waits in PH_DISP for that
      // eviction. A miss that takes it over meanwhile chains it, and it may
      // then be woken, replay, wait, refill or finish before the eviction
      // ends.
      load_evict = s.op == OP_MNT_LOAD && s.claim && s.vic_hold && !s.refill &&
          (s.phase == PH_DISP || s.phase == PH_CHAIN || s.phase == PH_DONE ||
           ((s.phase == PH_READY || s.phase == PH_WAIT) && s.pass == PASS_REQ));
      if ((s.evicting && !(cond[e].head && s.phase == PH_MISS) && !load_evict) ||
          (s.phase == PH_DISP && (!s.evicting || !cond[e].head || s.op != OP_MNT_LOAD ||
                                  !s.claim || s.pass != PASS_REQ || s.fu_pend || s.stolen)) ||
          ((s.wbc_pend || s.vic_read) && !s.evicting) ||
          (s.wbc_pend && (s.vic_wb || s.vic_read || s.snp_pend != '0 || s.snp_wait != '0)) ||
          (s.vic_hold && s.vic_addr == s.addr) ||
          ((s.snp_pend != '0 || s.snp_wait != '0) && !s.evicting && s.phase != PH_SNOOP)) begin
        evict_ok = 1'b0;
      end

      // A request successor waits on the same line and has not run yet, so
      // it holds no claim or victim. Only a steal chains an entry that has.
      if (s.req_succ_v) begin
        if (!live_id(s.req_succ) || int'(s.req_succ) == e || !s.in_chain) begin
          req_succ_ok = 1'b0;
        end else if (!state[s.req_succ].valid || !state[s.req_succ].in_chain ||
                     state[s.req_succ].phase != PH_CHAIN || state[s.req_succ].stolen ||
                     state[s.req_succ].fu_pend || state[s.req_succ].addr != s.addr ||
                     state[s.req_succ].claim || state[s.req_succ].evicting) begin
          req_succ_ok = 1'b0;
        end
      end

      // A victim successor waits on the victim line, or runs stolen
      if (s.vic_succ_v) begin
        if (!live_id(s.vic_succ) || int'(s.vic_succ) == e) begin
          vic_succ_ok = 1'b0;
        end else if (!state[s.vic_succ].valid || !state[s.vic_succ].in_chain ||
                     state[s.vic_succ].addr != s.vic_addr || state[s.vic_succ].fu_pend ||
                     (state[s.vic_succ].phase == PH_CHAIN) == state[s.vic_succ].stolen) begin
          vic_succ_ok = 1'b0;
        end
      end

      // A hand record names the victim holder of a done head's line, or of a
      // prefetch that gave up its pass
      if (s.hand_v) begin
        if (!live_id(s.hand) || int'(s.hand) == e || !cond[e].head ||
            !(s.phase == PH_DONE && !s.claim || pf_cut(e))) begin
          hand_ok = 1'b0;
        end else if (!state[s.hand].vic_hold || state[s.hand].vic_addr != s.addr ||
                     state[s.hand].vic_succ_v) begin
          hand_ok = 1'b0;
        end
      end

      // A stolen entry is an open head in flight, named by its holder
      if (s.stolen) begin
        logic named;
        named = 1'b0;
        for (int h = 0; h < ENTRIES; h++) begin
          if (h != e && state[h].vic_hold && state[h].vic_succ_v && int'(state[h].vic_succ) == e)
          begin
            named = 1'b1;
          end
        end
        if (!(named || s.op == OP_PREFETCH) || !cond[e].open_head || s.phase != PH_READY ||
            s.fu_pend) begin
          stolen_ok = 1'b0;
        end
      end

      // A follow-up is a ready head, not yet queued or loaded
      if (s.fu_pend && (!cond[e].head || s.phase != PH_READY || in_queue[e] || in_issue[e])) begin
        fu_pend_ok = 1'b0;
      end

      // The queue and the issue register hold ready heads
      if (in_queue[e] && (!cond[e].open_head || s.phase != PH_READY || s.op == OP_PUTM ||
                          in_issue[e])) begin
        queued_ok = 1'b0;
      end
      if (in_issue[e] && (!cond[e].head || s.phase != PH_READY || issue_r.pass != s.pass)) begin
        issue_ok = 1'b0;
      end

      // An entry outside every chain is the one in the CAM stage, a
      // prefetch done there, or an atomic that left its line
      if (s.valid && !s.in_chain && !((pf_dropped(e) || at_detached(e)) && !in_queue[e] &&
                                      !in_issue[e] &&
                                      !(u_chain.cam_valid_r && int'(u_chain.cam_id_r) == e))) begin
        if (!u_chain.cam_valid_r || int'(u_chain.cam_id_r) != e ||
            u_chain.cam_msg_r.addr != s.addr || u_chain.cam_msg_r.op != s.op ||
            u_chain.cam_onehot_r != ENTRIES'(1) << e || s.phase != PH_READY ||
            s.pass != PASS_REQ || s.hand_v || s.vic_hold || s.evicting || s.claim ||
            s.dc_pend != '0 || in_queue[e] || in_issue[e]) begin
          cam_ok = 1'b0;
        end
      end

      // A victim being registered, with the entries of its line. Its holder
      // committed in the previous cycle, so it misses or displaces.
      if (u_chain.reg_pend_r && int'(u_chain.reg_holder_id_r) == e) begin
        if (!s.vic_hold || s.vic_succ_v || u_chain.reg_holder_r != ENTRIES'(1) << e ||
            u_chain.reg_same_r[e] || !cond[e].head || s.stolen || s.fu_pend ||
            (s.phase != PH_MISS && s.phase != PH_DISP)) begin
          reg_ok = 1'b0;
        end
        for (int f = 0; f < ENTRIES; f++) begin
          if (u_chain.reg_same_r[f] && state[f].valid && state[f].addr != s.vic_addr) begin
            reg_ok = 1'b0;
          end
        end
      end

      // A prefetch is never chained, snoops or waits, and holds nothing
      // before its miss commits. It is nobody's successor.
      if (s.valid && s.op == OP_PREFETCH) begin
        if (!(s.phase inside {PH_READY, PH_MISS, PH_DONE}) || !(s.pass inside {PASS_REQ, PASS_FILL}) ||
            int'(s.src) != ADM_SRC_PF || !s.quota || s.by_way || s.withhold || s.nodata_pend ||
            (s.snp_pend != '0 || s.snp_wait != '0) && !s.evicting) begin
          pf_ok = 1'b0;
        end
        if (s.pass == PASS_REQ && s.phase == PH_READY &&
            (s.claim || s.vic_hold || s.evicting || s.dc_pend != '0 || s.fu_pend)) begin
          pf_ok = 1'b0;
        end
        if (s.stolen && !pf_cut(e)) begin
          pf_ok = 1'b0;
        end
        for (int f = 0; f < ENTRIES; f++) begin
          if ((state[f].req_succ_v && int'(state[f].req_succ) == e) ||
              (state[f].vic_succ_v && int'(state[f].vic_succ) == e)) begin
            pf_ok = 1'b0;
          end
        end
      end

      // The registered free pick is still ready, or leaves its line
      if (u_wait.free_sel_r[e] && !u_wait.detach_r &&
          (!cond[e].free_ready || !(cond[e].head || pf_dropped(e) || at_detached(e)) ||
           s.vic_hold)) begin
        free_ok = 1'b0;
      end
      if (u_wait.free_sel_r[e] && u_wait.detach_r &&
          (!cond[e].head || s.op != OP_ATOMIC || s.phase != PH_DONE || s.vic_hold)) begin
        detach_ok = 1'b0;
      end

      // Only an atomic after its commit may leave its line early
      if (s.early && !(s.valid && s.op == OP_ATOMIC && cond[e].head && s.phase == PH_DONE &&
                       s.claim)) begin
        early_ok = 1'b0;
      end
    end
    if (u_chain.cam_valid_r && (!live_id(u_chain.cam_id_r) || !state[u_chain.cam_id_r].valid ||
                                state[u_chain.cam_id_r].in_chain ||
                                u_chain.cam_pf_r != (u_chain.cam_msg_r.op == OP_PREFETCH) ||
                                u_chain.cam_pf_r != (int'(u_chain.cam_src_r) == ADM_SRC_PF))) begin
      cam_ok = 1'b0;
    end
    if (u_chain.reg_pend_r && !live_id(u_chain.reg_holder_id_r)) begin
      reg_ok = 1'b0;
    end
  end

  // Rules between two entries: one predecessor, one head per line, and the
  // heads of a held victim line are the ones the holder is about to take over
  // or has taken
  logic [ENTRIES-1:0] recheck;
  logic               head_ok;
  logic               vic_head_ok;
  logic               load_holder_ok;
  logic               pred_ok;

  // Compare a pair again only when one of them changed. The proof compares
  // every pair in every cycle.
`ifdef FORMAL
  assign recheck = '1;
`else
  entry_t [ENTRIES-1:0] last_state;
  logic   [ENTRIES+TRK_ID_WIDTH:0] last_reg;

  always @(negedge i_clk) begin
    logic [ENTRIES+TRK_ID_WIDTH:0] reg_now;
    reg_now = {u_chain.reg_pend_r, u_chain.reg_holder_id_r, u_chain.reg_same_r};
    for (int e = 0; e < ENTRIES; e++) begin
      entry_t now;
      now       = state[e];
      now.age   = '0;
      recheck[e] = now != last_state[e] || reg_now != last_reg;
      last_state[e] = now;
    end
    last_reg = reg_now;
  end
`endif

  `GW_TRK_PROPS_EVAL begin
    logic [ENTRIES-1:0] named;
    trk_id_t            pred[ENTRIES];
    head_ok        = 1'b1;
    vic_head_ok    = 1'b1;
    load_holder_ok = 1'b1;
    pred_ok        = 1'b1;

    // Every entry is named by at most one successor field
    named = '0;
    for (int f = 0; f < ENTRIES; f++) begin
      pred[f] = '0;
    end
    for (int f = 0; f < ENTRIES; f++) begin
      if (state[f].req_succ_v && live_id(state[f].req_succ)) begin
        if (named[state[f].req_succ]) begin
          pred_ok = 1'b0;
        end
        named[state[f].req_succ] = 1'b1;
        pred[state[f].req_succ]  = TRK_ID_WIDTH'(f);
      end
      if (state[f].vic_succ_v && live_id(state[f].vic_succ)) begin
        if (named[state[f].vic_succ]) begin
          pred_ok = 1'b0;
        end
        named[state[f].vic_succ] = 1'b1;
        pred[state[f].vic_succ]  = TRK_ID_WIDTH'(f);
      end
    end

    // Walk back from every named entry. The walk must reach an entry that no
    // field names, because successor fields that close a loop keep each
    // other named after the head of their line has gone.
    for (int e = 0; e < ENTRIES; e++) begin
      if (named[e]) begin
        trk_id_t at;
        at = TRK_ID_WIDTH'(e);
        for (int step = 0; step < ENTRIES; step++) begin
          if (named[at]) begin
            at = pred[at];
          end
        end
        if (named[at]) begin
          pred_ok = 1'b0;
        end
      end
    end

    for (int e = 0; e < ENTRIES; e++) begin
      // A waiting entry sits behind a head or a victim holder of its line
      if (state[e].valid && state[e].in_chain && state[e].phase == PH_CHAIN) begin
        logic led;
        led = 1'b0;
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e && ((cond[f].head && state[f].addr == state[e].addr) ||
                         (state[f].vic_hold && state[f].vic_addr == state[e].addr))) begin
            led = 1'b1;
          end
        end
        if (!named[e] || !led) begin
          pred_ok = 1'b0;
        end
      end

      if (recheck[e]) begin
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e) begin
            if (cond[e].head && cond[f].head && state[e].addr == state[f].addr) begin
              head_ok = 1'b0;
            end
            if (!vic_head_fits(e, f) || !vic_head_fits(f, e)) begin
              vic_head_ok = 1'b0;
            end
            if (!load_holder_fits(e, f) || !load_holder_fits(f, e)) begin
              load_holder_ok = 1'b0;
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

  a_links_live :
  assert property (@(posedge i_clk) !i_rst_n || links_live_ok);

  a_evict_in_miss :
  assert property (@(posedge i_clk) !i_rst_n || evict_ok);

  a_req_succ_waits :
  assert property (@(posedge i_clk) !i_rst_n || req_succ_ok);

  a_vic_succ_waits :
  assert property (@(posedge i_clk) !i_rst_n || vic_succ_ok);

  a_hand_done_head :
  assert property (@(posedge i_clk) !i_rst_n || hand_ok);

  a_stolen_named :
  assert property (@(posedge i_clk) !i_rst_n || stolen_ok);

  a_follow_up_head :
  assert property (@(posedge i_clk) !i_rst_n || fu_pend_ok);

  a_queue_heads :
  assert property (@(posedge i_clk) !i_rst_n || (queue_ok && queued_ok));

  a_issue_head :
  assert property (@(posedge i_clk) !i_rst_n || issue_ok);

  a_cam_entry :
  assert property (@(posedge i_clk) !i_rst_n || cam_ok);

  a_victim_register :
  assert property (@(posedge i_clk) !i_rst_n || reg_ok);

  a_free_pick_ready :
  assert property (@(posedge i_clk) !i_rst_n || free_ok);

  a_detach_pick :
  assert property (@(posedge i_clk) !i_rst_n || detach_ok);

  a_early_atomic :
  assert property (@(posedge i_clk) !i_rst_n || early_ok);

  a_prefetch_state :
  assert property (@(posedge i_clk) !i_rst_n || pf_ok);

  a_one_head_per_line :
  assert property (@(posedge i_clk) !i_rst_n || head_ok);

  a_victim_line_heads :
  assert property (@(posedge i_clk) !i_rst_n || vic_head_ok);

  a_load_holder_takes :
  assert property (@(posedge i_clk) !i_rst_n || load_holder_ok);

  a_one_predecessor :
  assert property (@(posedge i_clk) !i_rst_n || pred_ok);

endmodule

`undef GW_TRK_PROPS_EVAL
// verilator lint_on BLKSEQ

bind gw_tracker gw_trk_props #(
    .ENTRIES(ENTRIES)
) u_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .state        (state),
    .cond         (cond),
    .issue_valid_r(o_issue_valid),
    .issue_r      (o_issue)
);
