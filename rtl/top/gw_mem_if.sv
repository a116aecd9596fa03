// Memory interface and AXI4 masters

module gw_mem_if
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Refill reads, never refused
    input logic       [NUM_BANKS-1:0] i_rd_valid,
    input trk_id_t    [NUM_BANKS-1:0] i_rd_entry,
    input line_addr_t [NUM_BANKS-1:0] i_rd_addr,
    input part_t      [NUM_BANKS-1:0] i_rd_part,

    // Refill data
    output logic    [NUM_BANKS-1:0] o_fill_valid,
    output trk_id_t [NUM_BANKS-1:0] o_fill_entry,
    output logic    [NUM_BANKS-1:0] o_fill_beat,
    output beat_t   [NUM_BANKS-1:0] o_fill_data,
    output logic    [NUM_BANKS-1:0] o_fill_err,
    input  logic    [NUM_BANKS-1:0] i_fill_ready,

    // Writeback buffer slots
    output logic [NUM_BANKS-1:0]                    o_wb_slot_avail,
    output logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] o_wb_slot_id,
    input  logic [NUM_BANKS-1:0]                    i_wb_slot_alloc,

    // Writeback data beats, never refused
    input logic  [NUM_BANKS-1:0]                    i_wbd_valid,
    input logic  [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wbd_slot,
    input logic  [NUM_BANKS-1:0]                    i_wbd_beat,
    input beat_t [NUM_BANKS-1:0]                    i_wbd_data,

    // Writeback slot complete: write it to memory, or free it unwritten
    input logic       [NUM_BANKS-1:0]                    i_wb_commit_valid,
    input logic       [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wb_commit_slot,
    input logic       [NUM_BANKS-1:0]                    i_wb_commit_drop,
    input line_addr_t [NUM_BANKS-1:0]                    i_wb_commit_addr,
    input part_t      [NUM_BANKS-1:0]                    i_wb_commit_part,

    // AXI4 masters
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_awvalid,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_awready,
    output logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] o_mem_awid,
    output logic [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] o_mem_awaddr,
    output logic [NUM_MEM_PORTS-1:0][               7:0] o_mem_awlen,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_awsize,
    output logic [NUM_MEM_PORTS-1:0][               1:0] o_mem_awburst,
    output logic [NUM_MEM_PORTS-1:0][               3:0] o_mem_awcache,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_awprot,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_wvalid,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_wready,
    output logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] o_mem_wdata,
    output logic [NUM_MEM_PORTS-1:0][MEM_STRB_WIDTH-1:0] o_mem_wstrb,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_wlast,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_bvalid,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_bready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] i_mem_bid,
    input  logic [NUM_MEM_PORTS-1:0][               1:0] i_mem_bresp,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_arvalid,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_arready,
    output logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] o_mem_arid,
    output logic [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] o_mem_araddr,
    output logic [NUM_MEM_PORTS-1:0][               7:0] o_mem_arlen,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_arsize,
    output logic [NUM_MEM_PORTS-1:0][               1:0] o_mem_arburst,
    output logic [NUM_MEM_PORTS-1:0][               3:0] o_mem_arcache,
    output logic [NUM_MEM_PORTS-1:0][               2:0] o_mem_arprot,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_rvalid,
    output logic [NUM_MEM_PORTS-1:0]                     o_mem_rready,
    input  logic [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] i_mem_rid,
    input  logic [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] i_mem_rdata,
    input  logic [NUM_MEM_PORTS-1:0][               1:0] i_mem_rresp,
    input  logic [NUM_MEM_PORTS-1:0]                     i_mem_rlast,

    // Write errors
    output logic     o_err_valid,
    output err_evt_t o_err,

    // Writeback buffer of a bank holds a line not yet answered
    output logic [NUM_BANKS-1:0] o_wb_busy
);

  localparam int BANKS_PER_PORT = NUM_BANKS / NUM_MEM_PORTS;
  localparam int LOCAL_BITS = $clog2(BANKS_PER_PORT);
  // Write ids are {bank bit, zeros, writeback slot}
  localparam int ID_PAD_BITS = MEM_ID_WIDTH - LOCAL_BITS - WB_SLOT_WIDTH;
  localparam int READ_QUEUE_WIDTH = TRK_ID_WIDTH + LINE_ADDR_WIDTH;
  localparam int FILL_QUEUE_DEPTH = 2;
  localparam int FILL_QUEUE_WIDTH = TRK_ID_WIDTH + 2 + BEAT_WIDTH;
  localparam int FILL_COUNT_BITS = $clog2(FILL_QUEUE_DEPTH + 1);
  localparam int WJOB_DEPTH = 4;
  localparam int WJOB_WIDTH = LOCAL_BITS + WB_SLOT_WIDTH;
  localparam int WDATA_DEPTH = 4;
  localparam int AW_OPEN_BITS = $clog2(WJOB_DEPTH + WDATA_DEPTH + 1);
  localparam int WDATA_WIDTH = 1 + BEAT_WIDTH;
  localparam int WDATA_COUNT_BITS = $clog2(WDATA_DEPTH + 1);
  localparam int BANK_BITS = $clog2(NUM_BANKS);

  // Fixed AXI attributes: one line of two 32-byte beats, normal non-cacheable bufferable
  localparam logic [7:0] AXI_LEN_LINE = 8'(BEATS_PER_LINE - 1);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(BEAT_WIDTH / 8));
  localparam logic [3:0] AXI_CACHE_MEM = 4'b0011;

  typedef logic [LOCAL_BITS-1:0] local_t;

  // The regulator charges partitions itself, so the partition of a read or
  // writeback is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  part_t [NUM_BANKS-1:0] unused_part;
  assign unused_part = i_rd_part ^ i_wb_commit_part;
  /* verilator lint_on UNUSEDSIGNAL */

  // Per-bank signals
  logic       [NUM_BANKS-1:0]                       read_head_valid;
  trk_id_t    [NUM_BANKS-1:0]                       read_head_entry;
  line_addr_t [NUM_BANKS-1:0]                       read_head_addr;
  logic       [NUM_BANKS-1:0]                       read_hazard;
  logic       [NUM_BANKS-1:0]                       read_pop;
  logic       [NUM_BANKS-1:0]                       fill_push;
  logic       [NUM_BANKS-1:0][FILL_QUEUE_WIDTH-1:0] fill_push_data;
  logic       [NUM_BANKS-1:0][ FILL_COUNT_BITS-1:0] fill_count;
  logic       [NUM_BANKS-1:0]                       fill_room;
  logic       [NUM_BANKS-1:0]                       issue_valid;
  logic       [NUM_BANKS-1:0][   WB_SLOT_WIDTH-1:0] issue_slot;
  line_addr_t [NUM_BANKS-1:0]                       issue_addr;
  logic       [NUM_BANKS-1:0]                       issue_take;
  logic       [NUM_BANKS-1:0]                       wb_rd_en;
  logic       [NUM_BANKS-1:0][   WB_SLOT_WIDTH-1:0] wb_rd_slot;
  logic       [NUM_BANKS-1:0]                       wb_rd_beat;
  beat_t      [NUM_BANKS-1:0]                       wb_rd_data;
  logic       [NUM_BANKS-1:0]                       b_valid;
  logic       [NUM_BANKS-1:0][   WB_SLOT_WIDTH-1:0] b_slot;
  logic       [NUM_BANKS-1:0]                       b_err;
  logic       [NUM_BANKS-1:0]                       wb_err_valid;
  line_addr_t [NUM_BANKS-1:0]                       wb_err_addr;
  logic       [NUM_BANKS-1:0]                       wb_err_taken;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                             read_empty;
    logic                             read_full;
    // Occupancy is not needed, because the queue holds a read of every entry
    /* verilator lint_off UNUSEDSIGNAL */
    logic [$clog2(TRK_ENTRIES+1)-1:0] read_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [     READ_QUEUE_WIDTH-1:0] read_head;
    logic                             fill_empty;
    logic                             fill_full;
    logic [     FILL_QUEUE_WIDTH-1:0] fill_head;

    // Queue refill reads
    gw_fifo #(
        .WIDTH(READ_QUEUE_WIDTH),
        .DEPTH(TRK_ENTRIES)
    ) u_read_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (i_rd_valid[bank]),
        .i_data ({i_rd_entry[bank], i_rd_addr[bank]}),
        .o_full (read_full),
        .i_pop  (read_pop[bank]),
        .o_data (read_head),
        .o_empty(read_empty),
        .o_count(read_count)
    );

    assign read_head_entry[bank] = read_head[READ_QUEUE_WIDTH-1-:TRK_ID_WIDTH];
    assign read_head_addr[bank]  = read_head[LINE_ADDR_WIDTH-1:0];

    // Hold a refill while a write of its line is buffered
    assign read_head_valid[bank] = !read_empty && !read_hazard[bank];

    // Writeback buffer
    gw_wb_buffer u_wb_buffer (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .o_slot_avail  (o_wb_slot_avail[bank]),
        .o_slot_id     (o_wb_slot_id[bank]),
        .i_slot_alloc  (i_wb_slot_alloc[bank]),
        .i_wbd_valid   (i_wbd_valid[bank]),
        .i_wbd_slot    (i_wbd_slot[bank]),
        .i_wbd_beat    (i_wbd_beat[bank]),
        .i_wbd_data    (i_wbd_data[bank]),
        .i_commit_valid(i_wb_commit_valid[bank]),
        .i_commit_slot (i_wb_commit_slot[bank]),
        .i_commit_drop (i_wb_commit_drop[bank]),
        .i_commit_addr (i_wb_commit_addr[bank]),
        .o_issue_valid (issue_valid[bank]),
        .o_issue_slot  (issue_slot[bank]),
        .o_issue_addr  (issue_addr[bank]),
        .i_issue_take  (issue_take[bank]),
        .i_rd_en       (wb_rd_en[bank]),
        .i_rd_slot     (wb_rd_slot[bank]),
        .i_rd_beat     (wb_rd_beat[bank]),
        .o_rd_data     (wb_rd_data[bank]),
        .i_b_valid     (b_valid[bank]),
        .i_b_slot      (b_slot[bank]),
        .i_b_err       (b_err[bank]),
        .i_hazard_addr (read_head_addr[bank]),
        .o_hazard      (read_hazard[bank]),
        .o_err_valid   (wb_err_valid[bank]),
        .o_err_addr    (wb_err_addr[bank]),
        .i_err_taken   (wb_err_taken[bank]),
        .o_busy        (o_wb_busy[bank])
    );

    // Buffer refill beats towards the bank
    gw_fifo #(
        .WIDTH(FILL_QUEUE_WIDTH),
        .DEPTH(FILL_QUEUE_DEPTH)
    ) u_fill_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (fill_push[bank]),
        .i_data (fill_push_data[bank]),
        .o_full (fill_full),
        .i_pop  (o_fill_valid[bank] && i_fill_ready[bank]),
        .o_data (fill_head),
        .o_empty(fill_empty),
        .o_count(fill_count[bank])
    );

    assign o_fill_valid[bank] = !fill_empty;
    assign {o_fill_entry[bank], o_fill_beat[bank], o_fill_err[bank], o_fill_data[bank]} = fill_head;

    // Leave room for the beat that may arrive next cycle
    assign fill_room[bank] = 32'(fill_count[bank]) + 32'(fill_push[bank]) -
        32'(o_fill_valid[bank] && i_fill_ready[bank]) < FILL_QUEUE_DEPTH;

`ifndef SYNTHESIS
    a_read_never_refused :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid[bank] |-> !read_full)
    else $error("refill read queue of bank %0d overflowed", bank);

    a_fill_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) fill_push[bank] |-> !fill_full);

    a_fill_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_fill_valid[bank] && !i_fill_ready[bank] |=>
                     o_fill_valid[bank] && $stable(
        o_fill_entry[bank]
    ) && $stable(
        o_fill_beat[bank]
    ) && $stable(
        o_fill_data[bank]
    ) && $stable(
        o_fill_err[bank]
    ));
`endif
  end

  for (genvar port = 0; port < NUM_MEM_PORTS; port++) begin : g_port
    localparam int BASE = port * BANKS_PER_PORT;

    logic                              ar_valid_r;
    logic   [        MEM_ID_WIDTH-1:0] ar_id_r;
    logic   [            PA_WIDTH-1:0] ar_addr_r;
    logic                              ar_free;
    logic                              ar_take;
    local_t                            ar_pick;
    local_t                            ar_last_r;
    logic   [      BANKS_PER_PORT-1:0] ar_request;

    logic                              rready_r;
    logic                              r_accept;
    local_t                            r_local;

    logic                              aw_valid_r;
    logic   [        MEM_ID_WIDTH-1:0] aw_id_r;
    logic   [            PA_WIDTH-1:0] aw_addr_r;
    logic                              aw_free;
    logic                              aw_take;
    local_t                            aw_pick;
    local_t                            aw_last_r;
    logic   [      BANKS_PER_PORT-1:0] aw_request;

    logic                              wjob_full;
    // The full flag alone gates new jobs
    /* verilator lint_off UNUSEDSIGNAL */
    logic   [$clog2(WJOB_DEPTH+1)-1:0] wjob_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                              wjob_empty;
    logic   [          WJOB_WIDTH-1:0] wjob_head;
    local_t                            wjob_local;
    logic   [       WB_SLOT_WIDTH-1:0] wjob_slot;
    logic                              wjob_pop;
    logic                              w_rd;
    logic                              w_rd_beat_r;
    logic                              w_rd_pending_r;
    logic                              w_rd_last_r;
    local_t                            w_rd_local_r;
    logic                              wdata_empty;
    logic                              wdata_full;
    logic   [         WDATA_WIDTH-1:0] wdata_head;
    logic   [    WDATA_COUNT_BITS-1:0] wdata_count;

    logic   [        AW_OPEN_BITS-1:0] aw_open_r;

    logic                              bready_r;
    logic                              b_accept;
    local_t                            b_local;

    // Pick a refill read, alternating between the banks
    always_comb begin
      for (int local_bank = 0; local_bank < BANKS_PER_PORT; local_bank++) begin
        ar_request[local_bank] = read_head_valid[BASE+local_bank];
      end
      ar_pick = ar_last_r;
      for (int step = BANKS_PER_PORT; step >= 1; step--) begin
        if (ar_request[LOCAL_BITS'(32'(ar_last_r)+step)]) begin
          ar_pick = LOCAL_BITS'(32'(ar_last_r) + step);
        end
      end
    end

    assign ar_free = !ar_valid_r || i_mem_arready[port];
    assign ar_take = ar_free && (|ar_request);

    for (genvar local_bank = 0; local_bank < BANKS_PER_PORT; local_bank++) begin : g_read_pop
      assign read_pop[BASE+local_bank] = ar_take && ar_pick == LOCAL_BITS'(local_bank);
    end

    // Drive the read address channel
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ar_valid_r <= 1'b0;
        ar_last_r  <= '0;
      end else begin
        if (ar_take) begin
          ar_valid_r <= 1'b1;
          ar_last_r  <= ar_pick;
        end else if (i_mem_arready[port]) begin
          ar_valid_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (ar_take) begin
        ar_id_r   <= MEM_ID_WIDTH'({ar_pick, read_head_entry[BASE+32'(ar_pick)]});
        ar_addr_r <= {read_head_addr[BASE+32'(ar_pick)], LINE_OFFSET_BITS'(0)};
      end
    end

    assign o_mem_arvalid[port] = ar_valid_r;
    assign o_mem_arid[port] = ar_id_r;
    assign o_mem_araddr[port] = ar_addr_r;
    assign o_mem_arlen[port] = AXI_LEN_LINE;
    assign o_mem_arsize[port] = AXI_SIZE_BEAT;
    assign o_mem_arburst[port] = AXI_BURST_INCR;
    assign o_mem_arcache[port] = AXI_CACHE_MEM;
    assign o_mem_arprot[port] = '0;

    // Route read data to the bank named in its id
    assign r_accept = i_mem_rvalid[port] && rready_r;
    assign r_local = i_mem_rid[port][TRK_ID_WIDTH+:LOCAL_BITS];

    for (genvar local_bank = 0; local_bank < BANKS_PER_PORT; local_bank++) begin : g_fill_push
      assign fill_push[BASE+local_bank] = r_accept && r_local == LOCAL_BITS'(local_bank);
      assign fill_push_data[BASE+local_bank] = {
        i_mem_rid[port][TRK_ID_WIDTH-1:0],
        i_mem_rlast[port],
        i_mem_rresp[port] != AXI_RESP_OKAY,
        i_mem_rdata[port]
      };
    end

    // Accept read data while every bank of the port has room
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rready_r <= 1'b0;
      end else begin
        rready_r <= &fill_room[BASE+:BANKS_PER_PORT];
      end
    end

    assign o_mem_rready[port] = rready_r;

    // Pick a writeback, alternating between the banks
    always_comb begin
      for (int local_bank = 0; local_bank < BANKS_PER_PORT; local_bank++) begin
        aw_request[local_bank] = issue_valid[BASE+local_bank];
      end
      aw_pick = aw_last_r;
      for (int step = BANKS_PER_PORT; step >= 1; step--) begin
        if (aw_request[LOCAL_BITS'(32'(aw_last_r)+step)]) begin
          aw_pick = LOCAL_BITS'(32'(aw_last_r) + step);
        end
      end
    end

    assign aw_free = !aw_valid_r || i_mem_awready[port];
    assign aw_take = aw_free && !wjob_full && (|aw_request);

    for (genvar local_bank = 0; local_bank < BANKS_PER_PORT; local_bank++) begin : g_issue_take
      assign issue_take[BASE+local_bank] = aw_take && aw_pick == LOCAL_BITS'(local_bank);
    end

    // Drive the write address channel
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        aw_valid_r <= 1'b0;
        aw_last_r  <= '0;
      end else begin
        if (aw_take) begin
          aw_valid_r <= 1'b1;
          aw_last_r  <= aw_pick;
        end else if (i_mem_awready[port]) begin
          aw_valid_r <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (aw_take) begin
        aw_id_r   <= {aw_pick, ID_PAD_BITS'(0), issue_slot[BASE+32'(aw_pick)]};
        aw_addr_r <= {issue_addr[BASE+32'(aw_pick)], LINE_OFFSET_BITS'(0)};
      end
    end

    assign o_mem_awvalid[port] = aw_valid_r;
    assign o_mem_awid[port] = aw_id_r;
    assign o_mem_awaddr[port] = aw_addr_r;
    assign o_mem_awlen[port] = AXI_LEN_LINE;
    assign o_mem_awsize[port] = AXI_SIZE_BEAT;
    assign o_mem_awburst[port] = AXI_BURST_INCR;
    assign o_mem_awcache[port] = AXI_CACHE_MEM;
    assign o_mem_awprot[port] = '0;

    // Queue write data jobs in address order
    gw_fifo #(
        .WIDTH(WJOB_WIDTH),
        .DEPTH(WJOB_DEPTH)
    ) u_wjob_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (aw_take),
        .i_data ({aw_pick, issue_slot[BASE+32'(aw_pick)]}),
        .o_full (wjob_full),
        .i_pop  (wjob_pop),
        .o_data (wjob_head),
        .o_empty(wjob_empty),
        .o_count(wjob_count)
    );

    assign {wjob_local, wjob_slot} = wjob_head;

    // Read write data ahead of the channel
    assign w_rd = !wjob_empty && 32'(wdata_count) + 32'(w_rd_pending_r) < WDATA_DEPTH;
    assign wjob_pop = w_rd && w_rd_beat_r;

    for (genvar local_bank = 0; local_bank < BANKS_PER_PORT; local_bank++) begin : g_wb_read
      assign wb_rd_en[BASE+local_bank]   = w_rd && wjob_local == LOCAL_BITS'(local_bank);
      assign wb_rd_slot[BASE+local_bank] = wjob_slot;
      assign wb_rd_beat[BASE+local_bank] = w_rd_beat_r;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        w_rd_beat_r <= 1'b0;
        w_rd_pending_r <= 1'b0;
      end else begin
        if (w_rd) begin
          w_rd_beat_r <= !w_rd_beat_r;
        end
        w_rd_pending_r <= w_rd;
      end
    end

    always_ff @(posedge i_clk) begin
      if (w_rd) begin
        w_rd_local_r <= wjob_local;
        w_rd_last_r  <= w_rd_beat_r;
      end
    end

    gw_fifo #(
        .WIDTH(WDATA_WIDTH),
        .DEPTH(WDATA_DEPTH)
    ) u_wdata_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (w_rd_pending_r),
        .i_data ({w_rd_last_r, wb_rd_data[BASE+32'(w_rd_local_r)]}),
        .o_full (wdata_full),
        .i_pop  (o_mem_wvalid[port] && i_mem_wready[port]),
        .o_data (wdata_head),
        .o_empty(wdata_empty),
        .o_count(wdata_count)
    );

    // Count addresses accepted whose data has not ended
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        aw_open_r <= '0;
      end else begin
        aw_open_r <= aw_open_r + AW_OPEN_BITS'(o_mem_awvalid[port] && i_mem_awready[port]) -
            AW_OPEN_BITS'(o_mem_wvalid[port] && i_mem_wready[port] && o_mem_wlast[port]);
      end
    end

    // Drive the write data channel, never ahead of its address
    assign o_mem_wvalid[port] = !wdata_empty && aw_open_r != '0;
    assign {o_mem_wlast[port], o_mem_wdata[port]} = wdata_head;
    assign o_mem_wstrb[port] = '1;

    // Take every write response
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        bready_r <= 1'b0;
      end else begin
        bready_r <= 1'b1;
      end
    end

    assign o_mem_bready[port] = bready_r;
    assign b_accept = i_mem_bvalid[port] && bready_r;
    assign b_local = i_mem_bid[port][MEM_ID_WIDTH-1-:LOCAL_BITS];

    for (genvar local_bank = 0; local_bank < BANKS_PER_PORT; local_bank++) begin : g_b_route
      assign b_valid[BASE+local_bank] = b_accept && b_local == LOCAL_BITS'(local_bank);
      assign b_slot[BASE+local_bank]  = i_mem_bid[port][WB_SLOT_WIDTH-1:0];
      assign b_err[BASE+local_bank]   = i_mem_bresp[port] != AXI_RESP_OKAY;
    end

`ifndef SYNTHESIS
    a_ar_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_mem_arvalid[port] && !i_mem_arready[port] |=>
                     o_mem_arvalid[port] && $stable(
        o_mem_arid[port]
    ) && $stable(
        o_mem_araddr[port]
    ));

    a_aw_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_mem_awvalid[port] && !i_mem_awready[port] |=>
                     o_mem_awvalid[port] && $stable(
        o_mem_awid[port]
    ) && $stable(
        o_mem_awaddr[port]
    ));

    a_w_stable :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_mem_wvalid[port] && !i_mem_wready[port] |=>
                     o_mem_wvalid[port] && $stable(
        o_mem_wdata[port]
    ) && $stable(
        o_mem_wlast[port]
    ));

    a_wdata_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) w_rd_pending_r |-> !wdata_full);

    a_b_id_local :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_mem_bvalid[port] |-> i_mem_bid[port][WB_SLOT_WIDTH+:ID_PAD_BITS] == '0);
`endif
  end

  // Report write errors, one per cycle, alternating between the banks
  logic                     err_valid_r;
  err_evt_t                 err_r;
  logic     [BANK_BITS-1:0] err_last_r;
  logic     [BANK_BITS-1:0] err_pick;
  logic                     err_any;

  always_comb begin
    err_pick = err_last_r;
    for (int step = NUM_BANKS; step >= 1; step--) begin
      if (wb_err_valid[BANK_BITS'(32'(err_last_r)+step)]) begin
        err_pick = BANK_BITS'(32'(err_last_r) + step);
      end
    end
  end

  assign err_any = |wb_err_valid;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_err_take
    assign wb_err_taken[bank] = err_any && err_pick == BANK_BITS'(bank);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      err_valid_r <= 1'b0;
      err_last_r  <= '0;
    end else begin
      err_valid_r <= err_any;
      if (err_any) begin
        err_last_r <= err_pick;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_any) begin
      err_r.kind <= ERR_MEM_WRITE;
      err_r.addr <= wb_err_addr[err_pick];
      err_r.info <= 16'(err_pick);
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err = err_r;

  // Check the id layout against the package widths
  if (TRK_ID_WIDTH + LOCAL_BITS > MEM_ID_WIDTH || WB_SLOT_WIDTH + LOCAL_BITS > MEM_ID_WIDTH)
  begin : g_id_check
    $error("memory ids too narrow for bank and entry");
  end

endmodule
