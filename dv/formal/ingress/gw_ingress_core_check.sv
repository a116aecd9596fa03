// Credit and delivery checks of one core's ingress buffers

module gw_ingress_core_check
  import gw_pkg::*;
#(
    localparam int WB_ENTRY_WIDTH = $clog2(WB_CREDITS),
    localparam int REQ_SLOT_WIDTH = $clog2(REQ_CREDITS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_req_valid,
    input req_msg_t   i_req,
    input logic       o_req_credit,
    input logic       i_wb_valid,
    input wb_msg_t    i_wb,
    input logic       o_wb_credit,
    input logic       i_rspup_valid,
    input logic       o_rspup_credit,

    input adm_msg_t [NUM_BANKS-1:0]                     o_adm,
    input logic     [NUM_BANKS-1:0]                     o_adm_putm,
    input logic     [NUM_BANKS-1:0]                     o_adm_atomic,
    input logic     [NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] o_adm_wb_slot,
    input logic     [NUM_BANKS-1:0]                     i_wb_free,
    input logic     [NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] i_wb_free_slot,

    input logic                                      req_accept,
    input logic [REQ_SLOT_WIDTH-1:0]                 req_alloc_slot,
    input logic [NUM_BANKS-1:0]                      req_grant,
    input logic [NUM_BANKS-1:0][REQ_SLOT_WIDTH-1:0]  req_order_head,
    input logic [$clog2(REQ_CREDITS+1)-1:0]          req_owed_r,
    input logic                                      req_credit_r,
    input logic                                      wb_accept,
    input logic [WB_ENTRY_WIDTH-1:0]                 wb_alloc_slot,
    input logic [NUM_BANKS-1:0]                      wb_grant,
    input logic [NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0]  wb_order_head,
    input logic                                      wb_second_r,
    input logic                                      wb_skip_r,
    input logic [WB_ENTRY_WIDTH-1:0]                 wb_cur_slot_r,
    input logic [$clog2(WB_CREDITS+1)-1:0]           wb_owed_r,
    input logic                                      wb_credit_r,
    input logic                                      rspup_second_r,
    input logic                                      rspup_accept,
    input logic                                      rspup_taken,
    input logic [$clog2(RSPUP_CREDITS+1)-1:0]        rspup_owed_r,
    input logic                                      rspup_credit_r
);

  typedef enum logic [1:0] {
    WB_FREE,
    WB_FILLING,
    WB_OFFERED,
    WB_GRANTED
  } wb_state_e;

  // Credits the core holds, as its port shows them
  logic [3:0] core_req_r;
  logic [3:0] core_wb_r;
  logic [3:0] core_rspup_r;
  logic       core_req_sends;
  logic       core_wb_sends;
  logic       core_rspup_sends;

  // Accepted messages not yet handed on
  logic [REQ_CREDITS-1:0] req_pend_r;
  logic [REQ_CREDITS-1:0][BANK_ID_WIDTH-1:0] req_bank_r;
  req_msg_t [REQ_CREDITS-1:0] req_msg_r;
  wb_state_e [WB_CREDITS-1:0] wb_state_r;
  logic [WB_CREDITS-1:0][BANK_ID_WIDTH-1:0] wb_bank_r;
  line_addr_t [WB_CREDITS-1:0] wb_addr_r;
  core_txn_t [WB_CREDITS-1:0] wb_txn_r;
  logic [WB_CREDITS-1:0] wb_atomic_r;
  logic [WB_CREDITS-1:0] wb_bad_r;
  logic wb_first_atomic;
  logic wb_first_bad;
  atomic_t wb_fields;
  logic [3:0] rspup_buffered_r;
  logic wb_second_beat;

  logic [4:0] req_pending;
  logic [4:0] wb_held;

  assign core_req_sends = i_req_valid && core_req_r != '0;
  assign core_wb_sends = i_wb_valid && !wb_second_r && core_wb_r != '0;
  assign core_rspup_sends = i_rspup_valid && !rspup_second_r && core_rspup_r != '0;
  assign wb_second_beat = i_wb_valid && wb_second_r && !wb_skip_r;

  // Classify an atomic on its own: an operation past CAS, a size under four
  // bytes, or an offset that is not a multiple of the size
  assign wb_fields = atomic_t'(i_wb.data[AT_FIELD_WIDTH-1:0]);
  assign wb_first_atomic = i_wb.op == WB_ATOMIC;
  assign wb_first_bad = wb_first_atomic &&
      (wb_fields.op > AT_CAS || wb_fields.size < AT_SIZE_4 ||
       (wb_fields.offset & ((LINE_OFFSET_BITS'(1) << wb_fields.size) - 1'b1)) != '0);

  // Count credits at the core
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_req_r   <= '0;
      core_wb_r    <= '0;
      core_rspup_r <= '0;
    end else begin
      core_req_r   <= core_req_r + 4'(o_req_credit) - 4'(core_req_sends);
      core_wb_r    <= core_wb_r + 4'(o_wb_credit) - 4'(core_wb_sends);
      core_rspup_r <= core_rspup_r + 4'(o_rspup_credit) - 4'(core_rspup_sends);
    end
  end

  // Track every request slot from acceptance to grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_pend_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (req_grant[b]) begin
          req_pend_r[req_order_head[b]] <= 1'b0;
        end
      end
      if (req_accept) begin
        req_pend_r[req_alloc_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_accept) begin
      req_bank_r[req_alloc_slot] <= i_req.addr[BANK_ID_WIDTH-1:0];
      req_msg_r[req_alloc_slot]  <= i_req;
    end
  end

  // Track every writeback slot from its first beat to its release. An atomic
  // is offered on its only beat, and a malformed one is released at its grant.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < WB_CREDITS; s++) begin
        wb_state_r[s] <= WB_FREE;
      end
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_wb_free[b]) begin
          wb_state_r[i_wb_free_slot[b]] <= WB_FREE;
        end
        if (wb_grant[b]) begin
          wb_state_r[wb_order_head[b]] <= wb_bad_r[wb_order_head[b]] ? WB_FREE : WB_GRANTED;
        end
      end
      if (wb_second_beat) begin
        wb_state_r[wb_cur_slot_r] <= WB_OFFERED;
      end
      if (wb_accept) begin
        wb_state_r[wb_alloc_slot] <= wb_first_atomic ? WB_OFFERED : WB_FILLING;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (wb_accept) begin
      wb_bank_r[wb_alloc_slot]   <= i_wb.addr[BANK_ID_WIDTH-1:0];
      wb_addr_r[wb_alloc_slot]   <= i_wb.addr;
      wb_txn_r[wb_alloc_slot]    <= i_wb.txn;
      wb_atomic_r[wb_alloc_slot] <= wb_first_atomic;
      wb_bad_r[wb_alloc_slot]    <= wb_first_bad;
    end
  end

  // Count response messages between acceptance and the bank's pop of the last beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rspup_buffered_r <= '0;
    end else begin
      rspup_buffered_r <= rspup_buffered_r + 4'(rspup_accept) - 4'(rspup_taken);
    end
  end

  always_comb begin
    req_pending = '0;
    for (int s = 0; s < REQ_CREDITS; s++) begin
      req_pending += 5'(req_pend_r[s]);
    end
    wb_held = '0;
    for (int s = 0; s < WB_CREDITS; s++) begin
      wb_held += 5'(wb_state_r[s] != WB_FREE);
    end
  end

  // Credits at the core, buffered, owed and on the wire sum to the depth
  a_req_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   5'(core_req_r) + req_pending + 5'(req_owed_r) + 5'(req_credit_r) ==
                   5'(REQ_CREDITS));

  a_wb_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   5'(core_wb_r) + wb_held + 5'(wb_owed_r) + 5'(wb_credit_r) == 5'(WB_CREDITS));

  a_rspup_conserved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   5'(core_rspup_r) + 5'(rspup_buffered_r) + 5'(rspup_owed_r) +
                   5'(rspup_credit_r) == 5'(RSPUP_CREDITS));

  // The core's view of its credits matches the buffer's
  a_req_accept_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) req_accept == core_req_sends);

  a_wb_accept_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wb_accept == core_wb_sends);

  a_rspup_accept_with_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rspup_accept == core_rspup_sends);

  // No accepted message lands on one still held
  a_req_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !req_accept || !req_pend_r[req_alloc_slot]);

  a_wb_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !wb_accept || wb_state_r[wb_alloc_slot] == WB_FREE);

  a_wb_second_beat_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !wb_second_beat || wb_state_r[wb_cur_slot_r] == WB_FILLING);

  a_rspup_taken_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rspup_taken || rspup_buffered_r != '0);

  // Each grant hands on one held message, to its own bank and unchanged
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_req_delivered_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !req_grant[b] ||
                     (req_pend_r[req_order_head[b]] &&
                      req_bank_r[req_order_head[b]] == BANK_ID_WIDTH'(b) &&
                      o_adm[b].addr == req_msg_r[req_order_head[b]].addr &&
                      o_adm[b].txn == req_msg_r[req_order_head[b]].txn &&
                      o_adm[b].op == bank_op_e'({2'b00, req_msg_r[req_order_head[b]].op})));

    a_wb_delivered_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !wb_grant[b] ||
                     (wb_state_r[wb_order_head[b]] == WB_OFFERED &&
                      wb_bank_r[wb_order_head[b]] == BANK_ID_WIDTH'(b) &&
                      o_adm_putm[b] == !wb_bad_r[wb_order_head[b]] &&
                      o_adm_atomic[b] == wb_atomic_r[wb_order_head[b]] &&
                      o_adm_wb_slot[b] == wb_order_head[b] &&
                      o_adm[b].op == (!wb_atomic_r[wb_order_head[b]] ? OP_PUTM :
                                      wb_bad_r[wb_order_head[b]] ? OP_ATOMIC_BAD : OP_ATOMIC) &&
                      o_adm[b].addr == wb_addr_r[wb_order_head[b]] &&
                      o_adm[b].txn == wb_txn_r[wb_order_head[b]]));

    // Only a slot with data in the bank is released by the bank
    a_wb_free_granted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_wb_free[b] ||
                     (wb_state_r[i_wb_free_slot[b]] == WB_GRANTED && !wb_bad_r[i_wb_free_slot[b]]));
  end

endmodule

bind gw_ingress_core gw_ingress_core_check u_check (.*);
