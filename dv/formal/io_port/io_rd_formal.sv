// Formal harness of the I/O port's read side

module io_rd_formal
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept_en,

    input logic       i_io_arvalid,
    input logic [1:0] i_io_arid,
    input logic [7:0] i_io_araddr,
    input logic [1:0] i_io_arlen,
    input logic [2:0] i_io_arsize,
    input logic [1:0] i_io_arburst,
    input logic       i_io_rready,

    input logic    [NUM_BANKS-1:0] i_offer_grant,
    input logic    [NUM_BANKS-1:0][1:0] i_grant_entry,
    input logic    [NUM_BANKS-1:0] i_io_rd_valid,
    input logic    [NUM_BANKS-1:0][1:0] i_io_rd_entry,
    input logic    [NUM_BANKS-1:0] i_io_rd_beat,
    input logic    [NUM_BANKS-1:0] i_io_rd_err,
    input logic    [NUM_BANKS-1:0] i_io_done_valid,
    input logic    [NUM_BANKS-1:0][1:0] i_io_done_entry,
    input logic    [NUM_BANKS-1:0] i_io_done_err
);

  logic                       arready;
  logic                       rvalid;
  logic [IO_ID_WIDTH-1:0]     rid;
  logic [IO_DATA_WIDTH-1:0]   rdata;
  logic [1:0]                 rresp;
  logic                       rlast;
  logic       [NUM_BANKS-1:0] offer_valid;
  line_addr_t [NUM_BANKS-1:0] offer_addr;
  trk_id_t    [NUM_BANKS-1:0] grant_entry;
  trk_id_t    [NUM_BANKS-1:0] rd_entry;
  trk_id_t    [NUM_BANKS-1:0] done_entry;
  beat_t      [NUM_BANKS-1:0] rd_data;

  logic started_r;
  logic accept_en_r;
  logic ar_hold_r;
  logic [1:0] arid_r;
  logic [7:0] araddr_r;
  logic [1:0] arlen_r;
  logic [2:0] arsize_r;
  logic [1:0] arburst_r;
  logic [NUM_BANKS-1:0][3:0] beat0_r;
  logic [NUM_BANKS-1:0][3:0] beat1_r;

  // Use four tracker entries per bank, four ids and a 256-byte space
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant_entry[b] = trk_id_t'(i_grant_entry[b]);
      rd_entry[b]    = trk_id_t'(i_io_rd_entry[b]);
      done_entry[b]  = trk_id_t'(i_io_done_entry[b]);
    end
  end

  assign rd_data = '0;

  gw_io_rd u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_accept_en    (i_accept_en),
      .i_io_arvalid   (i_io_arvalid),
      .o_io_arready   (arready),
      .i_io_arid      (IO_ID_WIDTH'(i_io_arid)),
      .i_io_araddr    (pa_t'(i_io_araddr)),
      .i_io_arlen     (8'(i_io_arlen)),
      .i_io_arsize    (i_io_arsize),
      .i_io_arburst   (i_io_arburst),
      .o_io_rvalid    (rvalid),
      .i_io_rready    (i_io_rready),
      .o_io_rid       (rid),
      .o_io_rdata     (rdata),
      .o_io_rresp     (rresp),
      .o_io_rlast     (rlast),
      .o_offer_valid  (offer_valid),
      .o_offer_addr   (offer_addr),
      .i_offer_grant  (i_offer_grant),
      .i_grant_entry  (grant_entry),
      .i_io_rd_valid  (i_io_rd_valid),
      .i_io_rd_entry  (rd_entry),
      .i_io_rd_beat   (i_io_rd_beat),
      .i_io_rd_data   (rd_data),
      .i_io_rd_err    (i_io_rd_err),
      .i_io_done_valid(i_io_done_valid),
      .i_io_done_entry(done_entry),
      .i_io_done_err  (i_io_done_err)
  );

  // Start in reset
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Remember the address held for ARREADY and the beats each entry delivered
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      accept_en_r <= 1'b0;
      ar_hold_r   <= 1'b0;
      beat0_r     <= '0;
      beat1_r     <= '0;
    end else begin
      accept_en_r <= i_accept_en;
      ar_hold_r   <= i_io_arvalid && !arready;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_io_rd_valid[b]) begin
          if (i_io_rd_beat[b]) begin
            beat1_r[b][i_io_rd_entry[b]] <= 1'b1;
          end else begin
            beat0_r[b][i_io_rd_entry[b]] <= 1'b1;
          end
        end
        if (i_io_done_valid[b]) begin
          beat0_r[b][i_io_done_entry[b]] <= 1'b0;
          beat1_r[b][i_io_done_entry[b]] <= 1'b0;
        end
      end
    end
    arid_r    <= i_io_arid;
    araddr_r  <= i_io_araddr;
    arlen_r   <= i_io_arlen;
    arsize_r  <= i_io_arsize;
    arburst_r <= i_io_arburst;
  end

  // The master holds an address until it is taken. Each bank grants only an
  // offer, with an entry the port does not hold, sends both beats of a held
  // entry once and reports it done with or after its second beat.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      if (accept_en_r) assume (i_accept_en);
      if (ar_hold_r) begin
        assume (i_io_arvalid && i_io_arid == arid_r && i_io_araddr == araddr_r &&
                i_io_arlen == arlen_r && i_io_arsize == arsize_r && i_io_arburst == arburst_r);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_offer_grant[b]) begin
          assume (offer_valid[b]);
          assume (!u_dut.entry_valid_r[b][grant_entry[b]]);
        end
        if (i_io_rd_valid[b]) begin
          assume (u_dut.entry_valid_r[b][rd_entry[b]]);
          assume (!(i_io_rd_beat[b] ? beat1_r[b][i_io_rd_entry[b]] :
                    beat0_r[b][i_io_rd_entry[b]]));
        end
        if (i_io_done_valid[b]) begin
          assume (u_dut.entry_valid_r[b][done_entry[b]]);
          assume (beat0_r[b][i_io_done_entry[b]] ||
                  (i_io_rd_valid[b] && !i_io_rd_beat[b] &&
                   i_io_rd_entry[b] == i_io_done_entry[b]));
          assume (beat1_r[b][i_io_done_entry[b]] ||
                  (i_io_rd_valid[b] && i_io_rd_beat[b] &&
                   i_io_rd_entry[b] == i_io_done_entry[b]));
        end
      end
    end
  end

  // Reach a burst answered behind an older burst of its id, and four bursts open
  logic [IO_MAX_READS-1:0] same_id_before;

  always_comb begin
    for (int row = 0; row < IO_MAX_READS; row++) begin
      same_id_before[row] = u_dut.u_check.older_r[u_dut.r_burst_r][row] &&
          u_dut.u_check.id_r[row] == u_dut.u_check.id_r[u_dut.r_burst_r];
    end
  end

  c_rd_same_id :
  cover property (@(posedge i_clk) i_rst_n && u_dut.r_issue && u_dut.r_last_beat &&
                  same_id_before != '0);

  c_rd_four_open :
  cover property (@(posedge i_clk) i_rst_n && u_dut.u_check.outstanding_r == 5'd4);

endmodule
