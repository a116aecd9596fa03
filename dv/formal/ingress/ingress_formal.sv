// Formal harness of one core's ingress buffers

module ingress_formal
  import gw_pkg::*;
#(
    localparam int WB_ENTRY_WIDTH = $clog2(WB_CREDITS),
    localparam int WB_ROW_WIDTH   = $clog2(WB_CREDITS * BEATS_PER_LINE)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input logic                 i_req_valid,
    input req_op_e              i_req_op,
    input logic      [     2:0] i_req_line,
    input core_txn_t            i_req_txn,
    input logic                 i_wb_valid,
    input wb_op_e               i_wb_op,
    input logic      [     2:0] i_wb_line,
    input core_txn_t            i_wb_txn,
    input logic      [    11:0] i_wb_at_head,
    input logic                 i_rspup_valid,
    input rspup_op_e            i_rspup_op,
    input l2_txn_t              i_rspup_txn,

    input logic [NUM_BANKS-1:0]                     i_adm_grant,
    input logic [NUM_BANKS-1:0]                     i_at_free,
    input logic                                     i_wb_rd_en,
    input logic [WB_ROW_WIDTH-1:0]                  i_wb_rd_row,
    input logic [NUM_BANKS-1:0]                     i_wb_free,
    input logic [NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] i_wb_free_slot,
    input logic                                     i_rspup_pop
);

  logic                                     req_credit;
  logic                                     wb_credit;
  logic                                     rspup_credit;
  logic       [NUM_BANKS-1:0]               adm_valid;
  adm_msg_t   [NUM_BANKS-1:0]               adm;
  logic       [NUM_BANKS-1:0]               adm_putm;
  logic       [NUM_BANKS-1:0]               adm_atomic;
  logic [NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] adm_wb_slot;
  beat_t                                    wb_rd_data;
  logic                                     rspup_valid;
  rspup_msg_t                               rspup_head;
  logic                                     rspup_beat;
  logic       [2:0]                         drop_valid;
  logic       [2:0][2:0]                    drop_op;
  line_addr_t [2:0]                         drop_addr;
  logic                                     malformed_valid;
  line_addr_t                               malformed_addr;
  req_msg_t                                 req;
  wb_msg_t                                  wb;
  rspup_msg_t                               rspup;
  logic                                     started_r;
  logic                                     init_done_r;
  logic                                     wb_first_r;
  logic                                     rspup_first_data_r;

  // Lines come from an eight-line space and data is zero but for an atomic's
  // operation, size and offset, because no check looks at the upper address
  // bits or at other data
  always_comb begin
    req = '0;
    req.op = i_req_op;
    req.addr = line_addr_t'(i_req_line);
    req.txn = i_req_txn;
    wb = '0;
    wb.op = i_wb_op;
    wb.addr = line_addr_t'(i_wb_line);
    wb.txn = i_wb_txn;
    wb.data[AT_FIELD_WIDTH-1-:12] = i_wb_at_head;
    rspup = '0;
    rspup.op = i_rspup_op;
    rspup.l2_txn = i_rspup_txn;
  end

  gw_ingress_core u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (i_init_done),
      .i_req_valid      (i_req_valid),
      .i_req            (req),
      .o_req_credit     (req_credit),
      .i_wb_valid       (i_wb_valid),
      .i_wb             (wb),
      .o_wb_credit      (wb_credit),
      .i_rspup_valid    (i_rspup_valid),
      .i_rspup          (rspup),
      .o_rspup_credit   (rspup_credit),
      .o_adm_valid      (adm_valid),
      .o_adm            (adm),
      .o_adm_putm       (adm_putm),
      .o_adm_atomic     (adm_atomic),
      .o_adm_wb_slot    (adm_wb_slot),
      .i_adm_grant      (i_adm_grant),
      .i_at_free        (i_at_free),
      .i_wb_rd_en       (i_wb_rd_en),
      .i_wb_rd_row      (i_wb_rd_row),
      .o_wb_rd_data     (wb_rd_data),
      .i_wb_free        (i_wb_free),
      .i_wb_free_slot   (i_wb_free_slot),
      .o_rspup_valid    (rspup_valid),
      .o_rspup          (rspup_head),
      .o_rspup_beat     (rspup_beat),
      .i_rspup_pop      (i_rspup_pop),
      .o_drop_valid     (drop_valid),
      .o_drop_op        (drop_op),
      .o_drop_addr      (drop_addr),
      .o_malformed_valid(malformed_valid),
      .o_malformed_addr (malformed_addr)
  );

  // Start in reset
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Remember the first beats of two-beat messages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r        <= 1'b0;
      wb_first_r         <= 1'b0;
      rspup_first_data_r <= 1'b0;
    end else begin
      init_done_r        <= i_init_done;
      wb_first_r         <= i_wb_valid && !wb_first_r && i_wb_op == WB_PUTM;
      rspup_first_data_r <= i_rspup_valid && !rspup_first_data_r &&
          (i_rspup_op == RSPUP_SNP_RESP_DATA_I || i_rspup_op == RSPUP_SNP_RESP_DATA_S);
    end
  end

  // Cores send two-beat messages back to back, and banks take only what is
  // offered and release only writeback slots they were granted and hold data
  // for
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      if (init_done_r) assume (i_init_done);
      if (wb_first_r) assume (i_wb_valid);
      if (rspup_first_data_r) assume (i_rspup_valid);
      if (i_rspup_pop) assume (rspup_valid);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_adm_grant[b]) assume (adm_valid[b]);
        if (i_wb_free[b]) begin
          assume (u_dut.u_check.wb_state_r[i_wb_free_slot[b]] == 2'd3);
          assume (!u_dut.u_check.wb_bad_r[i_wb_free_slot[b]]);
          for (int other = 0; other < b; other++) begin
            if (i_wb_free[other]) assume (i_wb_free_slot[other] != i_wb_free_slot[b]);
          end
        end
      end
    end
  end

  // Strengthen the induction
  // Every queued slot number is a held message of that bank, once, and the
  // ghost copies agree with the buffers.
  localparam int REQ_PTR = $clog2(REQ_CREDITS);
  localparam int WB_PTR = $clog2(WB_CREDITS);
  localparam int RSP_BEATS = RSPUP_CREDITS * BEATS_PER_LINE;
  localparam int RSP_PTR = $clog2(RSP_BEATS);

  logic [NUM_BANKS-1:0][REQ_CREDITS-1:0] req_window;
  logic [NUM_BANKS-1:0][WB_CREDITS-1:0] wb_window;
  logic [RSP_BEATS-1:0] rsp_window;
  logic [RSP_BEATS-1:0] rsp_last;
  logic [4:0] rsp_lasts;
  logic rsp_partial;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_inv
    always_comb begin
      for (int i = 0; i < REQ_CREDITS; i++) begin
        req_window[b][i] = REQ_PTR'(REQ_PTR'(i) - u_dut.g_req_order[b].u_order.rd_ptr_r) <
            u_dut.g_req_order[b].u_order.count_r;
      end
      for (int i = 0; i < WB_CREDITS; i++) begin
        wb_window[b][i] = WB_PTR'(WB_PTR'(i) - u_dut.g_wb_order[b].u_order.rd_ptr_r) <
            u_dut.g_wb_order[b].u_order.count_r;
      end
    end

    always_comb begin
      logic [4:0] req_of_bank;
      logic [4:0] wb_of_bank;
      req_of_bank = '0;
      wb_of_bank = '0;
      for (int s = 0; s < REQ_CREDITS; s++) begin
        req_of_bank += 5'(u_dut.u_check.req_pend_r[s] &&
                          u_dut.u_check.req_bank_r[s] == BANK_ID_WIDTH'(b));
      end
      for (int s = 0; s < WB_CREDITS; s++) begin
        wb_of_bank += 5'(u_dut.u_check.wb_state_r[s] == 2'd2 &&
                         u_dut.u_check.wb_bank_r[s] == BANK_ID_WIDTH'(b));
      end
      if (i_rst_n) begin
        assert (5'(u_dut.g_req_order[b].u_order.count_r) == req_of_bank);
        assert (5'(u_dut.g_wb_order[b].u_order.count_r) == wb_of_bank);
        for (int i = 0; i < REQ_CREDITS; i++) begin
          if (req_window[b][i]) begin
            assert (u_dut.u_check.req_pend_r[u_dut.g_req_order[b].u_order.mem[i]]);
            assert (u_dut.u_check.req_bank_r[u_dut.g_req_order[b].u_order.mem[i]] ==
                    BANK_ID_WIDTH'(b));
            for (int j = 0; j < i; j++) begin
              if (req_window[b][j]) begin
                assert (u_dut.g_req_order[b].u_order.mem[i] !=
                        u_dut.g_req_order[b].u_order.mem[j]);
              end
            end
          end
        end
        for (int i = 0; i < WB_CREDITS; i++) begin
          if (wb_window[b][i]) begin
            assert (u_dut.u_check.wb_state_r[u_dut.g_wb_order[b].u_order.mem[i]] == 2'd2);
            assert (u_dut.u_check.wb_bank_r[u_dut.g_wb_order[b].u_order.mem[i]] ==
                    BANK_ID_WIDTH'(b));
            for (int j = 0; j < i; j++) begin
              if (wb_window[b][j]) begin
                assert (u_dut.g_wb_order[b].u_order.mem[i] != u_dut.g_wb_order[b].u_order.mem[j]);
              end
            end
          end
        end
      end
    end
  end

  // A first beat in the response queue is followed by its second, or the
  // second is still to come
  for (genvar i = 0; i < RSP_BEATS; i++) begin : g_rsp_inv
    localparam logic [RSP_PTR-1:0] NEXT = RSP_PTR'(i + 1);

    a_rsp_pair :
    assert property (@(posedge i_clk) !i_rst_n || !rsp_window[i] || rsp_last[i] ||
                     (NEXT == u_dut.u_rspup.wr_ptr_r ? rsp_partial :
                      rsp_window[NEXT] && rsp_last[NEXT]));
  end

  always_comb begin
    rsp_partial = u_dut.rspup_second_r && !u_dut.rspup_skip_r;
    rsp_lasts = '0;
    for (int i = 0; i < RSP_BEATS; i++) begin
      rsp_window[i] = RSP_PTR'(RSP_PTR'(i) - u_dut.u_rspup.rd_ptr_r) < u_dut.u_rspup.count_r;
      rsp_last[i] = u_dut.u_rspup.mem[i][0];
      rsp_lasts += 5'(rsp_window[i] && rsp_last[i]);
    end
    if (i_rst_n) begin
      assert (wb_first_r == u_dut.wb_second_r);
      assert (rspup_first_data_r == u_dut.rspup_second_r);
      assert (u_dut.req_held_r == u_dut.u_check.core_req_r);
      assert (u_dut.wb_held_r == u_dut.u_check.core_wb_r);
      assert (u_dut.rspup_held_r == u_dut.u_check.core_rspup_r);
      assert (u_dut.req_slot_valid_r == u_dut.u_check.req_pend_r);
      assert (5'(u_dut.u_check.rspup_buffered_r) == rsp_lasts + 5'(rsp_partial));
      for (int s = 0; s < REQ_CREDITS; s++) begin
        if (u_dut.u_check.req_pend_r[s]) begin
          assert (u_dut.req_slot_r[s] == u_dut.u_check.req_msg_r[s]);
          assert (u_dut.u_check.req_bank_r[s] ==
                  u_dut.u_check.req_msg_r[s].addr[BANK_ID_WIDTH-1:0]);
        end
      end
      for (int s = 0; s < WB_CREDITS; s++) begin
        assert (u_dut.wb_slot_valid_r[s] == (u_dut.u_check.wb_state_r[s] != 2'd0));
        assert ((u_dut.u_check.wb_state_r[s] == 2'd1) ==
                (u_dut.wb_second_r && !u_dut.wb_skip_r && u_dut.wb_cur_slot_r == WB_PTR'(s)));
        if (u_dut.u_check.wb_state_r[s] != 2'd0) begin
          assert (u_dut.wb_hdr_r[s].addr == u_dut.u_check.wb_addr_r[s]);
          assert (u_dut.wb_hdr_r[s].txn == u_dut.u_check.wb_txn_r[s]);
          assert (u_dut.wb_hdr_r[s].atomic == u_dut.u_check.wb_atomic_r[s]);
          assert (u_dut.wb_hdr_r[s].malformed == u_dut.u_check.wb_bad_r[s]);
          assert (!u_dut.u_check.wb_bad_r[s] || u_dut.u_check.wb_atomic_r[s]);
          assert (u_dut.u_check.wb_state_r[s] != 2'd1 || !u_dut.u_check.wb_atomic_r[s]);
          assert (u_dut.u_check.wb_bank_r[s] == u_dut.u_check.wb_addr_r[s][BANK_ID_WIDTH-1:0]);
        end
      end
      if (rsp_partial) begin
        assert (u_dut.u_rspup.count_r != '0 && !rsp_last[RSP_PTR'(u_dut.u_rspup.wr_ptr_r - 1'b1)]);
      end
    end
  end

  // Reach a full request buffer, deliveries of every class and a slot release
  c_req_full :
  cover property (@(posedge i_clk) i_rst_n && u_dut.req_slot_valid_r == '1);

  c_req_delivered :
  cover property (@(posedge i_clk) i_rst_n && u_dut.req_grant != '0);

  c_putm_delivered :
  cover property (@(posedge i_clk) i_rst_n && u_dut.wb_grant != '0);

  c_wb_released :
  cover property (@(posedge i_clk) i_rst_n && i_wb_free != '0);

  c_atomic_delivered :
  cover property (@(posedge i_clk) i_rst_n && (u_dut.wb_grant & adm_atomic & adm_putm) != '0);

  c_malformed_released :
  cover property (@(posedge i_clk) i_rst_n && u_dut.wb_grant_bad != '0);

  c_rspup_taken :
  cover property (@(posedge i_clk) i_rst_n && u_dut.rspup_taken);

endmodule
