// Tracker waits, frees and timeout check

module gw_trk_wait
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int BANK_ID = 0,
    parameter int ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries
    // verilator lint_off UNUSEDSIGNAL
    input entry_t      [ENTRIES-1:0] i_state,
    input entry_cond_t [ENTRIES-1:0] i_cond,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [ENTRIES-1:0] i_alloc_prev,
    input logic        [ENTRIES-1:0] i_steal,
    input logic                      i_res_valid,
    input trk_id_t                   i_res_entry,
    input res_e                      i_res_kind,
    input logic                      i_res_claim,
    input logic [MAX_SET_BITS-1:0]   i_res_set,

    // Resources that waiting entries watch
    input logic [NUM_PARTS-1:0] i_tok_avail,
    input logic [NUM_CORES-1:0] i_rsp_slot_avail,
    input logic                 i_wb_slot_avail,

    // Reservations, and the resources that newer passes must leave alone
    output logic [  ENTRIES-1:0]                o_hold_rsp,
    output logic [  ENTRIES-1:0]                o_hold_tok,
    output logic [  ENTRIES-1:0]                o_hold_wb,
    output logic [  ENTRIES-1:0]                o_hold_set,
    output logic [  ENTRIES-1:0]                o_set_after,
    output logic                                o_set_spent,
    output logic [NUM_CORES-1:0]                o_rsp_block,
    output logic [NUM_CORES-1:0][NUM_CORES-1:0] o_rsp_ahead,
    output logic [NUM_PARTS-1:0]                o_tok_block,
    output logic                                o_wb_block,

    // Timeout, and a report of another kind in this cycle
    input logic [31:0] i_trk_timeout,
    input logic        i_err_busy,

    output logic [  ENTRIES-1:0] o_wake_level,
    output logic [NUM_PARTS-1:0] o_tok_wait,

    // Entry that frees in this cycle, picked in the previous one
    output logic  [     ENTRIES-1:0] o_free_sel,
    output logic  [     ENTRIES-1:0] o_detach_sel,
    output logic                     o_free,
    output logic                     o_free_quota,
    output part_t                    o_free_part,
    output logic                     o_free_io,
    output logic                     o_release_valid,
    output logic  [MAX_SET_BITS-1:0] o_release_set,
    output logic                     o_free_maint,
    output logic                     o_mnt_done,
    output logic                     o_mnt_short,

    // Done report of an I/O entry, sent as it frees
    output logic    o_io_done_valid,
    output trk_id_t o_io_done_entry,
    output logic    o_io_done_err,

    // Timeout reports
    output logic     [ENTRIES-1:0] o_seen,
    output logic                   o_report_valid,
    output err_evt_t               o_report
);

  // Compare bytewise and merge, to keep the carry chains short
  function automatic logic at_least(logic [31:0] value, logic [31:0] bound);
    logic result;
    result = value[7:0] >= bound[7:0];
    for (int b = 1; b < 4; b++) begin
      result = (value[8*b+:8] > bound[8*b+:8]) || (value[8*b+:8] == bound[8*b+:8] && result);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------
  // Allocation order, one bit per pair i < j, set while entry i is older

  localparam int PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  function automatic int pair(int i, int j);
    return i * (2 * ENTRIES - i - 1) / 2 + j - i - 1;
  endfunction

  logic [  PAIRS-1:0] age_r;
  logic [ENTRIES-1:0] older [ENTRIES];

  // Expand the matrix, with the entry allocated in the previous cycle behind
  // every other, because the matrix takes that allocation only at the end of
  // the cycle
  always_comb begin
    for (int i = 0; i < ENTRIES; i++) begin
      for (int j = 0; j < ENTRIES; j++) begin
        if (i == j) begin
          older[i][j] = 1'b1;
        end else if (i_alloc_prev[j]) begin
          older[i][j] = 1'b1;
        end else if (i_alloc_prev[i]) begin
          older[i][j] = 1'b0;
        end else if (i < j) begin
          older[i][j] = age_r[pair(i, j)];
        end else begin
          older[i][j] = !age_r[pair(j, i)];
        end
      end
    end
  end

  // Make the allocation of the previous cycle the youngest. The matrix is
  // written from the tracker's allocation register, not from the admission
  // ports, because a port path into it picks up the hold buffers of the
  // ports' short paths.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '1;
    end else begin
      for (int i = 0; i < ENTRIES; i++) begin
        for (int j = i + 1; j < ENTRIES; j++) begin
          if (i_alloc_prev[i]) begin
            age_r[pair(i, j)] <= 1'b0;
          end else if (i_alloc_prev[j]) begin
            age_r[pair(i, j)] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Waiters and holders of each resource

  logic [ENTRIES-1:0] hold_rsp_r;
  logic [ENTRIES-1:0] hold_tok_r;
  logic [ENTRIES-1:0] hold_wb_r;
  logic [ENTRIES-1:0] hold_set_r;
  logic [ENTRIES-1:0] set_wait;
  logic set_held;
  logic [ENTRIES-1:0] free_sel_r;
  logic [NUM_CORES-1:0] rsp_held;
  logic [NUM_CORES-1:0] rsp_waited;
  logic [NUM_PARTS-1:0] tok_held;
  logic [NUM_PARTS-1:0] tok_waited;
  logic wb_held;
  logic wb_waited;

  always_comb begin
    rsp_held   = '0;
    rsp_waited = '0;
    tok_held   = '0;
    tok_waited = '0;
    o_tok_wait = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (hold_rsp_r[e]) begin
        rsp_held[i_state[e].src[CORE_ID_WIDTH-1:0]] = 1'b1;
      end
      if (i_cond[e].wait_rsp) begin
        rsp_waited[i_state[e].src[CORE_ID_WIDTH-1:0]] = 1'b1;
      end
      if (hold_tok_r[e]) begin
        tok_held[i_state[e].part] = 1'b1;
      end
      if (i_cond[e].wait_token) begin
        tok_waited[i_state[e].part] = 1'b1;
        o_tok_wait[i_state[e].part] = 1'b1;
      end
    end
    wb_held   = hold_wb_r != '0;
    wb_waited = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      wb_waited = wb_waited || i_cond[e].wait_wb;
    end
  end

  // Misses waiting on their set. The oldest holds the bank's set
  // reservation, which keeps newer passes off every way of that set.
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      set_wait[e] = i_state[e].valid && !i_state[e].by_way && i_state[e].phase == PH_WAIT &&
          i_state[e].wait_kind == W_SET;
    end
    set_held = hold_set_r != '0;
  end

  // Choose the oldest waiter whose resource has no holder. It is also the
  // oldest waiter of its own resource, so one pick a cycle serves all of them.
  logic [ENTRIES-1:0] hold_cand;
  logic [ENTRIES-1:0] hold_pick;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      hold_cand[e] = (i_cond[e].wait_rsp && !rsp_held[i_state[e].src[CORE_ID_WIDTH-1:0]]) ||
          (i_cond[e].wait_token && !tok_held[i_state[e].part]) ||
          (i_cond[e].wait_wb && !wb_held) || (set_wait[e] && !set_held);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      hold_pick[e] = hold_cand[e] && ((older[e] | ~hold_cand) == '1);
    end
  end

  // Release a reservation at a result that does not keep it, at a steal and
  // at the free. A token holder keeps its token while it waits for a
  // writeback slot but not while it waits on its set, because a set wait has
  // no bound of its own. A set holder keeps its set through the token and
  // writeback waits that follow it.
  logic [ENTRIES-1:0] res_onehot;
  logic               keep_rsp;
  logic               keep_tok;
  logic               keep_wb;
  logic               keep_set;
  logic [ENTRIES-1:0] drop_rsp;
  logic [ENTRIES-1:0] drop_tok;
  logic [ENTRIES-1:0] drop_wb;
  logic [ENTRIES-1:0] drop_set;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      res_onehot[e] = i_res_valid && i_res_entry == trk_id_t'(e);
    end
    keep_rsp = i_res_kind == RES_WAIT_RSP;
    keep_tok = i_res_kind == RES_WAIT_TOKEN || i_res_kind == RES_WAIT_WB;
    keep_wb = i_res_kind == RES_WAIT_WB;
    keep_set = i_res_kind == RES_WAIT_SET || i_res_kind == RES_WAIT_TOKEN ||
        i_res_kind == RES_WAIT_WB;
    drop_rsp = i_steal | free_sel_r | (keep_rsp ? '0 : res_onehot);
    drop_tok = i_steal | free_sel_r | (keep_tok ? '0 : res_onehot);
    drop_wb = i_steal | free_sel_r | (keep_wb ? '0 : res_onehot);
    drop_set = i_steal | free_sel_r | (keep_set ? '0 : res_onehot);
  end

  // Holders whose set reservation ended without a claim (an error grant, a
  // relink or a steal). Their free is reported as a way release of the set,
  // because the misses that the reservation held back wait for a release and
  // no claim of the holder will make one.
  logic [ENTRIES-1:0] set_end_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_end_r <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        set_end_r[e] <= (set_end_r[e] || (hold_set_r[e] && drop_set[e] &&
            !(res_onehot[e] && i_res_kind == RES_COMMIT && i_res_claim))) && !free_sel_r[e];
      end
    end
  end

  // Order of the response slot holders, which share the bank's buffer
  logic [NUM_CORES-1:0] rsp_before_r  [NUM_CORES];
  logic [NUM_CORES-1:0] rsp_pick_core;

  always_comb begin
    rsp_pick_core = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (hold_pick[e] && i_cond[e].wait_rsp) begin
        rsp_pick_core[i_state[e].src[CORE_ID_WIDTH-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_rsp_r <= '0;
      hold_tok_r <= '0;
      hold_wb_r  <= '0;
      hold_set_r <= '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        rsp_before_r[c] <= '0;
      end
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        hold_rsp_r[e] <= (hold_rsp_r[e] || (hold_pick[e] && i_cond[e].wait_rsp)) && !drop_rsp[e];
        hold_tok_r[e] <= (hold_tok_r[e] || (hold_pick[e] && i_cond[e].wait_token)) && !drop_tok[e];
        hold_wb_r[e]  <= (hold_wb_r[e] || (hold_pick[e] && i_cond[e].wait_wb)) && !drop_wb[e];
        hold_set_r[e] <= (hold_set_r[e] || (hold_pick[e] && set_wait[e])) && !drop_set[e];
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        for (int d = 0; d < NUM_CORES; d++) begin
          if (rsp_pick_core[c]) begin
            rsp_before_r[c][d] <= rsp_held[d] && d != c;
          end else if (rsp_pick_core[d]) begin
            rsp_before_r[c][d] <= 1'b0;
          end
        end
      end
    end
  end

  assign o_hold_rsp = hold_rsp_r;
  assign o_hold_tok = hold_tok_r;
  assign o_hold_wb  = hold_wb_r;
  assign o_hold_set = hold_set_r;

  // Entries allocated after the set holder. Only these are kept off its set.
  logic [MAX_SET_BITS-1:0] held_set;

  always_comb begin
    held_set = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      o_set_after[e] = 1'b0;
      for (int h = 0; h < ENTRIES; h++) begin
        if (hold_set_r[h] && h != e && older[h][e]) begin
          o_set_after[e] = 1'b1;
        end
      end
      if (hold_set_r[e]) begin
        held_set = held_set | i_state[e].set;
      end
    end
  end

  // Count the claims that newer entries take in the held set. The first few
  // go through, so that hits keep their lines shared while a miss waits, and
  // the holder still waits for a bounded number of them.
  logic [$clog2(SET_NEWER_CLAIMS+1)-1:0] set_let_r;
  logic       set_picked;
  logic       set_claimed;

  assign set_picked = (hold_pick & set_wait) != '0;
  assign set_claimed = i_res_valid && i_res_kind == RES_COMMIT && i_res_claim &&
      o_set_after[i_res_entry] && i_res_set == held_set;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || set_picked) begin
      set_let_r <= '0;
    end else if (set_claimed && int'(set_let_r) < SET_NEWER_CLAIMS) begin
      set_let_r <= set_let_r + 1'b1;
    end
  end

  assign o_set_spent = int'(set_let_r) >= SET_NEWER_CLAIMS;

  // A pass for core c leaves the buffer to holders of other cores, to all of
  // them when c has no holder and to older ones when it has
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      o_rsp_ahead[c] = rsp_held & ~(NUM_CORES'(1) << c) & (rsp_held[c] ? rsp_before_r[c] : '1);
    end
  end

  assign o_rsp_block = rsp_held | rsp_waited;
  assign o_tok_block = tok_held | tok_waited;
  assign o_wb_block  = wb_held || wb_waited;

  // Wake holders whose resource is available
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      o_wake_level[e] =
          (i_cond[e].wait_token && hold_tok_r[e] && i_tok_avail[i_state[e].part]) ||
          (i_cond[e].wait_rsp && hold_rsp_r[e] &&
           i_rsp_slot_avail[i_state[e].src[CORE_ID_WIDTH-1:0]]) ||
          (i_cond[e].wait_wb && hold_wb_r[e] && i_wb_slot_avail);
    end
  end

  // ---------------------------------------------------------------------
  // Timeout flags: age in the next cycle at least the timeout

  logic [ENTRIES-1:0] due_r;
  logic [ENTRIES-1:0] owed;
  logic [       31:0] timeout_r;
  logic [       31:0] bound_r;
  logic               short_r;
  logic               changed_r;
  logic [ENTRIES-1:0] rep_onehot_r;

  // Register the timeout and the bound for an age two cycles old. The flags
  // lag a new timeout by two cycles, so no free is picked in those cycles.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timeout_r <= '0;
      bound_r   <= '0;
      short_r   <= 1'b0;
      changed_r <= 1'b0;
      due_r     <= '0;
    end else begin
      timeout_r <= i_trk_timeout;
      bound_r   <= i_trk_timeout - 32'd2;
      short_r   <= i_trk_timeout <= 32'd2;
      changed_r <= i_trk_timeout != timeout_r;
      for (int e = 0; e < ENTRIES; e++) begin
        due_r[e] <= timeout_r != '0 && (short_r || at_least(i_state[e].age, bound_r));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      owed[e] = due_r[e] && !i_alloc_prev[e] && i_state[e].valid && !i_state[e].seen &&
          !free_sel_r[e] && !rep_onehot_r[e];
    end
  end

  // ---------------------------------------------------------------------
  // Free pick, a cycle ahead, never an entry that still owes a report

  logic   [     ENTRIES-1:0] free_cand;
  logic   [     ENTRIES-1:0] free_pick;
  // verilator lint_off UNUSEDSIGNAL
  entry_t                    free_state;
  // verilator lint_on UNUSEDSIGNAL
  trk_id_t                   free_id;
  logic                      free_hold;
  logic                      free_r;
  trk_id_t                   free_id_r;
  logic                      free_err_r;
  logic                      free_claim_r;
  logic   [MAX_SET_BITS-1:0] free_set_r;
  logic                      free_quota_r;
  part_t                     free_part_r;
  logic                      free_io_r;
  logic                      free_maint_r;
  logic                      free_short_r;
  logic   [     ENTRIES-1:0] detach_only;
  logic                      detach_r;

  // Pick an atomic that leaves its line early through the same register,
  // so its successor and its set release take the paths of a free
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      detach_only[e] = i_cond[e].detach_ready && !i_cond[e].free_ready;
      free_cand[e] = (i_cond[e].free_ready || i_cond[e].detach_ready) && !free_sel_r[e] &&
          !owed[e] && !rep_onehot_r[e];
    end
    free_pick  = ENTRIES'(lowest(entry_vec_t'(free_cand)));
    free_state = select_entry(entry_vec_t'(free_pick), entries_t'(i_state));
    free_id    = encode(entry_vec_t'(free_pick));
  end

  // Hold frees while a new timeout reaches the flags. The hold gates the
  // registered pick rather than the candidates, because the timeout comes
  // straight from a port and the pick is a long chain.
  assign free_hold = changed_r || i_trk_timeout != timeout_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_sel_r   <= '0;
      free_r       <= 1'b0;
      free_claim_r <= 1'b0;
      free_quota_r <= 1'b0;
      free_io_r    <= 1'b0;
      free_maint_r <= 1'b0;
      detach_r     <= 1'b0;
    end else begin
      free_sel_r   <= free_hold ? '0 : free_pick;
      detach_r     <= !free_hold && (free_pick & detach_only) != '0;
      free_r       <= !free_hold && free_cand != '0;
      free_claim_r <= !free_hold && (free_state.claim || free_state.withhold ||
          ((set_end_r | hold_set_r) & free_pick) != '0);
      free_quota_r <= !free_hold && free_state.quota;
      free_io_r    <= !free_hold && int'(free_state.src) == ADM_SRC_IO;
      free_maint_r <= !free_hold && int'(free_state.src) == ADM_SRC_MAINT;
    end
    free_set_r  <= free_state.set;
    free_part_r <= free_state.part;
    free_id_r   <= free_id;
    free_err_r  <= free_state.err_grant || free_state.data_err;
    free_short_r <= free_state.load_short;
  end

  assign o_free_sel      = detach_r ? '0 : free_sel_r;
  assign o_detach_sel    = detach_r ? free_sel_r : '0;
  assign o_free          = free_r && !detach_r;
  assign o_free_quota    = free_quota_r;
  assign o_free_part     = free_part_r;
  assign o_free_io       = free_io_r;
  assign o_release_valid = free_r && free_claim_r;
  assign o_release_set   = free_set_r;
  assign o_free_maint    = free_maint_r;
  assign o_mnt_done      = o_free && free_maint_r;
  assign o_mnt_short     = o_free && free_maint_r && free_short_r;
  assign o_io_done_valid = o_free && free_io_r;
  assign o_io_done_entry = free_id_r;
  assign o_io_done_err   = free_err_r;

  // ---------------------------------------------------------------------
  // Timeout reports, round-robin over the entries that owe one. A report is
  // checked again against the timeout of the cycle it goes out in, and is
  // dropped if a new timeout no longer covers it.

  logic     [ENTRIES-1:0] rep_above_r;
  logic     [ENTRIES-1:0] owed_free;
  logic     [ENTRIES-1:0] owed_live;
  logic     [ENTRIES-1:0] rep_class;
  logic                   rep_free_turn_r;
  logic     [ENTRIES-1:0] rep_pick;
  logic                   rep_load;
  logic                   rep_live;
  logic                   rep_send;
  // verilator lint_off UNUSEDSIGNAL
  entry_t                 rep_state;
  // verilator lint_on UNUSEDSIGNAL
  trk_id_t                rep_id;
  logic                   rep_valid_r;
  logic     [       31:0] rep_age_r;
  err_evt_t               rep_r;

  assign rep_live = rep_valid_r && i_trk_timeout != '0 && (i_trk_timeout == 32'd1 || at_least(
      rep_age_r, i_trk_timeout - 32'd1
  ));
  assign rep_send = rep_live && !i_err_busy;

  // Alternate between entries that wait only for their report to free and
  // the others, so neither frees nor live reports stall
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      owed_free[e] = owed[e] && i_cond[e].free_ready;
    end
    owed_live = owed & ~owed_free;
    rep_class = (owed_free != '0 && (rep_free_turn_r || owed_live == '0)) ? owed_free : owed_live;
    rep_pick = ENTRIES'(round_robin(entry_vec_t'(rep_class), entry_vec_t'(rep_above_r)));
    rep_load = owed != '0 && (!rep_live || rep_send);
    rep_state = select_entry(entry_vec_t'(rep_pick), entries_t'(i_state));
    rep_id = encode(entry_vec_t'(rep_pick));
  end

  assign o_seen = rep_send ? rep_onehot_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_valid_r     <= 1'b0;
      rep_onehot_r    <= '0;
      rep_above_r     <= '0;
      rep_free_turn_r <= 1'b1;
      rep_age_r       <= '0;
      rep_r           <= '0;
    end else if (rep_load) begin
      rep_valid_r     <= 1'b1;
      rep_onehot_r    <= rep_pick;
      rep_free_turn_r <= rep_class != owed_free;
      rep_above_r     <= ~((rep_pick << 1) - 1'b1);
      rep_age_r       <= rep_state.age;
      rep_r.kind      <= ERR_TRK_TIMEOUT;
      rep_r.addr      <= rep_state.addr;
      rep_r.info      <= 16'({2'(BANK_ID), rep_id});
    end else if (!rep_live || rep_send) begin
      rep_valid_r  <= 1'b0;
      rep_onehot_r <= '0;
    end
  end

  assign o_report_valid = rep_live;
  assign o_report       = rep_r;

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_free_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(free_pick));

  a_report_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(rep_pick));

  a_hold_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hold_pick));

  a_wake_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_wake_level & ~(hold_rsp_r | hold_tok_r | hold_wb_r)) == '0);

  a_one_wb_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hold_wb_r));

  a_one_set_holder :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hold_set_r));

  // At most one holder for each core's response slots and each partition's
  // tokens
  for (genvar c = 0; c < NUM_CORES; c++) begin : g_one_rsp_holder
    logic [ENTRIES-1:0] of_core;

    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        of_core[e] = hold_rsp_r[e] && int'(i_state[e].src[CORE_ID_WIDTH-1:0]) == c;
      end
    end

    a_one_rsp_holder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(of_core));
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_one_tok_holder
    logic [ENTRIES-1:0] of_part;

    always_comb begin
      for (int e = 0; e < ENTRIES; e++) begin
        of_part[e] = hold_tok_r[e] && int'(i_state[e].part) == p;
      end
    end

    a_one_tok_holder :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(of_part));
  end

  logic [ENTRIES-1:0] live;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      live[e] = i_state[e].valid;
    end
  end

  a_holder_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    ((hold_rsp_r | hold_tok_r | hold_wb_r | hold_set_r) & ~live) == '0);
`endif

endmodule
