// Formal harness of the memory interface

module mem_if_formal
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_BANKS-1:0]           i_rd_valid,
    input trk_id_t [NUM_BANKS-1:0]        i_rd_entry,
    input logic [NUM_BANKS-1:0][1:0]      i_rd_line,
    input logic [NUM_BANKS-1:0]           i_fill_ready,
    input logic [NUM_BANKS-1:0]           i_wb_slot_alloc,
    input logic [NUM_BANKS-1:0]           i_wbd_valid,
    input logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wbd_slot,
    input logic [NUM_BANKS-1:0]           i_wbd_beat,
    input logic [NUM_BANKS-1:0]           i_wb_commit_valid,
    input logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wb_commit_slot,
    input logic [NUM_BANKS-1:0]           i_wb_commit_drop,
    input logic [NUM_BANKS-1:0][1:0]      i_wb_commit_line,

    input logic [NUM_MEM_PORTS-1:0]                   i_mem_awready,
    input logic [NUM_MEM_PORTS-1:0]                   i_mem_wready,
    input logic [NUM_MEM_PORTS-1:0]                   i_mem_bvalid,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] i_mem_bid,
    input logic [NUM_MEM_PORTS-1:0][1:0]              i_mem_bresp,
    input logic [NUM_MEM_PORTS-1:0]                   i_mem_arready,
    input logic [NUM_MEM_PORTS-1:0]                   i_mem_rvalid,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] i_mem_rid,
    input logic [NUM_MEM_PORTS-1:0][1:0]              i_mem_rresp,
    input logic [NUM_MEM_PORTS-1:0]                   i_mem_rlast
);

  localparam int IDS = 1 << MEM_ID_WIDTH;
  localparam int BANKS_PER_PORT = NUM_BANKS / NUM_MEM_PORTS;
  localparam int ENTRIES_USED = 4;

  line_addr_t [NUM_BANKS-1:0] rd_addr;
  line_addr_t [NUM_BANKS-1:0] commit_addr;
  part_t [NUM_BANKS-1:0] part;
  beat_t [NUM_BANKS-1:0] wbd_data;
  logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] mem_rdata;

  logic [NUM_BANKS-1:0] fill_valid;
  trk_id_t [NUM_BANKS-1:0] fill_entry;
  logic [NUM_BANKS-1:0] fill_beat;
  beat_t [NUM_BANKS-1:0] fill_data;
  logic [NUM_BANKS-1:0] fill_err;
  logic [NUM_BANKS-1:0] wb_slot_avail;
  logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] wb_slot_id;
  logic [NUM_MEM_PORTS-1:0] mem_awvalid;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] mem_awid;
  logic [NUM_MEM_PORTS-1:0][PA_WIDTH-1:0] mem_awaddr;
  logic [NUM_MEM_PORTS-1:0][7:0] mem_awlen;
  logic [NUM_MEM_PORTS-1:0][2:0] mem_awsize;
  logic [NUM_MEM_PORTS-1:0][1:0] mem_awburst;
  logic [NUM_MEM_PORTS-1:0][3:0] mem_awcache;
  logic [NUM_MEM_PORTS-1:0][2:0] mem_awprot;
  logic [NUM_MEM_PORTS-1:0] mem_wvalid;
  logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] mem_wdata;
  logic [NUM_MEM_PORTS-1:0][MEM_STRB_WIDTH-1:0] mem_wstrb;
  logic [NUM_MEM_PORTS-1:0] mem_wlast;
  logic [NUM_MEM_PORTS-1:0] mem_bready;
  logic [NUM_MEM_PORTS-1:0] mem_arvalid;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] mem_arid;
  logic [NUM_MEM_PORTS-1:0][PA_WIDTH-1:0] mem_araddr;
  logic [NUM_MEM_PORTS-1:0][7:0] mem_arlen;
  logic [NUM_MEM_PORTS-1:0][2:0] mem_arsize;
  logic [NUM_MEM_PORTS-1:0][1:0] mem_arburst;
  logic [NUM_MEM_PORTS-1:0][3:0] mem_arcache;
  logic [NUM_MEM_PORTS-1:0][2:0] mem_arprot;
  logic [NUM_MEM_PORTS-1:0] mem_rready;
  logic err_valid;
  err_evt_t err;
  logic [NUM_BANKS-1:0] wb_busy;

  logic started_r;
  logic [NUM_BANKS-1:0][WB_BUF_LINES-1:0] filling_r;
  logic [NUM_MEM_PORTS-1:0][IDS-1:0] read_open_r;
  logic [NUM_MEM_PORTS-1:0][IDS-1:0] read_second_r;
  logic [NUM_MEM_PORTS-1:0][IDS-1:0] write_done_r;
  logic [NUM_MEM_PORTS-1:0] r_hold_r;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] r_id_r;
  logic [NUM_MEM_PORTS-1:0] r_last_r;
  logic [NUM_MEM_PORTS-1:0] b_hold_r;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] b_id_r;
  logic [NUM_MEM_PORTS-1:0] aw_order_empty;
  logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] aw_order_head;

  // Keep every bank's lines in a four-line space, with zero data
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rd_addr[b] = line_addr_t'({i_rd_line[b], BANK_ID_WIDTH'(b)});
      commit_addr[b] = line_addr_t'({i_wb_commit_line[b], BANK_ID_WIDTH'(b)});
    end
  end

  assign part = '0;
  assign wbd_data = '0;
  assign mem_rdata = '0;

  gw_mem_if u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_rd_valid       (i_rd_valid),
      .i_rd_entry       (i_rd_entry),
      .i_rd_addr        (rd_addr),
      .i_rd_part        (part),
      .o_fill_valid     (fill_valid),
      .o_fill_entry     (fill_entry),
      .o_fill_beat      (fill_beat),
      .o_fill_data      (fill_data),
      .o_fill_err       (fill_err),
      .i_fill_ready     (i_fill_ready),
      .o_wb_slot_avail  (wb_slot_avail),
      .o_wb_slot_id     (wb_slot_id),
      .i_wb_slot_alloc  (i_wb_slot_alloc),
      .i_wbd_valid      (i_wbd_valid),
      .i_wbd_slot       (i_wbd_slot),
      .i_wbd_beat       (i_wbd_beat),
      .i_wbd_data       (wbd_data),
      .i_wb_commit_valid(i_wb_commit_valid),
      .i_wb_commit_slot (i_wb_commit_slot),
      .i_wb_commit_drop (i_wb_commit_drop),
      .i_wb_commit_addr (commit_addr),
      .i_wb_commit_part (part),
      .o_mem_awvalid    (mem_awvalid),
      .i_mem_awready    (i_mem_awready),
      .o_mem_awid       (mem_awid),
      .o_mem_awaddr     (mem_awaddr),
      .o_mem_awlen      (mem_awlen),
      .o_mem_awsize     (mem_awsize),
      .o_mem_awburst    (mem_awburst),
      .o_mem_awcache    (mem_awcache),
      .o_mem_awprot     (mem_awprot),
      .o_mem_wvalid     (mem_wvalid),
      .i_mem_wready     (i_mem_wready),
      .o_mem_wdata      (mem_wdata),
      .o_mem_wstrb      (mem_wstrb),
      .o_mem_wlast      (mem_wlast),
      .i_mem_bvalid     (i_mem_bvalid),
      .o_mem_bready     (mem_bready),
      .i_mem_bid        (i_mem_bid),
      .i_mem_bresp      (i_mem_bresp),
      .o_mem_arvalid    (mem_arvalid),
      .i_mem_arready    (i_mem_arready),
      .o_mem_arid       (mem_arid),
      .o_mem_araddr     (mem_araddr),
      .o_mem_arlen      (mem_arlen),
      .o_mem_arsize     (mem_arsize),
      .o_mem_arburst    (mem_arburst),
      .o_mem_arcache    (mem_arcache),
      .o_mem_arprot     (mem_arprot),
      .i_mem_rvalid     (i_mem_rvalid),
      .o_mem_rready     (mem_rready),
      .i_mem_rid        (i_mem_rid),
      .i_mem_rdata      (mem_rdata),
      .i_mem_rresp      (i_mem_rresp),
      .i_mem_rlast      (i_mem_rlast),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_wb_busy        (wb_busy)
  );

  // Start in reset
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // Follow the slots a bank fills
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filling_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_wb_commit_valid[b]) begin
          filling_r[b][i_wb_commit_slot[b]] <= 1'b0;
        end
        if (i_wb_slot_alloc[b]) begin
          filling_r[b][wb_slot_id[b]] <= 1'b1;
        end
      end
    end
  end

  // Follow the memory's open reads and the writes whose data has ended
  for (genvar p = 0; p < 1; p++) begin : g_port
    logic aw_order_full;
    logic [3:0] aw_order_count;

    gw_fifo #(
        .WIDTH(MEM_ID_WIDTH),
        .DEPTH(8)
    ) u_aw_order (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (mem_awvalid[p] && i_mem_awready[p]),
        .i_data (mem_awid[p]),
        .o_full (aw_order_full),
        .i_pop  (mem_wvalid[p] && i_mem_wready[p] && mem_wlast[p]),
        .o_data (aw_order_head[p]),
        .o_empty(aw_order_empty[p]),
        .o_count(aw_order_count)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_open_r[p]   <= '0;
        read_second_r[p] <= '0;
        write_done_r[p]  <= '0;
        r_hold_r[p]      <= 1'b0;
        b_hold_r[p]      <= 1'b0;
      end else begin
        r_hold_r[p] <= i_mem_rvalid[p] && !mem_rready[p];
        r_id_r[p]   <= i_mem_rid[p];
        r_last_r[p] <= i_mem_rlast[p];
        b_hold_r[p] <= i_mem_bvalid[p] && !mem_bready[p];
        b_id_r[p]   <= i_mem_bid[p];
        if (i_mem_rvalid[p] && mem_rready[p]) begin
          read_second_r[p][i_mem_rid[p]] <= !i_mem_rlast[p];
          if (i_mem_rlast[p]) begin
            read_open_r[p][i_mem_rid[p]] <= 1'b0;
          end
        end
        if (mem_arvalid[p] && i_mem_arready[p]) begin
          read_open_r[p][mem_arid[p]] <= 1'b1;
        end
        if (i_mem_bvalid[p] && mem_bready[p]) begin
          write_done_r[p][i_mem_bid[p]] <= 1'b0;
        end
        if (mem_wvalid[p] && i_mem_wready[p] && mem_wlast[p]) begin
          write_done_r[p][aw_order_head[p]] <= 1'b1;
        end
      end
    end
  end

  // Drive the banks of port 0 only, with four tracker entries each, because
  // port 1 is the same logic
  // Banks allocate offered slots, fill and commit only their own, and ask
  // for one refill per entry. Memory answers each read with two beats and
  // each write once after its data, and holds what it offers.
  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (b >= BANKS_PER_PORT) begin
          assume (!i_rd_valid[b] && !i_wb_slot_alloc[b] && !i_wbd_valid[b] &&
                  !i_wb_commit_valid[b]);
        end
        if (i_rd_valid[b]) assume (i_rd_entry[b] < trk_id_t'(ENTRIES_USED));
        if (i_wb_slot_alloc[b]) assume (wb_slot_avail[b]);
        if (i_wbd_valid[b]) assume (filling_r[b][i_wbd_slot[b]]);
        if (i_wb_commit_valid[b]) assume (filling_r[b][i_wb_commit_slot[b]]);
      end
      for (int b = 0; b < BANKS_PER_PORT; b++) begin
        if (i_rd_valid[b]) assume (u_dut.u_check.read_state_r[b][i_rd_entry[b][1:0]] == 2'd0);
      end
      assume (!i_mem_rvalid[1] && !i_mem_bvalid[1]);
      for (int p = 0; p < 1; p++) begin
        if (i_mem_rvalid[p]) begin
          assume (read_open_r[p][i_mem_rid[p]]);
          assume (i_mem_rlast[p] == read_second_r[p][i_mem_rid[p]]);
        end
        if (r_hold_r[p]) assume (i_mem_rvalid[p] && i_mem_rid[p] == r_id_r[p] &&
                                 i_mem_rlast[p] == r_last_r[p]);
        if (i_mem_bvalid[p]) assume (write_done_r[p][i_mem_bid[p]]);
        if (b_hold_r[p]) assume (i_mem_bvalid[p] && i_mem_bid[p] == b_id_r[p]);
      end
    end
  end

  // Reach a refill answered, a write answered and a refill held behind a write
  c_fill_done :
  cover property (@(posedge i_clk) i_rst_n && fill_valid[0] && i_fill_ready[0] && fill_beat[0]);

  c_write_done :
  cover property (@(posedge i_clk) i_rst_n && u_dut.b_valid[1]);

  c_refill_held :
  cover property (@(posedge i_clk) i_rst_n && u_dut.read_hazard[0] && !u_dut.g_bank[0].read_empty);

  c_same_line_chain :
  cover property (@(posedge i_clk) i_rst_n && u_dut.g_bank[0].u_wb_buffer.blocked_r != '0);

endmodule

bind gw_mem_if gw_mem_if_check #(
    .PORTS  (1),
    .ENTRIES(4)
) u_check (
    .*
);
