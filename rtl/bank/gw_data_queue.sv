// Data command queue

module gw_data_queue
  import gw_pkg::*;
#(
    parameter int CMD_DEPTH = 8,
    parameter int CMD_FREE_WIDTH = 4,
    localparam int LB_ADDR_BITS = $clog2(TRK_ENTRIES * BEATS_PER_LINE)
) (
    input logic i_clk,
    input logic i_rst_n,

    // Data commands from the decision stage
    input  logic                           i_cmd_valid,
    input  data_cmd_t                      i_cmd,
    output logic      [CMD_FREE_WIDTH-1:0] o_cmd_free,

    // Line buffer reads, with the check bits of the beat read
    output logic                         o_lb_rd_en,
    output logic  [    LB_ADDR_BITS-1:0] o_lb_rd_addr,
    input  beat_t                        i_lb_rd_data,
    input  logic  [BEAT_CHECK_WIDTH-1:0] i_lb_rd_check,

    // Head command, with the way it reads in src_way, and its issued beat
    output data_cmd_t o_head,
    output logic      o_head_beat,
    output logic      o_head_reads_array,
    output logic      o_head_writes_array,
    output logic      o_head_late_write,
    output logic      o_issue,

    // Array rewrite in the next cycle, and a head to hold behind a copy
    input logic i_rewrite,
    input logic i_head_hold,

    // Staged line buffer beat, taken by an issued beat
    output logic                         o_stage_pop,
    output beat_t                        o_stage_data,
    output logic  [BEAT_CHECK_WIDTH-1:0] o_stage_check
);

  // Command queue and staging sizes
  localparam int CMD_PTR_BITS = $clog2(CMD_DEPTH);
  localparam int CMD_COUNT_BITS = $clog2(CMD_DEPTH + 1);
  localparam int STAGE_DEPTH = 4;
  localparam int STAGE_COUNT_BITS = $clog2(STAGE_DEPTH + 1);

  function automatic logic reads_line_buffer(data_cmd_e kind);
    return kind == DC_FILL || kind == DC_WRITE || kind == DC_LB_RSP || kind == DC_LB_WB ||
        kind == DC_LB_IO || kind == DC_WRITE_IO || kind == DC_MERGE_LB || kind == DC_ATOMIC_LB;
  endfunction

  // Kinds that write the array from the merge stage rather than at issue
  function automatic logic writes_late(data_cmd_e kind);
    return kind == DC_IO_WRITE || kind == DC_MERGE || kind == DC_MERGE_LB || kind == DC_COPY ||
        kind == DC_ATOMIC || kind == DC_ATOMIC_LB;
  endfunction

  function automatic logic [CMD_PTR_BITS-1:0] next_ptr(logic [CMD_PTR_BITS-1:0] ptr);
    return (ptr == CMD_PTR_BITS'(CMD_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  data_cmd_t                        cmd_stored;
  data_cmd_t                        cmd_mem_r         [CMD_DEPTH];
  logic      [    CMD_PTR_BITS-1:0] cmd_wr_ptr_r;
  logic      [    CMD_PTR_BITS-1:0] cmd_rd_ptr_r;
  logic      [  CMD_COUNT_BITS-1:0] cmd_count_r;
  logic      [  CMD_COUNT_BITS-1:0] cmd_count_nxt;
  logic      [  CMD_COUNT_BITS-1:0] cmd_count_kept;
  logic      [  CMD_COUNT_BITS-1:0] cmd_count_taken;
  logic      [  CMD_FREE_WIDTH-1:0] cmd_free_r;
  logic      [  CMD_FREE_WIDTH-1:0] cmd_free_nxt;
  logic      [  CMD_FREE_WIDTH-1:0] cmd_free_kept;
  logic      [  CMD_FREE_WIDTH-1:0] cmd_free_taken;
  logic                             issue_beat_r;
  logic      [    CMD_PTR_BITS-1:0] fetch_ptr_r;
  logic      [  CMD_COUNT_BITS-1:0] fetch_dist_r;
  logic                             fetch_beat_r;

  data_cmd_t                        head_cmd;
  logic                             head_valid;
  logic                             head_from_lb;
  logic                             head_reads_array;
  logic                             head_writes_array;
  logic                             head_late_write;
  logic                             issue;
  logic                             pop;

  data_cmd_e                        fetch_kind;
  trk_id_t                          fetch_entry;
  logic                             fetch_pending;
  logic                             fetch_from_lb;
  logic                             fetch_advance;
  logic                             lb_rd_en;
  logic                             lb_rd_pending_r;

  logic                             stage_empty;
  logic                             stage_full;
  logic      [STAGE_COUNT_BITS-1:0] stage_count;
  logic                             stage_pop;

  logic                             issue_block_r;
  logic                             head_atomic;
  logic      [                 2:0] atomic_gap_r;

  // Store commands
  // The tail entry is written in every cycle that the queue has room, with
  // or without a command, so that the late command valid drives only the
  // pointers and counts. An entry past the tail is never read.
  // The way that a command reads is kept in src_way of every stored kind,
  // so that the array address takes no select on the kind after the head.
  always_comb begin
    cmd_stored = i_cmd;
    if (i_cmd.kind != DC_COPY) begin
      cmd_stored.src_way = i_cmd.way;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_free_r != '0) begin
      cmd_mem_r[cmd_wr_ptr_r] <= cmd_stored;
    end
  end

  // Decode the head
  assign head_cmd = cmd_mem_r[cmd_rd_ptr_r];
  assign head_valid = cmd_count_r != '0;
  assign head_from_lb = reads_line_buffer(head_cmd.kind);
  assign head_reads_array = head_cmd.kind == DC_READ_RSP || head_cmd.kind == DC_READ_WB ||
      head_cmd.kind == DC_READ_IO || head_cmd.kind == DC_MERGE || head_cmd.kind == DC_COPY ||
      head_cmd.kind == DC_ATOMIC;
  assign head_writes_array = head_cmd.kind == DC_FILL || head_cmd.kind == DC_WRITE ||
      head_cmd.kind == DC_WRITE_IO;
  assign head_late_write = writes_late(head_cmd.kind);
  assign head_atomic = head_cmd.kind == DC_ATOMIC || head_cmd.kind == DC_ATOMIC_LB;

  // Issue one beat; scrub and merge writes take the array ahead of the queue
  assign issue = head_valid && !issue_block_r && atomic_gap_r == '0 && !i_head_hold &&
      (!head_from_lb || !stage_empty);
  assign pop = issue && issue_beat_r;
  assign stage_pop = issue && head_from_lb;

  // Fetch line buffer beats ahead of issue
  assign fetch_kind = cmd_mem_r[fetch_ptr_r].kind;
  assign fetch_entry = cmd_mem_r[fetch_ptr_r].entry;
  assign fetch_pending = fetch_dist_r < cmd_count_r;
  assign fetch_from_lb = reads_line_buffer(fetch_kind);
  assign lb_rd_en = fetch_pending && fetch_from_lb && (32'(stage_count) + 32'(lb_rd_pending_r) < STAGE_DEPTH);
  assign fetch_advance = fetch_pending && (fetch_from_lb ? lb_rd_en && fetch_beat_r : 1'b1);

  assign o_lb_rd_en = lb_rd_en;
  assign o_lb_rd_addr = {fetch_entry, fetch_beat_r};

  // Count queue entries
  // Both counts are prepared with and without a new command, because the
  // command comes late from the commit stage of the lookup pipeline.
  always_comb begin
    cmd_count_kept  = pop ? cmd_count_r - 1'b1 : cmd_count_r;
    cmd_count_taken = pop ? cmd_count_r : cmd_count_r + 1'b1;
    cmd_free_kept   = pop ? cmd_free_r + 1'b1 : cmd_free_r;
    cmd_free_taken  = pop ? cmd_free_r : cmd_free_r - 1'b1;
    cmd_count_nxt   = i_cmd_valid ? cmd_count_taken : cmd_count_kept;
    cmd_free_nxt    = i_cmd_valid ? cmd_free_taken : cmd_free_kept;
  end

  // Update pointers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_wr_ptr_r <= '0;
      cmd_rd_ptr_r <= '0;
      cmd_count_r <= '0;
      cmd_free_r <= CMD_FREE_WIDTH'(CMD_DEPTH);
      issue_beat_r <= 1'b0;
      issue_block_r <= 1'b0;
      atomic_gap_r <= '0;
      fetch_ptr_r <= '0;
      fetch_dist_r <= '0;
      fetch_beat_r <= 1'b0;
      lb_rd_pending_r <= 1'b0;
    end else begin
      if (i_cmd_valid) begin
        cmd_wr_ptr_r <= next_ptr(cmd_wr_ptr_r);
      end
      if (pop) begin
        cmd_rd_ptr_r <= next_ptr(cmd_rd_ptr_r);
      end
      cmd_count_r <= cmd_count_nxt;
      cmd_free_r  <= cmd_free_nxt;
      if (issue) begin
        issue_beat_r <= !issue_beat_r;
      end
      // Hold issue for a rewrite of the array, and for one cycle behind the
      // last beat of a late write. A beat issued right behind that beat
      // would reach its scrub in the cycle of the second merged write.
      issue_block_r <= i_rewrite || (pop && head_late_write);
      // Hold two more cycles behind an atomic. Its ALU stage puts its
      // response beats and merged writes two cycles later than a merge's, so
      // beats issued here would meet them at the output, the merge stage, the
      // done report or a scrub.
      atomic_gap_r <= {atomic_gap_r[1:0], pop && head_atomic};
      if (fetch_advance) begin
        fetch_ptr_r <= next_ptr(fetch_ptr_r);
      end
      fetch_dist_r <= fetch_dist_r + CMD_COUNT_BITS'(fetch_advance) - CMD_COUNT_BITS'(pop);
      if (lb_rd_en) begin
        fetch_beat_r <= !fetch_beat_r;
      end
      lb_rd_pending_r <= lb_rd_en;
    end
  end

  assign o_cmd_free = cmd_free_r;

  // Stage line buffer beats with their check bits for issue
  // Encode as the beat leaves the line buffer to keep the encoder out of the
  // cycle that selects and writes the macro.
  gw_fifo #(
      .WIDTH(BEAT_WIDTH + BEAT_CHECK_WIDTH),
      .DEPTH(STAGE_DEPTH)
  ) u_stage (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (lb_rd_pending_r),
      .i_data ({i_lb_rd_check, i_lb_rd_data}),
      .o_full (stage_full),
      .i_pop  (stage_pop),
      .o_data ({o_stage_check, o_stage_data}),
      .o_empty(stage_empty),
      .o_count(stage_count)
  );

  assign o_head              = head_cmd;
  assign o_head_beat         = issue_beat_r;
  assign o_head_reads_array  = head_reads_array;
  assign o_head_writes_array = head_writes_array;
  assign o_head_late_write   = head_late_write;
  assign o_issue             = issue;
  assign o_stage_pop         = stage_pop;

  // Assertions

`ifndef SYNTHESIS
  a_cmd_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> cmd_count_r < CMD_COUNT_BITS'(CMD_DEPTH))
  else $error("data command pushed into a full queue");

  a_free_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(o_cmd_free) + 32'(cmd_count_r) == CMD_DEPTH);

  a_fetch_within_queue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch_dist_r <= cmd_count_r);

  a_fetch_ahead_of_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pop |-> fetch_dist_r != '0 || fetch_advance);

  a_stage_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(stage_count) + 32'(lb_rd_pending_r) <= STAGE_DEPTH);

  a_stage_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lb_rd_pending_r |-> !stage_full);

  a_stage_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stage_pop |-> !stage_empty);

  a_legal_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> i_cmd.kind inside {
    DC_READ_RSP, DC_READ_WB, DC_FILL, DC_WRITE, DC_LB_RSP, DC_LB_WB, DC_READ_IO, DC_LB_IO,
    DC_WRITE_IO, DC_IO_WRITE, DC_IO_WB, DC_MERGE, DC_MERGE_LB, DC_COPY, DC_ATOMIC, DC_ATOMIC_LB});
`endif

  if (CMD_DEPTH < 2 || CMD_DEPTH >= (1 << CMD_FREE_WIDTH)) begin : g_depth_check
    $error("CMD_DEPTH must be at least 2 and fit o_cmd_free");
  end

endmodule
