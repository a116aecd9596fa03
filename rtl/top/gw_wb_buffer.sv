// Writeback buffer of one bank

module gw_wb_buffer
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot allocation
    output logic                     o_slot_avail,
    output logic [WB_SLOT_WIDTH-1:0] o_slot_id,
    input  logic                     i_slot_alloc,

    // Data beats into an allocated slot
    input logic                      i_wbd_valid,
    input logic  [WB_SLOT_WIDTH-1:0] i_wbd_slot,
    input logic                      i_wbd_beat,
    input beat_t                     i_wbd_data,

    // Slot complete: write it to memory or free it
    input logic                           i_commit_valid,
    input logic       [WB_SLOT_WIDTH-1:0] i_commit_slot,
    input logic                           i_commit_drop,
    input line_addr_t                     i_commit_addr,

    // Oldest committed write that may go to memory
    output logic                           o_issue_valid,
    output logic       [WB_SLOT_WIDTH-1:0] o_issue_slot,
    output line_addr_t                     o_issue_addr,
    input  logic                           i_issue_take,

    // Write data reads, data one cycle later
    input  logic                      i_rd_en,
    input  logic  [WB_SLOT_WIDTH-1:0] i_rd_slot,
    input  logic                      i_rd_beat,
    output beat_t                     o_rd_data,

    // Write responses
    input logic                     i_b_valid,
    input logic [WB_SLOT_WIDTH-1:0] i_b_slot,
    input logic                     i_b_err,

    // Refill address check against buffered writes
    input  line_addr_t i_hazard_addr,
    output logic       o_hazard,

    // Write error reports
    output logic       o_err_valid,
    output line_addr_t o_err_addr,
    input  logic       i_err_taken,

    // Any slot in use
    output logic o_busy
);

  localparam int SLOTS = WB_BUF_LINES;
  localparam int RAM_ROWS = SLOTS * BEATS_PER_LINE;
  localparam int RAM_ADDR_BITS = $clog2(RAM_ROWS);

  typedef logic [WB_SLOT_WIDTH-1:0] slot_t;
  typedef logic [SLOTS-1:0] slot_mask_t;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_FILLING,
    SLOT_QUEUED,
    SLOT_ISSUED,
    SLOT_FAILED
  } slot_state_e;

  slot_state_e                       state_r           [SLOTS];
  slot_state_e                       state_nxt         [SLOTS];
  line_addr_t                        addr_r            [SLOTS];
  logic        [          SLOTS-1:0] blocked_r;
  logic        [          SLOTS-1:0] blocked_nxt;
  logic        [          SLOTS-1:0] has_successor_r;
  logic        [          SLOTS-1:0] has_successor_nxt;
  slot_t                             successor_r       [SLOTS];
  slot_t                             successor_nxt     [SLOTS];

  slot_mask_t                        free_mask;
  slot_mask_t                        free_kept;
  slot_mask_t                        free_taken;
  slot_state_e                       state_kept        [SLOTS];
  slot_mask_t                        written_mask;
  slot_mask_t                        failed_mask;
  slot_mask_t                        tail_match;
  slot_mask_t                        hazard_match;
  logic                              commit_write;
  logic                              tail_found;
  slot_t                             tail_slot;
  logic                              avail_r;
  slot_t                             next_id_r;
  logic                              next_avail;
  slot_t                             next_id;
  slot_t                             next_id_kept;
  slot_t                             next_id_taken;
  logic                              err_found;
  slot_t                             err_slot;

  logic                              queue_empty;
  logic                              queue_full;
  logic        [$clog2(SLOTS+1)-1:0] queue_count;
  slot_t                             queue_head;
  logic                              queue_push;

  // Data storage
  gw_ram_2p #(
      .DEPTH(RAM_ROWS),
      .WIDTH(BEAT_WIDTH)
  ) u_data (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_en),
      .i_rd_addr(RAM_ADDR_BITS'({i_rd_slot, i_rd_beat})),
      .o_rd_data(o_rd_data),
      .i_wr_en  (i_wbd_valid),
      .i_wr_addr(RAM_ADDR_BITS'({i_wbd_slot, i_wbd_beat})),
      .i_wr_data(i_wbd_data)
  );

  // Classify slots
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_mask[slot] = state_r[slot] == SLOT_FREE;
      written_mask[slot] = state_r[slot] == SLOT_QUEUED || state_r[slot] == SLOT_ISSUED;
      failed_mask[slot] = state_r[slot] == SLOT_FAILED;
    end
  end

  // Find the youngest buffered write of the committed line
  // A write answered in this cycle is left out, because it cannot order anything.
  assign commit_write = i_commit_valid && !i_commit_drop;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      tail_match[slot] = written_mask[slot] && !has_successor_r[slot] &&
          addr_r[slot] == i_commit_addr && !(i_b_valid && i_b_slot == slot_t'(slot));
    end
  end

  always_comb begin
    tail_found = 1'b0;
    tail_slot  = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (tail_match[slot]) begin
        tail_found = 1'b1;
        tail_slot  = slot_t'(slot);
      end
    end
  end

  // Check a refill address against every buffered write
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      hazard_match[slot] = written_mask[slot] && addr_r[slot] == i_hazard_addr;
    end
  end

  assign o_hazard = (|hazard_match) || (commit_write && i_commit_addr == i_hazard_addr);

  // Advance slot states
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      state_kept[slot] = state_r[slot];
      blocked_nxt[slot] = blocked_r[slot];
      has_successor_nxt[slot] = has_successor_r[slot];
      successor_nxt[slot] = successor_r[slot];
    end

    if (i_commit_valid) begin
      state_kept[i_commit_slot] = i_commit_drop ? SLOT_FREE : SLOT_QUEUED;
      blocked_nxt[i_commit_slot] = commit_write && tail_found;
      has_successor_nxt[i_commit_slot] = 1'b0;
      if (commit_write && tail_found) begin
        has_successor_nxt[tail_slot] = 1'b1;
        successor_nxt[tail_slot] = i_commit_slot;
      end
    end

    if (i_issue_take) begin
      state_kept[o_issue_slot] = SLOT_ISSUED;
    end

    // Release the next write of the same line on a response
    if (i_b_valid) begin
      state_kept[i_b_slot] = i_b_err ? SLOT_FAILED : SLOT_FREE;
      if (has_successor_r[i_b_slot]) begin
        blocked_nxt[successor_r[i_b_slot]] = 1'b0;
      end
    end

    if (i_err_taken) begin
      state_kept[err_slot] = SLOT_FREE;
    end
  end

  // Take the offered slot, which no other event of this cycle touches
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      state_nxt[slot] = state_kept[slot];
    end
    if (i_slot_alloc) begin
      state_nxt[next_id_r] = SLOT_FILLING;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        state_r[slot] <= SLOT_FREE;
      end
      blocked_r <= '0;
      has_successor_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        state_r[slot] <= state_nxt[slot];
      end
      blocked_r <= blocked_nxt;
      has_successor_r <= has_successor_nxt;
    end
  end

  // Store line addresses and links
  always_ff @(posedge i_clk) begin
    if (i_commit_valid) begin
      addr_r[i_commit_slot] <= i_commit_addr;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      successor_r[slot] <= successor_nxt[slot];
    end
  end

  // Offer the lowest free slot
  // The offer is prepared both with and without an allocation now, because
  // the allocation comes late from the commit stage of the lookup pipeline.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_kept[slot] = state_kept[slot] == SLOT_FREE;
    end
    free_taken = free_kept;
    free_taken[next_id_r] = 1'b0;
    next_id_kept  = '0;
    next_id_taken = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (free_kept[slot]) begin
        next_id_kept = slot_t'(slot);
      end
      if (free_taken[slot]) begin
        next_id_taken = slot_t'(slot);
      end
    end
    next_avail = i_slot_alloc ? |free_taken : |free_kept;
    next_id = i_slot_alloc ? next_id_taken : next_id_kept;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      avail_r   <= 1'b0;
      next_id_r <= '0;
    end else begin
      avail_r   <= next_avail;
      next_id_r <= next_id;
    end
  end

  assign o_slot_avail = avail_r;
  assign o_slot_id = next_id_r;

  // Queue committed writes in order
  assign queue_push = commit_write;

  gw_fifo #(
      .WIDTH(WB_SLOT_WIDTH),
      .DEPTH(SLOTS)
  ) u_issue_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (i_commit_slot),
      .o_full (queue_full),
      .i_pop  (i_issue_take),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  assign o_issue_valid = !queue_empty && !blocked_r[queue_head];
  assign o_issue_slot  = queue_head;
  assign o_issue_addr  = addr_r[queue_head];

  // Report the lowest failed write
  always_comb begin
    err_found = 1'b0;
    err_slot  = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (failed_mask[slot]) begin
        err_found = 1'b1;
        err_slot  = slot_t'(slot);
      end
    end
  end

  assign o_err_valid = err_found;
  assign o_err_addr = addr_r[err_slot];

  assign o_busy = !(&free_mask);

`ifndef SYNTHESIS
  int queued_slots;

  always_comb begin
    queued_slots = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      queued_slots += int'(state_r[slot] == SLOT_QUEUED);
    end
  end

  a_alloc_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_alloc |-> o_slot_avail)
  else $error("writeback slot allocated while none is free");

  a_alloc_is_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_alloc |-> state_r[o_slot_id] == SLOT_FREE);

  a_alloc_untouched :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot_alloc |-> state_kept[next_id_r] == SLOT_FREE);

  a_data_into_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wbd_valid |-> state_r[i_wbd_slot] == SLOT_FILLING)
  else $error("writeback data for slot %0d that is not being filled", i_wbd_slot);

  a_commit_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_valid |-> state_r[i_commit_slot] == SLOT_FILLING)
  else $error("commit of writeback slot %0d that is not being filled", i_commit_slot);

  a_queue_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);

  a_queue_holds_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(queue_count) == queued_slots);

  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_take |-> o_issue_valid);

  a_queue_head_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !queue_empty |-> state_r[queue_head] == SLOT_QUEUED);

  a_b_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_b_valid |-> state_r[i_b_slot] == SLOT_ISSUED)
  else $error("write response for slot %0d with no write outstanding", i_b_slot);

  a_err_taken_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_err_taken |-> o_err_valid);

  a_read_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> state_r[i_rd_slot] == SLOT_ISSUED);

  // Two buffered writes of one line are always ordered by a link
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_order_check
    a_blocked_waits :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     blocked_r[slot] |-> state_r[slot] == SLOT_QUEUED);
  end
`endif

endmodule
