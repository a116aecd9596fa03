// Ingress credit buffers of one core

module gw_ingress_core
  import gw_pkg::*;
#(
    localparam int WB_ENTRY_WIDTH = $clog2(WB_CREDITS),
    localparam int WB_ROW_WIDTH   = $clog2(WB_CREDITS * BEATS_PER_LINE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Every bank has finished its initialization sweep
    input logic i_init_done,

    // Core channels
    input  logic       i_req_valid,
    input  req_msg_t   i_req,
    output logic       o_req_credit,
    input  logic       i_wb_valid,
    input  wb_msg_t    i_wb,
    output logic       o_wb_credit,
    input  logic       i_rspup_valid,
    input  rspup_msg_t i_rspup,
    output logic       o_rspup_credit,

    // Admission candidate per bank
    output logic     [NUM_BANKS-1:0]                     o_adm_valid,
    output adm_msg_t [NUM_BANKS-1:0]                     o_adm,
    output logic     [NUM_BANKS-1:0]                     o_adm_putm,
    output logic     [NUM_BANKS-1:0]                     o_adm_atomic,
    output logic     [NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] o_adm_wb_slot,
    input  logic     [NUM_BANKS-1:0]                     i_adm_grant,

    // Bank has a free operand slot, a cycle late
    input  logic     [NUM_BANKS-1:0]                     i_at_free,

    // Data reads of PutMs and atomics, and slot release after the bank took
    // the last beat
    input  logic                                         i_wb_rd_en,
    input  logic  [WB_ROW_WIDTH-1:0]                     i_wb_rd_row,
    output beat_t                                        o_wb_rd_data,
    input  logic  [   NUM_BANKS-1:0]                     i_wb_free,
    input  logic  [   NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] i_wb_free_slot,

    // Oldest response beat
    output logic       o_rspup_valid,
    output rspup_msg_t o_rspup,
    output logic       o_rspup_beat,
    input  logic       i_rspup_pop,

    // Messages dropped for want of a credit, per channel (req, wb, rsp up)
    output logic       [2:0]      o_drop_valid,
    output logic       [2:0][2:0] o_drop_op,
    output line_addr_t [2:0]      o_drop_addr,

    // Malformed atomic accepted on the wb channel
    output logic       o_malformed_valid,
    output line_addr_t o_malformed_addr
);

  localparam int REQ_SLOT_WIDTH = $clog2(REQ_CREDITS);
  localparam int REQ_COUNT_WIDTH = $clog2(REQ_CREDITS + 1);
  localparam int WB_COUNT_WIDTH = $clog2(WB_CREDITS + 1);
  localparam int RSPUP_COUNT_WIDTH = $clog2(RSPUP_CREDITS + 1);
  localparam int RSPUP_BEATS = RSPUP_CREDITS * BEATS_PER_LINE;
  localparam int BANK_COUNT_WIDTH = $clog2(NUM_BANKS + 1);
  localparam int WB_FREE_WIDTH = $clog2(2 * NUM_BANKS + 1);

  typedef logic [REQ_SLOT_WIDTH-1:0] req_slot_t;
  typedef logic [WB_ENTRY_WIDTH-1:0] wb_entry_t;

  typedef struct packed {
    line_addr_t addr;
    core_txn_t  txn;
    logic       atomic;
    logic       malformed;
  } wb_hdr_t;

  // Operation, size and offset, the top bits of an atomic's fields
  typedef struct packed {
    logic [3:0]                  op;
    logic [1:0]                  size;
    logic [LINE_OFFSET_BITS-1:0] offset;
  } atomic_head_t;

  localparam int AT_HEAD_LSB = AT_FIELD_WIDTH - $bits(atomic_head_t);

  typedef struct packed {
    rspup_msg_t msg;
    logic       beat;
    logic       last;
  } rspup_beat_t;

  // An atomic with an unknown operation, a size under four bytes or an
  // unaligned location
  function automatic logic atomic_malformed(atomic_head_t head);
    logic [LINE_OFFSET_BITS-1:0] align;
    align = head.size == AT_SIZE_8 ? LINE_OFFSET_BITS'(7) : LINE_OFFSET_BITS'(3);
    return 32'(head.op) >= AT_OPS || head.size < AT_SIZE_4 || (head.offset & align) != '0;
  endfunction

  function automatic bank_op_e wb_adm_op(logic atomic, logic malformed);
    if (!atomic) return OP_PUTM;
    return malformed ? OP_ATOMIC_BAD : OP_ATOMIC;
  endfunction

  function automatic bank_op_e adm_op(req_op_e op);
    case (op)
      REQ_READ_SHARED: return OP_READ_SHARED;
      REQ_READ_UNIQUE: return OP_READ_UNIQUE;
      REQ_UPGRADE:     return OP_UPGRADE;
      default:         return OP_EVICT;
    endcase
  endfunction

  // FIFO status outputs that a queue does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Request buffer

  logic      [     REQ_CREDITS-1:0] req_slot_valid_r;
  logic      [     REQ_CREDITS-1:0] req_slot_valid_nxt;
  req_msg_t                         req_slot_r         [REQ_CREDITS];
  logic      [ REQ_COUNT_WIDTH-1:0] req_held_r;
  logic      [ REQ_COUNT_WIDTH-1:0] req_owed_r;
  logic                             req_credit_r;
  logic                             req_credit_issue;
  logic                             req_accept;
  req_slot_t                        req_alloc_slot;
  logic      [   BANK_ID_WIDTH-1:0] req_bank;
  logic      [       NUM_BANKS-1:0] req_grant;
  logic      [BANK_COUNT_WIDTH-1:0] req_free_count;
  logic      [       NUM_BANKS-1:0] req_order_empty;
  req_slot_t [       NUM_BANKS-1:0] req_order_head;

  assign req_accept = i_req_valid && req_held_r != '0;
  assign req_bank   = i_req.addr[BANK_ID_WIDTH-1:0];

  // Find the lowest free slot
  always_comb begin
    req_alloc_slot = '0;
    for (int s = REQ_CREDITS - 1; s >= 0; s--) begin
      if (!req_slot_valid_r[s]) begin
        req_alloc_slot = req_slot_t'(s);
      end
    end
  end

  // Keep slot numbers per bank in arrival order
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_req_order
    gw_fifo #(
        .WIDTH(REQ_SLOT_WIDTH),
        .DEPTH(REQ_CREDITS)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (req_accept && req_bank == BANK_ID_WIDTH'(b)),
        .i_data (req_alloc_slot),
        .o_full (),
        .i_pop  (req_grant[b]),
        .o_data (req_order_head[b]),
        .o_empty(req_order_empty[b]),
        .o_count()
    );
  end

  // Release granted slots and take the new one
  always_comb begin
    req_slot_valid_nxt = req_slot_valid_r;
    req_free_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (req_grant[b]) begin
        req_slot_valid_nxt[req_order_head[b]] = 1'b0;
        req_free_count = req_free_count + 1'b1;
      end
    end
    if (req_accept) begin
      req_slot_valid_nxt[req_alloc_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_accept) begin
      req_slot_r[req_alloc_slot] <= i_req;
    end
  end

  // Return credits: the full depth after initialization, then one per slot
  assign req_credit_issue = i_init_done && req_owed_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_slot_valid_r <= '0;
      req_held_r       <= '0;
      req_owed_r       <= REQ_COUNT_WIDTH'(REQ_CREDITS);
      req_credit_r     <= 1'b0;
    end else begin
      req_slot_valid_r <= req_slot_valid_nxt;
      req_held_r <= req_held_r + REQ_COUNT_WIDTH'(req_credit_r) - REQ_COUNT_WIDTH'(req_accept);
      req_owed_r       <= req_owed_r + REQ_COUNT_WIDTH'(req_free_count)
                          - REQ_COUNT_WIDTH'(req_credit_issue);
      req_credit_r <= req_credit_issue;
    end
  end

  assign o_req_credit = req_credit_r;

  // ---------------------------------------------------------------------
  // Writeback buffer

  logic      [      WB_CREDITS-1:0] wb_slot_valid_r;
  logic      [      WB_CREDITS-1:0] wb_slot_valid_nxt;
  wb_hdr_t                          wb_hdr_r          [WB_CREDITS];
  logic      [  WB_COUNT_WIDTH-1:0] wb_held_r;
  logic      [  WB_COUNT_WIDTH-1:0] wb_owed_r;
  logic                             wb_credit_r;
  logic                             wb_credit_issue;
  logic                             wb_second_r;
  logic                             wb_skip_r;
  wb_entry_t                        wb_cur_slot_r;
  logic      [   BANK_ID_WIDTH-1:0] wb_cur_bank_r;
  logic                             wb_first;
  logic                             wb_atomic;
  logic                             wb_malformed;
  logic                             wb_accept;
  logic                             wb_drop;
  logic                             wb_write;
  logic                             wb_offer;
  wb_entry_t                        wb_offer_slot;
  logic      [   BANK_ID_WIDTH-1:0] wb_offer_bank;
  wb_entry_t                        wb_alloc_slot;
  wb_entry_t                        wb_row_slot;
  logic      [       NUM_BANKS-1:0] wb_grant;
  logic      [       NUM_BANKS-1:0] wb_grant_bad;
  logic      [   WB_FREE_WIDTH-1:0] wb_free_count;
  logic      [       NUM_BANKS-1:0] wb_order_empty;
  wb_entry_t [       NUM_BANKS-1:0] wb_order_head;

  // Tell the beats apart: the first takes the credit and the slot, and only
  // a PutM has a second
  assign wb_first = i_wb_valid && !wb_second_r;
  assign wb_atomic = i_wb.op == WB_ATOMIC;
  assign wb_malformed = atomic_malformed(atomic_head_t'(i_wb.data[AT_FIELD_WIDTH-1:AT_HEAD_LSB]));
  assign wb_accept = wb_first && wb_held_r != '0;
  assign wb_drop = wb_first && wb_held_r == '0;
  assign wb_write = wb_accept || (i_wb_valid && wb_second_r && !wb_skip_r);
  assign wb_row_slot = wb_second_r ? wb_cur_slot_r : wb_alloc_slot;

  // Offer a PutM once both beats are in, an atomic with its only beat
  assign wb_offer = (i_wb_valid && wb_second_r && !wb_skip_r) || (wb_accept && wb_atomic);
  assign wb_offer_slot = wb_second_r ? wb_cur_slot_r : wb_alloc_slot;
  assign wb_offer_bank = wb_second_r ? wb_cur_bank_r : i_wb.addr[BANK_ID_WIDTH-1:0];

  // Find the lowest free slot
  always_comb begin
    wb_alloc_slot = '0;
    for (int s = WB_CREDITS - 1; s >= 0; s--) begin
      if (!wb_slot_valid_r[s]) begin
        wb_alloc_slot = wb_entry_t'(s);
      end
    end
  end

  // Hold both beats of every slot, an atomic in its beat 0 row
  gw_ram_2p #(
      .DEPTH(WB_CREDITS * BEATS_PER_LINE),
      .WIDTH(BEAT_WIDTH)
  ) u_wb_data (
      .i_clk    (i_clk),
      .i_rd_en  (i_wb_rd_en),
      .i_rd_addr(i_wb_rd_row),
      .o_rd_data(o_wb_rd_data),
      .i_wr_en  (wb_write),
      .i_wr_addr({wb_row_slot, wb_second_r}),
      .i_wr_data(i_wb.data)
  );

  always_ff @(posedge i_clk) begin
    if (wb_accept) begin
      wb_hdr_r[wb_alloc_slot] <= '{
          addr: i_wb.addr,
          txn: i_wb.txn,
          atomic: wb_atomic,
          malformed: wb_atomic && wb_malformed
      };
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_wb_order
    gw_fifo #(
        .WIDTH(WB_ENTRY_WIDTH),
        .DEPTH(WB_CREDITS)
    ) u_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (wb_offer && wb_offer_bank == BANK_ID_WIDTH'(b)),
        .i_data (wb_offer_slot),
        .o_full (),
        .i_pop  (wb_grant[b]),
        .o_data (wb_order_head[b]),
        .o_empty(wb_order_empty[b]),
        .o_count()
    );
  end

  // Release slots whose last beat the bank has taken, and a malformed
  // atomic's slot at its grant
  always_comb begin
    wb_slot_valid_nxt = wb_slot_valid_r;
    wb_free_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_wb_free[b]) begin
        wb_slot_valid_nxt[i_wb_free_slot[b]] = 1'b0;
        wb_free_count = wb_free_count + 1'b1;
      end
      if (wb_grant_bad[b]) begin
        wb_slot_valid_nxt[wb_order_head[b]] = 1'b0;
        wb_free_count = wb_free_count + 1'b1;
      end
    end
    if (wb_accept) begin
      wb_slot_valid_nxt[wb_alloc_slot] = 1'b1;
    end
  end

  assign wb_credit_issue = i_init_done && wb_owed_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_slot_valid_r <= '0;
      wb_held_r       <= '0;
      wb_owed_r       <= WB_COUNT_WIDTH'(WB_CREDITS);
      wb_credit_r     <= 1'b0;
      wb_second_r     <= 1'b0;
      wb_skip_r       <= 1'b0;
      wb_cur_slot_r   <= '0;
      wb_cur_bank_r   <= '0;
    end else begin
      wb_slot_valid_r <= wb_slot_valid_nxt;
      wb_held_r <= wb_held_r + WB_COUNT_WIDTH'(wb_credit_r) - WB_COUNT_WIDTH'(wb_accept);
      wb_owed_r <= wb_owed_r + WB_COUNT_WIDTH'(wb_free_count) - WB_COUNT_WIDTH'(wb_credit_issue);
      wb_credit_r <= wb_credit_issue;
      if (wb_first) begin
        wb_second_r   <= !wb_atomic;
        wb_skip_r     <= wb_drop;
        wb_cur_slot_r <= wb_alloc_slot;
        wb_cur_bank_r <= i_wb.addr[BANK_ID_WIDTH-1:0];
      end else if (i_wb_valid) begin
        wb_second_r <= 1'b0;
      end
    end
  end

  assign o_wb_credit = wb_credit_r;

  // ---------------------------------------------------------------------
  // Admission candidates, alternating between req and wb per bank

  logic [NUM_BANKS-1:0] prefer_wb_r;
  logic [NUM_BANKS-1:0] pick_wb;
  logic [NUM_BANKS-1:0] wb_stalled;

  // Offer the request instead of an atomic that its bank cannot take for
  // want of an operand slot, so that only wb messages wait behind it
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      wb_stalled[b] = wb_hdr_r[wb_order_head[b]].atomic && !wb_hdr_r[wb_order_head[b]].malformed &&
          !i_at_free[b];
      pick_wb[b] = !wb_order_empty[b] &&
          (req_order_empty[b] || (prefer_wb_r[b] && !wb_stalled[b]));
      o_adm_valid[b] = !req_order_empty[b] || !wb_order_empty[b];
      o_adm_putm[b] = pick_wb[b] && !wb_hdr_r[wb_order_head[b]].malformed;
      o_adm_atomic[b] = wb_hdr_r[wb_order_head[b]].atomic;
      o_adm_wb_slot[b] = wb_order_head[b];
      o_adm[b] = '0;
      if (pick_wb[b]) begin
        o_adm[b].op   = wb_adm_op(wb_hdr_r[wb_order_head[b]].atomic,
                                  wb_hdr_r[wb_order_head[b]].malformed);
        o_adm[b].addr = wb_hdr_r[wb_order_head[b]].addr;
        o_adm[b].txn  = wb_hdr_r[wb_order_head[b]].txn;
      end else begin
        o_adm[b].op   = adm_op(req_slot_r[req_order_head[b]].op);
        o_adm[b].addr = req_slot_r[req_order_head[b]].addr;
        o_adm[b].txn  = req_slot_r[req_order_head[b]].txn;
      end
      wb_grant[b]  = i_adm_grant[b] && pick_wb[b];
      req_grant[b] = i_adm_grant[b] && !pick_wb[b];
      wb_grant_bad[b] = wb_grant[b] && wb_hdr_r[wb_order_head[b]].malformed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefer_wb_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_adm_grant[b]) begin
          prefer_wb_r[b] <= !pick_wb[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Response buffer, one beat per entry in arrival order

  logic        [RSPUP_COUNT_WIDTH-1:0] rspup_held_r;
  logic        [RSPUP_COUNT_WIDTH-1:0] rspup_owed_r;
  logic                                rspup_credit_r;
  logic                                rspup_credit_issue;
  logic                                rspup_second_r;
  logic                                rspup_skip_r;
  logic                                rspup_first;
  logic                                rspup_accept;
  logic                                rspup_drop;
  logic                                rspup_push;
  logic                                rspup_data_msg;
  logic                                rspup_empty;
  rspup_beat_t                         rspup_in;
  rspup_beat_t                         rspup_head;
  logic                                rspup_taken;

  assign rspup_data_msg = i_rspup.op == RSPUP_SNP_RESP_DATA_I ||
                          i_rspup.op == RSPUP_SNP_RESP_DATA_S;
  assign rspup_first = i_rspup_valid && !rspup_second_r;
  assign rspup_accept = rspup_first && rspup_held_r != '0;
  assign rspup_drop = rspup_first && rspup_held_r == '0;
  assign rspup_push = rspup_accept || (i_rspup_valid && rspup_second_r && !rspup_skip_r);
  assign rspup_in = '{
          msg: i_rspup,
          beat: rspup_second_r,
          last: rspup_second_r || !rspup_data_msg
      };

  gw_fifo #(
      .WIDTH($bits(rspup_beat_t)),
      .DEPTH(RSPUP_BEATS)
  ) u_rspup (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rspup_push),
      .i_data (rspup_in),
      .o_full (),
      .i_pop  (i_rspup_pop),
      .o_data (rspup_head),
      .o_empty(rspup_empty),
      .o_count()
  );

  assign o_rspup_valid      = !rspup_empty;
  assign o_rspup            = rspup_head.msg;
  assign o_rspup_beat       = rspup_head.beat;
  assign rspup_taken        = i_rspup_pop && rspup_head.last;

  assign rspup_credit_issue = i_init_done && rspup_owed_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rspup_held_r   <= '0;
      rspup_owed_r   <= RSPUP_COUNT_WIDTH'(RSPUP_CREDITS);
      rspup_credit_r <= 1'b0;
      rspup_second_r <= 1'b0;
      rspup_skip_r   <= 1'b0;
    end else begin
      rspup_held_r   <= rspup_held_r + RSPUP_COUNT_WIDTH'(rspup_credit_r)
                        - RSPUP_COUNT_WIDTH'(rspup_accept);
      rspup_owed_r   <= rspup_owed_r + RSPUP_COUNT_WIDTH'(rspup_taken)
                        - RSPUP_COUNT_WIDTH'(rspup_credit_issue);
      rspup_credit_r <= rspup_credit_issue;
      if (rspup_first) begin
        rspup_second_r <= rspup_data_msg;
        rspup_skip_r   <= rspup_drop;
      end else if (i_rspup_valid) begin
        rspup_second_r <= 1'b0;
      end
    end
  end

  assign o_rspup_credit = rspup_credit_r;

  // ---------------------------------------------------------------------
  // Drops for want of a credit

  assign o_drop_valid   = {rspup_drop, wb_drop, i_req_valid && req_held_r == '0};
  assign o_drop_op[0]   = {1'b0, i_req.op};
  assign o_drop_op[1]   = {2'b00, i_wb.op};
  assign o_drop_op[2]   = i_rspup.op;
  assign o_drop_addr[0] = i_req.addr;
  assign o_drop_addr[1] = i_wb.addr;
  assign o_drop_addr[2] = '0;

  // Malformed atomics, admitted and reported
  assign o_malformed_valid = wb_accept && wb_atomic && wb_malformed;
  assign o_malformed_addr  = i_wb.addr;

  // ---------------------------------------------------------------------
  // Assertions

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  logic [REQ_COUNT_WIDTH:0] req_occupied;
  logic [ WB_COUNT_WIDTH:0] wb_occupied;

  always_comb begin
    req_occupied = '0;
    for (int s = 0; s < REQ_CREDITS; s++) begin
      req_occupied = req_occupied + (REQ_COUNT_WIDTH + 1)'(req_slot_valid_r[s]);
    end
    wb_occupied = '0;
    for (int s = 0; s < WB_CREDITS; s++) begin
      wb_occupied = wb_occupied + (WB_COUNT_WIDTH + 1)'(wb_slot_valid_r[s]);
    end
  end

  // Every credit is at the core, in a slot, owed, or on the wire
  a_req_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(req_held_r) + 32'(req_occupied) + 32'(req_owed_r) + 32'(req_credit_r) == REQ_CREDITS);

  a_wb_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(wb_held_r) + 32'(wb_occupied) + 32'(wb_owed_r) + 32'(wb_credit_r) == WB_CREDITS);

  a_rspup_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    32'(rspup_held_r) + 32'(rspup_owed_r) + 32'(rspup_credit_r) <= RSPUP_CREDITS);

  // No credit before initialization
  a_no_early_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_init_done |=> !o_req_credit && !o_wb_credit && !o_rspup_credit);

  // A slot is always free for an accepted message
  a_req_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    req_accept |-> !req_slot_valid_r[req_alloc_slot]);

  a_wb_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_accept |-> !wb_slot_valid_r[wb_alloc_slot]);

  // Grants only for offered candidates
  a_grant_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_adm_grant & ~o_adm_valid) == '0);

  // The second beat of a PutM follows its first at once with the same header
  a_wb_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_first && !wb_atomic |=> i_wb_valid)
  else $error("core writeback beat 1 missing");

  a_wb_header_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    wb_first && !wb_atomic |=> !wb_atomic && i_wb.addr == $past(i_wb.addr) &&
      i_wb.txn == $past(i_wb.txn))
  else $error("core writeback beat 1 header differs from beat 0");

  a_rspup_pairing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    rspup_first && rspup_data_msg |=> i_rspup_valid)
  else $error("core response beat 1 missing");

  // Released wb slots were in use, and a malformed atomic's slot is never
  // released by the bank
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_free_check
    a_wb_free_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wb_free[b] |-> wb_slot_valid_r[i_wb_free_slot[b]] &&
        !wb_hdr_r[i_wb_free_slot[b]].malformed);
  end
`endif

endmodule
