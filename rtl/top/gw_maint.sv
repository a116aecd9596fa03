// Maintenance engine

module gw_maint
  import gw_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS,
    parameter int MNT_INTERVAL_WIDTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Command from the control registers, held while it runs
    input  logic                                i_start,
    input  logic       [      MNT_OP_WIDTH-1:0] i_op,
    input  logic       [                   1:0] i_range,
    input  line_addr_t                          i_addr_start,
    input  line_addr_t                          i_addr_end,
    input  logic       [      MAX_SET_BITS-1:0] i_set_first,
    input  logic       [      MAX_SET_BITS-1:0] i_set_last,
    input  logic       [      WAY_ID_WIDTH-1:0] i_way_first,
    input  logic       [      WAY_ID_WIDTH-1:0] i_way_last,
    input  logic       [         NUM_BANKS-1:0] i_banks,
    input  logic       [MNT_INTERVAL_WIDTH-1:0] i_interval,
    output logic                                o_issue,
    output logic                                o_done,
    output logic                                o_short,

    // Maintenance source of each bank's admission arbiter
    output logic     [NUM_BANKS-1:0] o_adm_valid,
    output adm_msg_t                 o_adm,
    input  logic     [NUM_BANKS-1:0] i_adm_grant,
    input  logic     [NUM_BANKS-1:0] i_line_done,
    input  logic     [NUM_BANKS-1:0] i_line_short,

    // Writeback slot events of each bank
    input logic [NUM_BANKS-1:0]                    i_wb_slot_alloc,
    input logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wb_slot_id,
    input logic [NUM_BANKS-1:0]                    i_wb_commit_valid,
    input logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wb_commit_slot,
    input logic [NUM_BANKS-1:0]                    i_wb_commit_drop,
    input logic [NUM_BANKS-1:0]                    i_wb_resp_valid,
    input logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wb_resp_slot
);

  localparam int SET_BITS = $clog2(SETS);
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int OPEN_MAX = NUM_BANKS * TRK_POOL_SIZE;
  localparam int OPEN_WIDTH = $clog2(OPEN_MAX + 1);
  localparam int DONE_WIDTH = $clog2(NUM_BANKS + 1);

  localparam logic [1:0] RANGE_ADDRESS = 2'd0;
  localparam logic [1:0] RANGE_WHOLE = 2'd2;
  localparam logic [MNT_OP_WIDTH-1:0] CMD_CLEAN = MNT_OP_WIDTH'(1);
  localparam logic [MNT_OP_WIDTH-1:0] CMD_INVAL = MNT_OP_WIDTH'(2);
  localparam logic [MNT_OP_WIDTH-1:0] CMD_FLUSH = MNT_OP_WIDTH'(3);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_ISSUE = 2'd1,
    ST_DRAIN = 2'd2,
    ST_WRITES = 2'd3
  } state_e;

  typedef logic [MAX_SET_BITS-1:0] set_t;
  typedef logic [WAY_ID_WIDTH-1:0] way_t;
  typedef logic [BANK_BITS-1:0] bank_t;
  typedef logic [MNT_INTERVAL_WIDTH-1:0] interval_t;
  typedef logic [NUM_BANKS-1:0][WB_BUF_LINES-1:0] slots_t;

  // First selected bank above a bank, if any
  function automatic logic [BANK_BITS:0] bank_after(logic [NUM_BANKS-1:0] mask, bank_t bank);
    logic [BANK_BITS:0] found;
    found = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b] && b > int'(bank)) begin
        found = {1'b1, bank_t'(b)};
      end
    end
    return found;
  endfunction

  function automatic bank_t bank_lowest(logic [NUM_BANKS-1:0] mask);
    bank_t found;
    found = '0;
    for (int b = NUM_BANKS - 1; b >= 0; b--) begin
      if (mask[b]) begin
        found = bank_t'(b);
      end
    end
    return found;
  endfunction

  // Line address of a set and way operation. Its bank bits name the next
  // bank, so in the tracker's line CAM it never meets a line of its own bank
  // and is chained only behind set and way operations of the same set.
  function automatic line_addr_t way_line(set_t set, bank_t bank);
    line_addr_t line;
    line = '0;
    for (int b = 0; b < SET_BITS; b++) begin
      line[BANK_ID_WIDTH+b] = set[b];
    end
    line[BANK_ID_WIDTH-1:0] = bank + 1'b1;
    return line;
  endfunction

  // ---------------------------------------------------------------------
  // Command state

  state_e                                      state_r;
  state_e                                      state_nxt;
  bank_op_e                                    op_r;
  logic                                        by_way_r;
  logic                                        writes_r;
  line_addr_t                                  line_r;
  line_addr_t                                  line_end_r;
  set_t                                        set_r;
  set_t                                        set_last_r;
  way_t                                        way_r;
  way_t                                        way_first_r;
  way_t                                        way_last_r;
  bank_t                                       bank_r;
  logic       [         NUM_BANKS-1:0]         banks_r;
  logic       [         NUM_BANKS-1:0]         valid_r;
  logic       [         NUM_BANKS-1:0]         valid_nxt;
  interval_t                                   since_r;
  interval_t                                   since_nxt;
  logic       [        OPEN_WIDTH-1:0]         open_r;
  logic                                        issue_r;
  logic                                        done_r;
  logic                                        short_r;
  slots_t                                      slot_open_r;
  slots_t                                      slot_wait_r;

  logic                                        grant;
  logic                                        last;
  logic                                        wrap_way;
  logic       [           BANK_BITS:0]         bank_up;
  bank_t                                       bank_adv;
  way_t                                        way_adv;
  set_t                                        set_adv;
  line_addr_t                                  line_adv;
  bank_t                                       cur_bank;
  bank_t                                       adv_bank;
  interval_t                                   interval;
  logic                                        spaced;
  logic       [        DONE_WIDTH-1:0]         done_count;
  slots_t                                      slot_set;
  slots_t                                      slot_clear;

  assign grant    = (i_adm_grant & valid_r) != '0;
  assign interval = (i_interval == '0) ? interval_t'(1) : i_interval;

  // Count cycles since the last grant, saturating
  assign since_nxt = grant ? interval_t'(1) : ((since_r == '1) ? since_r : since_r + 1'b1);
  assign spaced = since_nxt >= interval;

  // Step to the next line, or to the next bank, way and set
  always_comb begin
    bank_up  = bank_after(banks_r, bank_r);
    wrap_way = !bank_up[BANK_BITS];
    bank_adv = wrap_way ? bank_lowest(banks_r) : bank_up[BANK_BITS-1:0];
    way_adv  = way_r;
    set_adv  = set_r;
    if (wrap_way) begin
      way_adv = (way_r == way_last_r) ? way_first_r : way_r + 1'b1;
      if (way_r == way_last_r) begin
        set_adv = set_r + 1'b1;
      end
    end
    line_adv = line_r + 1'b1;
    if (by_way_r) begin
      last = set_r == set_last_r && way_r == way_last_r && wrap_way;
    end else begin
      last = line_r == line_end_r;
    end
    cur_bank = by_way_r ? bank_r : line_r[BANK_BITS-1:0];
    adv_bank = by_way_r ? bank_adv : line_adv[BANK_BITS-1:0];
  end

  // Sequence the command
  always_comb begin
    state_nxt = state_r;
    valid_nxt = valid_r;
    unique case (state_r)
      ST_IDLE: begin
        valid_nxt = '0;
        if (i_start) begin
          state_nxt = ST_ISSUE;
        end
      end
      ST_ISSUE: begin
        if (grant) begin
          valid_nxt = '0;
          if (last) begin
            state_nxt = ST_DRAIN;
          end else if (spaced) begin
            valid_nxt = NUM_BANKS'(1) << adv_bank;
          end
        end else if (valid_r == '0 && spaced) begin
          valid_nxt = NUM_BANKS'(1) << cur_bank;
        end
      end
      ST_DRAIN: begin
        if (open_r == '0) begin
          state_nxt = writes_r ? ST_WRITES : ST_IDLE;
        end
      end
      default: begin
        if (slot_wait_r == '0) begin
          state_nxt = ST_IDLE;
        end
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      valid_r <= '0;
      since_r <= '1;
      issue_r <= 1'b0;
      done_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      valid_r <= valid_nxt;
      since_r <= since_nxt;
      issue_r <= grant;
      done_r  <= state_r != ST_IDLE && state_nxt == ST_IDLE;
    end
  end

  // Load the command and advance it on each grant
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_r        <= OP_MNT_CLEAN;
      by_way_r    <= 1'b0;
      writes_r    <= 1'b0;
      line_r      <= '0;
      line_end_r  <= '0;
      set_r       <= '0;
      set_last_r  <= '0;
      way_r       <= '0;
      way_first_r <= '0;
      way_last_r  <= '0;
      bank_r      <= '0;
      banks_r     <= '0;
    end else if (state_r == ST_IDLE && i_start) begin
      unique case (i_op)
        CMD_CLEAN: op_r <= OP_MNT_CLEAN;
        CMD_INVAL: op_r <= OP_MNT_INVAL;
        CMD_FLUSH: op_r <= OP_MNT_FLUSH;
        default:   op_r <= OP_MNT_LOAD;
      endcase
      by_way_r   <= i_range != RANGE_ADDRESS;
      writes_r   <= i_op != CMD_INVAL;
      line_r     <= i_addr_start;
      line_end_r <= i_addr_end;
      if (i_range == RANGE_WHOLE) begin
        set_r       <= '0;
        set_last_r  <= set_t'(SETS - 1);
        way_r       <= '0;
        way_first_r <= '0;
        way_last_r  <= way_t'(WAYS - 1);
        bank_r      <= '0;
        banks_r     <= '1;
      end else begin
        set_r       <= i_set_first;
        set_last_r  <= i_set_last;
        way_r       <= i_way_first;
        way_first_r <= i_way_first;
        way_last_r  <= i_way_last;
        bank_r      <= bank_lowest(i_banks);
        banks_r     <= i_banks;
      end
    end else if (grant && !last) begin
      line_r <= line_adv;
      set_r  <= set_adv;
      way_r  <= way_adv;
      bank_r <= bank_adv;
    end
  end

  // Build the line operation
  always_comb begin
    o_adm        = '0;
    o_adm.op     = op_r;
    o_adm.addr   = by_way_r ? way_line(set_r, bank_r) : line_r;
    o_adm.by_way = by_way_r;
    o_adm.way    = way_r;
  end

  assign o_adm_valid = valid_r;
  assign o_issue     = issue_r;
  assign o_done      = done_r;

  // ---------------------------------------------------------------------
  // Line operations in the banks

  always_comb begin
    done_count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      done_count = done_count + DONE_WIDTH'(i_line_done[b]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= '0;
    end else begin
      open_r <= open_r + OPEN_WIDTH'(grant) - OPEN_WIDTH'(done_count);
    end
  end

  // Pass on the short Loads of every bank. A short report comes with its line
  // operation's done, so it reaches the control block before the command's
  // completion, which follows the last done by two cycles or more.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      short_r <= 1'b0;
    end else begin
      short_r <= i_line_short != '0;
    end
  end

  assign o_short = short_r;

  // ---------------------------------------------------------------------
  // Writeback slots awaiting their write response

  // Follow every slot from its allocation to its response or its drop. When
  // the last line operation has ended, the slots then open are the ones the
  // command must see answered.
  always_comb begin
    slot_set   = '0;
    slot_clear = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (i_wb_slot_alloc[b]) begin
        slot_set[b][i_wb_slot_id[b]] = 1'b1;
      end
      if (i_wb_commit_valid[b] && i_wb_commit_drop[b]) begin
        slot_clear[b][i_wb_commit_slot[b]] = 1'b1;
      end
      if (i_wb_resp_valid[b]) begin
        slot_clear[b][i_wb_resp_slot[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_open_r <= '0;
      slot_wait_r <= '0;
    end else begin
      slot_open_r <= (slot_open_r & ~slot_clear) | slot_set;
      if (state_r == ST_DRAIN && state_nxt == ST_WRITES) begin
        slot_wait_r <= slot_open_r & ~slot_clear;
      end else begin
        slot_wait_r <= slot_wait_r & ~slot_clear;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  interval_t raise_interval_r;
  adm_msg_t  adm_last_r;

  always_ff @(posedge i_clk) begin
    if ((valid_r == '0 || grant) && valid_nxt != '0) begin
      raise_interval_r <= interval;
    end
    adm_last_r <= o_adm;
  end

  a_valid_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(valid_r));

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    valid_r != '0 && !grant |=> valid_r == $past(valid_r) && o_adm == adm_last_r)
  else $error("maintenance request withdrawn or changed before its grant");

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_adm_grant & ~valid_r) == '0)
  else $error("maintenance grant without a request");

  a_rate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) grant |-> since_r >= raise_interval_r)
  else $error("maintenance line operations closer than the interval");

  a_line_done_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(done_count) <= 32'(open_r))
  else $error("maintenance line operation ended that was never issued");

  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(open_r) <= OPEN_MAX);

  a_idle_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == ST_IDLE |-> valid_r == '0 && open_r == '0 && !grant);

  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("maintenance command started while one runs");

  a_short_with_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_line_short & ~i_line_done) == '0)
  else $error("short report without its line operation's done");

  a_short_from_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_line_short != '0 |-> op_r == OP_MNT_LOAD && state_r != ST_IDLE)
  else $error("short report outside a Load");

  a_short_before_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) short_r |-> !done_r)
  else $error("short report at the command's completion");

  a_slot_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_set & slot_open_r) == '0)
  else $error("writeback slot allocated twice");

  a_slot_release_open :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_clear & ~slot_open_r) == '0)
  else $error("writeback slot released that was not allocated");

  a_wait_subset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (slot_wait_r & ~slot_open_r) == '0);
`endif

endmodule
