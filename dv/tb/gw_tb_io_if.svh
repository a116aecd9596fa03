// AXI4 I/O slave port, seen from the master

interface gw_tb_io_if
  import gw_pkg::*;
(
    input logic clk
);
  logic                     rst_n;
  logic                     sweep_done;

  logic                     awvalid;
  logic                     awready;
  logic [  IO_ID_WIDTH-1:0] awid;
  logic [     PA_WIDTH-1:0] awaddr;
  logic [              7:0] awlen;
  logic [              2:0] awsize;
  logic [              1:0] awburst;
  logic                     awlock;
  logic [              3:0] awcache;
  logic [              2:0] awprot;
  logic [IO_USER_WIDTH-1:0] awuser = '0;
  logic                     wvalid;
  logic                     wready;
  logic [IO_DATA_WIDTH-1:0] wdata;
  logic [IO_STRB_WIDTH-1:0] wstrb;
  logic                     wlast;
  logic                     bvalid;
  logic                     bready;
  logic [  IO_ID_WIDTH-1:0] bid;
  logic [              1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic [  IO_ID_WIDTH-1:0] arid;
  logic [     PA_WIDTH-1:0] araddr;
  logic [              7:0] arlen;
  logic [              2:0] arsize;
  logic [              1:0] arburst;
  logic                     arlock;
  logic [              3:0] arcache;
  logic [              2:0] arprot;
  logic                     rvalid;
  logic                     rready;
  logic [  IO_ID_WIDTH-1:0] rid;
  logic [IO_DATA_WIDTH-1:0] rdata;
  logic [              1:0] rresp;
  logic                     rlast;

  // Failed assertions, for the test's verdict
  int                       failures;

  // Slave outputs known out of reset
  a_slave_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid}
  ))
  else begin
    failures++;
    $error("io: X on a ready or valid output of the slave");
  end

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown({rid, rresp, rlast}))
  else begin
    failures++;
    $error("io: X on RID, RRESP or RLAST with RVALID");
  end

  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown({bid, bresp}))
  else begin
    failures++;
    $error("io: X on BID or BRESP with BVALID");
  end

  // Responses held until taken
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else begin
    failures++;
    $error("io: RVALID dropped or R payload changed before RREADY");
  end

  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else begin
    failures++;
    $error("io: BVALID dropped or B payload changed before BREADY");
  end

  // Response codes the slave may send
  a_rresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid |-> rresp == AXI_RESP_OKAY || rresp == AXI_RESP_SLVERR)
  else begin
    failures++;
    $error("io: RRESP %0d is neither OKAY nor SLVERR", rresp);
  end

  a_bresp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid |-> bresp == AXI_RESP_OKAY || bresp == AXI_RESP_SLVERR)
  else begin
    failures++;
    $error("io: BRESP %0d is neither OKAY nor SLVERR", bresp);
  end

  // Quiet from the first edge that samples reset low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !(awready || wready || arready || bvalid || rvalid))
  else begin
    failures++;
    $error("io: ready or valid output high in the cycle after reset was sampled low");
  end

  // Nothing accepted before the initialization sweep ends
  a_sweep_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_done |-> !(awready || wready || arready))
  else begin
    failures++;
    $error("io: ready output high before the initialization sweep ended");
  end

  // Master side held until accepted
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awuser}
  ))
  else begin
    failures++;
    $error("io master: AW changed before AWREADY");
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else begin
    failures++;
    $error("io master: W changed before WREADY");
  end

  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock}
  ))
  else begin
    failures++;
    $error("io master: AR changed before ARREADY");
  end
endinterface
