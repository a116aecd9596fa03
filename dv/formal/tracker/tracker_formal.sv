// Formal harness of the tracker's line ownership

module tracker_formal
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES = 4,

    // Progress check, and the most cycles each wait on the environment lasts
    parameter bit PROGRESS      = 1'b0,
    parameter int ISSUE_WAIT    = 0,
    parameter int RESULT_WAIT   = 1,
    parameter int DONE_WAIT     = 1,
    parameter int SNOOP_WAIT    = 1,
    parameter int ACK_WAIT      = 1,
    parameter int MEMORY_WAIT   = 1,
    parameter int PUTM_WAIT     = 0,
    parameter int SEND_WAIT     = 0,
    parameter int RESOURCE_WAIT = 1,
    parameter int RETRIES       = 1,
    parameter int STEALS        = 1,
    parameter int SNOOP_CORES   = 1,
    parameter int LIFE_BOUND    = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CORES-1:0] i_adm_core_valid,
    input adm_msg_t [NUM_CORES-1:0] i_adm_core,
    input logic i_adm_io_valid,
    input adm_msg_t i_adm_io,
    input logic i_adm_maint_valid,
    input adm_msg_t i_adm_maint,

    input logic i_putm_take,
    input trk_id_t i_putm_entry,
    input logic i_putm_beat,
    input logic i_fill_take,
    input trk_id_t i_fill_entry,
    input logic i_fill_beat,
    input logic i_fill_err,

    input logic i_rspup_valid,
    input logic [CORE_ID_WIDTH-1:0] i_rspup_core,
    input rspup_msg_t i_rspup,
    input logic i_rspup_beat,
    input logic i_lb_snp_ready,
    input logic i_wbd_busy,
    input logic i_fwd_ready,
    input logic i_nodata_ready,

    input logic i_done_valid,
    input trk_id_t i_done_entry,
    input data_cmd_e i_done_kind,
    input logic i_done_err,

    input logic [NUM_PARTS-1:0] i_tok_avail,
    input logic [NUM_CORES-1:0] i_rsp_slot_avail,
    input logic i_wb_slot_avail,
    input logic i_report_ready,

    input logic i_issue_take,
    input logic [MAX_SET_BITS-1:0] i_busy_set,
    input trk_id_t i_busy_entry,
    input logic i_res_valid,
    input result_t i_res
);

  logic started_r;
  logic issue_valid;
  issue_t issue;
  logic [ENTRIES-1:0] flight_r;
  pass_e pass_r[ENTRIES];
  logic [1:0] dc_count_r[ENTRIES];
  logic [TRK_ENTRIES-1:0] stolen;

  // Outputs the proof does not look at
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_CORES-1:0] core_grant;
  logic io_grant;
  logic maint_grant;
  trk_id_t adm_entry;
  logic rspup_ready;
  logic lb_snp_valid;
  trk_id_t lb_snp_entry;
  logic lb_snp_beat;
  beat_t lb_snp_data;
  logic snp_wbd_valid;
  logic [WB_SLOT_WIDTH-1:0] snp_wbd_slot;
  logic snp_wbd_beat;
  beat_t snp_wbd_data;
  logic fwd_valid;
  logic [CORE_ID_WIDTH-1:0] fwd_core;
  fwd_msg_t fwd;
  logic nodata_valid;
  logic [CORE_ID_WIDTH-1:0] nodata_core;
  rspdn_hdr_t nodata_hdr;
  logic wb_commit_valid;
  logic [WB_SLOT_WIDTH-1:0] wb_commit_slot;
  logic wb_commit_drop;
  line_addr_t wb_commit_addr;
  part_t wb_commit_part;
  logic wb_commit_paid;
  way_mask_t busy_mask;
  logic release_valid;
  logic [MAX_SET_BITS-1:0] release_set;
  logic err_valid;
  err_evt_t err;
  logic report_valid;
  err_evt_t report;
  logic [NUM_PARTS-1:0] tok_wait;
  logic mnt_done;
  logic io_done_valid;
  trk_id_t io_done_entry;
  logic io_done_err;
  // verilator lint_on UNUSEDSIGNAL

  gw_tracker #(
      .ENTRIES (ENTRIES),
      .RESERVED(0)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (started_r),
      .i_core_part      ('0),
      .i_io_part        ('0),
      .i_slot_quota     ({NUM_PARTS{QUOTA_WIDTH'(ENTRIES)}}),
      .i_trk_timeout    ('0),
      .i_adm_core_valid (i_adm_core_valid),
      .i_adm_core       (i_adm_core),
      .o_adm_core_grant (core_grant),
      .i_adm_io_valid   (i_adm_io_valid),
      .i_adm_io         (i_adm_io),
      .o_adm_io_grant   (io_grant),
      .i_adm_maint_valid(i_adm_maint_valid),
      .i_adm_maint      (i_adm_maint),
      .o_adm_maint_grant(maint_grant),
      .o_adm_entry      (adm_entry),
      .i_putm_take      (i_putm_take),
      .i_putm_entry     (i_putm_entry),
      .i_putm_beat      (i_putm_beat),
      .i_fill_take      (i_fill_take),
      .i_fill_entry     (i_fill_entry),
      .i_fill_beat      (i_fill_beat),
      .i_fill_err       (i_fill_err),
      .i_rspup_valid    (i_rspup_valid),
      .i_rspup_core     (i_rspup_core),
      .i_rspup          (i_rspup),
      .i_rspup_beat     (i_rspup_beat),
      .o_rspup_ready    (rspup_ready),
      .o_lb_snp_valid   (lb_snp_valid),
      .o_lb_snp_entry   (lb_snp_entry),
      .o_lb_snp_beat    (lb_snp_beat),
      .o_lb_snp_data    (lb_snp_data),
      .i_lb_snp_ready   (i_lb_snp_ready),
      .o_snp_wbd_valid  (snp_wbd_valid),
      .o_snp_wbd_slot   (snp_wbd_slot),
      .o_snp_wbd_beat   (snp_wbd_beat),
      .o_snp_wbd_data   (snp_wbd_data),
      .i_wbd_busy       (i_wbd_busy),
      .o_fwd_valid      (fwd_valid),
      .o_fwd_core       (fwd_core),
      .o_fwd            (fwd),
      .i_fwd_ready      (i_fwd_ready),
      .o_nodata_valid   (nodata_valid),
      .o_nodata_core    (nodata_core),
      .o_nodata_hdr     (nodata_hdr),
      .i_nodata_ready   (i_nodata_ready),
      .o_wb_commit_valid(wb_commit_valid),
      .o_wb_commit_slot (wb_commit_slot),
      .o_wb_commit_drop (wb_commit_drop),
      .o_wb_commit_addr (wb_commit_addr),
      .o_wb_commit_part (wb_commit_part),
      .o_wb_commit_paid (wb_commit_paid),
      .i_done_valid     (i_done_valid),
      .i_done_entry     (i_done_entry),
      .i_done_kind      (i_done_kind),
      .i_done_err       (i_done_err),
      .i_tok_avail      (i_tok_avail),
      .i_rsp_slot_avail (i_rsp_slot_avail),
      .i_wb_slot_avail  (i_wb_slot_avail),
      .o_issue_valid    (issue_valid),
      .o_issue          (issue),
      .i_issue_take     (i_issue_take),
      .i_busy_set       (i_busy_set),
      .i_busy_entry     (i_busy_entry),
      .o_busy_mask      (busy_mask),
      .i_res_valid      (i_res_valid),
      .i_res            (i_res),
      .o_stolen         (stolen),
      .o_release_valid  (release_valid),
      .o_release_set    (release_set),
      .o_err_valid      (err_valid),
      .o_err            (err),
      .o_report_valid   (report_valid),
      .o_report         (report),
      .i_report_ready   (i_report_ready),
      .o_tok_wait       (tok_wait),
      .o_mnt_done       (mnt_done),
      .o_io_done_valid  (io_done_valid),
      .o_io_done_entry  (io_done_entry),
      .o_io_done_err    (io_done_err)
  );

  // Start in reset
  // The harness alone relies on an initial value, to mark the first cycle.
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Keep every line in a two-line space
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      assume (i_adm_core[c].addr[LINE_ADDR_WIDTH-1:1] == '0);
    end
    assume (i_adm_io.addr[LINE_ADDR_WIDTH-1:1] == '0);
    assume (i_adm_maint.addr[LINE_ADDR_WIDTH-1:1] == '0);
    assume (i_res.vic_addr[LINE_ADDR_WIDTH-1:1] == '0);
  end

  // Track the passes in the pipeline and the data commands of each entry
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < ENTRIES; e++) begin
      if (!i_rst_n) begin
        flight_r[e]   <= 1'b0;
        dc_count_r[e] <= '0;
        pass_r[e]     <= PASS_REQ;
      end else begin
        if (i_issue_take && int'(issue.entry) == e) begin
          flight_r[e] <= 1'b1;
          pass_r[e]   <= issue.pass;
        end else if (i_res_valid && int'(i_res.entry) == e) begin
          flight_r[e] <= 1'b0;
        end
        dc_count_r[e] <= dc_count_r[e] +
            2'(i_res_valid && int'(i_res.entry) == e && i_res.kind == RES_COMMIT && i_res.data_cmd) -
            2'(i_done_valid && int'(i_done_entry) == e);
      end
    end
  end

  // Behave as the pipeline: take only what is offered, answer only passes in
  // flight, relink a first pass whose entry is stolen when it decides, finish
  // only counted data commands
  always_comb begin
    if (started_r && i_rst_n) begin
      assume (!i_issue_take || issue_valid);
      assume (!i_res_valid || i_res.kind inside {RES_COMMIT, RES_RELINK, RES_WAIT_TOKEN, RES_WAIT_SET,
                                                 RES_WAIT_RSP, RES_WAIT_WB, RES_REPLAY});
      assume (!i_res_valid || i_res.next inside {NX_FREE, NX_ACK, NX_SNOOP, NX_MISS, NX_EVICT, NX_REPLAY});
      assume (!i_res_valid || (int'(i_res.entry) < ENTRIES && flight_r[i_res.entry]));
      assume (!i_res_valid || !i_res.vic_valid ||
              (i_res.next inside {NX_MISS, NX_EVICT} && pass_r[i_res.entry] == PASS_REQ));
      assume (!i_res_valid || !(pass_r[i_res.entry] == PASS_REQ && stolen[i_res.entry]) ||
              i_res.kind == RES_RELINK);
      assume (!i_done_valid || (int'(i_done_entry) < ENTRIES && dc_count_r[i_done_entry] != '0));
      assume (!i_fill_take || int'(i_fill_entry) < ENTRIES);
      assume (!i_putm_take || int'(i_putm_entry) < ENTRIES);
      assume (!i_rspup_valid || int'(i_rspup.l2_txn.entry) < ENTRIES);
    end
  end

  // ---------------------------------------------------------------------
  // Progress: with the environment answering within the times above, every
  // allocated entry frees within LIFE_BOUND cycles of its allocation

  if (PROGRESS) begin : g_progress
    localparam int COUNT_WIDTH = 8;

    logic [NUM_CORES-1:0] rsp_avail_core;
    logic                 issue_wait;
    logic                 fwd_wait;
    logic                 nodata_wait;
    logic [ENTRIES-1:0]   result_wait;
    logic [ENTRIES-1:0]   done_wait;
    logic [ENTRIES-1:0]   snoop_wait;
    logic [ENTRIES-1:0]   ack_wait;
    logic [ENTRIES-1:0]   memory_wait;
    logic [ENTRIES-1:0]   putm_wait;
    logic [ENTRIES-1:0]   resource_wait;
    logic [ENTRIES-1:0]   retry;
    logic [ENTRIES-1:0]   claim_in_set;
    logic [ENTRIES-1:0]   stolen_enough;
    logic                 life_ok;

    logic [COUNT_WIDTH-1:0] issue_count_r;
    logic [COUNT_WIDTH-1:0] fwd_count_r;
    logic [COUNT_WIDTH-1:0] nodata_count_r;
    logic [COUNT_WIDTH-1:0] result_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] done_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] snoop_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] ack_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] memory_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] putm_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] resource_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] retry_count_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] steal_count_r[ENTRIES];
    logic [ENTRIES-1:0]   set_known_r;
    logic [MAX_SET_BITS-1:0] set_r[ENTRIES];

    assign rsp_avail_core = i_rsp_slot_avail;

    // Conditions that wait on the environment
    always_comb begin
      issue_wait  = issue_valid && !i_issue_take;
      fwd_wait    = fwd_valid && !i_fwd_ready;
      nodata_wait = nodata_valid && !i_nodata_ready;
      for (int e = 0; e < ENTRIES; e++) begin
        entry_t s;
        s = u_dut.state[e];
        result_wait[e] = flight_r[e] && !(i_res_valid && int'(i_res.entry) == e);
        done_wait[e] = dc_count_r[e] != '0 && !(i_done_valid && int'(i_done_entry) == e);
        snoop_wait[e] = s.valid && (s.snp_wait & ~s.snp_pend) != '0 && !u_dut.snp_resp[e];
        ack_wait[e] = s.valid && s.phase == PH_ACK && !u_dut.ack[e];
        memory_wait[e] = s.valid && s.phase == PH_MISS && s.refill && s.fill_beats != 2'b11 &&
            !(i_fill_take && int'(i_fill_entry) == e && !s.fill_beats[i_fill_beat]);
        putm_wait[e] = s.valid && s.op == OP_PUTM && s.putm_beats != 2'b11 &&
            !(i_putm_take && int'(i_putm_entry) == e && !s.putm_beats[i_putm_beat]);
        resource_wait[e] = (u_dut.cond[e].wait_token && !i_tok_avail[s.part]) ||
            (u_dut.cond[e].wait_rsp && !rsp_avail_core[s.src[CORE_ID_WIDTH-1:0]]) ||
            (u_dut.cond[e].wait_wb && !i_wb_slot_avail);
        retry[e] = i_res_valid && int'(i_res.entry) == e &&
            !(pass_r[e] == PASS_REQ && stolen[e]) &&
            (i_res.kind != RES_COMMIT || i_res.next == NX_REPLAY);
        claim_in_set[e] = u_dut.state[e].valid && u_dut.state[e].claim &&
            u_dut.state[e].set == i_res.set && int'(i_res.entry) != e;
        stolen_enough[e] = u_dut.state[e].valid && u_dut.state[e].addr == i_res.vic_addr &&
            int'(steal_count_r[e]) >= STEALS;
      end
    end

    // Count the cycles of each wait
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        issue_count_r  <= '0;
        fwd_count_r    <= '0;
        nodata_count_r <= '0;
      end else begin
        issue_count_r  <= issue_wait ? issue_count_r + 1'b1 : '0;
        fwd_count_r    <= fwd_wait ? fwd_count_r + 1'b1 : '0;
        nodata_count_r <= nodata_wait ? nodata_count_r + 1'b1 : '0;
      end
      for (int e = 0; e < ENTRIES; e++) begin
        if (!i_rst_n) begin
          result_count_r[e]   <= '0;
          done_count_r[e]     <= '0;
          snoop_count_r[e]    <= '0;
          ack_count_r[e]      <= '0;
          memory_count_r[e]   <= '0;
          putm_count_r[e]     <= '0;
          resource_count_r[e] <= '0;
          retry_count_r[e]    <= '0;
          steal_count_r[e]    <= '0;
          set_known_r[e]      <= 1'b0;
        end else begin
          result_count_r[e]   <= result_wait[e] ? result_count_r[e] + 1'b1 : '0;
          done_count_r[e]     <= done_wait[e] ? done_count_r[e] + 1'b1 : '0;
          snoop_count_r[e]    <= snoop_wait[e] ? snoop_count_r[e] + 1'b1 : '0;
          ack_count_r[e]      <= ack_wait[e] ? ack_count_r[e] + 1'b1 : '0;
          memory_count_r[e]   <= memory_wait[e] ? memory_count_r[e] + 1'b1 : '0;
          putm_count_r[e]     <= putm_wait[e] ? putm_count_r[e] + 1'b1 : '0;
          resource_count_r[e] <= resource_wait[e] ? resource_count_r[e] + 1'b1 : '0;
          if (i_res_valid && int'(i_res.entry) == e) begin
            set_known_r[e] <= 1'b1;
            set_r[e]       <= i_res.set;
          end
          if (u_dut.adm_go && u_dut.adm_onehot[e]) begin
            retry_count_r[e] <= '0;
            steal_count_r[e] <= '0;
            set_known_r[e]   <= 1'b0;
          end else begin
            retry_count_r[e] <= retry_count_r[e] + COUNT_WIDTH'(retry[e]);
            steal_count_r[e] <= steal_count_r[e] + COUNT_WIDTH'(u_dut.steal[e]);
          end
        end
      end
    end

    // Answer within the stated times, and decide as the pipeline does
    always_comb begin
      if (started_r && i_rst_n) begin
        assume (int'(issue_count_r) <= ISSUE_WAIT);
        assume (int'(fwd_count_r) <= SEND_WAIT);
        assume (int'(nodata_count_r) <= SEND_WAIT);
        for (int e = 0; e < ENTRIES; e++) begin
          assume (int'(result_count_r[e]) <= RESULT_WAIT);
          assume (int'(done_count_r[e]) <= DONE_WAIT);
          assume (int'(snoop_count_r[e]) <= SNOOP_WAIT);
          assume (int'(ack_count_r[e]) <= ACK_WAIT);
          assume (int'(memory_count_r[e]) <= MEMORY_WAIT);
          assume (int'(putm_count_r[e]) <= PUTM_WAIT);
          assume (int'(resource_count_r[e]) <= RESOURCE_WAIT);
          assume (!retry[e] || int'(retry_count_r[e]) < RETRIES);
        end
        if (i_res_valid && i_res.kind == RES_COMMIT) begin
          // Grants and CompAcks go to cores only
          assume (!(i_res.next == NX_ACK || i_res.nodata) ||
                  int'(u_dut.state[i_res.entry].src) < NUM_CORES);
          // A miss refills or writes its own line, an eviction has a victim
          assume (i_res.next != NX_MISS || i_res.refill || i_res.vic_valid);
          assume (i_res.next != NX_EVICT || i_res.vic_valid);
          assume (!(i_res.vic_valid && i_res.vic_read) || i_res.data_cmd);
          // Later passes end the entry, hand it to its CompAck or replay it,
          // and the pass that takes back an error grant ends it
          assume (pass_r[i_res.entry] == PASS_REQ || i_res.next inside {NX_FREE, NX_ACK, NX_REPLAY});
          assume (pass_r[i_res.entry] != PASS_UNLIST || i_res.next == NX_FREE);
        end
        // Snoop and recall only the first SNOOP_CORES cores
        assume (!i_res_valid || ((i_res.snoop_mask | i_res.recall_mask) >> SNOOP_CORES) == '0);
        // A line whose eviction an entry waited for is gone from the cache,
        // so it is not chosen as a held victim again before that entry runs
        assume (!(i_res_valid && i_res.kind == RES_COMMIT && i_res.vic_valid && i_res.vic_hold) ||
                stolen_enough == '0);
        // Every result of an entry names the set of its line
        assume (!(i_res_valid && set_known_r[i_res.entry]) || i_res.set == set_r[i_res.entry]);
        // A set wait comes only to a request pass without a claim, and names
        // a set in which another entry claims a way
        assume (!(i_res_valid && i_res.kind == RES_WAIT_SET) ||
                (pass_r[i_res.entry] == PASS_REQ && !u_dut.state[i_res.entry].claim &&
                 (i_res.set_released || claim_in_set != '0)));
        // The victim read is the entry's one data command while it runs
        assume (!(i_done_valid && u_dut.state[i_done_entry].vic_read) ||
                i_done_kind inside {DC_READ_WB, DC_IO_WB});
      end
    end

    always_comb begin
      life_ok = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (u_dut.state[e].valid && int'(u_dut.state[e].age) >= LIFE_BOUND) begin
          life_ok = 1'b0;
        end
      end
    end

    a_entry_life :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || life_ok);
  end

  // Passes in flight are ready heads that the tracker no longer holds, and
  // every other ready head waits in the queue or the issue register
  logic flight_ok;
  logic place_ok;
  logic count_ok;

  always_comb begin
    flight_ok = 1'b1;
    place_ok  = 1'b1;
    count_ok  = 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      if (flight_r[e] && (!u_dut.cond[e].head || u_dut.state[e].phase != PH_READY ||
                          u_dut.state[e].fu_pend || pass_r[e] != u_dut.state[e].pass ||
                          u_dut.u_props.in_queue[e] || u_dut.u_props.in_issue[e])) begin
        flight_ok = 1'b0;
      end
      if (u_dut.cond[e].head && u_dut.state[e].phase == PH_READY && !u_dut.state[e].fu_pend &&
          2'(flight_r[e]) + 2'(u_dut.u_props.in_queue[e]) + 2'(u_dut.u_props.in_issue[e]) != 2'd1)
      begin
        place_ok = 1'b0;
      end
      if (dc_count_r[e] != u_dut.state[e].dc_pend) begin
        count_ok = 1'b0;
      end
    end
  end

  a_flight_head :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || flight_ok);

  a_ready_placed :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || place_ok);

  a_commands_counted :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || count_ok);

endmodule
