// I/O-coherent AXI4 slave port

module gw_io_port
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // AXI4 I/O slave
    input  logic                     i_io_awvalid,
    output logic                     o_io_awready,
    input  logic [  IO_ID_WIDTH-1:0] i_io_awid,
    input  logic [     PA_WIDTH-1:0] i_io_awaddr,
    input  logic [              7:0] i_io_awlen,
    input  logic [              2:0] i_io_awsize,
    input  logic [              1:0] i_io_awburst,
    input  logic                     i_io_awlock,
    input  logic [              3:0] i_io_awcache,
    input  logic [              2:0] i_io_awprot,
    input  logic [IO_USER_WIDTH-1:0] i_io_awuser,
    input  logic                     i_io_wvalid,
    output logic                     o_io_wready,
    input  logic [IO_DATA_WIDTH-1:0] i_io_wdata,
    input  logic [IO_STRB_WIDTH-1:0] i_io_wstrb,
    input  logic                     i_io_wlast,
    output logic                     o_io_bvalid,
    input  logic                     i_io_bready,
    output logic [  IO_ID_WIDTH-1:0] o_io_bid,
    output logic [              1:0] o_io_bresp,
    input  logic                     i_io_arvalid,
    output logic                     o_io_arready,
    input  logic [  IO_ID_WIDTH-1:0] i_io_arid,
    input  logic [     PA_WIDTH-1:0] i_io_araddr,
    input  logic [              7:0] i_io_arlen,
    input  logic [              2:0] i_io_arsize,
    input  logic [              1:0] i_io_arburst,
    input  logic                     i_io_arlock,
    input  logic [              3:0] i_io_arcache,
    input  logic [              2:0] i_io_arprot,
    output logic                     o_io_rvalid,
    input  logic                     i_io_rready,
    output logic [  IO_ID_WIDTH-1:0] o_io_rid,
    output logic [IO_DATA_WIDTH-1:0] o_io_rdata,
    output logic [              1:0] o_io_rresp,
    output logic                     o_io_rlast,

    // Bank admission
    output logic     [NUM_BANKS-1:0] o_adm_io_valid,
    output adm_msg_t [NUM_BANKS-1:0] o_adm_io,
    input  logic     [NUM_BANKS-1:0] i_adm_io_grant,
    input  trk_id_t  [NUM_BANKS-1:0] i_adm_entry,

    // Bank read data
    input logic    [NUM_BANKS-1:0] i_io_rd_valid,
    input trk_id_t [NUM_BANKS-1:0] i_io_rd_entry,
    input logic    [NUM_BANKS-1:0] i_io_rd_beat,
    input beat_t   [NUM_BANKS-1:0] i_io_rd_data,
    input logic    [NUM_BANKS-1:0] i_io_rd_err,

    // Bank write data fetch
    input  logic       [NUM_BANKS-1:0] i_io_wd_req_valid,
    input  trk_id_t    [NUM_BANKS-1:0] i_io_wd_req_entry,
    input  logic       [NUM_BANKS-1:0] i_io_wd_req_beat,
    output beat_t      [NUM_BANKS-1:0] o_io_wd_data,
    output beat_strb_t [NUM_BANKS-1:0] o_io_wd_strb,

    // Bank line operation done
    input logic    [NUM_BANKS-1:0] i_io_done_valid,
    input trk_id_t [NUM_BANKS-1:0] i_io_done_entry,
    input logic    [NUM_BANKS-1:0] i_io_done_err,

    // Stashing
    input  logic       [NUM_CORES-1:0]                    i_stash_ctrl,
    output logic       [NUM_BANKS-1:0]                    o_hint_valid,
    output logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] o_hint_core,
    output line_addr_t [NUM_BANKS-1:0]                    o_hint_addr
);

  logic                       accept_en_r;

  logic       [NUM_BANKS-1:0] rd_offer_valid;
  line_addr_t [NUM_BANKS-1:0] rd_offer_addr;
  logic       [NUM_BANKS-1:0] rd_grant;
  logic       [NUM_BANKS-1:0] wr_offer_valid;
  line_addr_t [NUM_BANKS-1:0] wr_offer_addr;
  logic       [NUM_BANKS-1:0] wr_offer_full;
  logic       [NUM_BANKS-1:0] wr_offer_stash;
  logic       [NUM_BANKS-1:0] wr_grant;

  logic       [NUM_BANKS-1:0] held_r;
  logic       [NUM_BANKS-1:0] held_write_r;
  logic       [NUM_BANKS-1:0] prefer_write_r;
  logic       [NUM_BANKS-1:0] pick_write;

  logic                       unused;

  // Open the port once every bank has swept its arrays
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_en_r <= 1'b0;
    end else begin
      accept_en_r <= i_init_done;
    end
  end

  gw_io_rd u_rd (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_accept_en    (accept_en_r),
      .i_io_arvalid   (i_io_arvalid),
      .o_io_arready   (o_io_arready),
      .i_io_arid      (i_io_arid),
      .i_io_araddr    (i_io_araddr),
      .i_io_arlen     (i_io_arlen),
      .i_io_arsize    (i_io_arsize),
      .i_io_arburst   (i_io_arburst),
      .o_io_rvalid    (o_io_rvalid),
      .i_io_rready    (i_io_rready),
      .o_io_rid       (o_io_rid),
      .o_io_rdata     (o_io_rdata),
      .o_io_rresp     (o_io_rresp),
      .o_io_rlast     (o_io_rlast),
      .o_offer_valid  (rd_offer_valid),
      .o_offer_addr   (rd_offer_addr),
      .i_offer_grant  (rd_grant),
      .i_grant_entry  (i_adm_entry),
      .i_io_rd_valid  (i_io_rd_valid),
      .i_io_rd_entry  (i_io_rd_entry),
      .i_io_rd_beat   (i_io_rd_beat),
      .i_io_rd_data   (i_io_rd_data),
      .i_io_rd_err    (i_io_rd_err),
      .i_io_done_valid(i_io_done_valid),
      .i_io_done_entry(i_io_done_entry),
      .i_io_done_err  (i_io_done_err)
  );

  gw_io_wr u_wr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_accept_en      (accept_en_r),
      .i_io_awvalid     (i_io_awvalid),
      .o_io_awready     (o_io_awready),
      .i_io_awid        (i_io_awid),
      .i_io_awaddr      (i_io_awaddr),
      .i_io_awlen       (i_io_awlen),
      .i_io_awsize      (i_io_awsize),
      .i_io_awburst     (i_io_awburst),
      .i_io_awuser      (i_io_awuser),
      .i_io_wvalid      (i_io_wvalid),
      .o_io_wready      (o_io_wready),
      .i_io_wdata       (i_io_wdata),
      .i_io_wstrb       (i_io_wstrb),
      .i_io_wlast       (i_io_wlast),
      .o_io_bvalid      (o_io_bvalid),
      .i_io_bready      (i_io_bready),
      .o_io_bid         (o_io_bid),
      .o_io_bresp       (o_io_bresp),
      .i_stash_ctrl     (i_stash_ctrl),
      .o_offer_valid    (wr_offer_valid),
      .o_offer_addr     (wr_offer_addr),
      .o_offer_full     (wr_offer_full),
      .o_offer_stash    (wr_offer_stash),
      .i_offer_grant    (wr_grant),
      .i_grant_entry    (i_adm_entry),
      .i_io_wd_req_valid(i_io_wd_req_valid),
      .i_io_wd_req_entry(i_io_wd_req_entry),
      .i_io_wd_req_beat (i_io_wd_req_beat),
      .o_io_wd_data     (o_io_wd_data),
      .o_io_wd_strb     (o_io_wd_strb),
      .i_io_done_valid  (i_io_done_valid),
      .i_io_done_entry  (i_io_done_entry),
      .i_io_done_err    (i_io_done_err),
      .o_hint_valid     (o_hint_valid),
      .o_hint_core      (o_hint_core),
      .o_hint_addr      (o_hint_addr)
  );

  // Offer reads and writes to each bank in turn
  // An offer that has not been granted is held, so the bank sees a stable message.
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (held_r[bank]) begin
        pick_write[bank] = held_write_r[bank];
      end else begin
        pick_write[bank] = wr_offer_valid[bank] && (!rd_offer_valid[bank] || prefer_write_r[bank]);
      end

      o_adm_io_valid[bank] = pick_write[bank] ? wr_offer_valid[bank] : rd_offer_valid[bank];
      o_adm_io[bank] = '0;
      o_adm_io[bank].addr = pick_write[bank] ? wr_offer_addr[bank] : rd_offer_addr[bank];
      if (!pick_write[bank]) begin
        o_adm_io[bank].op = OP_IO_READ;
      end else if (wr_offer_full[bank]) begin
        o_adm_io[bank].op = wr_offer_stash[bank] ? OP_IO_STASH_FULL : OP_IO_WRITE_FULL;
      end else begin
        o_adm_io[bank].op = OP_IO_WRITE_PART;
      end

      rd_grant[bank] = i_adm_io_grant[bank] && !pick_write[bank];
      wr_grant[bank] = i_adm_io_grant[bank] && pick_write[bank];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r         <= '0;
      held_write_r   <= '0;
      prefer_write_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        held_r[bank] <= o_adm_io_valid[bank] && !i_adm_io_grant[bank];
        held_write_r[bank] <= pick_write[bank];
        if (i_adm_io_grant[bank]) begin
          prefer_write_r[bank] <= !pick_write[bank];
        end
      end
    end
  end

  // Ignore lock, cache and protection attributes
  assign unused = ^{i_io_awlock, i_io_awcache, i_io_awprot, i_io_arlock, i_io_arcache, i_io_arprot};

`ifndef SYNTHESIS
  // AXI handshakes seen from both sides
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_io_awvalid && !o_io_awready |=> i_io_awvalid && $stable(
      {
        i_io_awid, i_io_awaddr, i_io_awlen, i_io_awsize, i_io_awburst, i_io_awlock, i_io_awcache,
        i_io_awprot, i_io_awuser
      }
  ))
  else $error("AW payload changed before AWREADY");

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_io_wvalid && !o_io_wready |=> i_io_wvalid && $stable(
      {i_io_wdata, i_io_wstrb, i_io_wlast}
  ))
  else $error("W payload changed before WREADY");

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_io_arvalid && !o_io_arready |=> i_io_arvalid && $stable(
      {
        i_io_arid, i_io_araddr, i_io_arlen, i_io_arsize, i_io_arburst, i_io_arlock, i_io_arcache,
        i_io_arprot
      }
  ))
  else $error("AR payload changed before ARREADY");

  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_io_bvalid && !i_io_bready |=> o_io_bvalid && $stable(
      {o_io_bid, o_io_bresp}
  ));

  a_r_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_io_rvalid && !i_io_rready |=> o_io_rvalid && $stable(
      {o_io_rid, o_io_rdata, o_io_rresp, o_io_rlast}
  ));

  a_never_exokay_decerr :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_io_bvalid |-> o_io_bresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}) and
                   (o_io_rvalid |-> o_io_rresp inside {AXI_RESP_OKAY, AXI_RESP_SLVERR}));

  // Nothing accepted in reset or before the sweep ends
  a_closed_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |=>
                   !o_io_awready && !o_io_wready && !o_io_arready && !o_io_bvalid && !o_io_rvalid);

  a_closed_in_sweep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !accept_en_r |-> !o_io_awready && !o_io_wready && !o_io_arready);

  // Bank side
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank_checks
    a_adm_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_adm_io_valid[bank] && !i_adm_io_grant[bank] |=>
                     o_adm_io_valid[bank] && $stable(
        o_adm_io[bank]
    ));

    a_grant_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_adm_io_grant[bank] |-> o_adm_io_valid[bank])
    else $error("bank %0d granted the I/O source with nothing offered", bank);

    a_done_known :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_io_done_valid[bank] |-> u_rd.entry_valid_r[bank][i_io_done_entry[bank]] ||
                     u_wr.entry_valid_r[bank][i_io_done_entry[bank]])
    else $error("bank %0d reported done for an entry the port does not hold", bank);

    a_entry_one_kind :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (u_rd.entry_valid_r[bank] & u_wr.entry_valid_r[bank]) == '0);

    a_offer_io_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_adm_io_valid[bank] |-> o_adm_io[bank].op inside {
        OP_IO_READ, OP_IO_WRITE_FULL, OP_IO_WRITE_PART, OP_IO_STASH_FULL
    });

    a_hint_after_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hint_valid[bank] |-> $past(
        u_wr.done_write[bank] && !i_io_done_err[bank]
    ))
    else $error("bank %0d hint without a done write", bank);

  end
`endif

endmodule
