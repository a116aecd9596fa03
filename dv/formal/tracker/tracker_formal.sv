// Formal harness of the tracker

module tracker_formal
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES  = 4,
    parameter int RESERVED = 0,

    // Lines are kept in a space of 2 ** LINE_BITS lines. Three lines are the
    // fewest in which a miss takes over a Load that displaces another line.
    parameter int LINE_BITS = 1,

    // Admit a Load's displacement. Without it a Load only moves, refills or
    // ends, which the proof at four entries closes in its time limit.
    parameter bit DISPLACE = 1'b1,

    // Also assert that every live entry and the CAM stage keep to the line
    // space, which narrows the induction's start states
    parameter bit LINE_CHECK = 1'b0,

    // Also assert that the free pick names at most one entry, which makes
    // the invariants inductive in one step
    parameter bit ONE_STEP = 1'b0,

    // Admit prefetch heads. At these sizes a prefetch needs only its own free
    // shared entry, since the shipped four free after it would leave none.
    parameter bit PREFETCH = 1'b1,
    parameter int PF_FREE  = 0,

    // Progress checks, the most cycles each wait on the environment lasts,
    // and the bounds of the checks (0 leaves a check out)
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
    parameter int STEALS        = 1,
    parameter int SNOOP_CORES   = 1,
    parameter int STEP_BOUND    = 0,
    parameter int LIFE_BOUND    = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CORES-1:0] i_adm_core_valid,
    input adm_msg_t [NUM_CORES-1:0] i_adm_core,
    input logic i_adm_io_valid,
    input adm_msg_t i_adm_io,
    input logic i_adm_maint_valid,
    input adm_msg_t i_adm_maint,
    input logic i_adm_pf_valid,
    input pf_req_t i_adm_pf,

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
  logic pf_take;
  trk_id_t adm_entry;
  logic at_alloc;
  logic free_valid;
  trk_id_t free_entry;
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
  way_mask_t withheld_mask;
  logic [NUM_CORES-1:0] rsp_block;
  logic [NUM_CORES-1:0][NUM_CORES-1:0] rsp_ahead;
  logic [NUM_PARTS-1:0] tok_block;
  logic wb_block;
  logic release_valid;
  logic [MAX_SET_BITS-1:0] release_set;
  logic err_valid;
  err_evt_t err;
  logic report_valid;
  err_evt_t report;
  logic [NUM_PARTS-1:0] tok_wait;
  logic mnt_done;
  logic mnt_short;
  logic io_done_valid;
  trk_id_t io_done_entry;
  logic io_done_err;
  // verilator lint_on UNUSEDSIGNAL

  // A quota as large as its field allows, so it never refuses an entry
  localparam int QUOTA = ENTRIES < 2 ** QUOTA_WIDTH ? ENTRIES : 2 ** QUOTA_WIDTH - 1;

  gw_tracker #(
      .ENTRIES (ENTRIES),
      .RESERVED(RESERVED),
      .PF_FREE (PF_FREE)
  ) u_dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_done      (started_r),
      .i_core_part      ('0),
      .i_io_part        ('0),
      .i_mnt_part       ('0),
      .i_slot_quota     ({NUM_PARTS{QUOTA_WIDTH'(QUOTA)}}),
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
      .i_adm_pf_valid   (PREFETCH && i_adm_pf_valid),
      .i_adm_pf         (i_adm_pf),
      .o_adm_pf_take    (pf_take),
      .o_adm_entry      (adm_entry),
      .i_at_free        (1'b1),
      .i_at_slot        ('0),
      .i_at_ready       ('1),
      .o_at_alloc       (at_alloc),
      .o_free_valid     (free_valid),
      .o_free_entry     (free_entry),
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
      .o_withheld_mask  (withheld_mask),
      .o_rsp_block      (rsp_block),
      .o_rsp_ahead      (rsp_ahead),
      .o_tok_block      (tok_block),
      .o_wb_block       (wb_block),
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
      .o_mnt_short      (mnt_short),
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

  // Keep every line in the line space
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      assume (i_adm_core[c].addr[LINE_ADDR_WIDTH-1:LINE_BITS] == '0);
    end
    assume (i_adm_io.addr[LINE_ADDR_WIDTH-1:LINE_BITS] == '0);
    assume (i_adm_maint.addr[LINE_ADDR_WIDTH-1:LINE_BITS] == '0);
    assume (i_adm_pf.addr[LINE_ADDR_WIDTH-1:LINE_BITS] == '0);
    assume (i_res.vic_addr[LINE_ADDR_WIDTH-1:LINE_BITS] == '0);
  end

  // Take a Load by address only, and a prefetch only from its own port
  always_comb begin
    assume (!(i_adm_maint.op == OP_MNT_LOAD && i_adm_maint.by_way));
    for (int c = 0; c < NUM_CORES; c++) begin
      assume (i_adm_core[c].op != OP_PREFETCH);
    end
    assume (i_adm_io.op != OP_PREFETCH);
    assume (i_adm_maint.op != OP_PREFETCH);
  end

  // Leave a line at commit only for an atomic that ends with its data
  // command. It performs on a dirty or refilled line, whose command never
  // reports the clean-base error.
  always_comb begin
    assume (!(i_res_valid && i_res.early) ||
            (i_res.kind == RES_COMMIT && i_res.next == NX_FREE && i_res.data_cmd &&
             i_res.claim && int'(i_res.entry) < ENTRIES &&
             u_dut.state[i_res.entry].op == OP_ATOMIC));
    assume (!(i_done_valid && i_done_err && int'(i_done_entry) < ENTRIES &&
              u_dut.state[i_done_entry].early));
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
      assume (!i_res_valid || i_res.next inside {NX_FREE, NX_ACK, NX_SNOOP, NX_MISS, NX_EVICT, NX_REPLAY,
                                                 NX_DISP});
      assume (!i_res_valid || (int'(i_res.entry) < ENTRIES && flight_r[i_res.entry]));
      assume (!i_res_valid || !i_res.vic_valid ||
              (i_res.next inside {NX_MISS, NX_EVICT, NX_DISP} && pass_r[i_res.entry] == PASS_REQ));
      assume (!i_res_valid || !(pass_r[i_res.entry] == PASS_REQ && stolen[i_res.entry]) ||
              i_res.kind == RES_RELINK || u_dut.state[i_res.entry].op == OP_PREFETCH);

      // A prefetch is never refused, relinked or replayed. A first pass is
      // dropped (always when stolen) or misses with a victim way it claims,
      // and the fill pass ends it. It sends nothing to a core.
      if (i_res_valid && u_dut.state[i_res.entry].op == OP_PREFETCH) begin
        assume (i_res.kind == RES_COMMIT && i_res.next inside {NX_FREE, NX_MISS} && !i_res.nodata &&
                i_res.snoop_mask == '0);
        assume (i_res.next != NX_MISS || (pass_r[i_res.entry] == PASS_REQ &&
                                          !stolen[i_res.entry] && i_res.claim && i_res.refill));
        assume (!(pass_r[i_res.entry] == PASS_REQ && i_res.next == NX_FREE) ||
                (!i_res.claim && !i_res.data_cmd && !i_res.vic_valid));
        assume (pass_r[i_res.entry] != PASS_SNOOP_DONE && pass_r[i_res.entry] != PASS_UNLIST);
      end
      // Exactly the miss of a full-line stash fills without a memory read
      assume (!(i_res_valid && i_res.kind == RES_COMMIT && i_res.next == NX_MISS) ||
              i_res.no_fetch == (u_dut.state[i_res.entry].op == OP_IO_STASH_FULL));
      assume (!(i_res_valid && i_res.no_fetch) ||
              (i_res.kind == RES_COMMIT && i_res.next == NX_MISS && i_res.refill));

      // A Load without a claim displaces the valid line of the locked way it
      // chooses, claims that way and holds the line as its victim
      assume (!(i_res_valid && i_res.kind == RES_COMMIT && i_res.next == NX_DISP) ||
              (DISPLACE && u_dut.state[i_res.entry].op == OP_MNT_LOAD &&
               pass_r[i_res.entry] == PASS_REQ &&
               !u_dut.state[i_res.entry].claim && i_res.claim && i_res.vic_valid &&
               i_res.vic_hold && !i_res.refill));

      // A Load ends, refills into the way it claims, or displaces, and only
      // its displacement takes a victim
      assume (!(i_res_valid && i_res.kind == RES_COMMIT &&
                u_dut.state[i_res.entry].op == OP_MNT_LOAD) ||
              (i_res.next inside {NX_FREE, NX_MISS, NX_DISP} && !i_res.nodata &&
               i_res.vic_valid == (i_res.next == NX_DISP) &&
               (i_res.next != NX_MISS || (pass_r[i_res.entry] == PASS_REQ && i_res.claim &&
                                          i_res.refill && !i_res.no_fetch))));

      // Replay the request pass of a Load that holds a claim into its claimed
      // way, which it emptied, so the pass moves or refills its line there or
      // finds it already locked, and takes no new victim
      assume (!(i_res_valid && i_res.kind == RES_COMMIT && pass_r[i_res.entry] == PASS_REQ &&
                u_dut.state[i_res.entry].op == OP_MNT_LOAD && u_dut.state[i_res.entry].claim) ||
              (i_res.next inside {NX_FREE, NX_MISS} && !i_res.vic_valid &&
               (!i_res.claim || (i_res.way == u_dut.state[i_res.entry].way &&
                                 i_res.set == u_dut.state[i_res.entry].set))));
      assume (!i_done_valid || (int'(i_done_entry) < ENTRIES && dc_count_r[i_done_entry] != '0));
      assume (!i_fill_take || int'(i_fill_entry) < ENTRIES);
      assume (!i_putm_take || int'(i_putm_entry) < ENTRIES);
      assume (!i_rspup_valid || int'(i_rspup.l2_txn.entry) < ENTRIES);
    end
  end

  // ---------------------------------------------------------------------
  // Progress

  if (PROGRESS) begin : g_progress
    localparam int COUNT_WIDTH = 8;

    typedef struct packed {
      logic valid;
      phase_e phase;
      pass_e pass;
      wait_e wait_kind;
      logic fu_pend;
      logic stolen;
      logic in_chain;
      logic vic_hold;
      logic evicting;
      logic vic_read;
      logic vic_wb;
      logic wbc_pend;
      logic claim;
      logic [NUM_CORES-1:0] snp_pend;
      logic [NUM_CORES-1:0] snp_wait;
      logic refill;
      logic [1:0] fill_beats;
      logic [1:0] putm_beats;
      logic [1:0] dc_pend;
      logic nodata_pend;
      logic flight;
      logic queued;
      logic issued;
      logic [3:0] holds;
    } step_t;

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
    logic [ENTRIES-1:0]   stolen_enough;
    logic [ENTRIES-1:0]   res_here;
    logic [ENTRIES-1:0]   take_here;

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
    logic [COUNT_WIDTH-1:0] steal_count_r[ENTRIES];
    logic [ENTRIES-1:0]     replayed_r;
    logic [ENTRIES-1:0]     missed_r;
    logic [ENTRIES-1:0]     line_missed;

    // What each pass in flight has seen since it was taken
    logic [ENTRIES-1:0] resv_rsp_r;
    logic [ENTRIES-1:0] resv_tok_r;
    logic [ENTRIES-1:0] resv_wb_r;
    logic [ENTRIES-1:0] rsp_block_seen_r;
    logic [NUM_CORES-1:0] rsp_ahead_seen_r[ENTRIES];
    logic [ENTRIES-1:0] tok_block_seen_r;
    logic [ENTRIES-1:0] wb_block_seen_r;
    logic [1:0]         claim_seen_r[ENTRIES];
    logic [1:0]         held_seen_r[ENTRIES];
    logic [1:0]         release_seen_r[ENTRIES];
    logic [ENTRIES-1:0] commit_seen_r;

    logic               rsp_block_seen[ENTRIES];
    logic [NUM_CORES-1:0] rsp_ahead_seen[ENTRIES];
    logic               tok_block_seen[ENTRIES];
    logic               wb_block_seen[ENTRIES];
    logic [1:0]         claim_now[ENTRIES];
    logic [1:0]         held_now[ENTRIES];
    logic [1:0]         claim_seen[ENTRIES];
    logic [1:0]         held_seen[ENTRIES];
    logic [1:0]         release_seen[ENTRIES];
    logic [ENTRIES-1:0] commit_seen;

    // Sets of the lines, fixed once a result names them
    logic [2**LINE_BITS-1:0] line_set_known_r;
    logic [2**LINE_BITS-1:0] line_set_r;

    // Resources that a commit may have taken
    logic                 take_rsp_ok;
    logic                 take_tok_ok;
    logic                 take_wb_ok;
    logic [1:0]           rsp_may_drop_r;
    logic [1:0]           tok_may_drop_r;
    logic [1:0]           wb_may_drop_r;
    logic [NUM_CORES-1:0] rsp_avail_r;
    logic [NUM_PARTS-1:0] tok_avail_r;
    logic                 wb_avail_r;

    // Take from each source only the operations that it sends. The cores
    // send reads, Evicts and PutMs, the I/O port reads and writes, and the
    // maintenance engine Clean, Invalidate and Flush, the only operations by
    // set and way, and Load.
    always_comb begin
      for (int c = 0; c < NUM_CORES; c++) begin
        assume (i_adm_core[c].op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE, OP_EVICT,
                                         OP_PUTM});
      end
      assume (i_adm_io.op inside {OP_IO_READ, OP_IO_WRITE_FULL, OP_IO_WRITE_PART,
                                  OP_IO_STASH_FULL});
      assume (i_adm_maint.op inside {OP_MNT_CLEAN, OP_MNT_INVAL, OP_MNT_FLUSH, OP_MNT_LOAD});
    end

    // Conditions that wait on the environment
    always_comb begin
      issue_wait  = issue_valid && !i_issue_take;
      fwd_wait    = fwd_valid && !i_fwd_ready;
      nodata_wait = nodata_valid && !i_nodata_ready;
      for (int e = 0; e < ENTRIES; e++) begin
        entry_t s;
        s = u_dut.state[e];
        res_here[e] = i_res_valid && int'(i_res.entry) == e;
        take_here[e] = i_issue_take && int'(issue.entry) == e;
        result_wait[e] = flight_r[e] && !res_here[e];
        done_wait[e] = dc_count_r[e] != '0 && !(i_done_valid && int'(i_done_entry) == e);
        snoop_wait[e] = s.valid && (s.snp_wait & ~s.snp_pend) != '0 && !u_dut.snp_resp[e];
        ack_wait[e] = s.valid && s.phase == PH_ACK && !u_dut.ack[e];
        memory_wait[e] = s.valid && s.phase == PH_MISS && s.refill && s.fill_beats != 2'b11 &&
            !(i_fill_take && int'(i_fill_entry) == e && !s.fill_beats[i_fill_beat]);
        putm_wait[e] = s.valid && s.op == OP_PUTM && s.putm_beats != 2'b11 &&
            !(i_putm_take && int'(i_putm_entry) == e && !s.putm_beats[i_putm_beat]);
        resource_wait[e] = (u_dut.cond[e].wait_token && !i_tok_avail[s.part]) ||
            (u_dut.cond[e].wait_rsp && !i_rsp_slot_avail[s.src[CORE_ID_WIDTH-1:0]]) ||
            (u_dut.cond[e].wait_wb && !i_wb_slot_avail);
        stolen_enough[e] = s.valid && s.addr == i_res.vic_addr && int'(steal_count_r[e]) >= STEALS;
        line_missed[e] = s.valid && missed_r[e] && s.addr == i_res.vic_addr;
      end
    end

    // Claims and held-back ways of the other entries, by set
    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        claim_now[e] = '0;
        held_now[e]  = '0;
        for (int f = 0; f < ENTRIES; f++) begin
          if (f != e && u_dut.state[f].valid) begin
            if (u_dut.state[f].claim) begin
              claim_now[e][u_dut.state[f].set[0]] = 1'b1;
            end
            if (!u_dut.state[e].claim && (u_dut.state[f].withhold || u_dut.hold_set[f])) begin
              held_now[e][u_dut.state[f].set[0]] = 1'b1;
            end
          end
        end
      end
    end

    // Fold this cycle into what the pass has seen
    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        logic [CORE_ID_WIDTH-1:0] core;
        core = u_dut.state[e].src[CORE_ID_WIDTH-1:0];
        rsp_block_seen[e] = (flight_r[e] && rsp_block_seen_r[e]) || rsp_block[core];
        rsp_ahead_seen[e] = (flight_r[e] ? rsp_ahead_seen_r[e] : '0) | rsp_ahead[core];
        tok_block_seen[e] = (flight_r[e] && tok_block_seen_r[e]) || tok_block[u_dut.state[e].part];
        wb_block_seen[e] = (flight_r[e] && wb_block_seen_r[e]) || wb_block;
        claim_seen[e] = (flight_r[e] ? claim_seen_r[e] : '0) | claim_now[e];
        held_seen[e] = (flight_r[e] ? held_seen_r[e] : '0) | held_now[e];
        release_seen[e] = flight_r[e] ? release_seen_r[e] : '0;
        if (release_valid) begin
          release_seen[e][release_set[0]] = 1'b1;
        end
        commit_seen[e] = (flight_r[e] && commit_seen_r[e]) ||
            (i_res_valid && !res_here[e] && i_res.kind == RES_COMMIT);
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
          steal_count_r[e]    <= '0;
          replayed_r[e]       <= 1'b0;
          missed_r[e]         <= 1'b0;
        end else begin
          result_count_r[e]   <= result_wait[e] ? result_count_r[e] + 1'b1 : '0;
          done_count_r[e]     <= done_wait[e] ? done_count_r[e] + 1'b1 : '0;
          snoop_count_r[e]    <= snoop_wait[e] ? snoop_count_r[e] + 1'b1 : '0;
          ack_count_r[e]      <= ack_wait[e] ? ack_count_r[e] + 1'b1 : '0;
          memory_count_r[e]   <= memory_wait[e] ? memory_count_r[e] + 1'b1 : '0;
          putm_count_r[e]     <= putm_wait[e] ? putm_count_r[e] + 1'b1 : '0;
          resource_count_r[e] <= resource_wait[e] ? resource_count_r[e] + 1'b1 : '0;
          if (u_dut.adm_go && u_dut.adm_onehot[e]) begin
            steal_count_r[e] <= '0;
            replayed_r[e]    <= 1'b0;
            missed_r[e]      <= 1'b0;
          end else begin
            if (u_dut.steal[e] && steal_count_r[e] != '1) begin
              steal_count_r[e] <= steal_count_r[e] + 1'b1;
            end
            if (res_here[e] && i_res.kind == RES_COMMIT && i_res.next == NX_REPLAY) begin
              replayed_r[e] <= 1'b1;
            end
            if (res_here[e] && !u_dut.state[e].by_way && u_dut.state[e].op != OP_MNT_LOAD &&
                (i_res.kind == RES_WAIT_SET ||
                 (i_res.kind inside {RES_WAIT_TOKEN, RES_WAIT_WB} && pass_r[e] == PASS_REQ &&
                  u_dut.state[e].op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE,
                                            OP_IO_WRITE_PART, OP_IO_STASH_FULL}))) begin
              missed_r[e] <= 1'b1;
            end
          end
        end
      end
    end

    // Record what each pass sees from its take to its result
    always_ff @(posedge i_clk) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (take_here[e]) begin
          resv_rsp_r[e] <= issue.resv_rsp;
          resv_tok_r[e] <= issue.resv_tok;
          resv_wb_r[e]  <= issue.resv_wb;
        end
        rsp_block_seen_r[e] <= rsp_block_seen[e];
        rsp_ahead_seen_r[e] <= rsp_ahead_seen[e];
        tok_block_seen_r[e] <= tok_block_seen[e];
        wb_block_seen_r[e]  <= wb_block_seen[e];
        claim_seen_r[e]     <= claim_seen[e];
        held_seen_r[e]      <= held_seen[e];
        release_seen_r[e]   <= release_seen[e];
        commit_seen_r[e]    <= commit_seen[e];
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        line_set_known_r <= '0;
      end else if (i_res_valid) begin
        line_set_known_r[u_dut.state[i_res.entry].addr[LINE_BITS-1:0]] <= 1'b1;
        line_set_r[u_dut.state[i_res.entry].addr[LINE_BITS-1:0]]       <= i_res.set[0];
        if (i_res.vic_valid) begin
          line_set_known_r[i_res.vic_addr[LINE_BITS-1:0]] <= 1'b1;
          line_set_r[i_res.vic_addr[LINE_BITS-1:0]]       <= i_res.set[0];
        end
      end
    end

    // A commit may take a resource that it holds, or one that no holder or
    // waiter blocked while it was in flight
    always_comb begin
      trk_id_t id;
      id = i_res.entry;
      take_rsp_ok = resv_rsp_r[id] || (!rsp_block_seen[id] && rsp_ahead_seen[id] == '0);
      take_tok_ok = resv_tok_r[id] || !tok_block_seen[id];
      take_wb_ok  = resv_wb_r[id] || !wb_block_seen[id];
    end

    always_ff @(posedge i_clk) begin
      logic committed;
      committed = i_res_valid && i_res.kind == RES_COMMIT;
      if (!i_rst_n) begin
        rsp_may_drop_r <= '0;
        tok_may_drop_r <= '0;
        wb_may_drop_r  <= '0;
      end else begin
        rsp_may_drop_r <= {rsp_may_drop_r[0], committed && take_rsp_ok};
        tok_may_drop_r <= {tok_may_drop_r[0], committed && take_tok_ok};
        wb_may_drop_r  <= {wb_may_drop_r[0], committed && take_wb_ok};
      end
      rsp_avail_r <= i_rsp_slot_avail;
      tok_avail_r <= i_tok_avail;
      wb_avail_r  <= i_wb_slot_avail;
    end

    always_comb begin
      if (started_r && i_rst_n) begin
        // Answer within the stated times. These stand for the response
        // times of the specification's bound at the harness's scale.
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
        end

        // Only a commit of this bank spends a response slot, a writeback
        // slot or a token, and a pass spends one only when it holds its
        // reservation or saw no holder or waiter of it
        for (int c = 0; c < NUM_CORES; c++) begin
          assume (!(rsp_avail_r[c] && !i_rsp_slot_avail[c]) || rsp_may_drop_r != '0);
        end
        for (int p = 0; p < NUM_PARTS; p++) begin
          assume (!(tok_avail_r[p] && !i_tok_avail[p]) || tok_may_drop_r != '0);
        end
        assume (!(wb_avail_r && !i_wb_slot_avail) || wb_may_drop_r != '0);

        if (i_res_valid) begin
          // The commit stage refuses a resource only when it is missing, or
          // when the pass lacks its reservation while a holder or waiter
          // blocks it, or when a response slot holder ahead can use a slot
          assume (i_res.kind != RES_WAIT_RSP ||
                  !i_rsp_slot_avail[u_dut.state[i_res.entry].src[CORE_ID_WIDTH-1:0]] ||
                  (!resv_rsp_r[i_res.entry] && rsp_block_seen[i_res.entry]) ||
                  (rsp_ahead_seen[i_res.entry] & i_rsp_slot_avail) != '0);
          assume (i_res.kind != RES_WAIT_TOKEN || !i_tok_avail[u_dut.state[i_res.entry].part] ||
                  (!resv_tok_r[i_res.entry] && tok_block_seen[i_res.entry]));
          assume (i_res.kind != RES_WAIT_WB || !i_wb_slot_avail ||
                  (!resv_wb_r[i_res.entry] && wb_block_seen[i_res.entry]));

          // A pass is refused only for a resource that its action uses.
          // Only reads of cores send a response, and only a first pass
          // misses, refills, evicts or writes back: a miss of a read, a
          // partial write or a full-line stash, a read or full write miss of
          // the I/O port, an eviction by a maintenance operation, or a Load's
          // displacement or refill. A Load waits on its set like a miss. A PutM
          // and an Evict use none of them, and neither does the pass that
          // takes back an error grant or drops the line of an undone partial
          // write.
          assume (i_res.kind != RES_WAIT_RSP ||
                  u_dut.state[i_res.entry].op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE});
          assume (!(i_res.kind inside {RES_WAIT_TOKEN, RES_WAIT_WB}) || pass_r[i_res.entry] == PASS_REQ);
          assume (i_res.kind != RES_WAIT_TOKEN ||
                  u_dut.state[i_res.entry].op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE,
                                                      OP_IO_READ, OP_IO_WRITE_FULL, OP_IO_WRITE_PART,
                                                      OP_IO_STASH_FULL, OP_MNT_LOAD});
          assume (i_res.kind != RES_WAIT_WB ||
                  u_dut.state[i_res.entry].op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE,
                                                      OP_IO_WRITE_FULL, OP_IO_WRITE_PART,
                                                      OP_IO_STASH_FULL, OP_MNT_CLEAN, OP_MNT_INVAL,
                                                      OP_MNT_FLUSH, OP_MNT_LOAD});
          assume (i_res.kind != RES_WAIT_SET || u_dut.state[i_res.entry].by_way ||
                  u_dut.state[i_res.entry].op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_UPGRADE,
                                                      OP_IO_WRITE_PART, OP_IO_STASH_FULL,
                                                      OP_MNT_LOAD});
          assume (pass_r[i_res.entry] != PASS_UNLIST || i_res.kind == RES_COMMIT);

          // The pipeline collects the releases of the pass's set from its
          // issue to its result, and flags nothing else
          assume (i_res.set_released == release_seen[i_res.entry][i_res.set[0]]);

          // A set wait comes only to a first pass without a claim. A set
          // and way operation waits on a way that another entry claims, and
          // a miss also on ways held back from it.
          assume (i_res.kind != RES_WAIT_SET ||
                  (pass_r[i_res.entry] == PASS_REQ && !u_dut.state[i_res.entry].claim &&
                   (i_res.set_released || claim_seen[i_res.entry][i_res.set[0]] ||
                    (!u_dut.state[i_res.entry].by_way && held_seen[i_res.entry][i_res.set[0]]))));

          // A first pass is replayed on a way held back by another entry, or,
          // for a set and way operation, on a way that a pass ahead of it
          // has just written
          assume (i_res.kind != RES_REPLAY ||
                  (pass_r[i_res.entry] == PASS_REQ &&
                   (u_dut.state[i_res.entry].by_way ? commit_seen[i_res.entry] :
                                                      held_seen[i_res.entry][i_res.set[0]])));

          // A first pass relinks because it was stolen or, unless it is a
          // set and way operation, returns behind a way that another entry
          // claims
          assume (i_res.kind != RES_RELINK ||
                  (pass_r[i_res.entry] == PASS_REQ &&
                   (stolen[i_res.entry] || (!u_dut.state[i_res.entry].by_way &&
                                            claim_seen[i_res.entry][i_res.set[0]]))));

          // Every line lies in set 0 or 1, always in the same one, and a
          // victim lies in the set of its miss
          assume (i_res.set[MAX_SET_BITS-1:1] == '0);
          assume (!line_set_known_r[u_dut.state[i_res.entry].addr[LINE_BITS-1:0]] ||
                  i_res.set[0] == line_set_r[u_dut.state[i_res.entry].addr[LINE_BITS-1:0]]);
          assume (!(i_res.vic_valid && line_set_known_r[i_res.vic_addr[LINE_BITS-1:0]]) ||
                  i_res.set[0] == line_set_r[i_res.vic_addr[LINE_BITS-1:0]]);
        end

        if (i_res_valid && i_res.kind == RES_COMMIT) begin
          // Grants and CompAcks go to cores only
          assume (!(i_res.next == NX_ACK || i_res.nodata) ||
                  int'(u_dut.state[i_res.entry].src) < NUM_CORES);
          // A miss refills or writes its own line, an eviction has a victim
          assume (i_res.next != NX_MISS || i_res.refill || i_res.vic_valid);
          assume (i_res.next != NX_EVICT || i_res.vic_valid);
          assume (!(i_res.vic_valid && i_res.vic_read) || i_res.data_cmd);
          // Later passes end the entry, hand it to its CompAck or replay a
          // Clean. The pass that takes back an error grant or drops the line
          // of an undone partial write ends the entry without a data
          // command, so a failed merge cannot bring it back again.
          assume (pass_r[i_res.entry] == PASS_REQ || i_res.next inside {NX_FREE, NX_ACK, NX_REPLAY});
          assume (pass_r[i_res.entry] != PASS_UNLIST || (i_res.next == NX_FREE && !i_res.data_cmd));
          // Only the pass of a Clean that ends its snoops replays the first
          // pass, and only once. Every core that could take the line back in
          // E or M is chained behind it, so the replayed pass finds no owner
          // to snoop and does not replay again.
          assume (i_res.next != NX_REPLAY || (u_dut.state[i_res.entry].op == OP_MNT_CLEAN &&
                                              pass_r[i_res.entry] == PASS_SNOOP_DONE));
          assume (i_res.next != NX_REPLAY || !replayed_r[i_res.entry]);
        end

        // Snoop and recall only the first SNOOP_CORES cores, a reduced size
        assume (!i_res_valid || ((i_res.snoop_mask | i_res.recall_mask) >> SNOOP_CORES) == '0);

        // A miss that waited on its set heads its line, so the line stays out
        // of the cache until that miss fills it. So does a read of a core,
        // a partial write or a full-line stash whose first pass waited on a
        // token or a writeback slot, because only its miss is refused for
        // those. Its first pass therefore misses again. It needs no response
        // slot and uses no way, so it is refused only for a token, its set or
        // a writeback slot, it claims a victim when it commits, and its line
        // is never chosen as a victim.
        // Errors are outside the bound, so no retired way turns the miss
        // into an error grant.
        if (i_res_valid && missed_r[i_res.entry] && pass_r[i_res.entry] == PASS_REQ) begin
          assume (i_res.kind inside {RES_COMMIT, RES_WAIT_TOKEN, RES_WAIT_SET, RES_WAIT_WB} ||
                  (i_res.kind == RES_RELINK && stolen[i_res.entry]));
          assume (i_res.kind != RES_COMMIT || i_res.claim);
        end
        assume (!(i_res_valid && i_res.kind == RES_COMMIT && i_res.vic_valid && i_res.vic_hold) ||
                line_missed == '0);

        // A line whose eviction an entry waited for is gone from the cache.
        // Only a miss of that entry brings it back, and a committed entry is
        // never stolen, so the line is not chosen as a held victim again
        // while that entry can be stolen.
        assume (!(i_res_valid && i_res.kind == RES_COMMIT && i_res.vic_valid && i_res.vic_hold) ||
                stolen_enough == '0);

        // The victim read is the entry's one data command while it runs
        assume (!(i_done_valid && u_dut.state[i_done_entry].vic_read) ||
                i_done_kind inside {DC_READ_WB, DC_IO_WB});
      end
    end

    // -------------------------------------------------------------------
    // Steps of each entry, and the entries that hold it up

    step_t              step_now[ENTRIES];
    step_t              step_r[ENTRIES];
    logic [ENTRIES-1:0] held_up;
    logic [ENTRIES-1:0] live;
    logic [COUNT_WIDTH-1:0] quiet_r[ENTRIES];
    logic [COUNT_WIDTH-1:0] bank_quiet_r;
    logic               stepped;

    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry_t s;
        s = u_dut.state[e];
        live[e] = s.valid;
        step_now[e] = '{
            valid: s.valid,
            phase: s.phase,
            pass: s.pass,
            wait_kind: s.wait_kind,
            fu_pend: s.fu_pend,
            stolen: s.stolen,
            in_chain: s.in_chain,
            vic_hold: s.vic_hold,
            evicting: s.evicting,
            vic_read: s.vic_read,
            vic_wb: s.vic_wb,
            wbc_pend: s.wbc_pend,
            claim: s.claim,
            snp_pend: s.snp_pend,
            snp_wait: s.snp_wait,
            refill: s.refill,
            fill_beats: s.fill_beats,
            putm_beats: s.putm_beats,
            dc_pend: s.dc_pend,
            nodata_pend: s.nodata_pend,
            flight: flight_r[e],
            queued: u_dut.u_props.in_queue[e],
            issued: u_dut.u_props.in_issue[e],
            holds: {u_dut.hold_rsp[e], u_dut.hold_tok[e], u_dut.hold_wb[e], u_dut.hold_set[e]}
        };
      end
    end

    // An entry is held up while it is chained behind another entry that
    // names it, waits on a set in which another entry claims or withholds a
    // way or holds the set reservation, or waits on a resource whose
    // reservation another entry holds
    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        entry_t s;
        s = u_dut.state[e];
        held_up[e] = 1'b0;
        for (int f = 0; f < ENTRIES; f++) begin
          entry_t o;
          o = u_dut.state[f];
          if (f != e && o.valid && s.valid) begin
            if (s.phase == PH_CHAIN && ((o.req_succ_v && int'(o.req_succ) == e) ||
                                        (o.vic_succ_v && int'(o.vic_succ) == e))) begin
              held_up[e] = 1'b1;
            end
            if (s.phase == PH_WAIT && s.wait_kind == W_SET &&
                (o.claim || o.withhold || u_dut.hold_set[f]) && o.set == s.set) begin
              held_up[e] = 1'b1;
            end
            if ((u_dut.cond[e].wait_rsp && u_dut.hold_rsp[f] &&
                 o.src[CORE_ID_WIDTH-1:0] == s.src[CORE_ID_WIDTH-1:0]) ||
                (u_dut.cond[e].wait_token && u_dut.hold_tok[f] && o.part == s.part) ||
                (u_dut.cond[e].wait_wb && u_dut.hold_wb[f])) begin
              held_up[e] = 1'b1;
            end
          end
        end
      end
      stepped = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (step_now[e] != step_r[e]) begin
          stepped = 1'b1;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int e = 0; e < ENTRIES; e++) begin
        step_r[e] <= step_now[e];
        if (!i_rst_n) begin
          quiet_r[e] <= '0;
        end else if (live[e] && !held_up[e] && step_now[e] == step_r[e] &&
                     quiet_r[e] != '1) begin
          quiet_r[e] <= quiet_r[e] + 1'b1;
        end else if (!(live[e] && !held_up[e] && step_now[e] == step_r[e])) begin
          quiet_r[e] <= '0;
        end
      end
      if (!i_rst_n) begin
        bank_quiet_r <= '0;
      end else if (live != '0 && !stepped) begin
        if (bank_quiet_r != '1) begin
          bank_quiet_r <= bank_quiet_r + 1'b1;
        end
      end else begin
        bank_quiet_r <= '0;
      end
    end

    logic step_ok;
    logic bank_ok;
    logic life_ok;

    always_comb begin
      step_ok = 1'b1;
      life_ok = 1'b1;
      for (int e = 0; e < ENTRIES; e++) begin
        if (int'(quiet_r[e]) >= STEP_BOUND) begin
          step_ok = 1'b0;
        end
        if (u_dut.state[e].valid && int'(u_dut.state[e].age) >= LIFE_BOUND) begin
          life_ok = 1'b0;
        end
      end
      bank_ok = int'(bank_quiet_r) < STEP_BOUND;
    end

    if (STEP_BOUND > 0) begin : g_step
      a_entry_step :
      assert property (@(posedge i_clk) !started_r || !i_rst_n || step_ok);

      a_bank_step :
      assert property (@(posedge i_clk) !started_r || !i_rst_n || bank_ok);
    end

    // Reach the waits that the step checks are about
    logic missed_frees;
    logic refused_blocked;
    logic holder_commits;
    logic withheld_replay;

    always_comb begin
      missed_frees = 1'b0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (missed_r[e] && u_dut.free_sel[e]) begin
          missed_frees = 1'b1;
        end
      end
      refused_blocked = i_res_valid && i_res.kind == RES_WAIT_RSP &&
          i_rsp_slot_avail[u_dut.state[i_res.entry].src[CORE_ID_WIDTH-1:0]];
      holder_commits = i_res_valid && i_res.kind == RES_COMMIT &&
          (resv_rsp_r[i_res.entry] || resv_tok_r[i_res.entry] || resv_wb_r[i_res.entry]);
      withheld_replay = i_res_valid && i_res.kind == RES_REPLAY && !u_dut.state[i_res.entry].by_way;
    end

    c_missed_frees :
    cover property (@(posedge i_clk) started_r && i_rst_n && missed_frees);

    c_refused_blocked :
    cover property (@(posedge i_clk) started_r && i_rst_n && refused_blocked);

    c_holder_commits :
    cover property (@(posedge i_clk) started_r && i_rst_n && holder_commits);

    c_withheld_replay :
    cover property (@(posedge i_clk) started_r && i_rst_n && withheld_replay);

    c_set_held :
    cover property (@(posedge i_clk) started_r && i_rst_n && u_dut.hold_set != '0);

    if (LIFE_BOUND > 0) begin : g_life
      a_entry_life :
      assert property (@(posedge i_clk) !started_r || !i_rst_n || life_ok);
    end
  end

  // Reach a displacement, the steal of a displacing Load, and the replay of
  // a Load into its claimed way, also while its displacement still runs
  logic load_disp;
  logic load_disp_stolen;
  logic load_replay;
  logic load_replay_evicting;

  always_comb begin
    load_disp        = 1'b0;
    load_disp_stolen = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (u_dut.state[e].valid && u_dut.state[e].phase == PH_DISP) begin
        load_disp = 1'b1;
        if (u_dut.steal[e]) begin
          load_disp_stolen = 1'b1;
        end
      end
    end
    load_replay = i_res_valid && i_res.kind == RES_COMMIT && pass_r[i_res.entry] == PASS_REQ &&
        u_dut.state[i_res.entry].op == OP_MNT_LOAD && u_dut.state[i_res.entry].claim;
    load_replay_evicting = load_replay && u_dut.state[i_res.entry].evicting;
  end

  c_load_disp :
  cover property (@(posedge i_clk) started_r && i_rst_n && load_disp);

  // Reach a prefetch dropped at its CAM, one that gives up its pass to a
  // victim holder, and a prefetch fill
  logic pf_cut;
  logic pf_fill;

  always_comb begin
    pf_cut = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (u_dut.state[e].valid && u_dut.state[e].op == OP_PREFETCH && u_dut.hand_rec[e] &&
          u_dut.cond[e].open_head) begin
        pf_cut = 1'b1;
      end
    end
    pf_fill = i_res_valid && i_res.kind == RES_COMMIT && pass_r[i_res.entry] == PASS_FILL &&
        u_dut.state[i_res.entry].op == OP_PREFETCH;
  end

  if (PREFETCH) begin : g_pf_cover
    c_pf_busy_drop :
    cover property (@(posedge i_clk) started_r && i_rst_n && u_dut.cam_drop);

    c_pf_cut :
    cover property (@(posedge i_clk) started_r && i_rst_n && pf_cut);

    c_pf_fill :
    cover property (@(posedge i_clk) started_r && i_rst_n && pf_fill);
  end

  c_load_disp_stolen :
  cover property (@(posedge i_clk) started_r && i_rst_n && load_disp_stolen);

  c_load_replay :
  cover property (@(posedge i_clk) started_r && i_rst_n && load_replay);

  c_load_replay_evicting :
  cover property (@(posedge i_clk) started_r && i_rst_n && load_replay_evicting);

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

  // Keep live lines in the line space
  if (LINE_CHECK) begin : g_line_check
    logic lines_ok;

    always_comb begin
      lines_ok = !u_dut.u_chain.cam_valid_r ||
          u_dut.u_chain.cam_msg_r.addr[LINE_ADDR_WIDTH-1:LINE_BITS] == '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (u_dut.state[e].valid && (u_dut.state[e].addr[LINE_ADDR_WIDTH-1:LINE_BITS] != '0 ||
                                     u_dut.state[e].vic_addr[LINE_ADDR_WIDTH-1:LINE_BITS] != '0)) begin
          lines_ok = 1'b0;
        end
      end
    end

    a_two_lines :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || lines_ok);
  end

  // Hold no prefetch when none is admitted
  if (!PREFETCH) begin : g_no_prefetch
    logic none_ok;

    always_comb begin
      none_ok = !u_dut.u_chain.cam_pf_r;
      for (int e = 0; e < ENTRIES; e++) begin
        if (u_dut.state[e].valid && u_dut.state[e].op == OP_PREFETCH) begin
          none_ok = 1'b0;
        end
      end
    end

    a_no_prefetch :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || none_ok);
  end

  // Free one entry at a time
  if (ONE_STEP) begin : g_one_step
    logic pick_ok;

    always_comb begin
      pick_ok = (u_dut.u_wait.free_sel_r & (u_dut.u_wait.free_sel_r - 1'b1)) == '0;
    end

    a_one_free_pick :
    assert property (@(posedge i_clk) !started_r || !i_rst_n || pick_ok);
  end

  a_flight_head :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || flight_ok);

  a_ready_placed :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || place_ok);

  a_commands_counted :
  assert property (@(posedge i_clk) !started_r || !i_rst_n || count_ok);

endmodule
