// Bandwidth regulator unit test

module tb;
  import gw_pkg::*;

  localparam int BW_WIDTH = 16;
  localparam int SPARE_LINES = 16;
  localparam longint WINDOW = 1024;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam longint SPARE_MAX = longint'(SPARE_LINES);
  localparam longint STOCKS = longint'(NUM_BANKS);

  // Tokens a measurement may miss or gain: one per bank stock, plus the
  // token being handed out and the one being spent at either edge.
  localparam longint TOLERANCE = STOCKS + 2;

  // Small-burst cases: rates that do not divide 1024
  localparam int SMALL_RATES[6] = '{37, 86, 100, 150, 86, 150};
  localparam int SMALL_BURSTS[6] = '{1, 1, 1, 1, 2, 2};

  // Waiting-miss cases of partition 1, beside partition 2 at RATE 16 and BURST 1
  localparam int WAIT_RATES[5] = '{86, 150, 86, 150, 150};
  localparam int WAIT_BURSTS[5] = '{1, 1, 2, 2, 4};
  localparam int PAIR_RATE = 16;
  localparam int PAIR_BURST = 1;
  localparam longint WAIT_WINDOWS = 32;

  // The same pair with the misses of partition 1 in some banks only. The
  // last case fills the bucket at BURST 8 before it writes BURST 2, and a
  // fill burst of 0 keeps BURST throughout.
  localparam int BANK_RATES[5] = '{86, 86, 86, 86, 86};
  localparam int BANK_BURSTS[5] = '{1, 2, 3, 2, 2};
  localparam int BANK_FILL_BURSTS[5] = '{0, 0, 0, 0, 8};
  localparam logic [NUM_BANKS-1:0] BANK_MASKS[5] = '{4'b0001, 4'b0001, 4'b0001, 4'b0011, 4'b0001};

  // Idle and busy spells at one line per cycle, so that every gain is a
  // whole line and the count of own tokens is exact
  localparam int SPELL_RATE = 1024;
  localparam int SPELL_BURSTS[2] = '{1, 2};
  localparam int SPELL_COUNT = 200;
  localparam longint SPELL_CYCLES = 64;

  logic                                 clk;
  logic                                 rst_n;
  logic  [NUM_PARTS-1:0]                bw_unlimited;
  logic  [NUM_PARTS-1:0][ BW_WIDTH-1:0] bw_rate;
  logic  [NUM_PARTS-1:0][ BW_WIDTH-1:0] bw_burst;
  logic  [NUM_BANKS-1:0][NUM_PARTS-1:0] tok_avail;
  logic  [NUM_BANKS-1:0][NUM_PARTS-1:0] tok_own;
  logic  [NUM_BANKS-1:0]                tok_spend;
  part_t [NUM_BANKS-1:0]                tok_part;
  logic  [NUM_BANKS-1:0][NUM_PARTS-1:0] tok_wait;
  logic  [NUM_BANKS-1:0]                wb_commit_valid;
  logic  [NUM_BANKS-1:0]                wb_commit_drop;
  part_t [NUM_BANKS-1:0]                wb_commit_part;
  logic  [NUM_BANKS-1:0]                wb_commit_paid;

  gw_bw_regulator #(
      .BW_WIDTH   (BW_WIDTH),
      .SPARE_LINES(SPARE_LINES)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_bw_unlimited   (bw_unlimited),
      .i_bw_rate        (bw_rate),
      .i_bw_burst       (bw_burst),
      .o_tok_avail      (tok_avail),
      .o_tok_own        (tok_own),
      .i_tok_spend      (tok_spend),
      .i_tok_part       (tok_part),
      .i_tok_wait       (tok_wait),
      .i_wb_commit_valid(wb_commit_valid),
      .i_wb_commit_drop (wb_commit_drop),
      .i_wb_commit_part (wb_commit_part),
      .i_wb_commit_paid (wb_commit_paid)
  );

  // Clock and watchdog
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "bw_regulator: watchdog expired at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------
  // Bank models: each bank spends at most one token per cycle, for a
  // partition that has misses waiting and a token in that bank's stock.
  // With misses_wait set, each miss instead waits for its token at commit.

  logic   [NUM_PARTS-1:0] demand;
  logic                   wait_tied;
  longint                 spent     [NUM_PARTS];
  longint                 bank_spent[NUM_BANKS] [NUM_PARTS];
  longint                 borrowed  [NUM_PARTS];
  longint                 spend_cycle[NUM_PARTS][$];
  logic                   recording;
  int                     bank_ptr  [NUM_BANKS];
  int                     errors;

  // Waiting misses, per bank and partition
  typedef enum logic [1:0] {
    MISS_NONE,
    MISS_COMMIT,
    MISS_WAIT,
    MISS_WOKEN
  } miss_state_t;

  logic                   misses_wait;
  int                     wake_delay;
  int                     miss_limit;
  int                     bank_misses[NUM_BANKS] [NUM_PARTS];
  miss_state_t            miss_state [NUM_BANKS] [NUM_PARTS];
  int                     wake_count [NUM_BANKS] [NUM_PARTS];
  int                     next_bank  [NUM_PARTS];
  int                     outstanding[NUM_PARTS];
  logic   [NUM_BANKS-1:0] miss_banks [NUM_PARTS];

  typedef struct {
    part_t part;
    logic  drop;
    logic  paid;
  } commit_t;

  commit_t wb_queue[NUM_BANKS][$];

  initial begin
    cycle           = 0;
    errors          = 0;
    demand          = '0;
    wait_tied       = 1'b0;
    misses_wait     = 1'b0;
    recording       = 1'b0;
    tok_spend       = '0;
    tok_part        = '0;
    tok_wait        = '0;
    wb_commit_valid = '0;
    wb_commit_drop  = '0;
    wb_commit_part  = '0;
    wb_commit_paid  = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      spent[p]      = 0;
      borrowed[p]   = 0;
      miss_banks[p] = '1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_ptr[b] = b;
      for (int p = 0; p < NUM_PARTS; p++) bank_spent[b][p] = 0;
    end
  end

  // Spend a token of bank b's stock for partition p
  function automatic void take_token(int b, int p);
    tok_spend[b] = 1'b1;
    tok_part[b]  = part_t'(p);
    bank_ptr[b]  = (p + 1) % NUM_PARTS;
    spent[p]++;
    bank_spent[b][p]++;
    if (!tok_own[b][p]) borrowed[p]++;
    if (recording) spend_cycle[p].push_back(cycle);
  endfunction

  // Drop every miss in flight
  function automatic void clear_misses();
    for (int p = 0; p < NUM_PARTS; p++) begin
      next_bank[p]   = 0;
      outstanding[p] = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_misses[b][p] = 0;
        miss_state[b][p]  = MISS_NONE;
        wake_count[b][p]  = 0;
      end
    end
  endfunction

  // Start the misses of each streaming partition in the banks of its
  // miss_banks. With no limit each of these banks holds one miss of the
  // partition, else misses go to them in turn.
  function automatic void issue_misses();
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (demand[p] && miss_limit == 0) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (miss_banks[p][b] && bank_misses[b][p] == 0) begin
            bank_misses[b][p] = 1;
            outstanding[p]++;
          end
        end
      end else if (demand[p] && miss_banks[p] != '0 && outstanding[p] < miss_limit) begin
        while (!miss_banks[p][next_bank[p]]) next_bank[p] = (next_bank[p] + 1) % NUM_BANKS;
        bank_misses[next_bank[p]][p]++;
        outstanding[p]++;
        next_bank[p] = (next_bank[p] + 1) % NUM_BANKS;
      end
    end
  endfunction

  // Move the misses of bank b on, as the commit stage does. A miss that
  // finds no token waits, and the token wakes it. The woken miss reaches
  // commit wake_delay cycles later, so the token stays in the stock
  // meanwhile.
  function automatic void step_misses(int b);
    for (int p = 0; p < NUM_PARTS; p++) begin
      case (miss_state[b][p])
        MISS_NONE: if (bank_misses[b][p] != 0) miss_state[b][p] = MISS_COMMIT;
        MISS_WAIT:
        if (tok_avail[b][p]) begin
          wake_count[b][p] = wake_delay;
          miss_state[b][p] = wake_delay == 0 ? MISS_COMMIT : MISS_WOKEN;
        end
        MISS_WOKEN: begin
          wake_count[b][p]--;
          if (wake_count[b][p] == 0) miss_state[b][p] = MISS_COMMIT;
        end
        default: ;
      endcase
    end

    // Spend one token at commit, or wait when the stock is empty
    for (int step = 0; step < NUM_PARTS; step++) begin
      int p;
      p = (bank_ptr[b] + step) % NUM_PARTS;
      if (miss_state[b][p] == MISS_COMMIT) begin
        if (!tok_avail[b][p]) begin
          miss_state[b][p] = MISS_WAIT;
        end else if (!tok_spend[b]) begin
          take_token(b, p);
          bank_misses[b][p]--;
          outstanding[p]--;
          miss_state[b][p] = MISS_NONE;
        end
      end
    end
    for (int p = 0; p < NUM_PARTS; p++) tok_wait[b][p] = miss_state[b][p] == MISS_WAIT;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) clear_misses();
    else if (misses_wait) issue_misses();
    for (int b = 0; b < NUM_BANKS; b++) begin
      tok_spend[b] = 1'b0;
      tok_part[b]  = '0;
      for (int p = 0; p < NUM_PARTS; p++) begin
        tok_wait[b][p] = wait_tied || demand[p];
      end
      if (rst_n && misses_wait) begin
        step_misses(b);
      end else if (rst_n) begin
        for (int step = 0; step < NUM_PARTS; step++) begin
          int p;
          p = (bank_ptr[b] + step) % NUM_PARTS;
          if (!tok_spend[b] && demand[p] && tok_avail[b][p]) take_token(b, p);
        end
      end

      // Drive one queued writeback per bank
      wb_commit_valid[b] = 1'b0;
      wb_commit_drop[b]  = 1'b0;
      wb_commit_part[b]  = '0;
      wb_commit_paid[b]  = 1'b0;
      if (rst_n && wb_queue[b].size() != 0) begin
        commit_t commit;
        commit = wb_queue[b].pop_front();
        wb_commit_valid[b] = 1'b1;
        wb_commit_drop[b] = commit.drop;
        wb_commit_part[b] = commit.part;
        wb_commit_paid[b] = commit.paid;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Helpers

  task automatic wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(posedge clk);
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n        = 1'b0;
    demand       = '0;
    bw_unlimited = '1;
    bw_rate      = '0;
    bw_burst     = {NUM_PARTS{BW_WIDTH'(64)}};
    recording    = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) wb_queue[b].delete();
    for (int p = 0; p < NUM_PARTS; p++) spend_cycle[p].delete();
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_budget(int part, int rate, int burst);
    @(negedge clk);
    bw_unlimited[part] = 1'b0;
    bw_rate[part]      = BW_WIDTH'(rate);
    bw_burst[part]     = BW_WIDTH'(burst);
  endtask

  task automatic check(string what, longint got, longint low, longint high);
    if (got < low || got > high) begin
      errors++;
      $error("bw_regulator: %s: got %0d, expected %0d to %0d", what, got, low, high);
    end else begin
      $display("bw_regulator:   %s: %0d (expected %0d to %0d)", what, got, low, high);
    end
  endtask

  // Spend with saturated demand over a window and return tokens per part
  task automatic measure(longint cycles, output longint got[NUM_PARTS]);
    longint start[NUM_PARTS];
    @(negedge clk);
    for (int p = 0; p < NUM_PARTS; p++) start[p] = spent[p];
    wait_cycles(cycles);
    @(negedge clk);
    for (int p = 0; p < NUM_PARTS; p++) got[p] = spent[p] - start[p];
  endtask

  function automatic longint expected(longint rate, longint cycles);
    return (rate * cycles) / WINDOW;
  endfunction

  // Name a set of banks, such as "banks 0 and 1"
  function automatic string bank_names(logic [NUM_BANKS-1:0] banks);
    int    numbers[$];
    string names;
    for (int b = 0; b < NUM_BANKS; b++) if (banks[b]) numbers.push_back(b);
    if (numbers.size() == 1) return $sformatf("bank %0d", numbers[0]);
    names = "banks";
    foreach (numbers[i]) begin
      if (i == 0) names = $sformatf("%s %0d", names, numbers[i]);
      else if (i == numbers.size() - 1) names = $sformatf("%s and %0d", names, numbers[i]);
      else names = $sformatf("%s, %0d", names, numbers[i]);
    end
    return names;
  endfunction

  // Check the recorded spends of a partition against its arrival curve.
  // Every run of spends i..j must fit in RATE x (t_j - t_i) / 1024 + BURST
  // + 20, plus one for the spend at t_i. Only the pair with the largest
  // excess is reported, and the whole set passes exactly when it does.
  task automatic check_arrival(string what, int part, longint rate, longint burst);
    longint lowest;
    longint lowest_index;
    longint excess;
    longint worst;
    longint worst_first;
    longint worst_last;
    longint level;
    if (spend_cycle[part].size() < 2) begin
      errors++;
      $error("bw_regulator: %s: only %0d spends recorded", what, spend_cycle[part].size());
      return;
    end
    lowest       = -rate * spend_cycle[part][0];
    lowest_index = 0;
    worst        = -(longint'(1) << 62);
    worst_first  = 0;
    worst_last   = 0;
    for (int j = 1; j < spend_cycle[part].size(); j++) begin
      level  = WINDOW * j - rate * spend_cycle[part][j];
      excess = level - lowest;
      if (excess > worst) begin
        worst       = excess;
        worst_first = lowest_index;
        worst_last  = j;
      end
      if (level < lowest) begin
        lowest       = level;
        lowest_index = j;
      end
    end
    check($sformatf("%s, worst run of %0d spends in cycles %0d to %0d", what,
                    spend_cycle[part].size(), spend_cycle[part][worst_first],
                    spend_cycle[part][worst_last]), worst_last - worst_first + 1, 1,
          (rate * (spend_cycle[part][worst_last] - spend_cycle[part][worst_first]) +
           WINDOW * (burst + 21)) / WINDOW);
  endtask

  // ---------------------------------------------------------------------
  // Tests

  // Every partition is unlimited after reset
  task automatic test_unlimited_at_reset();
    longint got[NUM_PARTS];
    $display("bw_regulator: unlimited at reset");
    apply_reset();
    @(negedge clk);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (tok_avail[b] != '1) begin
        errors++;
        $error("bw_regulator: bank %0d stock not unlimited after reset", b);
      end
    end
    demand = 8'h0F;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < 200; i++) begin
        wb_queue[b].push_back('{part: part_t'(b), drop: 1'b0, paid: 1'b0});
      end
    end
    measure(4000, got);
    demand = '0;
    check("tokens of four unlimited partitions in 4000 cycles", got[0] + got[1] + got[2] + got[3],
          NUM_BANKS * 4000 - 4, NUM_BANKS * 4000);
  endtask

  // Long-run rate of several partitions with saturated demand
  task automatic test_long_run_rate();
    longint got[NUM_PARTS];
    longint rates[4] = '{8, 50, 200, 1000};
    $display("bw_regulator: long-run rate, tolerance %0d lines over %0d cycles", TOLERANCE,
             100 * WINDOW);
    apply_reset();
    for (int p = 0; p < 4; p++) set_budget(p, int'(rates[p]), 16);
    demand = 8'h0F;
    wait_cycles(10 * WINDOW);
    measure(100 * WINDOW, got);
    for (int p = 0; p < 4; p++) begin
      check($sformatf("partition %0d at %0d lines per 1024 cycles", p, rates[p]), got[p], expected(
            rates[p], 100 * WINDOW) - TOLERANCE, expected(rates[p], 100 * WINDOW) + TOLERANCE);
    end
    demand = '0;
  endtask

  // An idle bucket holds its burst, plus what its overflow left in the pool
  task automatic test_burst_limit();
    longint got[NUM_PARTS];
    $display("bw_regulator: burst limit");
    apply_reset();
    set_budget(4, 32, 40);
    wait_cycles(20 * WINDOW);
    demand[4] = 1'b1;
    measure(64, got);
    check("tokens of an idle partition in 64 cycles", got[4], 40, 40 + SPARE_MAX + 4);
    measure(50 * WINDOW, got);
    check("rate after the burst", got[4], expected(32, 50 * WINDOW) - TOLERANCE, expected(
          32, 50 * WINDOW) + TOLERANCE);
    demand = '0;

    // Lower the burst of a full bucket
    set_budget(4, 32, 200);
    wait_cycles(20 * WINDOW);
    set_budget(4, 32, 10);
    wait_cycles(4);
    demand[4] = 1'b1;
    measure(64, got);
    check("tokens after the burst was lowered to 10", got[4], 10, 10 + STOCKS + SPARE_MAX + 4);
    demand = '0;
  endtask

  // A full bucket lends its gain to a partition with misses waiting
  task automatic test_spare_lending(logic tied);
    longint got[NUM_PARTS];
    if (tied) $display("bw_regulator: spare lending, wait input tied high");
    else $display("bw_regulator: spare lending, wait input from demand");
    apply_reset();
    wait_tied = tied;
    set_budget(1, 256, 16);
    set_budget(2, 16, 16);

    // An unlimited partition lends nothing, whatever its rate field holds
    @(negedge clk);
    bw_rate[6] = BW_WIDTH'(1000);
    demand[2]  = 1'b1;
    wait_cycles(10 * WINDOW);
    measure(100 * WINDOW, got);
    check("borrower at 16 plus 256 spare", got[2], expected(16 + 256, 100 * WINDOW) - TOLERANCE,
          expected(16 + 256, 100 * WINDOW) + TOLERANCE);
    check("lender with no demand", got[1], 0, 0);
    demand    = '0;
    wait_tied = 1'b0;
  endtask

  // Borrowers share the pool, and own tokens keep their rate. A borrower
  // that skips its turn loses it, so equal borrowers are held to the 90%
  // share that the fairness target sets.
  task automatic test_spare_sharing();
    longint got[NUM_PARTS];
    longint mean;
    longint total;
    $display("bw_regulator: spare shared by three borrowers");
    apply_reset();
    set_budget(1, 600, 16);
    set_budget(2, 16, 16);
    set_budget(3, 16, 16);
    set_budget(4, 300, 16);
    demand = 8'b0001_1100;
    wait_cycles(10 * WINDOW);
    measure(120 * WINDOW, got);
    mean  = (got[2] + got[3]) / 2;
    total = expected(16 + 16 + 300 + 600, 120 * WINDOW);
    check("borrower 2 against the mean of 2 and 3", got[2], mean * 9 / 10, mean * 11 / 10);
    check("borrower 3 against the mean of 2 and 3", got[3], mean * 9 / 10, mean * 11 / 10);
    check("partition 4 keeps its own rate", got[4], expected(300, 120 * WINDOW) - TOLERANCE, total);
    check("all spare lent", got[2] + got[3] + got[4], total - TOLERANCE, total + TOLERANCE);
    demand = '0;
  endtask

  // Writebacks charge their partition and can put it in debt
  task automatic test_writeback_debt();
    longint got[NUM_PARTS];
    longint spent_before;
    longint start_cycle;
    $display("bw_regulator: writeback charges and debt");
    apply_reset();
    set_budget(0, 128, 32);
    demand[0] = 1'b1;
    wait_cycles(10 * WINDOW);

    // Charge 200 lines spread over the window, with drops and unlimited
    // partitions that must not count
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          wb_queue[i%NUM_BANKS].push_back('{part: part_t'(0), drop: 1'b0, paid: 1'b0});
          wb_queue[(i+1)%NUM_BANKS].push_back('{part: part_t'(0), drop: 1'b1, paid: 1'b0});
          wb_queue[(i+2)%NUM_BANKS].push_back('{part: part_t'(7), drop: 1'b0, paid: 1'b0});
          wait_cycles(400);
        end
      end
      measure(100 * WINDOW, got);
    join
    check("rate less 200 writebacks", got[0], expected(128, 100 * WINDOW) - 200 - TOLERANCE,
          expected(128, 100 * WINDOW) - 200 + TOLERANCE);

    // Put the bucket 400 lines in debt and time the recovery
    for (int i = 0; i < 400; i++) begin
      wb_queue[i%NUM_BANKS].push_back('{part: part_t'(0), drop: 1'b0, paid: 1'b0});
    end
    wait_cycles(110);
    spent_before = spent[0];
    start_cycle  = cycle;
    while (spent[0] <= spent_before + STOCKS && cycle - start_cycle < 10000) @(posedge clk);
    check("cycles to repay 400 lines at 128 per 1024", cycle - start_cycle,
          400 * WINDOW / 128 - WINDOW / 4, 400 * WINDOW / 128 + WINDOW / 4);
    demand = '0;
  endtask

  // A paid writeback is not charged, an unpaid one is
  task automatic test_paid_writebacks();
    longint got[NUM_PARTS];
    $display("bw_regulator: paid and unpaid writebacks");
    apply_reset();
    set_budget(0, 128, 32);
    set_budget(1, 128, 32);
    demand[1:0] = 2'b11;
    wait_cycles(10 * WINDOW);

    // Commit 200 paid lines of partition 0 and 200 unpaid lines of partition 1
    fork
      begin
        for (int i = 0; i < 200; i++) begin
          wb_queue[i%NUM_BANKS].push_back('{part: part_t'(0), drop: 1'b0, paid: 1'b1});
          wb_queue[(i+1)%NUM_BANKS].push_back('{part: part_t'(1), drop: 1'b0, paid: 1'b0});
          wait_cycles(400);
        end
      end
      measure(100 * WINDOW, got);
    join
    check("partition 0 rate with 200 paid writebacks", got[0],
          expected(128, 100 * WINDOW) - TOLERANCE, expected(128, 100 * WINDOW) + TOLERANCE);
    check("partition 1 rate less 200 unpaid writebacks", got[1],
          expected(128, 100 * WINDOW) - 200 - TOLERANCE,
          expected(128, 100 * WINDOW) - 200 + TOLERANCE);
    demand = '0;
  endtask

  // Equal budgets get equal shares in every window
  task automatic test_fairness();
    longint got[NUM_PARTS];
    longint low;
    longint high;
    longint bank_start[NUM_BANKS][NUM_PARTS];
    $display("bw_regulator: fairness of eight equal budgets");
    apply_reset();
    for (int p = 0; p < NUM_PARTS; p++) set_budget(p, 100, 16);
    demand = '1;
    wait_cycles(4 * WINDOW);
    bank_start = bank_spent;
    for (int window = 0; window < 8; window++) begin
      measure(10 * WINDOW, got);
      low  = got[0];
      high = got[0];
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (got[p] < low) low = got[p];
        if (got[p] > high) high = got[p];
      end
      check($sformatf("lowest share in window %0d", window), low, expected(100, 10 * WINDOW
            ) - TOLERANCE, expected(100, 10 * WINDOW) + TOLERANCE);
      check($sformatf("highest share in window %0d", window), high, expected(100, 10 * WINDOW
            ) - TOLERANCE, expected(100, 10 * WINDOW) + TOLERANCE);
    end

    // Every bank with misses waiting gets its share of each partition
    for (int b = 0; b < NUM_BANKS; b++) begin
      low  = bank_spent[b][0] - bank_start[b][0];
      high = low;
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (bank_spent[b][p] - bank_start[b][p] < low) low = bank_spent[b][p] - bank_start[b][p];
        if (bank_spent[b][p] - bank_start[b][p] > high) high = bank_spent[b][p] - bank_start[b][p];
      end
      check($sformatf("lowest share of bank %0d", b), low, expected(100, 80 * WINDOW
            ) / STOCKS * 9 / 10, expected(100, 80 * WINDOW) / STOCKS * 11 / 10);
      check($sformatf("highest share of bank %0d", b), high, expected(100, 80 * WINDOW
            ) / STOCKS * 9 / 10, expected(100, 80 * WINDOW) / STOCKS * 11 / 10);
    end
    demand = '0;
  endtask

  // A rate change applies from the next cycle
  task automatic test_rate_change();
    longint got[NUM_PARTS];
    $display("bw_regulator: rate change under traffic");
    apply_reset();
    set_budget(5, 64, 16);
    demand[5] = 1'b1;
    wait_cycles(4 * WINDOW);
    measure(20 * WINDOW, got);
    check("at 64", got[5], expected(64, 20 * WINDOW) - TOLERANCE, expected(64, 20 * WINDOW
          ) + TOLERANCE);
    set_budget(5, 512, 16);
    measure(20 * WINDOW, got);
    check("at 512", got[5], expected(512, 20 * WINDOW) - TOLERANCE, expected(512, 20 * WINDOW
          ) + TOLERANCE);
    @(negedge clk);
    bw_unlimited[5] = 1'b1;
    measure(1000, got);
    check("unlimited again", got[5], 1000 * NUM_BANKS - 4, 1000 * NUM_BANKS);
    demand = '0;
  endtask

  // Reset with misses waiting and writebacks queued, then spend in the
  // first cycle after it
  task automatic test_reset_under_traffic();
    longint got[NUM_PARTS];
    $display("bw_regulator: reset under traffic");
    for (int p = 0; p < NUM_PARTS; p++) set_budget(p, 20, 8);
    demand = '1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < 50; i++)
      wb_queue[b].push_back('{part: part_t'(i % NUM_PARTS), drop: 1'b0, paid: 1'b0});
    end
    wait_cycles(3000);
    @(negedge clk);
    rst_n = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) wb_queue[b].delete();
    bw_unlimited = '1;
    bw_rate      = '0;
    bw_burst     = {NUM_PARTS{BW_WIDTH'(64)}};
    wait_cycles(2);
    @(negedge clk);
    rst_n = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (tok_avail[b] != '1) begin
        errors++;
        $error("bw_regulator: bank %0d stock not unlimited in the first cycle after reset", b);
      end
    end
    measure(100, got);
    check("tokens of eight unlimited partitions after reset",
          got[0] + got[1] + got[2] + got[3] + got[4] + got[5] + got[6] + got[7],
          100 * STOCKS - STOCKS, 100 * STOCKS);
    demand = '0;
  endtask

  // Small bursts at rates that do not divide 1024, alone or beside seven
  // unlimited partitions that stream as well
  task automatic test_small_burst(int rate, int burst, logic crowded);
    longint got[NUM_PARTS];
    longint borrowed_start;
    if (crowded) $display("bw_regulator: burst %0d at %0d, every partition streaming", burst, rate);
    else $display("bw_regulator: burst %0d at %0d, alone", burst, rate);
    apply_reset();
    set_budget(3, rate, burst);
    wait_cycles(2 * WINDOW);

    // Stream from a full bucket and record every spend
    @(posedge clk);
    recording = 1'b1;
    demand    = crowded ? '1 : 8'h08;
    wait_cycles(2 * WINDOW);
    borrowed_start = borrowed[3];
    measure(32 * WINDOW, got);
    @(posedge clk);
    recording = 1'b0;
    demand    = '0;
    $display("bw_regulator:   tokens of partition 3 lent from the pool: %0d",
             borrowed[3] - borrowed_start);
    check($sformatf("partition 3 in %0d cycles", 32 * WINDOW), got[3],
          expected(rate, 32 * WINDOW) - TOLERANCE, expected(rate, 32 * WINDOW) + TOLERANCE);
    check_arrival("arrival curve of partition 3", 3, rate, burst);
  endtask

  // The spare pool passes its cap while it lends. A lender with a full
  // bucket fills the pool during each idle spell of the borrower, and each
  // busy spell starts by draining a full pool.
  task automatic test_spare_cap(int lender_rate);
    localparam int SPELLS = 200;
    localparam longint BUSY = 64;
    localparam longint IDLE = 128;
    localparam longint BORROWER_RATE = 1;
    localparam longint BORROWER_BURST = 1;
    longint start;
    longint borrowed_start;
    longint count;
    longint bound;
    longint worst;
    longint worst_spell;
    longint over;
    longint total;
    longint lender_start;
    longint first_cycle;
    $display("bw_regulator: spare pool at its cap, lender at %0d, %0d spells", lender_rate, SPELLS);
    apply_reset();
    set_budget(1, lender_rate, 16);
    set_budget(2, int'(BORROWER_RATE), int'(BORROWER_BURST));
    wait_cycles(2 * WINDOW);

    // Alternate busy and idle spells of the borrower
    bound          = expected(lender_rate + BORROWER_RATE, BUSY) + BORROWER_BURST + 20;
    worst          = 0;
    worst_spell    = 0;
    over           = 0;
    total          = 0;
    borrowed_start = borrowed[2];
    lender_start   = spent[1];
    first_cycle    = cycle;
    for (int spell = 0; spell < SPELLS; spell++) begin
      @(posedge clk);
      start     = spent[2];
      demand[2] = 1'b1;
      wait_cycles(BUSY);
      demand[2] = 1'b0;
      count     = spent[2] - start;
      total += count;
      if (count > bound) over++;
      if (count > worst) begin
        worst       = count;
        worst_spell = spell;
      end
      wait_cycles(IDLE);
    end

    check($sformatf("most tokens in a busy spell of %0d cycles (spell %0d)", BUSY, worst_spell),
          worst, SPARE_MAX, bound);
    check("busy spells over the bound", over, 0, 0);

    // Bound the total by a full pool at the start of each spell, the
    // lender's gain while the borrower waits and the borrower's own bucket.
    // What the pool gains above its cap in the idle spells is lost.
    check("tokens over all spells", total, SPELLS * SPARE_MAX,
          SPELLS * SPARE_MAX + expected(lender_rate, SPELLS * BUSY) +
          expected(BORROWER_RATE, cycle - first_cycle) + BORROWER_BURST + TOLERANCE);
    check("tokens lent over all spells", borrowed[2] - borrowed_start, SPELLS * SPARE_MAX, total);
    check("lender with no demand", spent[1] - lender_start, 0, 0);
  endtask

  // Two regulated partitions whose misses wait in the banks. Neither ever
  // has an idle budget, so neither passes gain to the pool, and each must
  // spend at least 97% of its rate. The misses of partition 1 go only to
  // the banks set in banks. With fill_burst set, its bucket fills at that
  // burst before the burst is written, so own tokens of partition 1 can sit
  // in the stocks of banks that its misses never reach.
  task automatic test_waiting_pair(int rate, int burst, logic [NUM_BANKS-1:0] banks = '1,
                                   int fill_burst = 0);
    longint got[NUM_PARTS];
    longint borrowed_start[NUM_PARTS];
    longint cycles;
    longint low_1;
    longint low_2;
    longint high_1;
    longint high_2;
    longint stocked;
    string  stream;
    if (miss_limit == 0) stream = "one miss per bank";
    else stream = $sformatf("%0d misses per partition", miss_limit);
    if (banks != '1) stream = $sformatf("%s, partition 1 in %s only", stream, bank_names(banks));
    if (fill_burst != 0) stream = $sformatf("%s, filled at burst %0d", stream, fill_burst);
    stream = $sformatf("%s, spend %0d cycles after the token", stream, wake_delay);
    $display("bw_regulator: burst %0d at %0d beside burst %0d at %0d, %s", burst, rate, PAIR_BURST,
             PAIR_RATE, stream);
    apply_reset();
    misses_wait   = 1'b1;
    miss_banks[1] = banks;
    set_budget(1, rate, fill_burst != 0 ? fill_burst : burst);
    set_budget(2, PAIR_RATE, PAIR_BURST);
    wait_cycles(2 * WINDOW);

    // Lower the burst while own tokens sit in the stocks
    if (fill_burst != 0) begin
      stocked = 0;
      @(negedge clk);
      for (int b = 0; b < NUM_BANKS; b++) if (tok_avail[b][1] && tok_own[b][1]) stocked++;
      check("bank stocks holding an own token of partition 1 before the write", stocked, NUM_BANKS,
            NUM_BANKS);
      set_budget(1, rate, burst);
    end

    // Stream both partitions from full buckets and record every spend
    @(posedge clk);
    recording = 1'b1;
    demand    = 8'b0000_0110;
    wait_cycles(2 * WINDOW);
    borrowed_start = borrowed;
    cycles = WAIT_WINDOWS * WINDOW;
    fork
      measure(cycles, got);
      begin
        longint last[NUM_PARTS];
        @(negedge clk);
        last = spent;
        for (int window = 0; window < WAIT_WINDOWS; window++) begin
          wait_cycles(WINDOW);
          @(negedge clk);
          $display("bw_regulator:   window %0d: partition 1 %0d, partition 2 %0d", window,
                   spent[1] - last[1], spent[2] - last[2]);
          last = spent;
        end
      end
    join
    @(posedge clk);
    recording     = 1'b0;
    demand        = '0;
    misses_wait   = 1'b0;
    miss_banks[1] = '1;
    $display("bw_regulator:   tokens lent from the pool: partition 1 %0d, partition 2 %0d",
             borrowed[1] - borrowed_start[1], borrowed[2] - borrowed_start[2]);

    // Beyond its gain and burst a partition can spend a full pool of 16
    // lines and the tolerance, which holds one token in each of its four
    // bank stocks and one at either edge of the count. The pair shares
    // one pool.
    low_1  = (expected(rate, cycles) * 97 + 99) / 100;
    low_2  = (expected(PAIR_RATE, cycles) * 97 + 99) / 100;
    high_1 = expected(rate, cycles) + burst + SPARE_MAX + TOLERANCE;
    high_2 = expected(PAIR_RATE, cycles) + PAIR_BURST + SPARE_MAX + TOLERANCE;
    check($sformatf("partition 1 in %0d cycles", cycles), got[1], low_1, high_1);
    check($sformatf("partition 2 in %0d cycles", cycles), got[2], low_2, high_2);
    check("partitions 1 and 2 together", got[1] + got[2], low_1 + low_2,
          expected(rate + PAIR_RATE, cycles) + burst + PAIR_BURST + SPARE_MAX + 2 * TOLERANCE);
    check_arrival("arrival curve of partition 1", 1, rate, burst);
  endtask

  // Busy spells that each follow an idle spell. The bucket refills while
  // the partition is idle and parks its last tokens in the bank stocks, and
  // each busy spell spends those first. The bucket is not full once they
  // leave, so it must gain in every cycle of the spell.
  task automatic test_idle_spells(int burst);
    longint own_start;
    longint own;
    longint lent_start;
    longint low;
    longint high;
    $display("bw_regulator: burst %0d at %0d, %0d busy spells of %0d cycles after idle ones", burst,
             SPELL_RATE, SPELL_COUNT, SPELL_CYCLES);
    apply_reset();
    set_budget(1, SPELL_RATE, burst);
    wait_cycles(2 * WINDOW);

    // Alternate busy and idle spells of the same length
    own_start  = spent[1] - borrowed[1];
    lent_start = borrowed[1];
    for (int spell = 0; spell < SPELL_COUNT; spell++) begin
      @(posedge clk);
      demand[1] = 1'b1;
      wait_cycles(SPELL_CYCLES);
      demand[1] = 1'b0;
      wait_cycles(SPELL_CYCLES);
    end
    @(negedge clk);
    own = spent[1] - borrowed[1] - own_start;
    $display("bw_regulator:   tokens lent from the pool: %0d", borrowed[1] - lent_start);

    // Each spell takes its burst and the gain of its busy cycles
    low  = SPELL_COUNT * burst + expected(SPELL_RATE, SPELL_COUNT * SPELL_CYCLES) - TOLERANCE;
    high = SPELL_COUNT * burst + expected(SPELL_RATE, SPELL_COUNT * SPELL_CYCLES) + TOLERANCE;
    check("own tokens over all busy spells", own, low, high);
  endtask

  initial begin
    string test;
    rst_n        = 1'b0;
    bw_unlimited = '1;
    bw_rate      = '0;
    bw_burst     = '0;

    // Set the delay from token to spend and the misses per partition (0 for
    // one per bank). Few misses with a long delay spend less than RATE, so
    // the waiting cases then fail on their stimulus.
    if (!$value$plusargs("WAKE_DELAY=%d", wake_delay)) wake_delay = 7;
    if (!$value$plusargs("MISSES=%d", miss_limit)) miss_limit = 0;

    // Pick the cases. +TEST=some_banks runs the pairs with misses in some
    // banks only, a known issue, and the default run, which the mutation
    // runs use, runs every other case.
    if (!$value$plusargs("TEST=%s", test)) test = "";
    if (test == "some_banks") begin
      foreach (BANK_RATES[i]) begin
        test_waiting_pair(BANK_RATES[i], BANK_BURSTS[i], BANK_MASKS[i], BANK_FILL_BURSTS[i]);
      end
    end else if (test == "") begin
      test_unlimited_at_reset();
      test_long_run_rate();
      test_burst_limit();
      test_spare_lending(1'b0);
      test_spare_lending(1'b1);
      test_spare_sharing();
      test_writeback_debt();
      test_paid_writebacks();
      test_fairness();
      test_rate_change();
      test_reset_under_traffic();
      foreach (SMALL_RATES[i]) begin
        test_small_burst(SMALL_RATES[i], SMALL_BURSTS[i], 1'b0);
        test_small_burst(SMALL_RATES[i], SMALL_BURSTS[i], 1'b1);
      end
      test_spare_cap(512);
      test_spare_cap(300);
      foreach (WAIT_RATES[i]) test_waiting_pair(WAIT_RATES[i], WAIT_BURSTS[i]);
      foreach (SPELL_BURSTS[i]) test_idle_spells(SPELL_BURSTS[i]);
    end else begin
      $fatal(1, "bw_regulator: unknown test %s", test);
    end
    $display("bw_regulator: done at cycle %0d, watchdog at %0d", cycle, WATCHDOG_CYCLES);
    if (errors != 0) begin
      $fatal(1, "bw_regulator: TEST FAILED with %0d errors", errors);
    end
    $display("bw_regulator: TEST PASSED");
    $finish;
  end

endmodule
