// Tracker waits, frees and timeout check

module gw_trk_wait
  import gw_pkg::*;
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
    input logic        [ENTRIES-1:0] i_alloc,

    // Resources that waiting entries watch
    input logic [NUM_PARTS-1:0] i_tok_avail,
    input logic [NUM_CORES-1:0] i_rsp_slot_avail,
    input logic                 i_wb_slot_avail,

    // Timeout, and a report of another kind in this cycle
    input logic [31:0] i_trk_timeout,
    input logic        i_err_busy,

    output logic [  ENTRIES-1:0] o_wake_level,
    output logic [NUM_PARTS-1:0] o_tok_wait,

    // Entry that frees in this cycle, picked in the previous one
    output logic  [     ENTRIES-1:0] o_free_sel,
    output logic                     o_free,
    output logic                     o_free_quota,
    output part_t                    o_free_part,
    output logic                     o_free_io,
    output logic                     o_release_valid,
    output logic  [MAX_SET_BITS-1:0] o_release_set,
    output logic                     o_mnt_done,

    // Done report of an I/O entry, sent as it frees
    output logic    o_io_done_valid,
    output trk_id_t o_io_done_entry,
    output logic    o_io_done_err,

    // Timeout reports
    output logic     [ENTRIES-1:0] o_seen,
    output logic                   o_report_valid,
    output err_evt_t               o_report
);

  function automatic logic [ENTRIES-1:0] lowest(logic [ENTRIES-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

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
  // Level waits

  logic [ENTRIES-1:0] level_ready;

  always_comb begin
    o_tok_wait = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      level_ready[e] = (i_cond[e].wait_token && i_tok_avail[i_state[e].part]) ||
          (i_cond[e].wait_rsp && i_rsp_slot_avail[i_state[e].src[CORE_ID_WIDTH-1:0]]) ||
          (i_cond[e].wait_wb && i_wb_slot_avail);
      if (i_cond[e].wait_token) begin
        o_tok_wait[i_state[e].part] = 1'b1;
      end
    end
    o_wake_level = lowest(level_ready);
  end

  // ---------------------------------------------------------------------
  // Timeout flags: age in the next cycle at least the timeout

  logic [ENTRIES-1:0] due_r;
  logic [ENTRIES-1:0] alloc_d_r;
  logic [ENTRIES-1:0] owed;
  logic [       31:0] timeout_r;
  logic [       31:0] bound_r;
  logic               short_r;
  logic               changed_r;
  logic [ENTRIES-1:0] free_sel_r;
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
      alloc_d_r <= '0;
    end else begin
      timeout_r <= i_trk_timeout;
      bound_r   <= i_trk_timeout - 32'd2;
      short_r   <= i_trk_timeout <= 32'd2;
      changed_r <= i_trk_timeout != timeout_r;
      alloc_d_r <= i_alloc;
      for (int e = 0; e < ENTRIES; e++) begin
        due_r[e] <= timeout_r != '0 && (short_r || at_least(i_state[e].age, bound_r));
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      owed[e] = due_r[e] && !alloc_d_r[e] && i_state[e].valid && !i_state[e].seen &&
          !free_sel_r[e] && !rep_onehot_r[e];
    end
  end

  // ---------------------------------------------------------------------
  // Free pick, a cycle ahead, never an entry that still owes a report

  logic   [     ENTRIES-1:0] free_cand;
  logic   [     ENTRIES-1:0] free_pick;
  entry_t                    free_state;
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

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      free_cand[e] = i_cond[e].free_ready && !free_sel_r[e] && !owed[e] && !rep_onehot_r[e];
    end
    free_pick  = lowest(free_cand);
    free_state = '0;
    free_id    = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (free_pick[e]) begin
        free_state = free_state | i_state[e];
        free_id    = free_id | TRK_ID_WIDTH'(e);
      end
    end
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
    end else begin
      free_sel_r   <= free_hold ? '0 : free_pick;
      free_r       <= !free_hold && free_cand != '0;
      free_claim_r <= !free_hold && free_state.claim;
      free_quota_r <= !free_hold && free_state.quota;
      free_io_r    <= !free_hold && int'(free_state.src) == ADM_SRC_IO;
      free_maint_r <= !free_hold && int'(free_state.src) == ADM_SRC_MAINT;
    end
    free_set_r  <= free_state.set;
    free_part_r <= free_state.part;
    free_id_r   <= free_id;
    free_err_r  <= free_state.err_grant || free_state.data_err;
  end

  assign o_free_sel      = free_sel_r;
  assign o_free          = free_r;
  assign o_free_quota    = free_quota_r;
  assign o_free_part     = free_part_r;
  assign o_free_io       = free_io_r;
  assign o_release_valid = free_r && free_claim_r;
  assign o_release_set   = free_set_r;
  assign o_mnt_done      = free_r && free_maint_r;
  assign o_io_done_valid = free_r && free_io_r;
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
  entry_t                 rep_state;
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
    rep_pick = ((rep_class & rep_above_r) != '0) ? lowest(rep_class & rep_above_r) :
        lowest(rep_class);
    rep_load = owed != '0 && (!rep_live || rep_send);
    rep_state = '0;
    rep_id = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (rep_pick[e]) begin
        rep_state = rep_state | i_state[e];
        rep_id    = rep_id | TRK_ID_WIDTH'(e);
      end
    end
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

  a_level_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_wake_level));
`endif

endmodule
