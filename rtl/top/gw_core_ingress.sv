// Core ingress

module gw_core_ingress
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Initialization sweep finished, per bank
    input logic [NUM_BANKS-1:0] i_init_done,

    // Core request channel
    input  logic     [NUM_CORES-1:0] i_req_valid,
    input  req_msg_t [NUM_CORES-1:0] i_req,
    output logic     [NUM_CORES-1:0] o_req_credit,

    // Core writeback channel
    input  logic    [NUM_CORES-1:0] i_wb_valid,
    input  wb_msg_t [NUM_CORES-1:0] i_wb,
    output logic    [NUM_CORES-1:0] o_wb_credit,

    // Core response channel towards the L2
    input  logic       [NUM_CORES-1:0] i_rspup_valid,
    input  rspup_msg_t [NUM_CORES-1:0] i_rspup,
    output logic       [NUM_CORES-1:0] o_rspup_credit,

    // Admission candidates, one per bank and core
    output logic     [NUM_BANKS-1:0][NUM_CORES-1:0] o_adm_core_valid,
    output adm_msg_t [NUM_BANKS-1:0][NUM_CORES-1:0] o_adm_core,
    input  logic     [NUM_BANKS-1:0][NUM_CORES-1:0] i_adm_core_grant,
    input  logic     [NUM_BANKS-1:0]                i_bank_at_free,
    input  trk_id_t  [NUM_BANKS-1:0]                i_adm_entry,

    // PutM data and atomic operands into the banks
    output logic    [NUM_BANKS-1:0] o_putm_valid,
    output trk_id_t [NUM_BANKS-1:0] o_putm_entry,
    output logic    [NUM_BANKS-1:0] o_putm_beat,
    output beat_t   [NUM_BANKS-1:0] o_putm_data,
    output logic    [NUM_BANKS-1:0] o_putm_atomic,
    input  logic    [NUM_BANKS-1:0] i_putm_ready,

    // Response beats into the banks
    output logic       [NUM_BANKS-1:0]                    o_bank_rspup_valid,
    output logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] o_bank_rspup_core,
    output rspup_msg_t [NUM_BANKS-1:0]                    o_bank_rspup,
    output logic       [NUM_BANKS-1:0]                    o_bank_rspup_beat,
    input  logic       [NUM_BANKS-1:0]                    i_bank_rspup_ready,

    // Protocol errors (message without credit, malformed atomic)
    output logic     o_err_valid,
    output err_evt_t o_err
);

  localparam int WB_ENTRY_WIDTH = $clog2(WB_CREDITS);
  localparam int WB_ROW_WIDTH = $clog2(WB_CREDITS * BEATS_PER_LINE);
  localparam int NUM_CHANS = 3;
  // Event classes per core: a drop on each channel, then a malformed atomic
  localparam int NUM_EVENTS = NUM_CHANS + 1;
  localparam int EVENT_MALFORMED = NUM_CHANS;
  localparam int WB_CHAN = 1;

  // Granted PutMs and atomics waiting for their data; every wb slot of every
  // core fits, so the queue never fills
  localparam int PUTM_JOBS = NUM_CORES * WB_CREDITS;
  // Beats read from the wb buffers and not yet taken by the bank. Three keep
  // one beat per cycle flowing without a path from the bank's ready to the
  // buffer read.
  localparam int PUTM_OUT_DEPTH = 3;
  localparam int PUTM_COUNT_WIDTH = $clog2(PUTM_OUT_DEPTH + 1);

  // Fields of the protocol error info
  localparam int INFO_CORE_LSB = 0;
  localparam int INFO_CHAN_LSB = 4;
  localparam int INFO_OP_LSB = 8;
  localparam int INFO_CAUSE_LSB = 12;
  localparam logic [1:0] CAUSE_NO_CREDIT = 2'd0;
  localparam logic [1:0] CAUSE_MALFORMED = 2'd3;

  typedef logic [CORE_ID_WIDTH-1:0] core_id_t;
  typedef logic [WB_ENTRY_WIDTH-1:0] wb_entry_t;

  // A job carries its core also as a one-hot select, which the read request
  // takes without a compare
  typedef struct packed {
    core_id_t             core;
    logic [NUM_CORES-1:0] core_sel;
    wb_entry_t            slot;
    trk_id_t              entry;
    logic                 atomic;
  } putm_job_t;

  typedef struct packed {
    core_id_t  core;
    wb_entry_t slot;
    trk_id_t   entry;
    logic      beat;
    logic      atomic;
    beat_t     data;
  } putm_beat_t;

  typedef struct packed {
    logic [2:0] op;
    line_addr_t addr;
  } drop_t;

  // Round robin over cores, starting after the last one served. The lowest
  // request above the last one wins, else the lowest request, which keeps
  // the choice to two short priority chains.
  function automatic logic [NUM_CORES-1:0] rr_core(logic [NUM_CORES-1:0] req, core_id_t last);
    logic [NUM_CORES-1:0] above;
    logic [NUM_CORES-1:0] pick;
    above = req & ~((NUM_CORES'(2) << last) - NUM_CORES'(1));
    pick  = (above != '0) ? above : req;
    return pick & (~pick + NUM_CORES'(1));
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

  logic init_done;
  assign init_done = &i_init_done;

  // Per-core buffers
  logic       [NUM_CORES-1:0][   NUM_BANKS-1:0]                     core_adm_valid;
  adm_msg_t   [NUM_CORES-1:0][   NUM_BANKS-1:0]                     core_adm;
  logic       [NUM_CORES-1:0][   NUM_BANKS-1:0]                     core_adm_putm;
  logic       [NUM_CORES-1:0][   NUM_BANKS-1:0]                     core_adm_atomic;
  logic       [NUM_CORES-1:0][   NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] core_adm_wb_slot;
  logic       [NUM_CORES-1:0][   NUM_BANKS-1:0]                     core_adm_grant;
  logic       [NUM_CORES-1:0]                                       wb_rd_en;
  logic       [NUM_CORES-1:0][WB_ROW_WIDTH-1:0]                     wb_rd_row;
  beat_t      [NUM_CORES-1:0]                                       wb_rd_data;
  logic       [NUM_CORES-1:0][   NUM_BANKS-1:0]                     wb_free;
  logic       [NUM_CORES-1:0][   NUM_BANKS-1:0][WB_ENTRY_WIDTH-1:0] wb_free_slot;
  logic       [NUM_CORES-1:0]                                       rspup_valid;
  rspup_msg_t [NUM_CORES-1:0]                                       rspup;
  logic       [NUM_CORES-1:0]                                       rspup_beat;
  logic       [NUM_CORES-1:0]                                       rspup_pop;
  logic       [NUM_CORES-1:0][   NUM_CHANS-1:0]                     drop_valid;
  logic       [NUM_CORES-1:0][   NUM_CHANS-1:0][               2:0] drop_op;
  line_addr_t [NUM_CORES-1:0][   NUM_CHANS-1:0]                     drop_addr;
  logic       [NUM_CORES-1:0]                                       malformed_valid;
  line_addr_t [NUM_CORES-1:0]                                       malformed_addr;

  // Register each bank's free operand slot flag, which only steers the
  // choice between a core's request and wb candidates
  logic [NUM_BANKS-1:0] at_free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_free_r <= '0;
    end else begin
      at_free_r <= i_bank_at_free;
    end
  end

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core
    gw_ingress_core u_core (
        .i_clk            (i_clk),
        .i_rst_n          (i_rst_n),
        .i_init_done      (init_done),
        .i_req_valid      (i_req_valid[c]),
        .i_req            (i_req[c]),
        .o_req_credit     (o_req_credit[c]),
        .i_wb_valid       (i_wb_valid[c]),
        .i_wb             (i_wb[c]),
        .o_wb_credit      (o_wb_credit[c]),
        .i_rspup_valid    (i_rspup_valid[c]),
        .i_rspup          (i_rspup[c]),
        .o_rspup_credit   (o_rspup_credit[c]),
        .o_adm_valid      (core_adm_valid[c]),
        .o_adm            (core_adm[c]),
        .o_adm_putm       (core_adm_putm[c]),
        .o_adm_atomic     (core_adm_atomic[c]),
        .o_adm_wb_slot    (core_adm_wb_slot[c]),
        .i_adm_grant      (core_adm_grant[c]),
        .i_at_free        (at_free_r),
        .i_wb_rd_en       (wb_rd_en[c]),
        .i_wb_rd_row      (wb_rd_row[c]),
        .o_wb_rd_data     (wb_rd_data[c]),
        .i_wb_free        (wb_free[c]),
        .i_wb_free_slot   (wb_free_slot[c]),
        .o_rspup_valid    (rspup_valid[c]),
        .o_rspup          (rspup[c]),
        .o_rspup_beat     (rspup_beat[c]),
        .i_rspup_pop      (rspup_pop[c]),
        .o_drop_valid     (drop_valid[c]),
        .o_drop_op        (drop_op[c]),
        .o_drop_addr      (drop_addr[c]),
        .o_malformed_valid(malformed_valid[c]),
        .o_malformed_addr (malformed_addr[c])
    );
  end

  // Present each core's candidate to every bank
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        o_adm_core_valid[b][c] = core_adm_valid[c][b];
        o_adm_core[b][c]       = core_adm[c][b];
        core_adm_grant[c][b]   = i_adm_core_grant[b][c];
      end
    end
  end

  // ---------------------------------------------------------------------
  // PutM and atomic data streams, one per bank. An atomic streams its one
  // beat as beat 0.

  logic       [NUM_BANKS-1:0]                       job_push;
  putm_job_t  [NUM_BANKS-1:0]                       job_in;
  logic       [NUM_BANKS-1:0]                       job_empty;
  putm_job_t  [NUM_BANKS-1:0]                       job_head;
  logic       [NUM_BANKS-1:0]                       job_pop;
  logic       [NUM_BANKS-1:0]                       stream_beat_r;
  logic       [NUM_BANKS-1:0]                       stream_want;
  logic       [NUM_BANKS-1:0]                       stream_read;
  logic       [NUM_BANKS-1:0]                       inflight_r;
  putm_job_t  [NUM_BANKS-1:0]                       inflight_job_r;
  logic       [NUM_BANKS-1:0]                       inflight_beat_r;
  logic       [NUM_BANKS-1:0]                       out_empty;
  logic       [NUM_BANKS-1:0]                       out_pop;
  putm_beat_t [NUM_BANKS-1:0]                       out_in;
  putm_beat_t [NUM_BANKS-1:0]                       out_head;
  logic       [NUM_BANKS-1:0][PUTM_COUNT_WIDTH-1:0] out_count;
  logic       [NUM_CORES-1:0][       NUM_BANKS-1:0] rd_req;
  logic       [NUM_CORES-1:0][       NUM_BANKS-1:0] rd_grant;
  logic       [NUM_CORES-1:0][   BANK_ID_WIDTH-1:0] rd_last_r;

  // Queue granted PutMs and atomics with the entry the bank allocated
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      job_push[b] = 1'b0;
      job_in[b]   = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (i_adm_core_grant[b][c] && core_adm_putm[c][b]) begin
          job_push[b]     = 1'b1;
          job_in[b].core  = core_id_t'(c);
          job_in[b].slot  = core_adm_wb_slot[c][b];
          job_in[b].entry = i_adm_entry[b];
          job_in[b].atomic = core_adm_atomic[c][b];
        end
        job_in[b].core_sel[c] = i_adm_core_grant[b][c] && core_adm_putm[c][b];
      end
    end
  end

  // Ask for a wb buffer read while the output queue has room
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      stream_want[b] = !job_empty[b] && (32'(out_count[b]) + 32'(inflight_r[b]) < PUTM_OUT_DEPTH);
      for (int c = 0; c < NUM_CORES; c++) begin
        rd_req[c][b] = stream_want[b] && job_head[b].core_sel[c];
      end
    end
  end

  // Share each core's read port among the banks
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      rd_grant[c]  = rr_bank(rd_req[c], rd_last_r[c]);
      wb_rd_en[c]  = |rd_grant[c];
      wb_rd_row[c] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rd_grant[c][b]) begin
          wb_rd_row[c] = {job_head[b].slot, stream_beat_r[b]};
        end
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      stream_read[b] = 1'b0;
      for (int c = 0; c < NUM_CORES; c++) begin
        stream_read[b] = stream_read[b] | rd_grant[c][b];
      end
      job_pop[b] = stream_read[b] && (stream_beat_r[b] || job_head[b].atomic);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_beat_r <= '0;
      inflight_r    <= '0;
      rd_last_r     <= '0;
    end else begin
      inflight_r <= stream_read;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (stream_read[b] && !job_head[b].atomic) begin
          stream_beat_r[b] <= !stream_beat_r[b];
        end
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (rd_grant[c][b]) begin
            rd_last_r[c] <= BANK_ID_WIDTH'(b);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (stream_read[b]) begin
        inflight_job_r[b]  <= job_head[b];
        inflight_beat_r[b] <= stream_beat_r[b];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_putm
    gw_fifo #(
        .WIDTH($bits(putm_job_t)),
        .DEPTH(PUTM_JOBS)
    ) u_jobs (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (job_push[b]),
        .i_data (job_in[b]),
        .o_full (),
        .i_pop  (job_pop[b]),
        .o_data (job_head[b]),
        .o_empty(job_empty[b]),
        .o_count()
    );

    // Capture the read beat the cycle after the read
    assign out_in[b] = '{
            core: inflight_job_r[b].core,
            slot: inflight_job_r[b].slot,
            entry: inflight_job_r[b].entry,
            beat: inflight_beat_r[b],
            atomic: inflight_job_r[b].atomic,
            data: wb_rd_data[inflight_job_r[b].core]
        };

    gw_fifo #(
        .WIDTH($bits(putm_beat_t)),
        .DEPTH(PUTM_OUT_DEPTH)
    ) u_out (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (inflight_r[b]),
        .i_data (out_in[b]),
        .o_full (),
        .i_pop  (out_pop[b]),
        .o_data (out_head[b]),
        .o_empty(out_empty[b]),
        .o_count(out_count[b])
    );

    assign o_putm_valid[b] = !out_empty[b];
    assign o_putm_entry[b] = out_head[b].entry;
    assign o_putm_beat[b]  = out_head[b].beat;
    assign o_putm_data[b]  = out_head[b].data;
    assign o_putm_atomic[b] = out_head[b].atomic;
    assign out_pop[b]      = !out_empty[b] && i_putm_ready[b];
  end

  // Release the wb slot once the bank has taken the last beat
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        wb_free[c][b] = out_pop[b] && (out_head[b].beat || out_head[b].atomic) &&
            out_head[b].core == core_id_t'(c);
        wb_free_slot[c][b] = out_head[b].slot;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Response beats, round robin over cores per bank

  logic     [NUM_BANKS-1:0][NUM_CORES-1:0] rspup_req;
  logic     [NUM_BANKS-1:0][NUM_CORES-1:0] rspup_sel;
  logic     [NUM_BANKS-1:0]                rspup_lock_r;
  core_id_t [NUM_BANKS-1:0]                rspup_lock_core_r;
  core_id_t [NUM_BANKS-1:0]                rspup_last_r;
  core_id_t [NUM_BANKS-1:0]                rspup_core;
  logic     [NUM_BANKS-1:0]                rspup_take;
  logic       [NUM_BANKS-1:0]              offer_valid;
  logic       [NUM_BANKS-1:0]              offer_beat;
  rspup_msg_t [NUM_BANKS-1:0]              offer_msg;
  logic       [NUM_BANKS-1:0]              slice_full;
  logic       [NUM_CORES-1:0]              opens_pair;
  logic       [NUM_BANKS-1:0]              offer_opens;

  // Mark the first beats of data messages per core, ahead of the select
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      opens_pair[c] = !rspup_beat[c] &&
          (rspup[c].op == RSPUP_SNP_RESP_DATA_I || rspup[c].op == RSPUP_SNP_RESP_DATA_S);
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_CORES; c++) begin
        rspup_req[b][c] = rspup_valid[c] && rspup[c].l2_txn.bank == BANK_ID_WIDTH'(b);
      end
      // Keep the two beats of a data message together
      if (rspup_lock_r[b]) begin
        rspup_sel[b] = '0;
        rspup_sel[b][rspup_lock_core_r[b]] = rspup_req[b][rspup_lock_core_r[b]];
      end else begin
        rspup_sel[b] = rr_core(rspup_req[b], rspup_last_r[b]);
      end
      rspup_core[b] = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        if (rspup_sel[b][c]) begin
          rspup_core[b] = core_id_t'(c);
        end
      end
      offer_valid[b] = |rspup_sel[b];
      offer_msg[b]   = rspup[rspup_core[b]];
      offer_beat[b]  = rspup_beat[rspup_core[b]];
      offer_opens[b] = |(rspup_sel[b] & opens_pair);
    end
  end

  // Take beats while the bank's queue has room
  always_comb begin
    rspup_pop = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rspup_take[b] = offer_valid[b] && !slice_full[b];
      for (int c = 0; c < NUM_CORES; c++) begin
        rspup_pop[c] = rspup_pop[c] | (rspup_sel[b][c] && !slice_full[b]);
      end
    end
  end

  // Queue two beats for each bank. The bank's ready depends on the beat it
  // is offered, so the beats leave from registers and that ready stops here.
  localparam int SLICE_DEPTH = 2;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_rspup_slice
    logic       slice_empty;
    core_id_t   slice_core;
    logic       slice_beat;
    rspup_msg_t slice_msg;

    gw_fifo #(
        .WIDTH($bits(core_id_t) + 1 + $bits(rspup_msg_t)),
        .DEPTH(SLICE_DEPTH)
    ) u_slice (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (rspup_take[b]),
        .i_data ({rspup_core[b], offer_beat[b], offer_msg[b]}),
        .o_full (slice_full[b]),
        .i_pop  (o_bank_rspup_valid[b] && i_bank_rspup_ready[b]),
        .o_data ({slice_core, slice_beat, slice_msg}),
        .o_empty(slice_empty),
        .o_count()
    );

    assign o_bank_rspup_valid[b] = !slice_empty;
    assign o_bank_rspup_core[b]  = slice_core;
    assign o_bank_rspup_beat[b]  = slice_beat;
    assign o_bank_rspup[b]       = slice_msg;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rspup_lock_r      <= '0;
      rspup_lock_core_r <= '0;
      rspup_last_r      <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        // Hold a beat the bank has not taken, and the second beat of a data
        // message behind its first
        if (offer_valid[b]) begin
          rspup_lock_core_r[b] <= rspup_core[b];
        end
        if (rspup_take[b]) begin
          rspup_last_r[b] <= rspup_core[b];
          rspup_lock_r[b] <= offer_opens[b];
        end else begin
          rspup_lock_r[b] <= offer_valid[b];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Protocol error reports, one per cycle, lowest core and class first

  logic     [NUM_CORES-1:0][NUM_EVENTS-1:0] event_valid;
  drop_t    [NUM_CORES-1:0][NUM_EVENTS-1:0] event_info;
  logic     [NUM_CORES-1:0][NUM_EVENTS-1:0] pend_r;
  logic     [NUM_CORES-1:0][NUM_EVENTS-1:0] pend_nxt;
  logic     [NUM_CORES-1:0][NUM_EVENTS-1:0] pend_kept;
  drop_t    [NUM_CORES-1:0][NUM_EVENTS-1:0] pend_info_r;
  logic                                     report;
  core_id_t                                 report_core;
  logic     [           1:0]                report_event;
  drop_t                                    report_info;
  logic     [           1:0]                report_chan;
  logic     [           1:0]                report_cause;
  logic                                     err_valid_r;
  err_evt_t                                 err_r;

  // Gather drops and malformed atomics
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int ch = 0; ch < NUM_CHANS; ch++) begin
        event_valid[c][ch] = drop_valid[c][ch];
        event_info[c][ch]  = '{op: drop_op[c][ch], addr: drop_addr[c][ch]};
      end
      event_valid[c][EVENT_MALFORMED] = malformed_valid[c];
      event_info[c][EVENT_MALFORMED]  = '{op: 3'(WB_ATOMIC), addr: malformed_addr[c]};
    end
  end

  always_comb begin
    report       = 1'b0;
    report_core  = '0;
    report_event = '0;
    report_info  = '0;
    for (int c = NUM_CORES - 1; c >= 0; c--) begin
      for (int ev = NUM_EVENTS - 1; ev >= 0; ev--) begin
        if (pend_r[c][ev]) begin
          report       = 1'b1;
          report_core  = core_id_t'(c);
          report_event = 2'(ev);
          report_info  = pend_info_r[c][ev];
        end
      end
    end
    pend_kept = pend_r;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int ev = 0; ev < NUM_EVENTS; ev++) begin
        if (report && report_core == core_id_t'(c) && report_event == 2'(ev)) begin
          pend_kept[c][ev] = 1'b0;
        end
      end
    end
    pend_nxt = pend_kept | event_valid;
  end

  // A malformed atomic is reported on the wb channel
  assign report_chan  = report_event == 2'(EVENT_MALFORMED) ? 2'(WB_CHAN) : report_event;
  assign report_cause = report_event == 2'(EVENT_MALFORMED) ? CAUSE_MALFORMED : CAUSE_NO_CREDIT;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r      <= '0;
      err_valid_r <= 1'b0;
      err_r       <= '0;
    end else begin
      pend_r      <= pend_nxt;
      err_valid_r <= report;
      if (report) begin
        err_r <= '0;
        err_r.kind <= ERR_PROTOCOL;
        err_r.addr <= report_info.addr;
        err_r.info[INFO_CORE_LSB+:CORE_ID_WIDTH] <= report_core;
        err_r.info[INFO_CHAN_LSB+:2] <= report_chan;
        err_r.info[INFO_OP_LSB+:3] <= report_info.op;
        err_r.info[INFO_CAUSE_LSB+:2] <= report_cause;
      end
    end
  end

  // Keep the first event of each class until it is reported
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int ev = 0; ev < NUM_EVENTS; ev++) begin
        if (event_valid[c][ev] && !pend_kept[c][ev]) begin
          pend_info_r[c][ev] <= event_info[c][ev];
        end
      end
    end
  end

  assign o_err_valid = err_valid_r;
  assign o_err       = err_r;

  // ---------------------------------------------------------------------
  // Assertions

  /* verilator lint_on PINCONNECTEMPTY */

`ifndef SYNTHESIS
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_check
    // A bank grants at most one core per cycle
    a_grant_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_adm_core_grant[b]));

    // Grants only for offered candidates
    a_grant_offered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_adm_core_grant[b] & ~o_adm_core_valid[b]) == '0);

    // The job queue holds every wb slot, the output queue is sized by reads
    a_job_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      job_push[b] |-> !g_putm[b].u_jobs.o_full);

    a_out_room :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      inflight_r[b] |-> !g_putm[b].u_out.o_full);

    // PutM beats leave in pairs for one entry, an atomic's beat alone
    logic    second_beat_r;
    trk_id_t second_entry_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        second_beat_r  <= 1'b0;
        second_entry_r <= '0;
      end else if (o_putm_valid[b] && i_putm_ready[b]) begin
        second_beat_r  <= !o_putm_beat[b] && !o_putm_atomic[b];
        second_entry_r <= o_putm_entry[b];
      end
    end

    a_atomic_beat0 :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_putm_valid[b] && o_putm_atomic[b] |-> !o_putm_beat[b]);

    a_putm_pairing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_putm_valid[b] |-> o_putm_beat[b] == second_beat_r &&
        (!second_beat_r || o_putm_entry[b] == second_entry_r));

    // Handshakes hold until taken
    a_putm_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_putm_valid[b] && !i_putm_ready[b] |=>
        o_putm_valid[b] && $stable(
        o_putm_entry[b]
    ) && $stable(
        o_putm_beat[b]
    ) && $stable(
        o_putm_data[b]
    ) && $stable(
        o_putm_atomic[b]
    ));

    a_rspup_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_rspup_valid[b] && !i_bank_rspup_ready[b] |=>
        o_bank_rspup_valid[b] && $stable(
        o_bank_rspup_core[b]
    ) && $stable(
        o_bank_rspup_beat[b]
    ));

    // The second beat of a data response follows its first with no other
    // core, into the queue and out of it
    a_rspup_offer_pairing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rspup_take[b] && !offer_beat[b] &&
      (offer_msg[b].op == RSPUP_SNP_RESP_DATA_I ||
       offer_msg[b].op == RSPUP_SNP_RESP_DATA_S) |=>
        offer_valid[b] && offer_beat[b] && rspup_core[b] == $past(
        rspup_core[b]
    ));

    a_rspup_pairing :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bank_rspup_valid[b] && i_bank_rspup_ready[b] && !o_bank_rspup_beat[b] &&
      (o_bank_rspup[b].op == RSPUP_SNP_RESP_DATA_I ||
       o_bank_rspup[b].op == RSPUP_SNP_RESP_DATA_S) |=>
        o_bank_rspup_valid[b] && o_bank_rspup_beat[b] &&
        o_bank_rspup_core[b] == $past(
        o_bank_rspup_core[b]
    ));
  end

  // A core's read port serves one bank at a time
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_check
    a_read_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rd_grant[c]));
  end
`endif

endmodule
