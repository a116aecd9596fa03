// Tracker entry

module gw_trk_entry
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input entry_evt_t               i_evt,
    input entry_bus_t               i_bus,
    input logic       [ENTRIES-1:0] i_vic_release,

    output entry_t      o_state,
    output entry_cond_t o_cond
);

  entry_t s_r;
  entry_t s_new;
  entry_t s_cur;
  entry_t s_nxt;

  logic   res_commit;
  logic   res_relink;
  logic   evict_end;
  logic   fill_go;
  logic   snoop_end;
  logic   set_wake;
  logic   in_flight;
  logic   vic_release;
  logic   pf_cut;

  // Load a new entry from the admission of the previous cycle. The register
  // takes it at the end of this cycle, and until then the entry's outputs and
  // its next state start from the new state, so every reader sees the entry
  // as if it had been loaded in the admission's cycle. The admission ports
  // thus reach no entry state.
  always_comb begin
    s_new           = '0;
    s_new.valid     = 1'b1;
    s_new.phase     = PH_READY;
    s_new.pass      = PASS_REQ;
    s_new.snp_op    = FWD_SNP_SHARED;
    s_new.nodata_op = RSPDN_WB_ACK;
    s_new.src       = i_bus.adm_src;
    s_new.quota     = i_bus.adm_quota;
    s_new.part      = i_bus.adm_part;
    s_new.op        = i_bus.adm_msg.op;
    s_new.addr      = i_bus.adm_msg.addr;
    s_new.txn       = i_bus.adm_msg.txn;
    s_new.by_way    = i_bus.adm_msg.by_way;
    s_new.mway      = i_bus.adm_msg.way;
    s_new.at_slot   = i_bus.adm_at_slot;
    s_new.age       = 32'd1;
  end

  assign s_cur = i_evt.alloc ? s_new : s_r;

  assign res_commit = i_evt.res && i_bus.res.kind == RES_COMMIT;
  assign res_relink = i_evt.res && i_bus.res.kind == RES_RELINK;

  // Ends of evictions, refills and snoops
  assign evict_end = s_cur.valid && s_cur.evicting && !s_cur.wbc_pend && s_cur.snp_pend == '0 &&
      s_cur.snp_wait == '0 && !s_cur.vic_read;
  assign fill_go = s_cur.valid && s_cur.phase == PH_MISS && !s_cur.evicting && s_cur.refill &&
      s_cur.fill_beats == 2'b11;
  assign snoop_end = s_cur.valid && s_cur.phase == PH_SNOOP && s_cur.snp_pend == '0 &&
      s_cur.snp_wait == '0;
  assign set_wake = s_cur.valid && s_cur.phase == PH_WAIT && s_cur.wait_kind == W_SET &&
      i_bus.release_valid && s_cur.set == i_bus.release_set;
  assign vic_release = s_cur.vic_hold && (i_evt.wbc_sent || (evict_end && !s_cur.vic_wb));

  // A steal reaches a queued, waiting or displacing entry at once, and an
  // entry in flight through the stolen flag
  assign in_flight = !((s_cur.phase == PH_WAIT || s_cur.phase == PH_DISP || s_cur.fu_pend) &&
                       !i_evt.issue_load) &&
      !(i_evt.res && i_bus.res.kind != RES_COMMIT);

  // A prefetch head whose line becomes another entry's victim gives up its
  // request pass. Its result decides instead when one comes in this cycle.
  assign pf_cut = i_evt.hand_rec && s_cur.op == OP_PREFETCH && s_cur.pass == PASS_REQ &&
      (s_cur.phase == PH_READY || s_cur.phase == PH_WAIT || s_cur.phase == PH_DISP) && !i_evt.res;

  // Next state
  always_comb begin
    s_nxt = s_cur;

    // Leave the follow-up set when loaded for issue
    if (i_evt.issue_load) begin
      s_nxt.fu_pend = 1'b0;
    end

    // Apply a pass result
    if (i_evt.res) begin
      case (i_bus.res.kind)
        RES_RELINK: begin
          s_nxt.stolen = 1'b0;
          if ((s_cur.stolen && !i_evt.wake_vic) || i_evt.steal) begin
            s_nxt.phase = PH_CHAIN;
          end else begin
            s_nxt.phase   = PH_READY;
            s_nxt.fu_pend = 1'b1;
          end
        end
        RES_REPLAY: begin
          s_nxt.phase   = PH_READY;
          s_nxt.fu_pend = 1'b1;
        end
        RES_WAIT_TOKEN: begin
          s_nxt.phase     = PH_WAIT;
          s_nxt.wait_kind = W_TOKEN;
        end
        RES_WAIT_RSP: begin
          s_nxt.phase     = PH_WAIT;
          s_nxt.wait_kind = W_RSP;
        end
        RES_WAIT_WB: begin
          s_nxt.phase     = PH_WAIT;
          s_nxt.wait_kind = W_WB;
        end
        RES_WAIT_SET: begin
          s_nxt.set = i_bus.res.set;
          if (s_cur.by_way && s_cur.pass == PASS_REQ) begin
            s_nxt.withhold = 1'b1;
          end
          if (i_bus.res_set_now) begin
            s_nxt.phase   = PH_READY;
            s_nxt.fu_pend = 1'b1;
          end else begin
            s_nxt.phase     = PH_WAIT;
            s_nxt.wait_kind = W_SET;
          end
        end
        default: begin
          if (i_bus.res.claim) begin
            s_nxt.claim = 1'b1;
            s_nxt.set   = i_bus.res.set;
            s_nxt.way   = i_bus.res.way;
          end
          if (i_bus.res.nodata) begin
            s_nxt.nodata_pend = 1'b1;
            s_nxt.nodata_op   = i_bus.res.nodata_op;
          end
          // Only a prefetch commits while stolen, as its drop
          s_nxt.stolen    = 1'b0;
          s_nxt.err_grant = i_bus.res.err_grant;
          s_nxt.early     = i_bus.res.early;
          if (i_bus.res.data_cmd) begin
            s_nxt.rsp_slot = i_bus.res.rsp_slot;
          end
          s_nxt.load_short = s_cur.load_short || i_bus.res.load_short;
          s_nxt.tok_taken  = s_cur.op == OP_MNT_LOAD && i_bus.res.next == NX_DISP &&
              i_bus.res.tok_taken;
          case (i_bus.res.next)
            NX_ACK:  s_nxt.phase = PH_ACK;
            NX_SNOOP: begin
              s_nxt.phase      = PH_SNOOP;
              s_nxt.snp_pend   = i_bus.res.snoop_mask;
              s_nxt.snp_wait   = i_bus.res.snoop_mask;
              s_nxt.snp_op     = i_bus.res.snoop_op;
              s_nxt.snp_recall = 1'b0;
              s_nxt.snp_data   = 1'b0;
              s_nxt.owner_kept = 1'b0;
              // Keep the line of a set and way target for the snoops
              if (s_cur.by_way) begin
                s_nxt.vic_addr = i_bus.res.vic_addr;
              end
            end
            NX_MISS, NX_EVICT: begin
              s_nxt.phase  = PH_MISS;
              s_nxt.refill = i_bus.res.refill;
              // Fill from the port at the end of the eviction, with no beats
              if (i_bus.res.no_fetch) begin
                s_nxt.fill_beats = 2'b11;
              end
            end
            NX_REPLAY: begin
              s_nxt.phase   = PH_READY;
              s_nxt.fu_pend = 1'b1;
              s_nxt.pass    = PASS_REQ;
            end
            NX_DISP: begin
              s_nxt.phase  = PH_DISP;
              s_nxt.refill = 1'b0;
            end
            default: s_nxt.phase = PH_DONE;
          endcase
          if (i_bus.res.vic_valid) begin
            s_nxt.evicting   = 1'b1;
            s_nxt.vic_hold   = i_bus.res.vic_hold;
            s_nxt.vic_succ_v = 1'b0;
            s_nxt.vic_addr   = i_bus.res.vic_addr;
            s_nxt.vic_part   = i_bus.res.vic_part;
            s_nxt.vic_wb     = i_bus.res.vic_wb;
            s_nxt.wb_slot    = i_bus.res.wb_slot;
            s_nxt.vic_read   = i_bus.res.vic_read;
            s_nxt.vic_data   = i_bus.res.vic_read;
            s_nxt.snp_pend   = i_bus.res.recall_mask;
            s_nxt.snp_wait   = i_bus.res.recall_mask;
            s_nxt.snp_op     = FWD_SNP_INV;
            s_nxt.snp_recall = 1'b1;
          end
        end
      endcase
    end

    // Outcome of the line CAM for a new entry
    if (i_evt.cam_chain) begin
      s_nxt.in_chain = 1'b1;
      s_nxt.phase    = PH_CHAIN;
    end
    if (i_evt.cam_head) begin
      s_nxt.in_chain = 1'b1;
      s_nxt.phase    = PH_READY;
      if (s_cur.op == OP_PUTM) begin
        s_nxt.fu_pend = 1'b1;
      end
    end
    if (i_evt.cam_drop) begin
      s_nxt.phase = PH_DONE;
    end

    // Take successors
    if (i_evt.link_req) begin
      s_nxt.req_succ_v = 1'b1;
      s_nxt.req_succ   = i_bus.cam_id;
    end
    if (i_evt.link_vic_cam) begin
      s_nxt.vic_succ_v = 1'b1;
      s_nxt.vic_succ   = i_bus.cam_id;
    end else if (i_evt.link_vic_steal) begin
      s_nxt.vic_succ_v = 1'b1;
      s_nxt.vic_succ   = i_bus.steal_id;
    end else if (i_evt.link_vic_hand) begin
      s_nxt.vic_succ_v = 1'b1;
      s_nxt.vic_succ   = i_bus.hand_succ;
    end

    // Record or drop the holder of this line as a victim
    if (i_evt.hand_rec) begin
      s_nxt.hand_v = 1'b1;
      s_nxt.hand   = i_bus.holder_id;
    end else if (s_cur.hand_v && i_vic_release[s_cur.hand]) begin
      s_nxt.hand_v = 1'b0;
    end

    // Drop a prefetch that loses its line. A pass already queued or in
    // flight is marked stolen, so the pipeline drops it.
    if (pf_cut) begin
      if (in_flight) begin
        s_nxt.stolen = 1'b1;
      end else begin
        s_nxt.phase   = PH_DONE;
        s_nxt.fu_pend = 1'b0;
      end
    end

    // Count data commands
    s_nxt.dc_pend = s_cur.dc_pend + 2'(res_commit && i_bus.res.data_cmd) - 2'(i_evt.done);
    if (i_evt.done) begin
      if (i_bus.done_kind == DC_READ_WB || i_bus.done_kind == DC_IO_WB) begin
        s_nxt.vic_read = 1'b0;
      end
      if (i_bus.done_err && (i_bus.done_kind == DC_READ_RSP || i_bus.done_kind == DC_READ_IO ||
                             i_bus.done_kind == DC_LB_IO || i_bus.done_kind == DC_WRITE_IO)) begin
        s_nxt.data_err = 1'b1;
      end

      // Undo a partial write over a clean line that kept a bad word. The
      // entry still holds its line and way, because a merge always claims.
      if (i_bus.done_err && i_bus.done_kind == DC_MERGE && s_cur.op == OP_IO_WRITE_PART &&
          s_cur.phase == PH_DONE && s_cur.claim) begin
        s_nxt.data_err = 1'b1;
        s_nxt.phase    = PH_READY;
        s_nxt.fu_pend  = 1'b1;
        s_nxt.pass     = PASS_UNLIST;
      end

      // Drop a clean line whose atomic met a bad word, then run again as a
      // miss. Nothing was sent or written, and the entry still holds its way
      // and its response slot, which the answer of the second run takes.
      if (i_bus.done_err && i_bus.done_kind == DC_ATOMIC && s_cur.op == OP_ATOMIC &&
          s_cur.phase == PH_DONE && s_cur.claim) begin
        s_nxt.rsp_held = 1'b1;
        s_nxt.phase    = PH_READY;
        s_nxt.fu_pend  = 1'b1;
        s_nxt.pass     = PASS_UNLIST;
      end
    end

    // Take line buffer beats
    if (i_evt.fill) begin
      s_nxt.fill_beats[i_bus.fill_beat] = 1'b1;
      s_nxt.fill_err = s_cur.fill_err || i_bus.fill_err;
    end
    if (i_evt.putm) begin
      s_nxt.putm_beats[i_bus.putm_beat] = 1'b1;
    end

    // Absorb snoop responses and CompAck
    if (i_evt.snp_resp) begin
      s_nxt.snp_wait = s_cur.snp_wait & ~i_bus.rsp_core;
      if (i_bus.rsp_data) begin
        if (s_cur.snp_recall) begin
          s_nxt.vic_data = s_cur.vic_data || s_cur.vic_wb;
        end else begin
          s_nxt.snp_data = 1'b1;
        end
      end
      if (i_bus.rsp_keeps && !s_cur.snp_recall) begin
        s_nxt.owner_kept = 1'b1;
      end
    end
    if (i_evt.ack) begin
      if (s_cur.data_err) begin
        s_nxt.phase   = PH_READY;
        s_nxt.fu_pend = 1'b1;
        s_nxt.pass    = PASS_UNLIST;
      end else begin
        s_nxt.phase = PH_DONE;
      end
    end

    // Clear what the senders took
    if (i_evt.fwd_sent) begin
      s_nxt.snp_pend = s_nxt.snp_pend & ~i_bus.fwd_core;
    end
    if (i_evt.nodata_sent) begin
      s_nxt.nodata_pend = 1'b0;
    end

    // End the eviction: commit the writeback slot, then release the victim
    if (evict_end && s_cur.vic_wb) begin
      s_nxt.wbc_pend = 1'b1;
      s_nxt.vic_wb   = 1'b0;
    end
    if ((evict_end && !s_cur.vic_wb) || i_evt.wbc_sent) begin
      s_nxt.wbc_pend   = 1'b0;
      s_nxt.evicting   = 1'b0;
      s_nxt.vic_hold   = 1'b0;
      s_nxt.vic_succ_v = 1'b0;
      if (s_cur.phase == PH_MISS && !s_cur.refill) begin
        s_nxt.phase = PH_DONE;
      end

      // Replay a Load's request pass into the way it emptied
      if (s_cur.phase == PH_DISP) begin
        s_nxt.phase   = PH_READY;
        s_nxt.fu_pend = 1'b1;
        s_nxt.pass    = PASS_REQ;
      end
    end

    // Run again after a refill or the last snoop response
    if (fill_go) begin
      s_nxt.phase   = PH_READY;
      s_nxt.fu_pend = 1'b1;
      s_nxt.pass    = PASS_FILL;
      s_nxt.refill  = 1'b0;
    end
    if (snoop_end) begin
      s_nxt.phase   = PH_READY;
      s_nxt.fu_pend = 1'b1;
      s_nxt.pass    = PASS_SNOOP_DONE;
    end

    // Wake from a wait
    if (i_evt.wake_level || set_wake) begin
      s_nxt.phase   = PH_READY;
      s_nxt.fu_pend = 1'b1;
    end

    // Run as the new head of the line. A stolen successor in flight keeps
    // running instead, since its pass now finds the line free.
    if (i_evt.wake_req || (i_evt.wake_vic && !(s_cur.stolen && !res_relink))) begin
      s_nxt.phase   = PH_READY;
      s_nxt.fu_pend = 1'b1;
      s_nxt.pass    = PASS_REQ;
    end
    if (i_evt.wake_vic && s_cur.stolen) begin
      s_nxt.stolen = 1'b0;
    end

    // Taken over by a new victim holder of the line
    if (i_evt.steal) begin
      if (in_flight) begin
        s_nxt.stolen = 1'b1;
      end else begin
        s_nxt.phase   = PH_CHAIN;
        s_nxt.fu_pend = 1'b0;
      end
    end

    // Free
    if (i_evt.free) begin
      s_nxt.valid      = 1'b0;
      s_nxt.claim      = 1'b0;
      s_nxt.in_chain   = 1'b0;
      s_nxt.req_succ_v = 1'b0;
      s_nxt.fu_pend    = 1'b0;
      s_nxt.hand_v     = 1'b0;
      s_nxt.stolen     = 1'b0;
      s_nxt.withhold   = 1'b0;
      s_nxt.early      = 1'b0;
    end

    // Leave the line at once after an atomic's commit. The entry stays until
    // its data command is done, and the data array holds every later command
    // of the row behind the atomic's write.
    if (i_evt.detach) begin
      s_nxt.claim      = 1'b0;
      s_nxt.in_chain   = 1'b0;
      s_nxt.req_succ_v = 1'b0;
      s_nxt.hand_v     = 1'b0;
      s_nxt.withhold   = 1'b0;
      s_nxt.early      = 1'b0;
    end

    if (i_evt.seen) begin
      s_nxt.seen = 1'b1;
    end

    // Keep the early release only while the atomic is done and waits
    if (s_nxt.phase != PH_DONE) begin
      s_nxt.early = 1'b0;
    end

    // Count the age, up to its largest value
    if (s_cur.age != '1) begin
      s_nxt.age = s_cur.age + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s_r           <= '0;
      s_r.phase     <= PH_DONE;
      s_r.snp_op    <= FWD_SNP_SHARED;
      s_r.nodata_op <= RSPDN_WB_ACK;
    end else begin
      s_r <= s_nxt;
    end
  end

  assign o_state = s_cur;

  // Conditions for the other units
  always_comb begin
    o_cond.req_tail = s_cur.valid && s_cur.in_chain && !s_cur.req_succ_v;
    o_cond.vic_tail = s_cur.vic_hold && !s_cur.vic_succ_v;
    o_cond.head = s_cur.valid && s_cur.in_chain && s_cur.phase != PH_CHAIN;
    o_cond.open_head = o_cond.head && s_cur.pass == PASS_REQ &&
        (s_cur.phase == PH_READY || s_cur.phase == PH_WAIT || s_cur.phase == PH_DISP);
    o_cond.owns_req = o_cond.head && !o_cond.open_head && !(s_cur.phase == PH_DONE && !s_cur.claim);
    o_cond.fu_ready = s_cur.fu_pend && (s_cur.op != OP_PUTM || s_cur.putm_beats == 2'b11);
    o_cond.fwd_ready = s_cur.valid && s_cur.snp_pend != '0 && s_cur.dc_pend == '0;
    o_cond.nodata_ready = s_cur.valid && s_cur.nodata_pend;
    o_cond.wbc_ready = s_cur.valid && s_cur.wbc_pend;
    // An atomic answered with an error before its operand beat came in
    // waits for the beat, so that the late beat never reaches the slot of the
    // entry's next owner
    o_cond.free_ready = s_cur.valid && s_cur.phase == PH_DONE && s_cur.dc_pend == '0 &&
        !s_cur.nodata_pend && !s_cur.wbc_pend && !s_cur.evicting &&
        (s_cur.op != OP_ATOMIC || i_bus.at_ready[s_cur.at_slot]);
    o_cond.detach_ready = s_cur.valid && s_cur.early && s_cur.in_chain && s_cur.phase == PH_DONE &&
        s_cur.dc_pend != '0 && !s_cur.nodata_pend && !s_cur.wbc_pend && !s_cur.evicting;
    o_cond.vic_release = vic_release;
    o_cond.wait_token = s_cur.valid && s_cur.phase == PH_WAIT && s_cur.wait_kind == W_TOKEN;
    o_cond.wait_rsp = s_cur.valid && s_cur.phase == PH_WAIT && s_cur.wait_kind == W_RSP;
    o_cond.wait_wb = s_cur.valid && s_cur.phase == PH_WAIT && s_cur.wait_kind == W_WB;
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.alloc |-> !s_r.valid);

  a_res_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.res |-> s_cur.valid);

  a_free_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt.free |-> o_cond.free_ready && !s_cur.vic_hold);

  a_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_evt.done |-> s_cur.dc_pend != '0);

  a_fill_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt.fill |-> s_cur.valid && s_cur.refill);

  a_stash_no_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt.fill |-> s_cur.op != OP_IO_STASH_FULL);

  a_relink_first_pass :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) res_relink |-> s_cur.pass == PASS_REQ);

  a_steal_open_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt.steal |-> o_cond.open_head && !res_commit);

  a_one_vic_link :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_evt.link_vic_cam, i_evt.link_vic_steal, i_evt.link_vic_hand}
  ));

  a_vic_link_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt.link_vic_cam || i_evt.link_vic_steal || i_evt.link_vic_hand |->
    !s_cur.vic_succ_v && !vic_release);

  a_req_link_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt.link_req |-> !s_cur.req_succ_v && !i_evt.free);

  a_vic_succ_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s_cur.vic_succ_v |-> s_cur.vic_hold);

  a_io_no_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_cur.valid && int'(s_cur.src) == ADM_SRC_IO |-> s_cur.phase != PH_ACK && !s_cur.nodata_pend);

  a_withhold_by_way :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_cur.withhold |-> s_cur.valid && s_cur.by_way);

  // Only a Load displaces, and it holds the way it emptied until it frees
  a_disp_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    s_cur.valid && s_cur.phase == PH_DISP |-> s_cur.op == OP_MNT_LOAD && s_cur.claim &&
    s_cur.evicting);

  a_detach_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_evt.detach |-> s_cur.valid && s_cur.op == OP_ATOMIC && !i_evt.free);

  a_early_atomic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s_cur.early |-> s_cur.op == OP_ATOMIC);

  a_one_wake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_evt.wake_req, i_evt.wake_vic, i_evt.steal}
  ));
`endif

endmodule
