// I/O port write side

module gw_io_wr
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept_en,

    // AXI write address
    input  logic                     i_io_awvalid,
    output logic                     o_io_awready,
    input  logic [  IO_ID_WIDTH-1:0] i_io_awid,
    input  pa_t                      i_io_awaddr,
    input  logic [              7:0] i_io_awlen,
    input  logic [              2:0] i_io_awsize,
    input  logic [              1:0] i_io_awburst,
    input  logic [IO_USER_WIDTH-1:0] i_io_awuser,

    // AXI write data
    input  logic                     i_io_wvalid,
    output logic                     o_io_wready,
    input  logic [IO_DATA_WIDTH-1:0] i_io_wdata,
    input  logic [IO_STRB_WIDTH-1:0] i_io_wstrb,
    input  logic                     i_io_wlast,

    // AXI write response
    output logic                   o_io_bvalid,
    input  logic                   i_io_bready,
    output logic [IO_ID_WIDTH-1:0] o_io_bid,
    output logic [            1:0] o_io_bresp,

    // Stash targets enabled
    input logic [NUM_CORES-1:0] i_stash_ctrl,

    // Admission offers
    output logic       [NUM_BANKS-1:0] o_offer_valid,
    output line_addr_t [NUM_BANKS-1:0] o_offer_addr,
    output logic       [NUM_BANKS-1:0] o_offer_full,
    output logic       [NUM_BANKS-1:0] o_offer_stash,
    input  logic       [NUM_BANKS-1:0] i_offer_grant,
    input  trk_id_t    [NUM_BANKS-1:0] i_grant_entry,

    // Bank data fetches and completions
    input  logic       [NUM_BANKS-1:0] i_io_wd_req_valid,
    input  trk_id_t    [NUM_BANKS-1:0] i_io_wd_req_entry,
    input  logic       [NUM_BANKS-1:0] i_io_wd_req_beat,
    output beat_t      [NUM_BANKS-1:0] o_io_wd_data,
    output beat_strb_t [NUM_BANKS-1:0] o_io_wd_strb,
    input  logic       [NUM_BANKS-1:0] i_io_done_valid,
    input  trk_id_t    [NUM_BANKS-1:0] i_io_done_entry,
    input  logic       [NUM_BANKS-1:0] i_io_done_err,

    // Stash hints
    output logic       [NUM_BANKS-1:0]                    o_hint_valid,
    output logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] o_hint_core,
    output line_addr_t [NUM_BANKS-1:0]                    o_hint_addr
);

  localparam int BURSTS = IO_MAX_WRITES;
  localparam int BANK_BITS = BANK_ID_WIDTH;
  localparam int SLOTS = IO_WR_LINES;
  localparam int SLOT_BITS = IO_WR_SLOT_WIDTH;
  localparam int CHUNKS = LINE_BYTES / IO_STRB_WIDTH;
  localparam int CHUNK_BITS = $clog2(CHUNKS);
  localparam int ROW_WIDTH = BEAT_WIDTH + BEAT_STRB_WIDTH;

  typedef logic [IO_BURST_WIDTH-1:0] burst_idx_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [BURSTS-1:0] burst_mask_t;
  typedef logic [LINE_BYTES-1:0] line_strb_t;
  typedef logic [LINE_WIDTH-1:0] line_data_t;
  typedef logic [LINE_ADDR_WIDTH-1:BANK_BITS] line_tag_t;

  typedef struct packed {
    logic                     stash;
    logic [CORE_ID_WIDTH-1:0] core;
  } stash_req_t;

  typedef struct packed {
    burst_idx_t burst;
    slot_t      slot;
    logic       full;
    logic       stash;
    line_addr_t addr;
  } queue_entry_t;

  // Burst table, one row per unanswered write
  io_burst_t burst_r[BURSTS];
  stash_req_t user_r[BURSTS];
  burst_mask_t valid_r;
  burst_mask_t valid_nxt;
  burst_mask_t data_done_r;
  burst_mask_t err_r;
  burst_mask_t answering_r;
  burst_mask_t issue_ok_r;
  burst_mask_t older_r[BURSTS];
  burst_mask_t older_nxt[BURSTS];
  logic [IO_OPS_WIDTH-1:0] ops_r[BURSTS];
  logic [IO_OPS_WIDTH-1:0] ops_nxt[BURSTS];
  burst_mask_t complete;
  burst_mask_t freed;
  burst_mask_t same_id;
  logic aw_accept;
  logic awready_r;
  burst_idx_t aw_pick;

  // Data order of the accepted bursts
  burst_idx_t order_head;
  logic order_empty;
  logic next_load;
  logic next_take;
  logic next_valid_r;
  burst_idx_t next_idx_r;
  io_burst_t next_burst_r;
  logic w_pop;
  logic order_full;
  logic [IO_BURST_WIDTH:0] unused_order_count;
  io_burst_t w_burst;
  burst_idx_t w_head;
  logic w_valid;
  logic w_active_r;
  io_burst_t w_burst_r;
  stash_req_t w_user;
  logic [NUM_CORES-1:0] stash_ctrl_r;
  logic w_stash;
  burst_idx_t w_head_r;
  pa_t w_addr_r;
  logic [7:0] w_left_r;
  pa_t w_addr;
  logic [7:0] w_left;
  pa_t w_addr_next;
  logic w_fixed;
  logic w_last_beat;
  logic w_line_last;
  bank_t w_bank;
  logic w_accept;
  logic w_flush;
  logic [IO_STRB_WIDTH-1:0] w_lanes;
  logic [CHUNK_BITS-1:0] w_chunk;

  // Line being assembled
  line_data_t line_data_r;
  line_strb_t line_strb_r;
  line_data_t line_data;
  line_strb_t line_strb;

  // Line slots, queues and entries of each bank
  logic [NUM_BANKS-1:0][SLOTS-1:0] slot_busy_r;
  logic [NUM_BANKS-1:0] slot_free_any;
  slot_t [NUM_BANKS-1:0] slot_free_pick;
  logic [NUM_BANKS-1:0] queue_push;
  logic [NUM_BANKS-1:0] queue_empty;
  logic [NUM_BANKS-1:0] queue_full;
  logic [NUM_BANKS-1:0][$clog2(SLOTS+1)-1:0] unused_queue_count;
  queue_entry_t [NUM_BANKS-1:0] queue_in;
  queue_entry_t [NUM_BANKS-1:0] queue_head;
  logic [NUM_BANKS-1:0][TRK_ENTRIES-1:0] entry_valid_r;
  slot_t entry_slot_r[NUM_BANKS][TRK_ENTRIES];
  burst_idx_t entry_burst_r[NUM_BANKS][TRK_ENTRIES];
  logic [NUM_BANKS-1:0] done_write;
  slot_t [NUM_BANKS-1:0] done_slot;
  burst_idx_t [NUM_BANKS-1:0] done_burst;
  logic [NUM_BANKS-1:0] done_count_r;
  logic [NUM_BANKS-1:0] done_err_r;
  burst_idx_t [NUM_BANKS-1:0] done_burst_r;

  // Stash request and line of each buffer line, and the hints
  logic [NUM_BANKS-1:0][SLOTS-1:0] slot_stash_r;
  logic [CORE_ID_WIDTH-1:0] slot_core_r[NUM_BANKS][SLOTS];
  line_tag_t slot_line_r[NUM_BANKS][SLOTS];
  logic [NUM_BANKS-1:0] hint_valid_r;
  logic [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] hint_core_r;
  line_tag_t [NUM_BANKS-1:0] hint_line_r;

  // Bank data fetch pipeline
  logic [NUM_BANKS-1:0] fetch_valid_r;
  trk_id_t [NUM_BANKS-1:0] fetch_entry_r;
  logic [NUM_BANKS-1:0] fetch_beat_r;
  logic [NUM_BANKS-1:0] fetch_beat_out_r;
  logic [NUM_BANKS-1:0][ROW_WIDTH-1:0] buffer_low;
  logic [NUM_BANKS-1:0][ROW_WIDTH-1:0] buffer_high;

  // Response
  burst_mask_t b_eligible;
  burst_mask_t b_grant;
  logic b_load;
  logic b_handshake;
  logic bvalid_r;
  burst_idx_t b_burst_r;
  logic [IO_ID_WIDTH-1:0] bid_r;
  logic berr_r;
  burst_idx_t b_pick;

  // Accept write bursts into the lowest free row
  assign o_io_awready = awready_r;
  assign aw_accept = i_io_awvalid && awready_r;

  always_comb begin
    aw_pick = '0;
    for (int burst = BURSTS - 1; burst >= 0; burst--) begin
      if (!valid_r[burst]) begin
        aw_pick = burst_idx_t'(burst);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_accept) begin
      burst_r[aw_pick] <=
          io_burst_decode(i_io_awid, i_io_awaddr, i_io_awlen, i_io_awsize, i_io_awburst);
      user_r[aw_pick] <= i_io_awuser;
    end
  end

  // Find the open bursts of the same id
  always_comb begin
    for (int burst = 0; burst < BURSTS; burst++) begin
      same_id[burst] = valid_r[burst] && !freed[burst] && burst_r[burst].id == i_io_awid;
    end
  end

  // Remember the data order
  gw_fifo #(
      .WIDTH(IO_BURST_WIDTH),
      .DEPTH(BURSTS)
  ) u_data_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (aw_accept),
      .i_data (aw_pick),
      .o_full (order_full),
      .i_pop  (next_load),
      .o_data (order_head),
      .o_empty(order_empty),
      .o_count(unused_order_count)
  );

  // Stage the record of the next burst, so the beat walk starts from flops
  assign next_take = w_accept && !w_active_r;
  assign next_load = !order_empty && (!next_valid_r || next_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_valid_r <= 1'b0;
    end else if (next_load) begin
      next_valid_r <= 1'b1;
    end else if (next_take) begin
      next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_load) begin
      next_idx_r   <= order_head;
      next_burst_r <= burst_r[order_head];
    end
  end

  // Pick a free line slot in every bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      slot_free_any[bank]  = 1'b0;
      slot_free_pick[bank] = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (!slot_busy_r[bank][slot]) begin
          slot_free_any[bank]  = 1'b1;
          slot_free_pick[bank] = slot_t'(slot);
        end
      end
    end
  end

  // Walk the beats of the burst whose data is due
  assign w_valid = w_active_r || next_valid_r;
  assign w_burst = w_active_r ? w_burst_r : next_burst_r;
  assign w_head = w_active_r ? w_head_r : next_idx_r;
  assign w_addr = w_active_r ? w_addr_r : w_burst.addr;
  assign w_left = w_active_r ? w_left_r : w_burst.len;
  assign w_fixed = w_burst.burst == AXI_BURST_FIXED;
  assign w_addr_next = io_next_addr(w_burst, w_addr);
  assign w_last_beat = w_left == '0;
  assign w_line_last = w_last_beat || io_line_end(w_burst, w_addr);
  assign w_bank = w_addr[LINE_OFFSET_BITS+:BANK_BITS];
  assign w_chunk = w_addr[LINE_OFFSET_BITS-1-:CHUNK_BITS];
  assign w_lanes = io_lane_mask(w_burst, w_addr) & i_io_wstrb;

  // Hold the beat that closes a line until its bank has a free slot
  assign o_io_wready = i_accept_en && w_valid && (w_fixed || !w_line_last || slot_free_any[w_bank]);
  assign w_accept = i_io_wvalid && o_io_wready;
  assign w_flush = w_accept && !w_fixed && w_line_last;
  assign w_pop = w_accept && w_last_beat;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_active_r <= 1'b0;
      w_addr_r   <= '0;
      w_left_r   <= '0;
    end else if (w_pop) begin
      w_active_r <= 1'b0;
    end else if (w_accept) begin
      w_active_r <= 1'b1;
      w_addr_r   <= w_addr_next;
      w_left_r   <= w_left - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (next_take) begin
      w_burst_r <= next_burst_r;
      w_head_r  <= next_idx_r;
    end
  end

  // Decide the stash of the line being closed
  // The enables are registered where they enter, so the control block's output
  // delay ends here. A line takes the enables of the cycle before its last beat.
  // The request is read from the table row, because staging it with the burst
  // record would load the enable of that record, which is a critical path.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_ctrl_r <= '0;
    end else begin
      stash_ctrl_r <= i_stash_ctrl;
    end
  end

  assign w_user  = user_r[w_head];
  assign w_stash = w_user.stash && stash_ctrl_r[w_user.core];

  // Merge the beat into the line
  always_comb begin
    line_data = line_data_r;
    line_strb = line_strb_r;
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      for (int lane = 0; lane < IO_STRB_WIDTH; lane++) begin
        if (w_chunk == CHUNK_BITS'(chunk) && w_lanes[lane]) begin
          line_strb[chunk*IO_STRB_WIDTH+lane] = 1'b1;
          line_data[(chunk*IO_STRB_WIDTH+lane)*8+:8] = i_io_wdata[lane*8+:8];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_strb_r <= '0;
    end else if (w_flush) begin
      line_strb_r <= '0;
    end else if (w_accept && !w_fixed) begin
      line_strb_r <= line_strb;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_accept && !w_fixed) begin
      line_data_r <= line_data;
    end
  end

  // Count line operations, answered bursts and dependencies
  // A burst may issue once every older burst of its id has all its line
  // operations done. It may be answered once those bursts are answered.
  always_comb begin
    for (int burst = 0; burst < BURSTS; burst++) begin
      complete[burst] = valid_r[burst] && data_done_r[burst] && ops_r[burst] == '0;
      freed[burst] = b_handshake && b_burst_r == burst_idx_t'(burst);
    end
  end

  always_comb begin
    valid_nxt = valid_r & ~freed;
    if (aw_accept) begin
      valid_nxt[aw_pick] = 1'b1;
    end

    for (int burst = 0; burst < BURSTS; burst++) begin
      ops_nxt[burst] = ops_r[burst];
      if (w_flush && w_head == burst_idx_t'(burst)) begin
        ops_nxt[burst] = ops_nxt[burst] + 1'b1;
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (done_count_r[bank] && done_burst_r[bank] == burst_idx_t'(burst)) begin
          ops_nxt[burst] = ops_nxt[burst] - 1'b1;
        end
      end

      older_nxt[burst] = older_r[burst] & ~freed;
      if (aw_accept && aw_pick == burst_idx_t'(burst)) begin
        older_nxt[burst] = same_id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r     <= '0;
      data_done_r <= '0;
      err_r       <= '0;
      answering_r <= '0;
      issue_ok_r  <= '0;
      awready_r   <= 1'b0;
      for (int burst = 0; burst < BURSTS; burst++) begin
        older_r[burst] <= '0;
        ops_r[burst]   <= '0;
      end
    end else begin
      valid_r   <= valid_nxt;
      awready_r <= i_accept_en && valid_nxt != '1;
      for (int burst = 0; burst < BURSTS; burst++) begin
        ops_r[burst] <= ops_nxt[burst];
        older_r[burst] <= older_nxt[burst];
        issue_ok_r[burst] <= (older_nxt[burst] & ~complete) == '0;

        for (int bank = 0; bank < NUM_BANKS; bank++) begin
          if (done_count_r[bank] && done_burst_r[bank] == burst_idx_t'(burst) &&
              done_err_r[bank]) begin
            err_r[burst] <= 1'b1;
          end
        end

        if (aw_accept && aw_pick == burst_idx_t'(burst)) begin
          data_done_r[burst] <= 1'b0;
          err_r[burst] <= i_io_awburst == AXI_BURST_FIXED;
        end
        if (w_pop && w_head == burst_idx_t'(burst)) begin
          data_done_r[burst] <= 1'b1;
        end

        if (b_load && b_pick == burst_idx_t'(burst)) begin
          answering_r[burst] <= 1'b1;
        end else if (freed[burst]) begin
          answering_r[burst] <= 1'b0;
        end
      end
    end
  end

  // Queue line operations and serve the bank's fetches
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank

    assign queue_push[bank] = w_flush && w_bank == bank_t'(bank);
    assign queue_in[bank] = {
      w_head, slot_free_pick[bank], &line_strb, w_stash, w_addr[PA_WIDTH-1:LINE_OFFSET_BITS]
    };

    gw_fifo #(
        .WIDTH($bits(queue_entry_t)),
        .DEPTH(SLOTS)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (queue_push[bank]),
        .i_data (queue_in[bank]),
        .o_full (queue_full[bank]),
        .i_pop  (i_offer_grant[bank]),
        .o_data (queue_head[bank]),
        .o_empty(queue_empty[bank]),
        .o_count(unused_queue_count[bank])
    );

    assign o_offer_valid[bank] = !queue_empty[bank] && issue_ok_r[queue_head[bank].burst];
    assign o_offer_addr[bank] = queue_head[bank].addr;
    assign o_offer_full[bank] = queue_head[bank].full;
    assign o_offer_stash[bank] = queue_head[bank].stash;

    assign done_write[bank] = i_io_done_valid[bank] && entry_valid_r[bank][i_io_done_entry[bank]];
    assign done_slot[bank] = entry_slot_r[bank][i_io_done_entry[bank]];
    assign done_burst[bank] = entry_burst_r[bank][i_io_done_entry[bank]];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_valid_r[bank] <= '0;
        slot_busy_r[bank]   <= '0;
      end else begin
        if (done_write[bank]) begin
          entry_valid_r[bank][i_io_done_entry[bank]] <= 1'b0;
          slot_busy_r[bank][done_slot[bank]] <= 1'b0;
        end
        if (i_offer_grant[bank]) begin
          entry_valid_r[bank][i_grant_entry[bank]] <= 1'b1;
        end
        if (queue_push[bank]) begin
          slot_busy_r[bank][slot_free_pick[bank]] <= 1'b1;
        end
      end
    end

    // Count the done report against its burst a cycle later, off the input path
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_count_r[bank] <= 1'b0;
      end else begin
        done_count_r[bank] <= done_write[bank];
      end
    end

    always_ff @(posedge i_clk) begin
      done_burst_r[bank] <= done_burst[bank];
      done_err_r[bank]   <= i_io_done_err[bank];
    end

    always_ff @(posedge i_clk) begin
      if (i_offer_grant[bank]) begin
        entry_slot_r[bank][i_grant_entry[bank]]  <= queue_head[bank].slot;
        entry_burst_r[bank][i_grant_entry[bank]] <= queue_head[bank].burst;
      end
    end

    // Keep the stash request and line with the buffer line
    always_ff @(posedge i_clk) begin
      if (queue_push[bank]) begin
        slot_stash_r[bank][slot_free_pick[bank]] <= w_stash;
        slot_core_r[bank][slot_free_pick[bank]]  <= w_user.core;
        slot_line_r[bank][slot_free_pick[bank]]  <= w_addr[PA_WIDTH-1:LINE_OFFSET_BITS+BANK_BITS];
      end
    end

    // Hint the target core once a stash line operation is done without error
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        hint_valid_r[bank] <= 1'b0;
      end else begin
        hint_valid_r[bank] <= done_write[bank] && !i_io_done_err[bank] &&
            slot_stash_r[bank][done_slot[bank]];
      end
    end

    always_ff @(posedge i_clk) begin
      if (done_write[bank]) begin
        hint_core_r[bank] <= slot_core_r[bank][done_slot[bank]];
        hint_line_r[bank] <= slot_line_r[bank][done_slot[bank]];
      end
    end

    assign o_hint_valid[bank] = hint_valid_r[bank];
    assign o_hint_core[bank]  = hint_core_r[bank];
    assign o_hint_addr[bank]  = {hint_line_r[bank], bank_t'(bank)};

    // Register the fetch, read the slot, then drive the beat
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        fetch_valid_r[bank] <= 1'b0;
      end else begin
        fetch_valid_r[bank] <= i_io_wd_req_valid[bank];
      end
    end

    always_ff @(posedge i_clk) begin
      fetch_entry_r[bank]    <= i_io_wd_req_entry[bank];
      fetch_beat_r[bank]     <= i_io_wd_req_beat[bank];
      fetch_beat_out_r[bank] <= fetch_beat_r[bank];
    end

    gw_ram_2p #(
        .DEPTH(SLOTS),
        .WIDTH(ROW_WIDTH)
    ) u_buffer_low (
        .i_clk    (i_clk),
        .i_rd_en  (fetch_valid_r[bank] && !fetch_beat_r[bank]),
        .i_rd_addr(entry_slot_r[bank][fetch_entry_r[bank]]),
        .o_rd_data(buffer_low[bank]),
        .i_wr_en  (queue_push[bank]),
        .i_wr_addr(slot_free_pick[bank]),
        .i_wr_data({line_strb[BEAT_STRB_WIDTH-1:0], line_data[BEAT_WIDTH-1:0]})
    );

    gw_ram_2p #(
        .DEPTH(SLOTS),
        .WIDTH(ROW_WIDTH)
    ) u_buffer_high (
        .i_clk    (i_clk),
        .i_rd_en  (fetch_valid_r[bank] && fetch_beat_r[bank]),
        .i_rd_addr(entry_slot_r[bank][fetch_entry_r[bank]]),
        .o_rd_data(buffer_high[bank]),
        .i_wr_en  (queue_push[bank]),
        .i_wr_addr(slot_free_pick[bank]),
        .i_wr_data({line_strb[LINE_BYTES-1-:BEAT_STRB_WIDTH], line_data[LINE_WIDTH-1-:BEAT_WIDTH]})
    );

    assign {o_io_wd_strb[bank], o_io_wd_data[bank]} = fetch_beat_out_r[bank] ? buffer_high[bank] :
        buffer_low[bank];

`ifndef SYNTHESIS
    a_fetch_entry_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_io_wd_req_valid[bank] |-> entry_valid_r[bank][i_io_wd_req_entry[bank]])
    else $error("bank %0d fetched write data for an entry the port does not hold as a write", bank);

    a_grant_new_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_offer_grant[bank] |-> !entry_valid_r[bank][i_grant_entry[bank]] ||
                     (done_write[bank] && i_io_done_entry[bank] == i_grant_entry[bank]));

    a_slot_free_on_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_push[bank] |-> !slot_busy_r[bank][slot_free_pick[bank]]);

    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_push[bank] |-> !queue_full[bank]);

    a_offer_ordered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_offer_valid[bank] |-> (older_r[queue_head[bank].burst] & ~complete) == '0);
`endif
  end

  // Answer complete bursts, oldest first
  always_comb begin
    for (int burst = 0; burst < BURSTS; burst++) begin
      b_eligible[burst] = complete[burst] && !answering_r[burst] && older_r[burst] == '0;
    end
  end

  gw_age_arbiter #(
      .N(BURSTS)
  ) u_b_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (b_eligible),
      .i_update(b_load),
      .o_grant (b_grant)
  );

  always_comb begin
    b_pick = '0;
    for (int burst = 0; burst < BURSTS; burst++) begin
      if (b_grant[burst]) begin
        b_pick = burst_idx_t'(burst);
      end
    end
  end

  assign b_handshake = bvalid_r && i_io_bready;
  assign b_load = (!bvalid_r || i_io_bready) && b_eligible != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
    end else if (b_load) begin
      bvalid_r <= 1'b1;
    end else if (b_handshake) begin
      bvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (b_load) begin
      b_burst_r <= b_pick;
      bid_r     <= burst_r[b_pick].id;
      berr_r    <= err_r[b_pick];
    end
  end

  assign o_io_bvalid = bvalid_r;
  assign o_io_bid = bid_r;
  assign o_io_bresp = berr_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

`ifndef SYNTHESIS
  a_wlast_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_accept |-> i_io_wlast == w_last_beat)
  else $error("WLAST does not match the burst length");

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_accept |-> !order_full);

  a_ops_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_flush |-> ops_r[w_head] != '1);

  a_one_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(answering_r));

  a_b_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   bvalid_r |-> complete[b_burst_r] && answering_r[b_burst_r]);
`endif

  // Keep the fetch pipeline at the agreed latency and the beat at two bus beats
  if (IO_WD_LATENCY != 2 || BEAT_WIDTH != 2 * IO_DATA_WIDTH) begin : g_shape_check
    $error("gw_io_wr is built for a two-cycle fetch and two bus beats per bank beat");
  end

  // Take AWUSER as the stash bit over the target core
  if (IO_USER_WIDTH != $bits(stash_req_t)) begin : g_user_check
    $error("gw_io_wr takes AWUSER as one stash bit and a core id");
  end

endmodule
