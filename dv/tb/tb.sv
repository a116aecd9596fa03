// Gromwell-L2 top-level testbench

`ifndef GW_TB_SETS
`define GW_TB_SETS 16
`endif

module tb;
  import gw_pkg::*;
  import gw_tb_pkg::*;

  localparam int SETS = `GW_TB_SETS;

  logic clk;

  // Clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  gw_tb_sys_if sys_if (.clk(clk));
  gw_tb_core_if core_if[NUM_CORES] (.clk(clk));
  gw_tb_mem_if mem_if[NUM_MEM_PORTS] (.clk(clk));
  gw_tb_apb_if apb_if (.clk(clk));
  gw_tb_io_if io_if (.clk(clk));

  // Flattened DUT buses
  logic       [NUM_CORES-1:0] req_valid;
  req_msg_t   [NUM_CORES-1:0] req;
  logic       [NUM_CORES-1:0] req_credit;
  logic       [NUM_CORES-1:0] wb_valid;
  wb_msg_t    [NUM_CORES-1:0] wb;
  logic       [NUM_CORES-1:0] wb_credit;
  logic       [NUM_CORES-1:0] rspup_valid;
  rspup_msg_t [NUM_CORES-1:0] rspup;
  logic       [NUM_CORES-1:0] rspup_credit;
  logic       [NUM_CORES-1:0] fwd_valid;
  fwd_msg_t   [NUM_CORES-1:0] fwd;
  logic       [NUM_CORES-1:0] fwd_credit;
  logic       [NUM_CORES-1:0] rspdn_valid;
  rspdn_msg_t [NUM_CORES-1:0] rspdn;
  logic       [NUM_CORES-1:0] rspdn_credit;

  logic [NUM_MEM_PORTS-1:0]                     mem_awvalid;
  logic [NUM_MEM_PORTS-1:0]                     mem_awready;
  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] mem_awid;
  logic [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] mem_awaddr;
  logic [NUM_MEM_PORTS-1:0][               7:0] mem_awlen;
  logic [NUM_MEM_PORTS-1:0][               2:0] mem_awsize;
  logic [NUM_MEM_PORTS-1:0][               1:0] mem_awburst;
  logic [NUM_MEM_PORTS-1:0][               3:0] mem_awcache;
  logic [NUM_MEM_PORTS-1:0][               2:0] mem_awprot;
  logic [NUM_MEM_PORTS-1:0]                     mem_wvalid;
  logic [NUM_MEM_PORTS-1:0]                     mem_wready;
  logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] mem_wdata;
  logic [NUM_MEM_PORTS-1:0][MEM_STRB_WIDTH-1:0] mem_wstrb;
  logic [NUM_MEM_PORTS-1:0]                     mem_wlast;
  logic [NUM_MEM_PORTS-1:0]                     mem_bvalid;
  logic [NUM_MEM_PORTS-1:0]                     mem_bready;
  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] mem_bid;
  logic [NUM_MEM_PORTS-1:0][               1:0] mem_bresp;
  logic [NUM_MEM_PORTS-1:0]                     mem_arvalid;
  logic [NUM_MEM_PORTS-1:0]                     mem_arready;
  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] mem_arid;
  logic [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] mem_araddr;
  logic [NUM_MEM_PORTS-1:0][               7:0] mem_arlen;
  logic [NUM_MEM_PORTS-1:0][               2:0] mem_arsize;
  logic [NUM_MEM_PORTS-1:0][               1:0] mem_arburst;
  logic [NUM_MEM_PORTS-1:0][               3:0] mem_arcache;
  logic [NUM_MEM_PORTS-1:0][               2:0] mem_arprot;
  logic [NUM_MEM_PORTS-1:0]                     mem_rvalid;
  logic [NUM_MEM_PORTS-1:0]                     mem_rready;
  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] mem_rid;
  logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] mem_rdata;
  logic [NUM_MEM_PORTS-1:0][               1:0] mem_rresp;
  logic [NUM_MEM_PORTS-1:0]                     mem_rlast;

  logic io_awready;
  logic io_wready;
  logic io_bvalid;
  logic io_arready;
  logic io_rvalid;
  int   sweep_cycles;

  // I/O slave, with the sweep taken as over once SETS cycles have passed
  // since reset, because no port may accept anything before that
  assign io_if.rst_n      = sys_if.rst_n;
  assign io_if.sweep_done = sweep_cycles >= SETS;
  assign io_awready       = io_if.awready;
  assign io_wready        = io_if.wready;
  assign io_bvalid        = io_if.bvalid;
  assign io_arready       = io_if.arready;
  assign io_rvalid        = io_if.rvalid;

  always @(posedge clk)
    if (sys_if.rst_n !== 1'b1) sweep_cycles <= 0;
    else if (sweep_cycles < SETS) sweep_cycles <= sweep_cycles + 1;

  // Core ports
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    assign req_valid[c]            = core_if[c].req_valid;
    assign req[c]                  = core_if[c].req;
    assign core_if[c].req_credit   = req_credit[c];
    assign wb_valid[c]             = core_if[c].wb_valid;
    assign wb[c]                   = core_if[c].wb;
    assign core_if[c].wb_credit    = wb_credit[c];
    assign rspup_valid[c]          = core_if[c].rspup_valid;
    assign rspup[c]                = core_if[c].rspup;
    assign core_if[c].rspup_credit = rspup_credit[c];
    assign core_if[c].fwd_valid    = fwd_valid[c];
    assign core_if[c].fwd          = fwd[c];
    assign fwd_credit[c]           = core_if[c].fwd_credit;
    assign core_if[c].rspdn_valid  = rspdn_valid[c];
    assign core_if[c].rspdn        = rspdn[c];
    assign rspdn_credit[c]         = core_if[c].rspdn_credit;

    initial core_vif[c] = core_if[c];
  end

  // Memory ports
  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_mem
    assign mem_if[p].awvalid = mem_awvalid[p];
    assign mem_awready[p]    = mem_if[p].awready;
    assign mem_if[p].awid    = mem_awid[p];
    assign mem_if[p].awaddr  = mem_awaddr[p];
    assign mem_if[p].awlen   = mem_awlen[p];
    assign mem_if[p].awsize  = mem_awsize[p];
    assign mem_if[p].awburst = mem_awburst[p];
    assign mem_if[p].wvalid  = mem_wvalid[p];
    assign mem_wready[p]     = mem_if[p].wready;
    assign mem_if[p].wdata   = mem_wdata[p];
    assign mem_if[p].wstrb   = mem_wstrb[p];
    assign mem_if[p].wlast   = mem_wlast[p];
    assign mem_bvalid[p]     = mem_if[p].bvalid;
    assign mem_if[p].bready  = mem_bready[p];
    assign mem_bid[p]        = mem_if[p].bid;
    assign mem_bresp[p]      = mem_if[p].bresp;
    assign mem_if[p].arvalid = mem_arvalid[p];
    assign mem_arready[p]    = mem_if[p].arready;
    assign mem_if[p].arid    = mem_arid[p];
    assign mem_if[p].araddr  = mem_araddr[p];
    assign mem_if[p].arlen   = mem_arlen[p];
    assign mem_if[p].arsize  = mem_arsize[p];
    assign mem_if[p].arburst = mem_arburst[p];
    assign mem_rvalid[p]     = mem_if[p].rvalid;
    assign mem_if[p].rready  = mem_rready[p];
    assign mem_rid[p]        = mem_if[p].rid;
    assign mem_rdata[p]      = mem_if[p].rdata;
    assign mem_rresp[p]      = mem_if[p].rresp;
    assign mem_rlast[p]      = mem_if[p].rlast;

    initial mem_vif[p] = mem_if[p];
  end

  initial begin
    sys_vif = sys_if;
    apb_vif = apb_if;
    io_vif  = io_if;
  end

  // The gate-level netlist is built at SETS 512 and has no parameter
`ifdef GW_GLS
  gw_l2 u_dut (
`else
  gw_l2 #(
    .SETS(SETS)
  ) u_dut (
`endif
    .i_clk         (clk),
    .i_rst_n       (sys_if.rst_n),
    .i_req_valid   (req_valid),
    .i_req         (req),
    .o_req_credit  (req_credit),
    .i_wb_valid    (wb_valid),
    .i_wb          (wb),
    .o_wb_credit   (wb_credit),
    .i_rspup_valid (rspup_valid),
    .i_rspup       (rspup),
    .o_rspup_credit(rspup_credit),
    .o_fwd_valid   (fwd_valid),
    .o_fwd         (fwd),
    .i_fwd_credit  (fwd_credit),
    .o_rspdn_valid (rspdn_valid),
    .o_rspdn       (rspdn),
    .i_rspdn_credit(rspdn_credit),
    .o_mem_awvalid (mem_awvalid),
    .i_mem_awready (mem_awready),
    .o_mem_awid    (mem_awid),
    .o_mem_awaddr  (mem_awaddr),
    .o_mem_awlen   (mem_awlen),
    .o_mem_awsize  (mem_awsize),
    .o_mem_awburst (mem_awburst),
    .o_mem_awcache (mem_awcache),
    .o_mem_awprot  (mem_awprot),
    .o_mem_wvalid  (mem_wvalid),
    .i_mem_wready  (mem_wready),
    .o_mem_wdata   (mem_wdata),
    .o_mem_wstrb   (mem_wstrb),
    .o_mem_wlast   (mem_wlast),
    .i_mem_bvalid  (mem_bvalid),
    .o_mem_bready  (mem_bready),
    .i_mem_bid     (mem_bid),
    .i_mem_bresp   (mem_bresp),
    .o_mem_arvalid (mem_arvalid),
    .i_mem_arready (mem_arready),
    .o_mem_arid    (mem_arid),
    .o_mem_araddr  (mem_araddr),
    .o_mem_arlen   (mem_arlen),
    .o_mem_arsize  (mem_arsize),
    .o_mem_arburst (mem_arburst),
    .o_mem_arcache (mem_arcache),
    .o_mem_arprot  (mem_arprot),
    .i_mem_rvalid  (mem_rvalid),
    .o_mem_rready  (mem_rready),
    .i_mem_rid     (mem_rid),
    .i_mem_rdata   (mem_rdata),
    .i_mem_rresp   (mem_rresp),
    .i_mem_rlast   (mem_rlast),
    .i_io_awvalid  (io_if.awvalid),
    .o_io_awready  (io_if.awready),
    .i_io_awid     (io_if.awid),
    .i_io_awaddr   (io_if.awaddr),
    .i_io_awlen    (io_if.awlen),
    .i_io_awsize   (io_if.awsize),
    .i_io_awburst  (io_if.awburst),
    .i_io_awlock   (io_if.awlock),
    .i_io_awcache  (io_if.awcache),
    .i_io_awprot   (io_if.awprot),
    .i_io_awuser   (io_if.awuser),
    .i_io_wvalid   (io_if.wvalid),
    .o_io_wready   (io_if.wready),
    .i_io_wdata    (io_if.wdata),
    .i_io_wstrb    (io_if.wstrb),
    .i_io_wlast    (io_if.wlast),
    .o_io_bvalid   (io_if.bvalid),
    .i_io_bready   (io_if.bready),
    .o_io_bid      (io_if.bid),
    .o_io_bresp    (io_if.bresp),
    .i_io_arvalid  (io_if.arvalid),
    .o_io_arready  (io_if.arready),
    .i_io_arid     (io_if.arid),
    .i_io_araddr   (io_if.araddr),
    .i_io_arlen    (io_if.arlen),
    .i_io_arsize   (io_if.arsize),
    .i_io_arburst  (io_if.arburst),
    .i_io_arlock   (io_if.arlock),
    .i_io_arcache  (io_if.arcache),
    .i_io_arprot   (io_if.arprot),
    .o_io_rvalid   (io_if.rvalid),
    .i_io_rready   (io_if.rready),
    .o_io_rid      (io_if.rid),
    .o_io_rdata    (io_if.rdata),
    .o_io_rresp    (io_if.rresp),
    .o_io_rlast    (io_if.rlast),
    .i_apb_psel    (apb_if.psel),
    .i_apb_penable (apb_if.penable),
    .i_apb_pwrite  (apb_if.pwrite),
    .i_apb_paddr   (apb_if.paddr),
    .i_apb_pwdata  (apb_if.pwdata),
    .i_apb_pstrb   (apb_if.pstrb),
    .i_apb_pprot   (apb_if.pprot),
    .o_apb_prdata  (apb_if.prdata),
    .o_apb_pready  (apb_if.pready),
    .o_apb_pslverr (apb_if.pslverr),
    .o_irq         (apb_if.irq)
  );

  // Run the test selected by +TEST
  // Start after the interface handles are set at time zero
  initial begin
    gw_tb_env env;
    #1;
    env = new(SETS);
    env.run();
  end

  // Leave the RAM access out of the gate-level build because the netlist
  // has no RTL hierarchy to reach into
`ifndef GW_GLS

  // Error injection into every data macro
  bind fakeram7_256x256 gw_tb_data_probe u_tb_probe (.clk(clk));

  // Test plan cover points at the ports
  bind gw_l2 gw_tb_cover u_tb_cover (.*);

  // Tracker entry lives
  bind gw_tracker gw_tb_life_probe #(
    .BANK(BANK_ID)
  ) u_tb_life_probe (
    .clk            (i_clk),
    .rst_n          (i_rst_n),
    .adm_core_grant (o_adm_core_grant),
    .adm_io_grant   (o_adm_io_grant),
    .adm_maint_grant(o_adm_maint_grant),
    .adm_pf_take    (o_adm_pf_take),
    .adm_entry      (o_adm_entry),
    .rspup_valid    (i_rspup_valid),
    .rspup          (i_rspup),
    .rspup_ready    (o_rspup_ready),
    .fwd_valid      (o_fwd_valid),
    .fwd            (o_fwd),
    .fwd_ready      (i_fwd_ready),
    .nodata_valid   (o_nodata_valid),
    .nodata_hdr     (o_nodata_hdr),
    .nodata_ready   (i_nodata_ready),
    .done_valid     (i_done_valid),
    .done_entry     (i_done_entry),
    .fill_take      (i_fill_take),
    .fill_entry     (i_fill_entry),
    .putm_take      (i_putm_take),
    .putm_entry     (i_putm_entry),
    .io_done_valid  (o_io_done_valid),
    .io_done_entry  (o_io_done_entry)
  );

  // Count the tokens that prefetch passes spend, and those the regulator
  // had lent to the bank from the spare pool, for the prefetch cases
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_pf_tokens
    always @(posedge clk)
      if (sys_if.rst_n === 1'b1) begin
        if (u_dut.g_bank[b].u_bank.u_pipe.u_commit.o_tok_spend &&
            u_dut.g_bank[b].u_bank.u_pipe.u_commit.s5_prefetch_r) begin
          gw_tb_env::pf_spends++;
          if (u_dut.u_bw_regulator.lent_r[b][u_dut.g_bank[b].u_bank.u_pipe.u_commit.o_tok_part])
            gw_tb_env::pf_lent_spends++;
        end
        if (u_dut.u_bw_regulator.spare_give[b] != '0) gw_tb_env::pf_lent_gives++;
      end
  end

  // RAM models for the error cases: dump a whole array of one bank into
  // gw_tb_env::ram_dump, or flip up to two bits of one row
  if (SETS == 16) begin : g_ram_access
    localparam int TAG_DEPTH = SETS;
    localparam int TAG_WIDTH = WAYS * 32;
    localparam int TAG_SHAPE = gw_ram_pkg::best_shape(gw_ram_pkg::RAM_2P, TAG_DEPTH, TAG_WIDTH);
    localparam int TAG_MD = gw_ram_pkg::shape_depth(gw_ram_pkg::RAM_2P, TAG_SHAPE);
    localparam int TAG_MW = gw_ram_pkg::shape_width(gw_ram_pkg::RAM_2P, TAG_SHAPE);
    localparam int DATA_DEPTH = SETS * WAYS * BEATS_PER_LINE;
    localparam int DATA_SHAPE = gw_ram_pkg::best_shape(gw_ram_pkg::RAM_1P, DATA_DEPTH, BEAT_WIDTH);
    localparam int DATA_MD = gw_ram_pkg::shape_depth(gw_ram_pkg::RAM_1P, DATA_SHAPE);
    localparam int DATA_MW = gw_ram_pkg::shape_width(gw_ram_pkg::RAM_1P, DATA_SHAPE);

    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
      for (genvar d = 0; d < (TAG_DEPTH + TAG_MD - 1) / TAG_MD; d++) begin : g_tag_depth
        for (genvar w = 0; w < (TAG_WIDTH + TAG_MW - 1) / TAG_MW; w++) begin : g_tag_width
          always @(gw_tb_env::ram_ev)
            if (gw_tb_env::ram_id == 0 && gw_tb_env::ram_bank == b) begin
              if (gw_tb_env::ram_op == 0) begin
                for (int r = 0; r < TAG_MD; r++)
                  gw_tb_env::ram_dump[d*TAG_MD+r][w*TAG_MW+:TAG_MW] =
                      u_dut.g_bank[b].u_bank.u_pipe.u_tag_ram.g_macro.g_depth[d].g_width[w].g_cell.u_macro.mem[r];
              end else begin
                foreach (gw_tb_env::ram_bit[k])
                  if (gw_tb_env::ram_bit[k] >= 0 && gw_tb_env::ram_row / TAG_MD == d
                      && gw_tb_env::ram_bit[k] / TAG_MW == w)
                    u_dut.g_bank[b].u_bank.u_pipe.u_tag_ram.g_macro.g_depth[d].g_width[w].g_cell.u_macro.mem[
                        gw_tb_env::ram_row%TAG_MD][gw_tb_env::ram_bit[k]%TAG_MW] ^= 1'b1;
              end
            end
        end
      end
      for (genvar d = 0; d < (DATA_DEPTH + DATA_MD - 1) / DATA_MD; d++) begin : g_data_depth
        for (genvar w = 0; w < (BEAT_WIDTH + DATA_MW - 1) / DATA_MW; w++) begin : g_data_width
          always @(gw_tb_env::ram_ev)
            if (gw_tb_env::ram_id == 1 && gw_tb_env::ram_bank == b) begin
              if (gw_tb_env::ram_op == 0) begin
                for (int r = 0; r < DATA_MD; r++)
                  gw_tb_env::ram_dump[d*DATA_MD+r][w*DATA_MW+:DATA_MW] =
                      u_dut.g_bank[b].u_bank.u_data_array.g_tile[0].u_data.g_macro.g_depth[d].g_width[w].g_cell.u_macro.mem[r];
              end else begin
                foreach (gw_tb_env::ram_bit[k])
                  if (gw_tb_env::ram_bit[k] >= 0 && gw_tb_env::ram_row / DATA_MD == d
                      && gw_tb_env::ram_bit[k] / DATA_MW == w)
                    u_dut.g_bank[b].u_bank.u_data_array.g_tile[0].u_data.g_macro.g_depth[d].g_width[w].g_cell.u_macro.mem[
                        gw_tb_env::ram_row%DATA_MD][gw_tb_env::ram_bit[k]%DATA_MW] ^= 1'b1;
              end
            end
        end
      end
    end
  end

`endif

  // AXI master handshakes: valid held with a stable payload until ready
  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_axi_sva
    a_ar_stable :
    assert property (@(posedge clk) disable iff (!sys_if.rst_n)
      mem_arvalid[p] && !mem_arready[p] |=> mem_arvalid[p] && $stable(mem_araddr[p]) && $stable(mem_arid[p]))
    else $error("memory port %0d: AR dropped or changed before ARREADY", p);
    a_aw_stable :
    assert property (@(posedge clk) disable iff (!sys_if.rst_n)
      mem_awvalid[p] && !mem_awready[p] |=> mem_awvalid[p] && $stable(mem_awaddr[p]) && $stable(mem_awid[p]))
    else $error("memory port %0d: AW dropped or changed before AWREADY", p);
    a_w_stable :
    assert property (@(posedge clk) disable iff (!sys_if.rst_n)
      mem_wvalid[p] && !mem_wready[p] |=> mem_wvalid[p] && $stable(mem_wdata[p]) && $stable(mem_wlast[p]))
    else $error("memory port %0d: W dropped or changed before WREADY", p);
  end

  // Check every control output from the first edge after reset
  // Compare the reset line by its exact value, because it is X until the
  // testbench first drives it and a netlist starts from X.
  a_core_known :
  assert property (@(posedge clk) disable iff (sys_if.rst_n !== 1'b1)
    !$isunknown({req_credit, wb_credit, rspup_credit, fwd_valid, rspdn_valid}))
  else $error("core ports: unknown control output, credits req %b wb %b rspup %b, valid fwd %b rspdn %b",
              $sampled(req_credit), $sampled(wb_credit), $sampled(rspup_credit), $sampled(fwd_valid),
              $sampled(rspdn_valid));

  a_mem_known :
  assert property (@(posedge clk) disable iff (sys_if.rst_n !== 1'b1)
    !$isunknown({mem_awvalid, mem_wvalid, mem_bready, mem_arvalid, mem_rready})
    && !$isunknown(mem_wlast & mem_wvalid))
  else $error("memory ports: unknown control output, awvalid %b wvalid %b wlast %b bready %b arvalid %b rready %b",
              $sampled(mem_awvalid), $sampled(mem_wvalid), $sampled(mem_wlast), $sampled(mem_bready),
              $sampled(mem_arvalid), $sampled(mem_rready));

  a_io_known :
  assert property (@(posedge clk) disable iff (sys_if.rst_n !== 1'b1)
    !$isunknown({io_awready, io_wready, io_bvalid, io_arready, io_rvalid}))
  else $error("I/O port: unknown control output, awready %b wready %b bvalid %b arready %b rvalid %b",
              $sampled(io_awready), $sampled(io_wready), $sampled(io_bvalid), $sampled(io_arready),
              $sampled(io_rvalid));

  a_apb_known :
  assert property (@(posedge clk) disable iff (sys_if.rst_n !== 1'b1)
    !$isunknown({apb_if.pready, apb_if.irq}) && !$isunknown(apb_if.pslverr & apb_if.pready))
  else $error("APB port: unknown control output, pready %b pslverr %b irq %b", $sampled(apb_if.pready),
              $sampled(apb_if.pslverr), $sampled(apb_if.irq));

endmodule
