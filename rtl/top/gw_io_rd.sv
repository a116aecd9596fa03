// I/O port read side

module gw_io_rd
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_accept_en,

    // AXI read address
    input  logic                   i_io_arvalid,
    output logic                   o_io_arready,
    input  logic [IO_ID_WIDTH-1:0] i_io_arid,
    input  pa_t                    i_io_araddr,
    input  logic [            7:0] i_io_arlen,
    input  logic [            2:0] i_io_arsize,
    input  logic [            1:0] i_io_arburst,

    // AXI read data
    output logic                     o_io_rvalid,
    input  logic                     i_io_rready,
    output logic [  IO_ID_WIDTH-1:0] o_io_rid,
    output logic [IO_DATA_WIDTH-1:0] o_io_rdata,
    output logic [              1:0] o_io_rresp,
    output logic                     o_io_rlast,

    // Admission offers
    output logic       [NUM_BANKS-1:0] o_offer_valid,
    output line_addr_t [NUM_BANKS-1:0] o_offer_addr,
    input  logic       [NUM_BANKS-1:0] i_offer_grant,
    input  trk_id_t    [NUM_BANKS-1:0] i_grant_entry,

    // Bank read data and completions
    input logic    [NUM_BANKS-1:0] i_io_rd_valid,
    input trk_id_t [NUM_BANKS-1:0] i_io_rd_entry,
    input logic    [NUM_BANKS-1:0] i_io_rd_beat,
    input beat_t   [NUM_BANKS-1:0] i_io_rd_data,
    input logic    [NUM_BANKS-1:0] i_io_rd_err,
    input logic    [NUM_BANKS-1:0] i_io_done_valid,
    input trk_id_t [NUM_BANKS-1:0] i_io_done_entry,
    input logic    [NUM_BANKS-1:0] i_io_done_err
);

  localparam int BURSTS = IO_MAX_READS;
  localparam int BANK_BITS = BANK_ID_WIDTH;
  localparam int SLOTS = IO_RD_LINES;
  localparam int SLOT_BITS = IO_RD_SLOT_WIDTH;
  localparam int LINES = NUM_BANKS * SLOTS;
  localparam int ROWS = SLOTS * BEATS_PER_LINE;
  localparam int ROW_BITS = $clog2(ROWS);
  localparam int R_FIFO_DEPTH = 3;
  localparam int R_WIDTH = IO_ID_WIDTH + IO_DATA_WIDTH + 2 + 1;

  typedef logic [IO_BURST_WIDTH-1:0] burst_idx_t;
  typedef logic [BURSTS-1:0] burst_mask_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [IO_OPS_WIDTH-1:0] seq_t;

  typedef struct packed {
    slot_t      slot;
    line_addr_t addr;
  } queue_entry_t;

  // Burst table, one row per burst until its last beat leaves
  io_burst_t burst_r[BURSTS];
  burst_mask_t valid_r;
  burst_mask_t split_done_r;
  burst_mask_t older_r[BURSTS];
  burst_mask_t older_same_r[BURSTS];
  burst_mask_t freed;
  burst_mask_t open_before;
  burst_mask_t same_id;
  burst_idx_t ar_pick;
  logic [IO_BURST_WIDTH:0] open_count_r;
  logic [IO_BURST_WIDTH:0] open_count_nxt;
  logic ar_accept;
  logic arready_r;

  // Splitter, in acceptance order
  burst_idx_t order_head;
  logic order_empty;
  logic next_load;
  logic next_take;
  logic next_valid_r;
  burst_idx_t next_idx_r;
  line_addr_t next_line_r;
  seq_t next_ops_r;
  logic [1:0] next_wrap_r;
  burst_idx_t split_head;
  logic split_valid;
  burst_idx_t split_idx_r;
  logic [1:0] split_wrap_r;
  logic [1:0] split_wrap;
  logic split_full;
  logic [IO_BURST_WIDTH:0] unused_split_count;
  logic split_active_r;
  line_addr_t split_line_r;
  seq_t split_left_r;
  seq_t split_seq_r;
  line_addr_t split_line;
  seq_t split_left;
  seq_t split_seq;
  bank_t split_bank;
  logic split_skip;
  logic split_issue;
  logic split_end;
  slot_t split_slot;

  // Buffer lines, bank-major
  logic [LINES-1:0] line_busy_r;
  logic [LINES-1:0] line_done_r;
  logic [LINES-1:0] line_err_r;
  logic [LINES-1:0] line_beat0_r;
  logic [LINES-1:0] line_beat1_r;
  burst_idx_t line_burst_r[LINES];
  seq_t line_seq_r[LINES];
  logic [NUM_BANKS-1:0] slot_free_any;
  slot_t [NUM_BANKS-1:0] slot_free_pick;

  // Tracker entries held by reads
  logic [NUM_BANKS-1:0][TRK_ENTRIES-1:0] entry_valid_r;
  slot_t entry_slot_r[NUM_BANKS][TRK_ENTRIES];
  slot_t [NUM_BANKS-1:0] rd_slot;
  slot_t [NUM_BANKS-1:0] done_slot;
  logic [NUM_BANKS-1:0] done_read;

  // Per-bank queues and read buffers
  queue_entry_t [NUM_BANKS-1:0] queue_head;
  logic [NUM_BANKS-1:0] queue_empty;
  logic [NUM_BANKS-1:0] queue_push;
  logic [NUM_BANKS-1:0] queue_full;
  logic [NUM_BANKS-1:0][$clog2(SLOTS+1)-1:0] unused_queue_count;
  beat_t [NUM_BANKS-1:0] buffer_data;
  logic [NUM_BANKS-1:0] buffer_rd_en;

  // Read data generator
  burst_mask_t first_done;
  burst_mask_t r_eligible;
  burst_mask_t r_grant;
  logic r_select;
  logic r_start;
  burst_idx_t r_pick;
  logic r_next_valid_r;
  burst_idx_t r_next_r;
  io_burst_t r_next_burst_r;
  logic r_busy_r;
  burst_idx_t r_burst_r;
  io_burst_t r_info_r;
  pa_t r_addr_r;
  logic [7:0] r_left_r;
  seq_t r_seq_r;
  logic r_fixed;
  logic [LINES-1:0] r_match;
  logic r_line_ready;
  bank_t r_line_bank;
  slot_t r_line_slot;
  logic r_room;
  logic r_issue;
  logic r_last_beat;
  logic r_line_last;
  logic r_err;
  logic r_inflight_r;
  bank_t r_bank_r;
  logic r_half_r;
  logic r_fixed_r;
  logic [IO_ID_WIDTH-1:0] r_id_r;
  logic r_err_r;
  logic r_last_r;
  logic [IO_DATA_WIDTH-1:0] r_data;
  logic [R_WIDTH-1:0] r_fifo_in;
  logic [R_WIDTH-1:0] r_fifo_out;
  logic r_fifo_empty;
  logic r_fifo_full;
  logic [$clog2(R_FIFO_DEPTH+1)-1:0] r_fifo_count;
  logic r_handshake;

  // Accept read bursts into the lowest free row
  assign o_io_arready = arready_r;
  assign ar_accept = i_io_arvalid && arready_r;
  assign r_handshake = o_io_rvalid && i_io_rready;

  always_comb begin
    ar_pick = '0;
    for (int burst = BURSTS - 1; burst >= 0; burst--) begin
      if (!valid_r[burst]) begin
        ar_pick = burst_idx_t'(burst);
      end
    end
  end

  always_comb begin
    open_count_nxt = open_count_r;
    if (ar_accept && !(r_handshake && o_io_rlast)) begin
      open_count_nxt = open_count_r + 1'b1;
    end else if (!ar_accept && r_handshake && o_io_rlast) begin
      open_count_nxt = open_count_r - 1'b1;
    end
  end

  // Record the open bursts accepted earlier, of any id and of the same id
  always_comb begin
    for (int burst = 0; burst < BURSTS; burst++) begin
      open_before[burst] = valid_r[burst] && !freed[burst];
      same_id[burst] = open_before[burst] && burst_r[burst].id == i_io_arid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_count_r <= '0;
      arready_r    <= 1'b0;
      valid_r      <= '0;
      split_done_r <= '0;
      for (int burst = 0; burst < BURSTS; burst++) begin
        older_r[burst]      <= '0;
        older_same_r[burst] <= '0;
      end
    end else begin
      open_count_r <= open_count_nxt;
      arready_r    <= i_accept_en && open_count_nxt < (IO_BURST_WIDTH + 1)'(BURSTS);
      for (int burst = 0; burst < BURSTS; burst++) begin
        older_r[burst]      <= older_r[burst] & ~freed;
        older_same_r[burst] <= older_same_r[burst] & ~freed;
        if (freed[burst]) begin
          valid_r[burst] <= 1'b0;
        end
        if (split_end && split_head == burst_idx_t'(burst)) begin
          split_done_r[burst] <= 1'b1;
        end
        if (ar_accept && ar_pick == burst_idx_t'(burst)) begin
          valid_r[burst]      <= 1'b1;
          split_done_r[burst] <= 1'b0;
          older_r[burst]      <= open_before;
          older_same_r[burst] <= same_id;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_accept) begin
      burst_r[ar_pick] <=
          io_burst_decode(i_io_arid, i_io_araddr, i_io_arlen, i_io_arsize, i_io_arburst);
    end
  end

  // Remember the acceptance order for the splitter
  gw_fifo #(
      .WIDTH(IO_BURST_WIDTH),
      .DEPTH(BURSTS)
  ) u_split_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ar_accept),
      .i_data (ar_pick),
      .o_full (split_full),
      .i_pop  (next_load),
      .o_data (order_head),
      .o_empty(order_empty),
      .o_count(unused_split_count)
  );

  // Pick a free line slot in every bank
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      slot_free_any[bank]  = 1'b0;
      slot_free_pick[bank] = '0;
      for (int slot = SLOTS - 1; slot >= 0; slot--) begin
        if (!line_busy_r[bank*SLOTS+slot]) begin
          slot_free_any[bank]  = 1'b1;
          slot_free_pick[bank] = slot_t'(slot);
        end
      end
    end
  end

  // Stage the record of the next burst to split, so the split starts from flops
  assign next_take = !split_active_r && (split_issue || split_skip);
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
      next_idx_r  <= order_head;
      next_line_r <= burst_r[order_head].addr[PA_WIDTH-1:LINE_OFFSET_BITS];
      next_ops_r  <= burst_r[order_head].ops;
      next_wrap_r <= burst_r[order_head].wrap_lines;
    end
  end

  // Split the oldest unsplit burst, one line operation per cycle
  // Buffer lines are reserved in acceptance order, so the oldest open burst
  // never waits for a line held by a younger one.
  assign split_valid = split_active_r || next_valid_r;
  assign split_head  = split_active_r ? split_idx_r : next_idx_r;
  assign split_line  = split_active_r ? split_line_r : next_line_r;
  assign split_left  = split_active_r ? split_left_r : next_ops_r;
  assign split_wrap  = split_active_r ? split_wrap_r : next_wrap_r;
  assign split_seq   = split_active_r ? split_seq_r : '0;
  assign split_bank  = split_line[BANK_BITS-1:0];
  assign split_skip  = split_valid && split_left == '0;
  assign split_issue = split_valid && split_left != '0 && slot_free_any[split_bank];
  assign split_slot  = slot_free_pick[split_bank];
  assign split_end   = split_skip || (split_issue && split_left == IO_OPS_WIDTH'(1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      split_active_r <= 1'b0;
    end else if (split_end) begin
      split_active_r <= 1'b0;
    end else if (split_issue) begin
      split_active_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (split_issue) begin
      split_idx_r  <= split_head;
      split_wrap_r <= split_wrap;
      split_line_r <= io_next_line(split_wrap, split_line);
      split_left_r <= split_left - 1'b1;
      split_seq_r  <= split_seq + 1'b1;
    end
  end

  // Queue, track and buffer the line operations of each bank
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank

    assign queue_push[bank] = split_issue && split_bank == bank_t'(bank);

    gw_fifo #(
        .WIDTH($bits(queue_entry_t)),
        .DEPTH(SLOTS)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (queue_push[bank]),
        .i_data ({split_slot, split_line}),
        .o_full (queue_full[bank]),
        .i_pop  (i_offer_grant[bank]),
        .o_data (queue_head[bank]),
        .o_empty(queue_empty[bank]),
        .o_count(unused_queue_count[bank])
    );

    assign o_offer_valid[bank] = !queue_empty[bank];
    assign o_offer_addr[bank] = queue_head[bank].addr;

    assign rd_slot[bank] = entry_slot_r[bank][i_io_rd_entry[bank]];
    assign done_slot[bank] = entry_slot_r[bank][i_io_done_entry[bank]];
    assign done_read[bank] = i_io_done_valid[bank] && entry_valid_r[bank][i_io_done_entry[bank]];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        entry_valid_r[bank] <= '0;
      end else begin
        if (done_read[bank]) begin
          entry_valid_r[bank][i_io_done_entry[bank]] <= 1'b0;
        end
        if (i_offer_grant[bank]) begin
          entry_valid_r[bank][i_grant_entry[bank]] <= 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_offer_grant[bank]) begin
        entry_slot_r[bank][i_grant_entry[bank]] <= queue_head[bank].slot;
      end
    end

    // Store read data, one row per beat
    assign buffer_rd_en[bank] = r_issue && !r_fixed && r_line_bank == bank_t'(bank);

    gw_ram_2p #(
        .DEPTH(ROWS),
        .WIDTH(BEAT_WIDTH)
    ) u_buffer (
        .i_clk    (i_clk),
        .i_rd_en  (buffer_rd_en[bank]),
        .i_rd_addr(ROW_BITS'({r_line_slot, r_addr_r[LINE_OFFSET_BITS-1]})),
        .o_rd_data(buffer_data[bank]),
        .i_wr_en  (i_io_rd_valid[bank]),
        .i_wr_addr(ROW_BITS'({rd_slot[bank], i_io_rd_beat[bank]})),
        .i_wr_data(i_io_rd_data[bank])
    );

`ifndef SYNTHESIS
    a_rd_entry_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_io_rd_valid[bank] |-> entry_valid_r[bank][i_io_rd_entry[bank]])
    else $error("read data of bank %0d for an entry the port does not hold as a read", bank);

    a_done_after_data :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     done_read[bank] |->
                     (line_beat0_r[bank*SLOTS+32'(done_slot[bank])] ||
                      (i_io_rd_valid[bank] && i_io_rd_entry[bank] == i_io_done_entry[bank] &&
                       !i_io_rd_beat[bank])) &&
                     (line_beat1_r[bank*SLOTS+32'(done_slot[bank])] ||
                      (i_io_rd_valid[bank] && i_io_rd_entry[bank] == i_io_done_entry[bank] &&
                       i_io_rd_beat[bank])))
    else $error("bank %0d reported a read done before both of its beats", bank);

    a_grant_new_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_offer_grant[bank] |-> !entry_valid_r[bank][i_grant_entry[bank]] ||
                     (done_read[bank] && i_io_done_entry[bank] == i_grant_entry[bank]));

    a_slot_free_on_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_push[bank] |-> !line_busy_r[bank*SLOTS+32'(split_slot)]);

    a_queue_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     queue_push[bank] |-> !queue_full[bank]);
`endif
  end

  // Mark line progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_busy_r  <= '0;
      line_done_r  <= '0;
      line_err_r   <= '0;
      line_beat0_r <= '0;
      line_beat1_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int slot = 0; slot < SLOTS; slot++) begin
          if (r_issue && !r_fixed && r_line_last && r_match[bank*SLOTS+slot]) begin
            line_busy_r[bank*SLOTS+slot] <= 1'b0;
          end
          if (queue_push[bank] && split_slot == slot_t'(slot)) begin
            line_busy_r[bank*SLOTS+slot]  <= 1'b1;
            line_done_r[bank*SLOTS+slot]  <= 1'b0;
            line_err_r[bank*SLOTS+slot]   <= 1'b0;
            line_beat0_r[bank*SLOTS+slot] <= 1'b0;
            line_beat1_r[bank*SLOTS+slot] <= 1'b0;
          end
          if (i_io_rd_valid[bank] && rd_slot[bank] == slot_t'(slot)) begin
            if (i_io_rd_beat[bank]) begin
              line_beat1_r[bank*SLOTS+slot] <= 1'b1;
            end else begin
              line_beat0_r[bank*SLOTS+slot] <= 1'b1;
            end
            if (i_io_rd_err[bank]) begin
              line_err_r[bank*SLOTS+slot] <= 1'b1;
            end
          end
          if (done_read[bank] && done_slot[bank] == slot_t'(slot)) begin
            line_done_r[bank*SLOTS+slot] <= 1'b1;
            if (i_io_done_err[bank]) begin
              line_err_r[bank*SLOTS+slot] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (queue_push[bank]) begin
        line_burst_r[bank*SLOTS+32'(split_slot)] <= split_head;
        line_seq_r[bank*SLOTS+32'(split_slot)]   <= split_seq;
      end
    end
  end

  // Choose the next burst to answer
  // The oldest open burst may start at once. A younger one starts only once
  // all its lines hold buffer lines, so it cannot block the oldest.
  always_comb begin
    first_done = '0;
    for (int line = 0; line < LINES; line++) begin
      if (line_busy_r[line] && line_done_r[line] && line_seq_r[line] == '0) begin
        first_done[line_burst_r[line]] = 1'b1;
      end
    end
    for (int burst = 0; burst < BURSTS; burst++) begin
      r_eligible[burst] = !r_next_valid_r && valid_r[burst] &&
          !(r_busy_r && r_burst_r == burst_idx_t'(burst)) && older_same_r[burst] == '0 &&
          (burst_r[burst].burst == AXI_BURST_FIXED ? split_done_r[burst] :
           first_done[burst] && (split_done_r[burst] || older_r[burst] == '0));
    end
  end

  gw_age_arbiter #(
      .N(BURSTS)
  ) u_r_arb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (r_eligible),
      .i_update(r_select),
      .o_grant (r_grant)
  );

  always_comb begin
    r_pick = '0;
    for (int burst = 0; burst < BURSTS; burst++) begin
      if (r_grant[burst]) begin
        r_pick = burst_idx_t'(burst);
      end
    end
  end

  // Hold the chosen burst until the last beat of the current one goes
  assign r_select = r_eligible != '0;
  assign r_start  = r_next_valid_r && (!r_busy_r || (r_issue && r_last_beat));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_next_valid_r <= 1'b0;
    end else if (r_select) begin
      r_next_valid_r <= 1'b1;
    end else if (r_start) begin
      r_next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_select) begin
      r_next_r       <= r_pick;
      r_next_burst_r <= burst_r[r_pick];
    end
  end

  // Find the buffer line of the current beat
  always_comb begin
    r_line_bank = '0;
    r_line_slot = '0;
    for (int line = 0; line < LINES; line++) begin
      r_match[line] = line_busy_r[line] && line_burst_r[line] == r_burst_r &&
          line_seq_r[line] == r_seq_r;
      if (r_match[line]) begin
        r_line_bank = bank_t'(line / SLOTS);
        r_line_slot = slot_t'(line % SLOTS);
      end
    end
  end

  // Walk the beats of the chosen burst
  // A line is sent only after its done report, so every beat carries the
  // error of the whole line operation.
  assign r_fixed = r_info_r.burst == AXI_BURST_FIXED;
  assign r_last_beat = r_left_r == '0;
  assign r_line_last = r_last_beat || io_line_end(r_info_r, r_addr_r);
  assign r_line_ready = (r_match & line_done_r) != '0;
  assign r_room = 32'(r_fifo_count) + 32'(r_inflight_r) < R_FIFO_DEPTH;
  assign r_issue = r_busy_r && r_room && (r_fixed || r_line_ready);
  assign r_err = r_fixed || (r_match & line_err_r) != '0;

  always_comb begin
    freed = '0;
    if (r_issue && r_last_beat) begin
      freed[r_burst_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_busy_r     <= 1'b0;
      r_inflight_r <= 1'b0;
    end else begin
      r_inflight_r <= r_issue;
      if (r_start) begin
        r_busy_r <= 1'b1;
      end else if (r_issue && r_last_beat) begin
        r_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_start) begin
      r_burst_r <= r_next_r;
      r_info_r  <= r_next_burst_r;
      r_addr_r  <= r_next_burst_r.addr;
      r_left_r  <= r_next_burst_r.len;
      r_seq_r   <= '0;
    end else if (r_issue) begin
      r_addr_r <= io_next_addr(r_info_r, r_addr_r);
      r_left_r <= r_left_r - 1'b1;
      if (r_line_last) begin
        r_seq_r <= r_seq_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (r_issue) begin
      r_bank_r  <= r_line_bank;
      r_half_r  <= r_addr_r[LINE_OFFSET_BITS-2];
      r_fixed_r <= r_fixed;
      r_id_r    <= r_info_r.id;
      r_err_r   <= r_err;
      r_last_r  <= r_last_beat;
    end
  end

  // Select the addressed half of the beat read last cycle
  always_comb begin
    r_data = '0;
    if (!r_fixed_r) begin
      r_data = r_half_r ? buffer_data[r_bank_r][BEAT_WIDTH-1-:IO_DATA_WIDTH] :
          buffer_data[r_bank_r][IO_DATA_WIDTH-1:0];
    end
  end

  assign r_fifo_in = {r_id_r, r_data, r_err_r ? AXI_RESP_SLVERR : AXI_RESP_OKAY, r_last_r};

  gw_fifo #(
      .WIDTH(R_WIDTH),
      .DEPTH(R_FIFO_DEPTH)
  ) u_r_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (r_inflight_r),
      .i_data (r_fifo_in),
      .o_full (r_fifo_full),
      .i_pop  (r_handshake),
      .o_data (r_fifo_out),
      .o_empty(r_fifo_empty),
      .o_count(r_fifo_count)
  );

  assign o_io_rvalid = !r_fifo_empty;
  assign {o_io_rid, o_io_rdata, o_io_rresp, o_io_rlast} = r_fifo_out;

  // Keep the read data path at two bus beats per bank beat
  if (BEAT_WIDTH != 2 * IO_DATA_WIDTH) begin : g_shape_check
    $error("gw_io_rd is built for two bus beats per bank beat");
  end

`ifndef SYNTHESIS
  a_open_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   open_count_r <= (IO_BURST_WIDTH + 1)'(BURSTS));

  a_rows_cover_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      valid_r
  ) <= 32'(open_count_r));

  a_row_free_on_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_accept |-> !valid_r[ar_pick]);

  a_split_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ar_accept |-> !split_full);

  a_r_fifo_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) r_inflight_r |-> !r_fifo_full);

  a_one_line_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(r_match));

  a_next_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_next_valid_r |-> valid_r[r_next_r] && older_same_r[r_next_r] == '0);

  a_same_id_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   r_busy_r |-> older_same_r[r_burst_r] == '0);
`endif

endmodule
