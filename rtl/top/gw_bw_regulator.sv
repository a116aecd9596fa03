// Memory bandwidth regulator

module gw_bw_regulator
  import gw_pkg::*;
#(
    parameter int BW_WIDTH = 16,
    parameter int SPARE_LINES = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // Budget of each partition
    input logic [NUM_PARTS-1:0]               i_bw_unlimited,
    input logic [NUM_PARTS-1:0][BW_WIDTH-1:0] i_bw_rate,
    input logic [NUM_PARTS-1:0][BW_WIDTH-1:0] i_bw_burst,

    // Token stocks of the banks
    output logic  [NUM_BANKS-1:0][NUM_PARTS-1:0] o_tok_avail,
    output logic  [NUM_BANKS-1:0][NUM_PARTS-1:0] o_tok_own,
    input  logic  [NUM_BANKS-1:0]                i_tok_spend,
    input  part_t [NUM_BANKS-1:0]                i_tok_part,
    input  logic  [NUM_BANKS-1:0][NUM_PARTS-1:0] i_tok_wait,

    // Writebacks committed to memory
    input logic  [NUM_BANKS-1:0] i_wb_commit_valid,
    input logic  [NUM_BANKS-1:0] i_wb_commit_drop,
    input part_t [NUM_BANKS-1:0] i_wb_commit_part,
    input logic  [NUM_BANKS-1:0] i_wb_commit_paid
);

  // Levels count 1/1024 of a line, so a rate in lines per 1024 cycles is
  // added as it is every cycle. The integer part keeps four bits beyond the
  // burst for writeback debt, and charges stop once the debt passes 2^19
  // lines, so the level never wraps.
  localparam int FRAC_BITS = 10;
  localparam int INT_BITS = BW_WIDTH + 4;
  localparam int LEVEL_WIDTH = 1 + INT_BITS + FRAC_BITS;
  localparam int CONSUME_WIDTH = $clog2(NUM_BANKS + 2);
  localparam int HELD_WIDTH = $clog2(NUM_BANKS + 1);
  localparam int SPARE_IN_WIDTH = BW_WIDTH + $clog2(NUM_PARTS);
  localparam int SPARE_WIDTH = SPARE_IN_WIDTH + 2;
  localparam int BANK_BITS = $clog2(NUM_BANKS);
  localparam int PAIRS = NUM_PARTS / 2;
  localparam int QUADS = NUM_PARTS / 4;

  typedef logic signed [LEVEL_WIDTH-1:0] level_t;
  typedef logic signed [INT_BITS:0] whole_t;
  typedef logic [SPARE_WIDTH-1:0] spare_t;
  typedef logic [BANK_BITS-1:0] bank_id_t;

  localparam spare_t SPARE_CAP = spare_t'(SPARE_LINES) << FRAC_BITS;
  localparam spare_t SPARE_ONE = spare_t'(1) << FRAC_BITS;

  // Pick the first request at or after a pointer
  function automatic logic [NUM_BANKS-1:0] pick_bank(logic [NUM_BANKS-1:0] request,
                                                     bank_id_t pointer);
    logic [NUM_BANKS-1:0] grant;
    grant = '0;
    for (int step = NUM_BANKS - 1; step >= 0; step--) begin
      if (request[BANK_BITS'(32'(pointer)+step)]) begin
        grant = '0;
        grant[BANK_BITS'(32'(pointer)+step)] = 1'b1;
      end
    end
    return grant;
  endfunction

  function automatic logic [NUM_PARTS-1:0] pick_part(logic [NUM_PARTS-1:0] request, part_t pointer);
    logic [NUM_PARTS-1:0] grant;
    grant = '0;
    for (int step = NUM_PARTS - 1; step >= 0; step--) begin
      if (request[PART_WIDTH'(32'(pointer)+step)]) begin
        grant = '0;
        grant[PART_WIDTH'(32'(pointer)+step)] = 1'b1;
      end
    end
    return grant;
  endfunction

  // ---------------------------------------------------------------------
  // Budgets and waits

  // Register the budgets and the bank waits, which come from far away. A
  // budget write therefore acts one cycle later than the register shows.
  logic [NUM_PARTS-1:0]                bw_unlimited_r;
  logic [NUM_PARTS-1:0][ BW_WIDTH-1:0] bw_rate_r;
  logic [NUM_PARTS-1:0][ BW_WIDTH-1:0] bw_burst_r;
  logic [NUM_BANKS-1:0][NUM_PARTS-1:0] tok_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bw_unlimited_r <= '1;
      bw_rate_r      <= '0;
      bw_burst_r     <= '0;
      tok_wait_r     <= '0;
    end else begin
      bw_unlimited_r <= i_bw_unlimited;
      bw_rate_r      <= i_bw_rate;
      bw_burst_r     <= i_bw_burst;
      tok_wait_r     <= i_tok_wait;
    end
  end

  logic [NUM_PARTS-1:0] waits_any;

  // Find the partitions with a miss waiting in some bank
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      waits_any[p] = 1'b0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        waits_any[p] = waits_any[p] || tok_wait_r[b][p];
      end
    end
  end

  // ---------------------------------------------------------------------
  // State

  level_t   [NUM_PARTS-1:0]                level_r;
  logic     [NUM_PARTS-1:0]                full_r;
  logic     [NUM_PARTS-1:0]                over_r;
  logic     [NUM_BANKS-1:0][NUM_PARTS-1:0] stock_r;
  logic     [NUM_BANKS-1:0][NUM_PARTS-1:0] lent_r;
  logic     [NUM_BANKS-1:0][NUM_PARTS-1:0] parked_r;
  bank_id_t [NUM_PARTS-1:0]                bank_ptr_r;
  part_t                                   spare_ptr_r;
  spare_t                                  spare_r;
  logic                                    spare_over_r;

  level_t   [NUM_PARTS-1:0]                cap;
  logic     [NUM_PARTS-1:0]                own_avail;
  logic     [NUM_PARTS-1:0]                floor_hit;

  // Read the level of each bucket
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      cap[p]       = level_t'(bw_burst_r[p]) <<< FRAC_BITS;
      own_avail[p] = !level_r[p][LEVEL_WIDTH-1] && level_r[p][LEVEL_WIDTH-2:FRAC_BITS] != '0;
      floor_hit[p] = level_r[p][LEVEL_WIDTH-1:LEVEL_WIDTH-2] == 2'b10;
    end
  end

  // ---------------------------------------------------------------------
  // Hand tokens to the bank stocks

  logic [NUM_BANKS-1:0][NUM_PARTS-1:0] spend_hit;
  logic [NUM_BANKS-1:0][NUM_PARTS-1:0] own_give;
  logic [NUM_BANKS-1:0][NUM_PARTS-1:0] spare_give;
  logic [NUM_PARTS-1:0]                own_give_any;
  logic [NUM_PARTS-1:0]                spare_want;
  logic [NUM_PARTS-1:0]                spare_part;
  logic                                spare_avail;
  logic                                spare_give_any;

  assign spare_avail = spare_r >= SPARE_ONE;

  always_comb begin
    logic [NUM_BANKS-1:0] empty;
    logic [NUM_BANKS-1:0] waiting;
    logic [NUM_BANKS-1:0] chosen;

    // Decode the spends
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        spend_hit[b][p] = i_tok_spend[b] && i_tok_part[b] == part_t'(p);
      end
    end

    // Give one own token per partition, to a waiting bank first
    own_give   = '0;
    spare_want = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        empty[b]   = !stock_r[b][p];
        waiting[b] = !stock_r[b][p] && tok_wait_r[b][p];
      end
      chosen = pick_bank(waiting != '0 ? waiting : empty, bank_ptr_r[p]);
      own_give_any[p] = !bw_unlimited_r[p] && own_avail[p] && empty != '0;
      spare_want[p] = !bw_unlimited_r[p] && !own_avail[p] && waiting != '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        own_give[b][p] = own_give_any[p] && chosen[b];
      end
    end

    // Lend one spare token per cycle to a waiting partition without its own
    spare_part = pick_part(spare_avail ? spare_want : '0, spare_ptr_r);
    spare_give_any = spare_part != '0;
    spare_give = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        waiting[b] = !stock_r[b][p] && tok_wait_r[b][p];
      end
      chosen = pick_bank(waiting, bank_ptr_r[p]);
      for (int b = 0; b < NUM_BANKS; b++) begin
        spare_give[b][p] = spare_part[p] && chosen[b];
      end
    end
  end

  // Advance the pointers past the last bank and partition served
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_ptr_r  <= '0;
      spare_ptr_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (own_give[b][p] || spare_give[b][p]) begin
            bank_ptr_r[p] <= BANK_BITS'(b + 1);
          end
        end
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (spare_part[p]) begin
          spare_ptr_r <= PART_WIDTH'(p + 1);
        end
      end
    end
  end

  // Fill, spend and clear the stocks. A stock of an unlimited partition
  // stays empty, because its banks never wait. An own token is parked when
  // no miss of its partition waits, and a wait in any bank takes every
  // token of the partition out of the parked ones for good.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stock_r  <= '0;
      lent_r   <= '0;
      parked_r <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int p = 0; p < NUM_PARTS; p++) begin
          if (bw_unlimited_r[p]) begin
            stock_r[b][p] <= 1'b0;
          end else if (own_give[b][p] || spare_give[b][p]) begin
            stock_r[b][p]  <= 1'b1;
            lent_r[b][p]   <= spare_give[b][p];
            parked_r[b][p] <= own_give[b][p] && !waits_any[p];
          end else begin
            if (spend_hit[b][p]) begin
              stock_r[b][p] <= 1'b0;
            end
            if (waits_any[p]) begin
              parked_r[b][p] <= 1'b0;
            end
          end
        end
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_avail
    assign o_tok_avail[b] = stock_r[b] | bw_unlimited_r;
    assign o_tok_own[b]   = (stock_r[b] & ~lent_r[b]) | bw_unlimited_r;
  end

  // ---------------------------------------------------------------------
  // Buckets

  logic  [NUM_BANKS-1:0] commit_r;
  part_t [NUM_BANKS-1:0] commit_part_r;

  // Register the writebacks, which are charged a cycle late. A paid
  // writeback already spent a token in its bank's commit stage and is
  // not charged again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_r <= '0;
    end else begin
      commit_r <= i_wb_commit_valid & ~i_wb_commit_drop & ~i_wb_commit_paid;
    end
    commit_part_r <= i_wb_commit_part;
  end

  logic   [NUM_PARTS-1:0][CONSUME_WIDTH-1:0] consume;
  logic   [NUM_PARTS-1:0][CONSUME_WIDTH-1:0] charged;
  logic   [NUM_PARTS-1:0][   HELD_WIDTH-1:0] parked;
  logic   [NUM_PARTS-1:0][   HELD_WIDTH-1:0] parked_spent;
  level_t [NUM_PARTS-1:0]                    level_nxt;
  logic   [NUM_PARTS-1:0]                    cut;

  // Count the tokens leaving each bucket and the writebacks among them,
  // and the parked tokens in the stocks and those spent in this cycle
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      charged[p] = '0;
      parked[p]  = '0;
      parked_spent[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (commit_r[b] && commit_part_r[b] == part_t'(p) && !floor_hit[p]) begin
          charged[p] = charged[p] + 1'b1;
        end
        parked[p] = parked[p] + HELD_WIDTH'(stock_r[b][p] && parked_r[b][p]);
        parked_spent[p] = parked_spent[p] +
            HELD_WIDTH'(spend_hit[b][p] && stock_r[b][p] && parked_r[b][p]);
      end
      consume[p] = charged[p] + CONSUME_WIDTH'(own_give_any[p]);
    end
  end

  // Fill a bucket that is not full, cut one that went over its burst and is
  // still over it, and hold an unlimited one full. The full and over flags
  // are registered without the gain of their cycle, so a bucket can pass its
  // burst by two cycles of gain before it is cut. A level that a token took
  // back under the burst is kept, since at BURST 1 a token leaves in the very
  // cycle the level passes the burst. Both sums are formed and the compare
  // picks one, to keep it off the adder's path.
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      level_t gain;
      level_t spent;
      level_t from_cap;
      level_t from_level;
      gain = full_r[p] ? '0 : level_t'(bw_rate_r[p]);
      spent = level_t'(consume[p]) <<< FRAC_BITS;
      from_cap = cap[p] + gain - spent;
      from_level = level_r[p] + gain - spent;
      cut[p] = over_r[p] && level_r[p] > cap[p];
      level_nxt[p] = cut[p] ? from_cap : from_level;
      if (bw_unlimited_r[p]) begin
        level_nxt[p] = cap[p];
      end
    end
  end

  typedef logic signed [4:0] small_t;

  whole_t [NUM_PARTS-1:0]              above_burst;
  small_t [NUM_PARTS-1:0]              full_need;
  logic   [NUM_PARTS-1:0][2**HELD_WIDTH-1:0] full_if_spent;
  logic   [NUM_PARTS-1:0]              full_nxt;

  // A bucket is full when its whole lines, after any cut, still reach the
  // burst once this cycle's tokens have left, with its parked tokens counted
  // while none of its misses waits. Parked tokens in banks that its misses
  // do not reach would otherwise keep a waiting partition full. The level
  // against the burst is formed from registers alone. Spends of parked
  // tokens come late from the banks' commit stages, so the flag is formed
  // for every value of their count, which then only picks one.
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic sign_run;
      above_burst[p] = cut[p] ? '0 : whole_t'(level_r[p] >>> FRAC_BITS) - whole_t'(bw_burst_r[p]);
      full_need[p] = waits_any[p] ? small_t'(consume[p]) :
          small_t'(charged[p]) - small_t'(parked[p]);
      sign_run = above_burst[p][INT_BITS:4] == '0 || above_burst[p][INT_BITS:4] == '1;
      for (int k = 0; k < 2 ** HELD_WIDTH; k++) begin
        full_if_spent[p][k] = sign_run ?
            small_t'(above_burst[p][4:0]) >= full_need[p] + small_t'(k) : !above_burst[p][INT_BITS];
      end
      full_nxt[p] = full_if_spent[p][waits_any[p] ? '0 : parked_spent[p]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= '0;
      full_r  <= '0;
      over_r  <= '0;
    end else begin
      level_r <= level_nxt;
      full_r  <= full_nxt;
      for (int p = 0; p < NUM_PARTS; p++) begin
        over_r[p] <= level_r[p] > cap[p];
      end
    end
  end

  // ---------------------------------------------------------------------
  // Spare pool

  // The pool holds at most SPARE_LINES, which also bounds what a partition
  // can draw beyond its own burst after an idle spell.

  logic [     NUM_PARTS-1:0][BW_WIDTH-1:0] overflow_rate;
  logic [         PAIRS-1:0][  BW_WIDTH:0] pair_r;
  logic [         QUADS-1:0][BW_WIDTH+1:0] quad_r;
  logic [SPARE_IN_WIDTH-1:0]               spare_in;
  logic [SPARE_IN_WIDTH-1:0]               spare_in_r;

  // Sum the gains of full buckets over three stages
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      overflow_rate[p] = (full_r[p] && !bw_unlimited_r[p]) ? bw_rate_r[p] : '0;
    end
    spare_in = '0;
    for (int i = 0; i < QUADS; i++) begin
      spare_in = spare_in + SPARE_IN_WIDTH'(quad_r[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_r     <= '0;
      quad_r     <= '0;
      spare_in_r <= '0;
    end else begin
      for (int i = 0; i < PAIRS; i++) begin
        pair_r[i] <= (BW_WIDTH + 1)'(overflow_rate[2*i]) + (BW_WIDTH + 1)'(overflow_rate[2*i+1]);
      end
      for (int i = 0; i < QUADS; i++) begin
        quad_r[i] <= (BW_WIDTH + 2)'(pair_r[2*i]) + (BW_WIDTH + 2)'(pair_r[2*i+1]);
      end
      spare_in_r <= spare_in;
    end
  end

  spare_t spare_from_cap;
  spare_t spare_from_pool;
  spare_t spare_nxt;

  // Fill the pool, cut it to its cap once it stays over it, and lend from it
  always_comb begin
    spare_t spent;
    spent = spare_give_any ? SPARE_ONE : '0;
    spare_from_cap = SPARE_CAP + spare_t'(spare_in_r) - spent;
    spare_from_pool = spare_r + spare_t'(spare_in_r) - spent;
    spare_nxt = spare_over_r && spare_r > SPARE_CAP ? spare_from_cap : spare_from_pool;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      spare_r      <= '0;
      spare_over_r <= 1'b0;
    end else begin
      spare_r      <= spare_nxt;
      spare_over_r <= spare_r > SPARE_CAP;
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  logic   [NUM_PARTS-1:0][NUM_BANKS-1:0] give_of_part;
  logic   [NUM_PARTS-1:0][NUM_BANKS-1:0] lend_of_part;
  logic   [NUM_PARTS-1:0][NUM_BANKS-1:0] stock_of_part;
  logic   [NUM_PARTS-1:0][ BW_WIDTH*2:0] budget_last_r;
  logic   [NUM_PARTS-1:0][          1:0] quiet_r;
  level_t [NUM_PARTS-1:0]                level_ceiling;
  spare_t                                spare_ceiling;

  // Count the cycles since a budget last changed
  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      budget_last_r[p] <= {bw_unlimited_r[p], bw_rate_r[p], bw_burst_r[p]};
      if (!i_rst_n || budget_last_r[p] != {bw_unlimited_r[p], bw_rate_r[p], bw_burst_r[p]}) begin
        quiet_r[p] <= '0;
      end else if (quiet_r[p] != 2'd3) begin
        quiet_r[p] <= quiet_r[p] + 1'b1;
      end
    end
  end

  // Bound each next level by the gain less the tokens taken, with no cut
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      level_ceiling[p] = level_r[p] + (full_r[p] ? '0 : level_t'(bw_rate_r[p])) -
          (level_t'(consume[p]) <<< FRAC_BITS);
    end
    spare_ceiling = spare_r + spare_t'(spare_in_r) - (spare_give_any ? SPARE_ONE : '0);
  end

  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        give_of_part[p][b]  = own_give[b][p];
        lend_of_part[p][b]  = spare_give[b][p];
        stock_of_part[p][b] = stock_r[b][p];
      end
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_spend_has_token :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tok_spend[b] |-> o_tok_avail[b][i_tok_part[b]])
    else $error("bank %0d spent a token of partition %0d it did not have", b, i_tok_part[b]);
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part_check
    a_one_give :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {give_of_part[p], lend_of_part[p]}
    ))
    else $error("partition %0d given two tokens in one cycle", p);

    a_give_to_empty :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ((give_of_part[p] | lend_of_part[p]) & stock_of_part[p]) == '0)
    else $error("token of partition %0d given to a full stock", p);

    a_spare_after_own :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) spare_part[p] |-> !own_avail[p])
    else $error("spare token lent to partition %0d that holds its own", p);

    a_no_regulated_zero_rate :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bw_unlimited_r[p] || bw_rate_r[p] != '0)
    else $error("partition %0d regulated at rate zero", p);

    // Allow two cycles of gain past the burst, from the stale flags
    a_bucket_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        quiet_r[p] == 2'd3 &&
            budget_last_r[p] == {bw_unlimited_r[p], bw_rate_r[p], bw_burst_r[p]} |->
            level_r[p] <= cap[p] + 2 * level_t'(bw_rate_r[p]))
    else $error("bucket of partition %0d above its burst", p);

    // A bucket with a miss waiting counts as full only while its level alone
    // holds the burst
    a_waiting_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        quiet_r[p] == 2'd3 && !bw_unlimited_r[p] && full_r[p] && $past(
        waits_any[p]
    ) |-> level_r[p] >= cap[p])
    else $error("bucket of partition %0d full with a miss waiting", p);

    // A cut only lowers a level, so every token handed out leaves its bucket
    a_bucket_charged :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !bw_unlimited_r[p] |=> level_r[p] <= $past(
        level_ceiling[p]
    ))
    else $error("bucket of partition %0d rose by more than its gain", p);
  end

  a_spare_charged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> spare_r <= $past(spare_ceiling))
  else $error("spare pool rose by more than its gain");

  a_spare_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(spare_part))
  else $error("two partitions given spare tokens in one cycle");
`endif

endmodule
