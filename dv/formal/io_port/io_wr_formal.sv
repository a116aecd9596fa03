// Formal harness of the I/O port's write side

module io_wr_formal
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept_en,

    input logic       i_io_awvalid,
    input logic [1:0] i_io_awid,
    input logic [7:0] i_io_awaddr,
    input logic [1:0] i_io_awlen,
    input logic [2:0] i_io_awsize,
    input logic [1:0] i_io_awburst,
    input logic [3:0] i_io_awuser,
    input logic [7:0] i_stash_ctrl,
    input logic       i_io_wvalid,
    input logic       i_io_wfull,
    input logic       i_io_bready,

    input logic [NUM_BANKS-1:0]      i_offer_grant,
    input logic [NUM_BANKS-1:0][1:0] i_grant_entry,
    input logic [NUM_BANKS-1:0]      i_io_done_valid,
    input logic [NUM_BANKS-1:0][1:0] i_io_done_entry,
    input logic [NUM_BANKS-1:0]      i_io_done_err
);

  logic                                 awready;
  logic                                 wready;
  logic                                 wlast;
  logic       [IO_STRB_WIDTH-1:0]       wstrb;
  logic                                 bvalid;
  logic       [IO_ID_WIDTH-1:0]         bid;
  logic       [1:0]                     bresp;
  logic       [NUM_BANKS-1:0]           offer_valid;
  line_addr_t [NUM_BANKS-1:0]           offer_addr;
  logic       [NUM_BANKS-1:0]           offer_full;
  trk_id_t    [NUM_BANKS-1:0]           grant_entry;
  trk_id_t    [NUM_BANKS-1:0]           done_entry;
  beat_t      [NUM_BANKS-1:0]           wd_data;
  beat_strb_t [NUM_BANKS-1:0]           wd_strb;
  logic       [NUM_BANKS-1:0]           offer_stash;
  logic       [NUM_BANKS-1:0]           hint_valid;
  logic       [NUM_BANKS-1:0][2:0]      hint_core;
  line_addr_t [NUM_BANKS-1:0]           hint_addr;

  logic started_r;
  logic accept_en_r;
  logic aw_hold_r;
  logic w_hold_r;
  logic [1:0] awid_r;
  logic [7:0] awaddr_r;
  logic [1:0] awlen_r;
  logic [2:0] awsize_r;
  logic [1:0] awburst_r;
  logic [3:0] awuser_r;

  // Use four tracker entries per bank, four ids and a 256-byte space
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant_entry[b] = trk_id_t'(i_grant_entry[b]);
      done_entry[b]  = trk_id_t'(i_io_done_entry[b]);
    end
  end

  // Drive WLAST on the last beat of the burst the data belongs to
  assign wlast = u_dut.u_check.beats_r[u_dut.u_check.w_target] ==
      u_dut.u_check.len_r[u_dut.u_check.w_target];
  assign wstrb = i_io_wfull ? '1 : IO_STRB_WIDTH'(1);

  gw_io_wr u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_accept_en      (i_accept_en),
      .i_io_awvalid     (i_io_awvalid),
      .o_io_awready     (awready),
      .i_io_awid        (IO_ID_WIDTH'(i_io_awid)),
      .i_io_awaddr      (pa_t'(i_io_awaddr)),
      .i_io_awlen       (8'(i_io_awlen)),
      .i_io_awsize      (i_io_awsize),
      .i_io_awburst     (i_io_awburst),
      .i_io_awuser      (IO_USER_WIDTH'(i_io_awuser)),
      .i_io_wvalid      (i_io_wvalid),
      .o_io_wready      (wready),
      .i_io_wdata       ('0),
      .i_io_wstrb       (wstrb),
      .i_io_wlast       (wlast),
      .o_io_bvalid      (bvalid),
      .i_io_bready      (i_io_bready),
      .o_io_bid         (bid),
      .o_io_bresp       (bresp),
      .i_stash_ctrl     (NUM_CORES'(i_stash_ctrl)),
      .o_offer_valid    (offer_valid),
      .o_offer_addr     (offer_addr),
      .o_offer_full     (offer_full),
      .o_offer_stash    (offer_stash),
      .i_offer_grant    (i_offer_grant),
      .i_grant_entry    (grant_entry),
      .i_io_wd_req_valid('0),
      .i_io_wd_req_entry('0),
      .i_io_wd_req_beat ('0),
      .o_io_wd_data     (wd_data),
      .o_io_wd_strb     (wd_strb),
      .i_io_done_valid  (i_io_done_valid),
      .i_io_done_entry  (done_entry),
      .i_io_done_err    (i_io_done_err),
      .o_hint_valid     (hint_valid),
      .o_hint_core      (hint_core),
      .o_hint_addr      (hint_addr)
  );

  // Start in reset
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Remember what the master holds for AWREADY and WREADY
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_en_r <= 1'b0;
      aw_hold_r   <= 1'b0;
      w_hold_r    <= 1'b0;
    end else begin
      accept_en_r <= i_accept_en;
      aw_hold_r   <= i_io_awvalid && !awready;
      w_hold_r    <= i_io_wvalid && !wready;
    end
    awid_r    <= i_io_awid;
    awaddr_r  <= i_io_awaddr;
    awlen_r   <= i_io_awlen;
    awsize_r  <= i_io_awsize;
    awburst_r <= i_io_awburst;
    awuser_r  <= i_io_awuser;
  end

  // The master holds what it offers and sends data only for addresses
  // already taken. Each bank grants only an offer, with an entry the port
  // does not hold, and reports only held entries done. Data fetches are left
  // out, because no check looks at data.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      if (accept_en_r) assume (i_accept_en);
      if (aw_hold_r) begin
        assume (i_io_awvalid && i_io_awid == awid_r && i_io_awaddr == awaddr_r &&
                i_io_awlen == awlen_r && i_io_awsize == awsize_r && i_io_awburst == awburst_r &&
                i_io_awuser == awuser_r);
      end
      if (w_hold_r) assume (i_io_wvalid);
      if (i_io_wvalid) assume (u_dut.u_check.w_target_found);
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_offer_grant[b]) begin
          assume (offer_valid[b]);
          assume (!u_dut.entry_valid_r[b][grant_entry[b]]);
        end
        if (i_io_done_valid[b]) assume (u_dut.entry_valid_r[b][done_entry[b]]);
      end
    end
  end

  // Reach a response behind an older burst of its id, and four bursts open
  logic [IO_MAX_WRITES-1:0] same_id_before;

  always_comb begin
    for (int row = 0; row < IO_MAX_WRITES; row++) begin
      same_id_before[row] = u_dut.u_check.older_r[u_dut.b_burst_r][row] &&
          u_dut.u_check.id_r[row] == u_dut.u_check.id_r[u_dut.b_burst_r];
    end
  end

  c_wr_same_id :
  cover property (@(posedge i_clk) i_rst_n && bvalid && i_io_bready && same_id_before != '0);

  c_wr_four_open :
  cover property (@(posedge i_clk) i_rst_n && u_dut.u_check.outstanding_r == 5'd4);

  c_wr_hint :
  cover property (@(posedge i_clk) i_rst_n && hint_valid != '0);

endmodule
