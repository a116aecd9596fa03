// Core egress

module gw_core_egress
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Snoops from the banks
    input  logic     [NUM_BANKS-1:0]                    i_bank_fwd_valid,
    input  logic     [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] i_bank_fwd_core,
    input  fwd_msg_t [NUM_BANKS-1:0]                    i_bank_fwd,
    output logic     [NUM_BANKS-1:0]                    o_bank_fwd_ready,

    // Stash hints from the I/O port and their outcome
    input  logic       [NUM_BANKS-1:0]                    i_hint_valid,
    input  logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] i_hint_core,
    input  line_addr_t [NUM_BANKS-1:0]                    i_hint_addr,
    output logic       [NUM_BANKS-1:0]                    o_stash_sent,
    output logic       [NUM_BANKS-1:0]                    o_stash_dropped,

    // Response buffer slot reservation
    output logic       [NUM_BANKS-1:0][     NUM_CORES-1:0] o_rsp_slot_avail,
    output logic       [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] o_rsp_slot_id,
    input  logic       [NUM_BANKS-1:0]                     i_rsp_slot_alloc,
    input  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] i_rsp_slot_core,
    input  rspdn_hdr_t [NUM_BANKS-1:0]                     i_rsp_slot_hdr,

    // Response data beats into reserved slots
    input logic  [NUM_BANKS-1:0]                     i_rsp_wr_valid,
    input logic  [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] i_rsp_wr_slot,
    input logic  [NUM_BANKS-1:0]                     i_rsp_wr_beat,
    input beat_t [NUM_BANKS-1:0]                     i_rsp_wr_data,
    input logic  [NUM_BANKS-1:0]                     i_rsp_wr_err,

    // Beat 1 of this slot is written in the next cycle
    input logic [NUM_BANKS-1:0]                     i_rsp_next_valid,
    input logic [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] i_rsp_next_slot,

    // Responses without data
    input  logic       [NUM_BANKS-1:0]                    i_nodata_valid,
    input  logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] i_nodata_core,
    input  rspdn_hdr_t [NUM_BANKS-1:0]                    i_nodata_hdr,
    output logic       [NUM_BANKS-1:0]                    o_nodata_ready,

    // Forward channel towards the cores
    output logic     [NUM_CORES-1:0] o_fwd_valid,
    output fwd_msg_t [NUM_CORES-1:0] o_fwd,
    input  logic     [NUM_CORES-1:0] i_fwd_credit,

    // Response channel towards the cores
    output logic       [NUM_CORES-1:0] o_rspdn_valid,
    output rspdn_msg_t [NUM_CORES-1:0] o_rspdn,
    input  logic       [NUM_CORES-1:0] i_rspdn_credit
);


  localparam int NODATA_PER_CORE = NODATA_QUEUE_DEPTH / NUM_CORES;
  localparam int FWD_PER_CORE = 2;
  localparam int CREDIT_WIDTH = 5;
  localparam int CORE_COUNT_WIDTH = $clog2(RSP_LINES_PER_CORE + 1);

  typedef logic [CORE_ID_WIDTH-1:0] core_id_t;
  typedef logic [RSP_SLOT_WIDTH-1:0] slot_t;
  typedef logic [LINE_ADDR_WIDTH-1:BANK_ID_WIDTH] line_tag_t;

  // Round robin over cores, starting after the last one served
  function automatic logic [NUM_CORES-1:0] rr_core(logic [NUM_CORES-1:0] req, core_id_t last);
    logic [NUM_CORES-1:0] grant;
    core_id_t idx;
    grant = '0;
    for (int step = 1; step <= NUM_CORES; step++) begin
      idx = last + CORE_ID_WIDTH'(step);
      if (req[idx] && grant == '0) begin
        grant[idx] = 1'b1;
      end
    end
    return grant;
  endfunction

  // Round robin over banks, starting after the last one served
  function automatic logic [NUM_BANKS-1:0] rr_bank(logic [NUM_BANKS-1:0] req,
                                                   logic [BANK_ID_WIDTH-1:0] last);
    logic [NUM_BANKS-1:0] grant;
    logic [BANK_ID_WIDTH-1:0] idx;
    grant = '0;
    for (int step = 1; step <= NUM_BANKS; step++) begin
      idx = last + BANK_ID_WIDTH'(step);
      if (req[idx] && grant == '0) begin
        grant[idx] = 1'b1;
      end
    end
    return grant;
  endfunction

  // FIFO status outputs that a queue does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Per bank: response slots, their data, and the queues per core

  // Data message ready to start, per bank and core
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] data_ready;
  slot_t      [NUM_BANKS-1:0][NUM_CORES-1:0] data_slot;
  rspdn_hdr_t [NUM_BANKS-1:0][NUM_CORES-1:0] data_hdr;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] data_start;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] nodata_ready;
  rspdn_hdr_t [NUM_BANKS-1:0][NUM_CORES-1:0] nodata_head;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] nodata_start;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] fwd_ready;
  fwd_msg_t   [NUM_BANKS-1:0][NUM_CORES-1:0] fwd_head;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] fwd_start;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] hint_ready;
  line_addr_t [NUM_BANKS-1:0][NUM_CORES-1:0] hint_head;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] hint_start;
  beat_t      [NUM_BANKS-1:0]                beat0_read;
  beat_t      [NUM_BANKS-1:0]                beat1_read;

  // Data requests from the cores, at most one granted per bank and cycle
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] data_req;
  logic       [NUM_BANKS-1:0][NUM_CORES-1:0] data_grant;
  core_id_t   [NUM_BANKS-1:0]                data_last_r;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic       [RSP_BUF_LINES-1:0]                       busy_r;
    logic       [RSP_BUF_LINES-1:0]                       busy_nxt;
    logic       [RSP_BUF_LINES-1:0]                       busy_kept;
    logic       [RSP_BUF_LINES-1:0]                       busy_taken;
    logic       [RSP_BUF_LINES-1:0]                       has_beat0_r;
    logic       [RSP_BUF_LINES-1:0]                       has_beat1_r;
    logic       [RSP_BUF_LINES-1:0]                       err_r;
    core_id_t                                             slot_core_r   [RSP_BUF_LINES];
    rspdn_hdr_t                                           slot_hdr_r    [RSP_BUF_LINES];
    logic       [    NUM_CORES-1:0][CORE_COUNT_WIDTH-1:0] held_r;
    logic       [    NUM_CORES-1:0][CORE_COUNT_WIDTH-1:0] held_nxt;
    logic       [    NUM_CORES-1:0][CORE_COUNT_WIDTH-1:0] held_kept;
    logic       [    NUM_CORES-1:0]                       room_kept;
    logic       [    NUM_CORES-1:0]                       room_taken;
    logic       [    NUM_CORES-1:0]                       avail_r;
    logic       [    NUM_CORES-1:0]                       avail_nxt;
    slot_t                                                next_slot_r;
    slot_t                                                next_slot_nxt;
    slot_t                                                next_slot_kept;
    slot_t                                                next_slot_taken;
    logic                                                 read1_r;
    slot_t                                                read1_slot_r;
    logic                                                 read0;
    slot_t                                                read0_slot;
    logic                                                 cut_through;
    logic                                                 cut_valid_r;
    logic                                                 cut_valid_nxt;
    slot_t                                                cut_slot_r;
    core_id_t                                             cut_core_r;
    logic       [    NUM_CORES-1:0]                       done_empty;
    slot_t      [    NUM_CORES-1:0]                       done_head;
    logic       [    NUM_CORES-1:0]                       done_push;
    logic       [    NUM_CORES-1:0]                       nodata_empty;
    logic       [    NUM_CORES-1:0]                       nodata_full;
    logic       [    NUM_CORES-1:0]                       fwd_empty;
    logic       [    NUM_CORES-1:0]                       fwd_full;
    logic       [    NUM_CORES-1:0]                       hint_fill;
    logic       [    NUM_CORES-1:0]                       hint_valid_r;
    line_tag_t                                            hint_tag_r    [NUM_CORES];

    // A slot is complete when beat 1 is written, always after beat 0. Beat 0
    // is then already in its array and the slot may start in the same cycle,
    // so the first beat leaves one cycle after the write. The data array
    // announces beat 1 a cycle ahead, so the slot, its core and the start
    // come from registers and not from the write itself.
    assign cut_valid_nxt = i_rsp_next_valid[b] &&
        (has_beat0_r[i_rsp_next_slot[b]] ||
         (i_rsp_wr_valid[b] && !i_rsp_wr_beat[b] && i_rsp_wr_slot[b] == i_rsp_next_slot[b]));
    assign cut_through = cut_valid_r;

    for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
      // Complete slots per core, in completion order
      gw_fifo #(
          .WIDTH(RSP_SLOT_WIDTH),
          .DEPTH(RSP_LINES_PER_CORE)
      ) u_done (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (done_push[c]),
          .i_data (cut_slot_r),
          .o_full (),
          .i_pop  (data_start[b][c] && !done_empty[c]),
          .o_data (done_head[c]),
          .o_empty(done_empty[c]),
          .o_count()
      );

      assign data_ready[b][c] = !done_empty[c] || (cut_through && cut_core_r == core_id_t'(c));
      assign data_slot[b][c] = done_empty[c] ? cut_slot_r : done_head[c];
      assign done_push[c] = cut_through && cut_core_r == core_id_t'(c) &&
          !(done_empty[c] && data_start[b][c]);

      // Header with the error of either beat, including one written now. A
      // slot taken from the queue is complete and never written, so the beat
      // written now counts only for a cut-through slot.
      always_comb begin
        data_hdr[b][c] = slot_hdr_r[data_slot[b][c]];
        data_hdr[b][c].err = slot_hdr_r[data_slot[b][c]].err | err_r[data_slot[b][c]] |
            (i_rsp_wr_valid[b] && i_rsp_wr_err[b] && done_empty[c]);
      end

      // Responses without data
      gw_fifo #(
          .WIDTH($bits(rspdn_hdr_t)),
          .DEPTH(NODATA_PER_CORE)
      ) u_nodata (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (i_nodata_valid[b] && i_nodata_core[b] == core_id_t'(c) && !nodata_full[c]),
          .i_data (i_nodata_hdr[b]),
          .o_full (nodata_full[c]),
          .i_pop  (nodata_start[b][c]),
          .o_data (nodata_head[b][c]),
          .o_empty(nodata_empty[c]),
          .o_count()
      );

      assign nodata_ready[b][c] = !nodata_empty[c];

      // Snoops
      gw_fifo #(
          .WIDTH($bits(fwd_msg_t)),
          .DEPTH(FWD_PER_CORE)
      ) u_fwd (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_push (i_bank_fwd_valid[b] && i_bank_fwd_core[b] == core_id_t'(c) && !fwd_full[c]),
          .i_data (i_bank_fwd[b]),
          .o_full (fwd_full[c]),
          .i_pop  (fwd_start[b][c]),
          .o_data (fwd_head[b][c]),
          .o_empty(fwd_empty[c]),
          .o_count()
      );

      assign fwd_ready[b][c] = !fwd_empty[c];

      // Stash hint slot. The bank bits of its line are the bank's own.
      assign hint_fill[c] = i_hint_valid[b] && i_hint_core[b] == core_id_t'(c) && !hint_valid_r[c];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          hint_valid_r[c] <= 1'b0;
        end else if (hint_fill[c]) begin
          hint_valid_r[c] <= 1'b1;
        end else if (hint_start[b][c]) begin
          hint_valid_r[c] <= 1'b0;
        end
      end

      always_ff @(posedge i_clk) begin
        if (hint_fill[c]) begin
          hint_tag_r[c] <= i_hint_addr[b][LINE_ADDR_WIDTH-1:BANK_ID_WIDTH];
        end
      end

      assign hint_ready[b][c] = hint_valid_r[c];
      assign hint_head[b][c]  = {hint_tag_r[c], BANK_ID_WIDTH'(b)};
    end

    // Each core's queue refuses only its own messages
    assign o_nodata_ready[b]   = !nodata_full[i_nodata_core[b]];
    assign o_bank_fwd_ready[b] = !fwd_full[i_bank_fwd_core[b]];

    // Take a hint into an empty slot, else drop it
    assign o_stash_sent[b] = i_hint_valid[b] && !hint_valid_r[i_hint_core[b]];
    assign o_stash_dropped[b] = i_hint_valid[b] && hint_valid_r[i_hint_core[b]];

    // Beat 0 is read when a message starts, beat 1 the cycle after
    always_comb begin
      read0 = 1'b0;
      read0_slot = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (data_start[b][c]) begin
          read0 = 1'b1;
          read0_slot = data_slot[b][c];
        end
      end
    end

    // Beat arrays, one per beat, read without a register so that beat 0
    // passes the bank select into the core's output register in the cycle
    // its message starts, one cycle after the slot completes.
    gw_regfile #(
        .DEPTH(RSP_BUF_LINES),
        .WIDTH(BEAT_WIDTH)
    ) u_beat0_mem (
        .i_clk    (i_clk),
        .i_wr_en  (i_rsp_wr_valid[b] && !i_rsp_wr_beat[b]),
        .i_wr_addr(i_rsp_wr_slot[b]),
        .i_wr_data(i_rsp_wr_data[b]),
        .i_rd_addr(read0_slot),
        .o_rd_data(beat0_read[b])
    );

    gw_regfile #(
        .DEPTH(RSP_BUF_LINES),
        .WIDTH(BEAT_WIDTH)
    ) u_beat1_mem (
        .i_clk    (i_clk),
        .i_wr_en  (i_rsp_wr_valid[b] && i_rsp_wr_beat[b]),
        .i_wr_addr(i_rsp_wr_slot[b]),
        .i_wr_data(i_rsp_wr_data[b]),
        .i_rd_addr(read1_slot_r),
        .o_rd_data(beat1_read[b])
    );

    // Free slots as beat 1 is read
    always_comb begin
      busy_kept = busy_r;
      held_kept = held_r;
      if (read1_r) begin
        busy_kept[read1_slot_r] = 1'b0;
        held_kept[slot_core_r[read1_slot_r]] = held_r[slot_core_r[read1_slot_r]] - 1'b1;
      end
      busy_taken = busy_kept;
      busy_taken[next_slot_r] = 1'b1;
    end

    // Prepare the next offer both with and without a reservation now. The
    // reservation comes late from the commit stage of the lookup pipeline, so
    // it only selects between the two.
    always_comb begin
      next_slot_kept  = '0;
      next_slot_taken = '0;
      for (int s = RSP_BUF_LINES - 1; s >= 0; s--) begin
        if (!busy_kept[s]) begin
          next_slot_kept = slot_t'(s);
        end
        if (!busy_taken[s]) begin
          next_slot_taken = slot_t'(s);
        end
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        room_kept[c]  = held_kept[c] < CORE_COUNT_WIDTH'(RSP_LINES_PER_CORE);
        room_taken[c] = held_kept[c] < CORE_COUNT_WIDTH'(RSP_LINES_PER_CORE - 1);
      end
    end

    // Take the offered slot on reservation
    always_comb begin
      busy_nxt = i_rsp_slot_alloc[b] ? busy_taken : busy_kept;
      held_nxt = held_kept;
      next_slot_nxt = i_rsp_slot_alloc[b] ? next_slot_taken : next_slot_kept;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (i_rsp_slot_alloc[b] && i_rsp_slot_core[b] == core_id_t'(c)) begin
          held_nxt[c] = held_kept[c] + 1'b1;
          avail_nxt[c] = !(&busy_taken) && room_taken[c];
        end else if (i_rsp_slot_alloc[b]) begin
          avail_nxt[c] = !(&busy_taken) && room_kept[c];
        end else begin
          avail_nxt[c] = !(&busy_kept) && room_kept[c];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r       <= '0;
        held_r       <= '0;
        avail_r      <= '0;
        next_slot_r  <= '0;
        read1_r      <= 1'b0;
        read1_slot_r <= '0;
        cut_valid_r  <= 1'b0;
        has_beat0_r  <= '0;
        has_beat1_r  <= '0;
        err_r        <= '0;
      end else begin
        busy_r       <= busy_nxt;
        held_r       <= held_nxt;
        avail_r      <= avail_nxt;
        next_slot_r  <= next_slot_nxt;
        read1_r      <= read0;
        read1_slot_r <= read0_slot;
        cut_valid_r  <= cut_valid_nxt;
        if (!busy_r[next_slot_r]) begin
          has_beat0_r[next_slot_r] <= 1'b0;
          has_beat1_r[next_slot_r] <= 1'b0;
          err_r[next_slot_r]       <= 1'b0;
        end
        if (i_rsp_wr_valid[b]) begin
          if (i_rsp_wr_beat[b]) begin
            has_beat1_r[i_rsp_wr_slot[b]] <= 1'b1;
          end else begin
            has_beat0_r[i_rsp_wr_slot[b]] <= 1'b1;
          end
          if (i_rsp_wr_err[b]) begin
            err_r[i_rsp_wr_slot[b]] <= 1'b1;
          end
        end
      end
    end

    // Write the offered slot while it is free, reserved or not, so that the
    // late reservation drives only the counts and the next offer
    always_ff @(posedge i_clk) begin
      if (!busy_r[next_slot_r]) begin
        slot_core_r[next_slot_r] <= i_rsp_slot_core[b];
        slot_hdr_r[next_slot_r]  <= i_rsp_slot_hdr[b];
      end
      if (i_rsp_next_valid[b]) begin
        cut_slot_r <= i_rsp_next_slot[b];
        cut_core_r <= slot_core_r[i_rsp_next_slot[b]];
      end
    end

    assign o_rsp_slot_avail[b] = avail_r;
    assign o_rsp_slot_id[b]    = next_slot_r;

`ifndef SYNTHESIS
    // Reservations only where a slot was offered, data only into taken slots
    a_alloc_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_slot_alloc[b] |-> avail_r[i_rsp_slot_core[b]] && !busy_r[next_slot_r]);

    a_write_taken :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_wr_valid[b] |-> busy_r[i_rsp_wr_slot[b]] &&
        !(i_rsp_wr_beat[b] ? has_beat1_r[i_rsp_wr_slot[b]] : has_beat0_r[i_rsp_wr_slot[b]]));

    // Beat 1 arrives as announced and after beat 0
    a_beat1_announced :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_wr_valid[b] && i_rsp_wr_beat[b] |-> cut_valid_r && i_rsp_wr_slot[b] == cut_slot_r &&
        has_beat0_r[cut_slot_r] && slot_core_r[cut_slot_r] == cut_core_r);

    a_cut_written :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_valid_r |-> i_rsp_wr_valid[b] && i_rsp_wr_beat[b]);

    // A slot is read only once complete
    a_read_complete :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read1_r |-> busy_r[read1_slot_r] && has_beat0_r[read1_slot_r] &&
        has_beat1_r[read1_slot_r]);

    a_one_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(data_start[b]));

    // A response slot carries a data message, AtomicData among them, and the
    // queue of responses without data the others
    a_slot_data_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rsp_slot_alloc[b] |-> i_rsp_slot_hdr[b].op inside {RSPDN_DATA_S, RSPDN_DATA_E,
                                                           RSPDN_DATA_M, RSPDN_ATOMIC_DATA});

    a_nodata_op :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_nodata_valid[b] |-> i_nodata_hdr[b].op inside {RSPDN_GRANT_M, RSPDN_WB_ACK});

    a_nodata_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_nodata_valid[b] && !o_nodata_ready[b] |=>
        i_nodata_valid[b] && $stable(
        i_nodata_core[b]
    ) && $stable(
        i_nodata_hdr[b]
    ));

    a_fwd_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bank_fwd_valid[b] && !o_bank_fwd_ready[b] |=>
        i_bank_fwd_valid[b] && $stable(
        i_bank_fwd_core[b]
    ) && $stable(
        i_bank_fwd[b]
    ));

    // A hint names a line of its own bank, whose bank bits the slot drops
    a_hint_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_hint_valid[b] |-> i_hint_addr[b][BANK_ID_WIDTH-1:0] == BANK_ID_WIDTH'(b));

    a_hint_outcome :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_stash_sent[b] && o_stash_dropped[b]) &&
        (o_stash_sent[b] || o_stash_dropped[b]) == i_hint_valid[b]);
`endif
  end

  /* verilator lint_on PINCONNECTEMPTY */

  // ---------------------------------------------------------------------
  // Per core: round robin over banks, gated by the core's credits

  logic       [NUM_CORES-1:0][ CREDIT_WIDTH-1:0] rspdn_credits_r;
  logic       [NUM_CORES-1:0][ CREDIT_WIDTH-1:0] fwd_credits_r;
  logic       [NUM_CORES-1:0]                    second_beat_r;
  logic       [NUM_CORES-1:0][BANK_ID_WIDTH-1:0] rspdn_last_r;
  logic       [NUM_CORES-1:0][BANK_ID_WIDTH-1:0] fwd_last_r;
  logic       [NUM_CORES-1:0][BANK_ID_WIDTH-1:0] hint_last_r;
  logic       [NUM_CORES-1:0][    NUM_BANKS-1:0] prefer_nodata_r;
  logic       [NUM_CORES-1:0][    NUM_BANKS-1:0] rspdn_pick;
  logic       [NUM_CORES-1:0][    NUM_BANKS-1:0] fwd_pick;
  logic       [NUM_CORES-1:0][    NUM_BANKS-1:0] hint_pick;
  logic       [NUM_CORES-1:0]                    snoop_queued;
  logic       [NUM_CORES-1:0][    NUM_BANKS-1:0] want_data;
  logic       [NUM_CORES-1:0]                    can_start;
  logic       [NUM_CORES-1:0]                    start_data;
  logic       [NUM_CORES-1:0]                    start_nodata;
  logic       [NUM_CORES-1:0]                    start_fwd;
  logic       [NUM_CORES-1:0][    NUM_BANKS-1:0] second_bank_r;
  logic       [NUM_CORES-1:0]                    rspdn_valid_r;
  rspdn_hdr_t [NUM_CORES-1:0]                    rspdn_hdr_r;
  logic       [NUM_CORES-1:0]                    rspdn_data_load;
  beat_t      [NUM_CORES-1:0]                    rspdn_data_next;
  beat_t      [NUM_CORES-1:0]                    rspdn_data_r;
  rspdn_hdr_t [NUM_CORES-1:0]                    start_hdr;
  logic       [NUM_CORES-1:0][BANK_ID_WIDTH-1:0] start_bank;
  logic       [NUM_CORES-1:0]                    fwd_valid_r;
  fwd_msg_t   [NUM_CORES-1:0]                    fwd_r;
  fwd_msg_t   [NUM_CORES-1:0]                    fwd_next;

  // Pick a bank per core, then let each bank serve one data request
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [NUM_BANKS-1:0] any;
      for (int b = 0; b < NUM_BANKS; b++) begin
        any[b] = data_ready[b][c] || nodata_ready[b][c];
      end
      can_start[c]  = rspdn_credits_r[c] != '0 && !second_beat_r[c];
      rspdn_pick[c] = can_start[c] ? rr_bank(any, rspdn_last_r[c]) : '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        want_data[c][b] = rspdn_pick[c][b] && data_ready[b][c] &&
            (!nodata_ready[b][c] || !prefer_nodata_r[c][b]);
        data_req[b][c] = want_data[c][b];
        nodata_start[b][c] = rspdn_pick[c][b] && !want_data[c][b];
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      data_grant[b] = rr_core(data_req[b], data_last_r[b]);
      data_start[b] = data_grant[b];
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      start_data[c]   = 1'b0;
      start_nodata[c] = 1'b0;
      start_hdr[c]    = '0;
      start_bank[c]   = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (data_start[b][c]) begin
          start_data[c] = 1'b1;
          start_hdr[c]  = data_hdr[b][c];
          start_bank[c] = BANK_ID_WIDTH'(b);
        end
        if (nodata_start[b][c]) begin
          start_nodata[c] = 1'b1;
          start_hdr[c]    = nodata_head[b][c];
          start_bank[c]   = BANK_ID_WIDTH'(b);
        end
      end
    end
  end

  // Fwd messages: one per cycle per core while the core has a credit. A
  // hint leaves only when no bank has a snoop queued for the core, so hints
  // can wait behind steady snoops and later hints for their slot are dropped.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      logic [NUM_BANKS-1:0] any;
      logic [NUM_BANKS-1:0] hints;
      logic [NUM_BANKS-1:0] snoop_grant;
      logic [NUM_BANKS-1:0] hint_grant;
      fwd_msg_t             snoop_msg;
      line_addr_t           hint_addr;
      for (int b = 0; b < NUM_BANKS; b++) begin
        any[b]   = fwd_ready[b][c];
        hints[b] = hint_ready[b][c];
      end
      snoop_queued[c] = |any;
      snoop_grant     = rr_bank(any, fwd_last_r[c]);
      hint_grant      = rr_bank(hints, hint_last_r[c]);
      fwd_pick[c]     = fwd_credits_r[c] != '0 ? snoop_grant : '0;
      hint_pick[c]    = fwd_credits_r[c] != '0 && !snoop_queued[c] ? hint_grant : '0;
      start_fwd[c]    = |fwd_pick[c] || |hint_pick[c];

      // Select both heads ahead of the late choice between them
      snoop_msg = '0;
      hint_addr = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        fwd_start[b][c]  = fwd_pick[c][b];
        hint_start[b][c] = hint_pick[c][b];
        if (snoop_grant[b]) begin
          snoop_msg = fwd_head[b][c];
        end
        if (hint_grant[b]) begin
          hint_addr = hint_head[b][c];
        end
      end
      fwd_next[c] = snoop_queued[c] ? snoop_msg :
          '{op: FWD_STASH_HINT, addr: hint_addr, l2_txn: '0};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rspdn_credits_r <= '0;
      fwd_credits_r   <= '0;
      second_beat_r   <= '0;
      rspdn_last_r    <= '0;
      fwd_last_r      <= '0;
      hint_last_r     <= '0;
      prefer_nodata_r <= '0;
      data_last_r     <= '0;
      second_bank_r   <= '0;
      rspdn_valid_r   <= '0;
      fwd_valid_r     <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        rspdn_credits_r[c] <= rspdn_credits_r[c] + CREDIT_WIDTH'(i_rspdn_credit[c])
                              - CREDIT_WIDTH'(start_data[c] || start_nodata[c]);
        fwd_credits_r[c]   <= fwd_credits_r[c] + CREDIT_WIDTH'(i_fwd_credit[c])
                              - CREDIT_WIDTH'(start_fwd[c]);
        second_beat_r[c] <= start_data[c];
        rspdn_valid_r[c] <= start_data[c] || start_nodata[c] || second_beat_r[c];
        for (int b = 0; b < NUM_BANKS; b++) begin
          second_bank_r[c][b] <= data_start[b][c];
        end
        if (start_data[c] || start_nodata[c]) begin
          rspdn_last_r[c] <= start_bank[c];
          prefer_nodata_r[c][start_bank[c]] <= start_data[c];
        end
        fwd_valid_r[c] <= start_fwd[c];
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (fwd_pick[c][b]) begin
            fwd_last_r[c] <= BANK_ID_WIDTH'(b);
          end
          if (hint_pick[c][b]) begin
            hint_last_r[c] <= BANK_ID_WIDTH'(b);
          end
        end
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (data_grant[b][c]) begin
            data_last_r[b] <= core_id_t'(c);
          end
        end
      end
    end
  end

  // Select the beat for each core ahead of its output register. Beat 0 is
  // taken from the bank the core picked before the bank grants it, so the
  // late grant only gates the valid and header. A data request that loses its
  // bank grant loads a beat that is never valid.
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      rspdn_data_load[c] = second_beat_r[c] || (|rspdn_pick[c]);
      rspdn_data_next[c] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (second_beat_r[c] ? second_bank_r[c][b] : want_data[c][b]) begin
          rspdn_data_next[c] |= second_beat_r[c] ? beat1_read[b] : beat0_read[b];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      if (start_data[c] || start_nodata[c]) begin
        rspdn_hdr_r[c] <= start_hdr[c];
      end
      if (rspdn_data_load[c]) begin
        rspdn_data_r[c] <= rspdn_data_next[c];
      end
      if (start_fwd[c]) begin
        fwd_r[c] <= fwd_next[c];
      end
    end
  end

  // Drive the core channels straight from their registers
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_out
    assign o_rspdn_valid[c] = rspdn_valid_r[c];
    assign o_rspdn[c].hdr   = rspdn_hdr_r[c];
    assign o_rspdn[c].data  = rspdn_data_r[c];
    assign o_fwd_valid[c]   = fwd_valid_r[c];
    assign o_fwd[c]         = fwd_r[c];
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_check
    // Never send without a credit
    a_rspdn_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_data[c] || start_nodata[c] |-> rspdn_credits_r[c] != '0);

    a_fwd_credit :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start_fwd[c] |-> fwd_credits_r[c] != '0);

    // Snoops go ahead of hints
    a_snoop_first :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |hint_pick[c] |-> !snoop_queued[c] && fwd_pick[c] == '0);

    // Credit counters never wrap
    a_rspdn_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rspdn_credit[c] |-> rspdn_credits_r[c] != '1);

    a_fwd_credit_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fwd_credit[c] |-> fwd_credits_r[c] != '1);

    // One start per core and cycle
    a_one_start :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(start_data[c] && start_nodata[c]));

    // A data message is two consecutive beats with one header
    a_beat_pairing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      second_beat_r[c] |-> o_rspdn_valid[c] ##1 o_rspdn_valid[c] && !second_beat_r[c] && $stable(
        o_rspdn[c].hdr
    ));

    // Beat 0 comes from the bank that granted the message
    for (genvar b = 0; b < NUM_BANKS; b++) begin : g_first_bank
      a_first_bank :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        start_data[c] |-> rspdn_data_load[c] && want_data[c][b] == data_start[b][c]);
    end

    // Beat 1 comes from the bank that sent beat 0
    a_second_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) second_beat_r[c] |-> $onehot(
        second_bank_r[c]
    ) && !start_data[c] && !start_nodata[c]);
  end
`endif

endmodule
