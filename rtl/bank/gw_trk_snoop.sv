// Tracker snoops and senders

module gw_trk_snoop
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int BANK_ID = 0,
    parameter int ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries
    // verilator lint_off UNUSEDSIGNAL
    input entry_t      [ENTRIES-1:0] i_state,
    input entry_cond_t [ENTRIES-1:0] i_cond,
    // verilator lint_on UNUSEDSIGNAL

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

    // Recall data into a writeback slot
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

    // Events for the entries
    output logic [  ENTRIES-1:0] o_snp_resp,
    output logic [  ENTRIES-1:0] o_ack,
    output logic [NUM_CORES-1:0] o_rsp_core,
    output logic                 o_rsp_data,
    output logic                 o_rsp_keeps,
    output logic [  ENTRIES-1:0] o_fwd_sent,
    output logic [NUM_CORES-1:0] o_fwd_core_sent,
    output logic [  ENTRIES-1:0] o_nodata_sent,
    output logic [  ENTRIES-1:0] o_wbc_sent,
    output logic                 o_proto_err,
    output logic [         15:0] o_proto_info
);

  // ---------------------------------------------------------------------
  // Response channel

  trk_id_t rsp_entry;
  // verilator lint_off UNUSEDSIGNAL
  entry_t  rsp_state;
  // verilator lint_on UNUSEDSIGNAL
  logic    rsp_is_ack;
  logic    rsp_is_data;
  logic    rsp_match;
  logic    rsp_to_wb;
  logic    rsp_to_lb;
  logic    rsp_take;
  logic    rsp_last;

  assign rsp_entry   = i_rspup.l2_txn.entry;
  assign rsp_state   = i_state[rsp_entry];
  assign rsp_is_ack  = i_rspup.op == RSPUP_COMP_ACK;
  assign rsp_is_data = i_rspup.op == RSPUP_SNP_RESP_DATA_I || i_rspup.op == RSPUP_SNP_RESP_DATA_S;

  // Match the response with its entry
  always_comb begin
    if (rsp_is_ack) begin
      rsp_match = rsp_state.valid && rsp_state.phase == PH_ACK &&
          rsp_state.src == ADM_SRC_WIDTH'(i_rspup_core);
    end else begin
      rsp_match = rsp_state.valid && rsp_state.snp_wait[i_rspup_core];
    end
    rsp_to_wb = rsp_match && rsp_is_data && rsp_state.snp_recall && rsp_state.vic_wb;
    rsp_to_lb = rsp_match && rsp_is_data && !rsp_state.snp_recall;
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

  always_comb begin
    o_snp_resp = '0;
    o_ack      = '0;
    if (rsp_take && rsp_match && rsp_last) begin
      if (rsp_is_ack) begin
        o_ack[rsp_entry] = 1'b1;
      end else begin
        o_snp_resp[rsp_entry] = 1'b1;
      end
    end
    o_rsp_core = NUM_CORES'(1) << i_rspup_core;
  end

  assign o_rsp_data = rsp_is_data;
  assign o_rsp_keeps = i_rspup.op == RSPUP_SNP_RESP_S || i_rspup.op == RSPUP_SNP_RESP_DATA_S;
  assign o_proto_err = rsp_take && !rsp_match && rsp_last;
  assign o_proto_info = proto_info(
      i_rspup_core, PROTO_CHANNEL_RSPUP, i_rspup.op, PROTO_CAUSE_NO_TXN
  );

  assign o_lb_snp_valid = i_rspup_valid && rsp_to_lb;
  assign o_lb_snp_entry = rsp_entry;
  assign o_lb_snp_beat = i_rspup_beat;
  assign o_lb_snp_data = i_rspup.data;
  assign o_snp_wbd_valid = i_rspup_valid && rsp_to_wb && !i_wbd_busy;
  assign o_snp_wbd_slot = rsp_state.wb_slot;
  assign o_snp_wbd_beat = i_rspup_beat;
  assign o_snp_wbd_data = i_rspup.data;

  // ---------------------------------------------------------------------
  // Snoop sender, round-robin over entries

  logic     [      ENTRIES-1:0] fwd_ready;
  logic     [      ENTRIES-1:0] fwd_above_r;
  logic     [      ENTRIES-1:0] fwd_pick;
  logic                         fwd_load;
  // verilator lint_off UNUSEDSIGNAL
  entry_t                       fwd_state;
  // verilator lint_on UNUSEDSIGNAL
  logic     [    NUM_CORES-1:0] fwd_core_pick;
  logic                         fwd_valid_r;
  logic     [CORE_ID_WIDTH-1:0] fwd_core_r;
  fwd_msg_t                     fwd_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      fwd_ready[e] = i_cond[e].fwd_ready;
    end
    fwd_pick = ENTRIES'(round_robin(entry_vec_t'(fwd_ready), entry_vec_t'(fwd_above_r)));
    fwd_load = fwd_ready != '0 && (!fwd_valid_r || i_fwd_ready);
    fwd_state = select_entry(entry_vec_t'(fwd_pick), entries_t'(i_state));
    fwd_core_pick = fwd_state.snp_pend & (~fwd_state.snp_pend + 1'b1);
  end

  assign o_fwd_sent      = fwd_load ? fwd_pick : '0;
  assign o_fwd_core_sent = fwd_core_pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fwd_valid_r <= 1'b0;
      fwd_core_r  <= '0;
      fwd_r       <= '0;
      fwd_above_r <= '0;
    end else if (fwd_load) begin
      fwd_valid_r <= 1'b1;
      fwd_core_r  <= '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (fwd_core_pick[c]) begin
          fwd_core_r <= CORE_ID_WIDTH'(c);
        end
      end
      fwd_r.op           <= fwd_state.snp_op;
      // Send a set and way entry's snoop to the line its way held at the
      // request pass, since the entry's own address is a placeholder
      fwd_r.addr         <= (fwd_state.snp_recall || fwd_state.by_way) ? fwd_state.vic_addr :
          fwd_state.addr;
      fwd_r.l2_txn.bank  <= BANK_ID_WIDTH'(BANK_ID);
      fwd_r.l2_txn.entry <= encode(entry_vec_t'(fwd_pick));
      fwd_above_r        <= ~((fwd_pick << 1) - 1'b1);
    end else if (i_fwd_ready) begin
      fwd_valid_r <= 1'b0;
    end
  end

  assign o_fwd_valid = fwd_valid_r;
  assign o_fwd_core  = fwd_core_r;
  assign o_fwd       = fwd_r;

  // ---------------------------------------------------------------------
  // Sender of responses without data

  logic       [      ENTRIES-1:0] nodata_ready;
  logic       [      ENTRIES-1:0] nodata_pick;
  logic                           nodata_load;
  // verilator lint_off UNUSEDSIGNAL
  entry_t                         nodata_state;
  // verilator lint_on UNUSEDSIGNAL
  logic                           nodata_valid_r;
  logic       [CORE_ID_WIDTH-1:0] nodata_core_r;
  rspdn_hdr_t                     nodata_hdr_r;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      nodata_ready[e] = i_cond[e].nodata_ready;
    end
    nodata_pick  = ENTRIES'(lowest(entry_vec_t'(nodata_ready)));
    nodata_load  = nodata_ready != '0 && (!nodata_valid_r || i_nodata_ready);
    nodata_state = select_entry(entry_vec_t'(nodata_pick), entries_t'(i_state));
  end

  assign o_nodata_sent = nodata_load ? nodata_pick : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      nodata_valid_r <= 1'b0;
      nodata_core_r  <= '0;
      nodata_hdr_r   <= '0;
    end else if (nodata_load) begin
      nodata_valid_r            <= 1'b1;
      nodata_core_r             <= nodata_state.src[CORE_ID_WIDTH-1:0];
      nodata_hdr_r.op           <= nodata_state.nodata_op;
      nodata_hdr_r.txn          <= nodata_state.txn;
      nodata_hdr_r.l2_txn.bank  <= BANK_ID_WIDTH'(BANK_ID);
      nodata_hdr_r.l2_txn.entry <= encode(entry_vec_t'(nodata_pick));
      nodata_hdr_r.err          <= 1'b0;
    end else if (i_nodata_ready) begin
      nodata_valid_r <= 1'b0;
    end
  end

  assign o_nodata_valid = nodata_valid_r;
  assign o_nodata_core  = nodata_core_r;
  assign o_nodata_hdr   = nodata_hdr_r;

  // ---------------------------------------------------------------------
  // Writeback slot commits

  logic   [ENTRIES-1:0] wbc_ready;
  logic   [ENTRIES-1:0] wbc_pick;
  // verilator lint_off UNUSEDSIGNAL
  entry_t               wbc_state;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      wbc_ready[e] = i_cond[e].wbc_ready;
    end
    wbc_pick  = ENTRIES'(lowest(entry_vec_t'(wbc_ready)));
    wbc_state = select_entry(entry_vec_t'(wbc_pick), entries_t'(i_state));
  end

  assign o_wbc_sent = wbc_pick;

  // Register the commit. A full-line write miss commits its slot as paid,
  // because it spent its memory token when it reserved the slot.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wb_commit_valid <= 1'b0;
      o_wb_commit_slot  <= '0;
      o_wb_commit_drop  <= 1'b0;
      o_wb_commit_addr  <= '0;
      o_wb_commit_part  <= '0;
      o_wb_commit_paid  <= 1'b0;
    end else begin
      o_wb_commit_valid <= wbc_ready != '0;
      if (wbc_ready != '0) begin
        o_wb_commit_slot <= wbc_state.wb_slot;
        o_wb_commit_drop <= !wbc_state.vic_data;
        o_wb_commit_addr <= wbc_state.vic_addr;
        o_wb_commit_part <= wbc_state.vic_part;
        o_wb_commit_paid <= wbc_state.op == OP_IO_WRITE_FULL;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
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

  a_fwd_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(fwd_pick));

  a_fwd_core_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fwd_load |-> $onehot(fwd_core_pick));

  a_paid_own_line :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wbc_ready != '0 && wbc_state.op == OP_IO_WRITE_FULL |-> wbc_state.vic_addr == wbc_state.addr);

  a_rsp_entry_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rspup_valid |-> int'(rsp_entry) < ENTRIES || !rsp_match);
`endif

endmodule
