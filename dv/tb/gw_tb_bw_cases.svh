// Bandwidth regulation cases

  localparam int BW_WINDOW = 1024;
  localparam int BW_CORE = 1;
  localparam int BW_PART = 1;
  localparam int BW_SECOND_CORE = 0;
  localparam int BW_OUTSTANDING = 12;
  localparam int BW_SETTLE = 200;
  localparam int BW_STOCK = 20;
  localparam int BW_TOTAL_PERCENT = 95;
  localparam int BW_POOL = 16;
  localparam int BW_PAIR_CORE = 2;
  localparam int BW_PAIR_PART = 2;
  localparam int BW_PAIR_BURST = 1;
  localparam int BW_PAIR_RATE = 16;
  localparam int BW_PAIR_SETTLE = 300;
  localparam int BW_PAIR_WINDOWS = 8;
  localparam int BW_PAIR_PERCENT = 97;
  localparam int BW_BANK = 0;
  localparam int BW_BANK_SET = 8;
  localparam int BW_BANK_IDLE = 100;

  // Miss streams of the cases, one per core
  bit bw_stream_on[NUM_CORES];
  int bw_stream_running[NUM_CORES];
  longint bw_stream_sent[NUM_CORES];
  longint bw_stream_lost[NUM_CORES];

  // AR handshakes of the watched lines, by cycle, with the core that streams
  // each line. Reads of BW_CORE's lines go to bw_reads and those of any
  // other watched core to bw_pair_reads.
  int bw_watched[line_addr_t];
  bit bw_watch_on;
  longint bw_watch_start;
  int bw_watch_windows;
  int bw_watch_rate;
  string bw_watch_what;
  bit bw_watch_pair;
  longint bw_reads[$];
  longint bw_pair_reads[$];
  longint bw_full_cycles;

  function bit bw_test();
    return cfg.test == "bw_small_burst" || cfg.test == "bw_burst_random" || cfg.test == "bw_wait_pair";
  endfunction

  function void bw_preset();
    if (!bw_test()) return;
    cfg.log_events = 0;
    cfg.mem_latency = 30;
    cfg.max_outstanding = BW_OUTSTANDING;
    cfg.l1_sets = 16;
    cfg.l1_ways = 4;
    cfg.ops_per_core = 1 << 30;
    cfg.max_cycles = 1000000;
    if (cfg.test == "bw_small_burst" || cfg.test == "bw_wait_pair") begin
      cfg.active = cfg.test == "bw_small_burst" ? 8'h03 : 8'h06;
      cfg.mem_jitter = 0;
      cfg.mem_ready_pct = 100;
      cfg.credit_hold_pct = 0;
      cfg.proc_hold_pct = 0;
      cfg.credit_delay_max = 0;
      cfg.evict_permille = 0;
    end else begin
      cfg.mem_jitter = 8;
      cfg.mem_ready_pct = 90;
      cfg.credit_hold_pct = 5;
      cfg.proc_hold_pct = 5;
      cfg.credit_delay_max = 2;
    end
  endfunction

  task run_bw(output bit known);
    known = 1;
    case (cfg.test)
      "bw_small_burst": test_bw_small_burst();
      "bw_burst_random": test_bw_burst_random();
      "bw_wait_pair": test_bw_wait_pair();
      default: known = 0;
    endcase
  endtask

  // Keep a core missing on fresh lines that step through all four banks and
  // two sets, or through four sets of one bank when bank is not negative, and
  // queue an Evict for each line once its data has arrived. The Evict goes
  // ahead of the waiting load, because the directed queue is taken in order
  // and the load may wait for a free transaction.
  task automatic bw_stream(int core, int first_set, bit watch, int bank = -1);
    line_addr_t sent[$];
    int step;
    step = 0;
    bw_stream_running[core]++;
    while (bw_stream_on[core] || sent.size() > 0) begin
      for (int i = sent.size() - 1; i >= 0; i--)
        if (!l1[core].line_txn.exists(sent[i]) && l1[core].find_way(sent[i]) >= 0) begin
          tb_op_t o;

          // Fail a line that arrived without a memory read
          if (!model.last_mem_read.exists(sent[i]))
            model.fail($sformatf("core %0d stream: line 0x%0h arrived without a memory read, so a cache held it",
                                 core, sent[i]));
          o.kind = OP_EVICT;
          o.addr = sent[i];
          o.word = 0;
          o.measure = 0;
          l1[core].directed.push_front(o);
          sent.delete(i);
        end else if (!l1[core].line_txn.exists(sent[i]) && model.last_mem_read.exists(sent[i])) begin
          // Forget a line that the L1 evicted to make room before its Evict
          // was queued, or the stream would wait for it forever
          bw_stream_lost[core]++;
          sent.delete(i);
        end
      while (bw_stream_on[core] && l1[core].directed.size() < 2) begin
        line_addr_t a;

        // Spread the lines of one bank over four sets, because the bank bits
        // are also L1 set bits and two sets would leave 8 L1 ways for 12
        // misses
        if (bank < 0) a = fresh_line(first_set + (step / NUM_BANKS) % 2, step % NUM_BANKS);
        else a = fresh_line(first_set + step % 4, bank);
        if (watch) bw_watched[a] = core;
        op(core, OP_LOAD, a, 0);
        sent.push_back(a);
        bw_stream_sent[core]++;
        step++;
      end

      // Drop loads not yet sent once the stream stops
      if (!bw_stream_on[core])
        for (int i = l1[core].directed.size() - 1; i >= 0; i--)
          if (l1[core].directed[i].kind == OP_LOAD) begin
            for (int k = sent.size() - 1; k >= 0; k--)
              if (sent[k] == l1[core].directed[i].addr) sent.delete(k);
            l1[core].directed.delete(i);
          end
      next_cycle();
    end
    bw_stream_running[core]--;
  endtask

  task automatic bw_stream_start(int core, int first_set, bit watch, int bank = -1);
    bw_stream_on[core] = 1;
    fork
      bw_stream(core, first_set, watch, bank);
    join_none
  endtask

  task automatic bw_stream_stop(int core);
    bw_stream_on[core] = 0;
    while (bw_stream_running[core] > 0) next_cycle();
  endtask

  // Record the AR handshakes of watched lines, and print each window once it
  // has closed. A read in the cycle that closes a window counts in the next.
  task bw_read_monitor();
    int window, in_window, pair_in_window;
    longint total, pair_total;
    line_addr_t a;
    forever begin
      next_cycle();
      if (!bw_watch_on || model.cycle < bw_watch_start) continue;
      if (model.cycle == bw_watch_start) begin
        window = 0;
        in_window = 0;
        total = 0;
        pair_in_window = 0;
        pair_total = 0;
      end
      if (model.cycle >= bw_watch_start + longint'((window + 1) * BW_WINDOW)) begin
        total += in_window;
        $display("tb: [%0d] %s: window %0d: %0d reads (rate %0.1f), %0d in windows 0 to %0d (rate %0.1f)",
                 model.cycle, bw_watch_what, window, in_window, real'(bw_watch_rate), total, window,
                 real'(bw_watch_rate) * (window + 1));
        if (bw_watch_pair) begin
          pair_total += pair_in_window;
          $display("tb: [%0d] %s: window %0d: core %0d %0d reads (rate %0.1f), %0d in windows 0 to %0d (rate %0.1f)",
                   model.cycle, bw_watch_what, window, BW_PAIR_CORE, pair_in_window, real'(BW_PAIR_RATE), pair_total,
                   window, real'(BW_PAIR_RATE) * (window + 1));
        end
        window++;
        in_window = 0;
        pair_in_window = 0;
        if (window >= bw_watch_windows) begin
          bw_watch_on = 0;
          continue;
        end
      end
      if (l1[BW_CORE].outstanding >= BW_OUTSTANDING) bw_full_cycles++;
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        a = mem_vif[p].araddr[PA_WIDTH-1:LINE_OFFSET_BITS];
        if (mem_vif[p].arvalid !== 1'b1 || mem_vif[p].arready !== 1'b1 || !bw_watched.exists(a)) continue;
        if (bw_watched[a] == BW_CORE) begin
          bw_reads.push_back(model.cycle);
          in_window++;
        end else begin
          bw_pair_reads.push_back(model.cycle);
          pair_in_window++;
        end
      end
    end
  endtask

  // Every other partition must read as unlimited
  task automatic bw_others_unlimited(string what, int also_regulated = BW_PART);
    logic [APB_DATA_WIDTH-1:0] v;
    for (int p = 0; p < NUM_PARTS; p++)
      if (p != BW_PART && p != also_regulated) begin
        rd(R_BW_RATE + 12'(4 * p), v);
        if (v !== 32'h8000_0000)
          model.fail($sformatf("%s: BW_RATE%0d reads 0x%08h, expected the unlimited reset value 0x80000000", what,
                               p, v));
      end
  endtask

  // Check the reads of one sub-case. Between any two reads i < j, the reads
  // i to j are at most RATE x (t_j - t_i) / 1024 + BURST + 20, plus one for
  // the read at t_i. With g(k) = 1024 k - RATE t_k this is
  // g(j) - g(i) <= 1024 (BURST + 20), so the smallest g before j finds the
  // worst pair ending at j.
  function void bw_check(string what, int burst, int rate, int windows, output int total,
                         output real worst_margin);
    longint g, g_min, excess, worst_excess, limit;
    int i_min, worst_i, worst_j, expected;
    real allowed;
    total = bw_reads.size();
    limit = 1024 * longint'(burst + BW_STOCK);
    worst_excess = -1;
    worst_i = 0;
    worst_j = 0;
    g_min = 0;
    i_min = 0;
    foreach (bw_reads[j]) begin
      g = 1024 * longint'(j) - longint'(rate) * bw_reads[j];
      if (j == 0 || g < g_min) begin
        g_min = g;
        i_min = j;
      end
      excess = g - g_min;
      if (excess > worst_excess) begin
        worst_excess = excess;
        worst_i = i_min;
        worst_j = j;
      end
    end
    if (total == 0) begin
      worst_margin = 0.0;
      model.fail($sformatf("%s: no read of the regulated core's lines in %0d cycles", what, windows * BW_WINDOW));
      return;
    end
    allowed = real'(rate) * real'(bw_reads[worst_j] - bw_reads[worst_i]) / 1024.0 + burst + BW_STOCK + 1;
    worst_margin = allowed - real'(worst_j - worst_i + 1);
    $display("tb: %s: worst pair reads %0d to %0d (cycles %0d to %0d): %0d reads in %0d cycles, bound %0.2f, margin %0.2f",
             what, worst_i, worst_j, bw_reads[worst_i], bw_reads[worst_j], worst_j - worst_i + 1,
             bw_reads[worst_j] - bw_reads[worst_i], allowed, worst_margin);
    if (worst_excess > limit)
      model.fail($sformatf("%s: reads %0d to %0d took %0d lines in %0d cycles, above RATE x cycles / 1024 + BURST + 20 + 1 = %0.2f at RATE %0d BURST %0d",
                           what, worst_i, worst_j, worst_j - worst_i + 1, bw_reads[worst_j] - bw_reads[worst_i],
                           allowed, rate, burst));

    // Misses wait for every token, so the reads follow the rate. The gains
    // of a window can fall one either side of it, and the reads lag their
    // tokens by the miss pipeline and memory path at both ends, which comes
    // to about three lines; 5% of the rate allows 7 lines at RATE 37 over
    // 4,096 cycles.
    expected = rate * windows;
    $display("tb: %s: %0d reads in %0d cycles, rate gives %0d, at least %0d%% required, %0d cycles with %0d misses outstanding",
             what, total, windows * BW_WINDOW, expected, BW_TOTAL_PERCENT, bw_full_cycles, BW_OUTSTANDING);
    if (100 * total < BW_TOTAL_PERCENT * expected)
      model.fail($sformatf("%s: %0d reads in %0d cycles, below %0d%% of the %0d that RATE %0d gives", what, total,
                           windows * BW_WINDOW, BW_TOTAL_PERCENT, expected, rate));
  endfunction

  // One sub-case: BW_BURST and BW_RATE of the regulated partition written
  // while it is unlimited, so its bucket starts full, then the stream runs
  // for BW_SETTLE cycles and is counted over the windows
  task automatic bw_subcase(string what, int burst, int rate, int windows, bit second_core, output int total,
                            output real worst_margin);
    longint written;
    $display("tb: %s: BW_BURST%0d %0d, BW_RATE%0d %0d (0x%08h), core %0d streaming%s, %0d windows of %0d cycles",
             what, BW_PART, burst, BW_PART, rate, 32'(rate), BW_CORE,
             second_core ? $sformatf(", core %0d streaming in partition 0", BW_SECOND_CORE) : "", windows, BW_WINDOW);
    wr(R_BW_BURST + 12'(4 * BW_PART), 32'(burst));
    wr(R_BW_RATE + 12'(4 * BW_PART), 32'(rate));
    written = model.cycle;
    bw_stream_start(BW_CORE, 2, 1);
    if (second_core) bw_stream_start(BW_SECOND_CORE, 0, 0);

    // Count from BW_SETTLE cycles after the BW_RATE write
    bw_reads.delete();
    bw_full_cycles = 0;
    bw_watch_what = what;
    bw_watch_rate = rate;
    bw_watch_windows = windows;
    bw_watch_start = written + BW_SETTLE;
    bw_watch_on = 1;
    while (bw_watch_on) next_cycle();

    // Lift the budget at once, so that the drain adds nothing to the spare pool
    wr(R_BW_RATE + 12'(4 * BW_PART), 32'h8000_0000);
    bw_stream_stop(BW_CORE);
    if (second_core) bw_stream_stop(BW_SECOND_CORE);
    bw_check(what, burst, rate, windows, total, worst_margin);
    $display("tb: [%0d] %s: done, %0d lines asked for by core %0d%s", model.cycle, what, bw_stream_sent[BW_CORE],
             BW_CORE, second_core ? $sformatf(", %0d by core %0d", bw_stream_sent[BW_SECOND_CORE], BW_SECOND_CORE) : "");
  endtask

  task automatic bw_idle(int cycles);
    wait_idle();
    wait_cycles(cycles);
  endtask

  // Stream core 1 alone with BW_RATE1 unlimited for two windows, on all banks
  // or on one, and fail unless it reads more per window than most lines
  task automatic bw_unlimited(string what, int bank, int most);
    int unlimited;
    $display("tb: %s: BW_RATE%0d 0x80000000, core %0d streaming alone%s, 2 windows", what, BW_PART, BW_CORE,
             bank < 0 ? "" : $sformatf(" to bank %0d", bank));
    bw_stream_start(BW_CORE, bank < 0 ? 2 : BW_BANK_SET, 1, bank);
    bw_reads.delete();
    bw_full_cycles = 0;
    bw_watch_what = what;
    bw_watch_rate = 0;
    bw_watch_windows = 2;
    bw_watch_start = model.cycle + BW_SETTLE;
    bw_watch_on = 1;
    while (bw_watch_on) next_cycle();
    bw_stream_stop(BW_CORE);
    unlimited = bw_reads.size();
    $display("tb: %s: %0d reads in %0d cycles, %0.1f per window, largest window bound above %0d", what, unlimited,
             2 * BW_WINDOW, real'(unlimited) / 2.0, most);
    if (unlimited <= 2 * most)
      model.fail($sformatf("%s: corner not reached, the stream read only %0.1f lines per window unlimited, not above the largest window bound %0d",
                           what, real'(unlimited) / 2.0, most));
  endtask

  // Core 1 alone in partition 1 at small bursts and rates that do not divide
  // 1,024, then with core 0 missing in partition 0 beside it, then
  // unlimited for comparison
  task test_bw_small_burst();
    int bursts[$], rates[$], windows[$], seconds[$];
    int total, most;
    real margin;
    bit ok;
    string what;
    bursts = '{1, 1, 1, 1, 2, 2, 2, 1};
    rates = '{86, 37, 100, 150, 86, 150, 37, 86};
    windows = '{4, 4, 4, 4, 4, 4, 4, 8};
    seconds = '{0, 0, 0, 0, 0, 0, 0, 1};
    wait_idle();
    check_first_access();
    reg_write(R_CORE_PART, 32'(BW_PART) << (4 * BW_CORE), ok);
    if (!ok) return;
    bw_others_unlimited(cfg.test);
    $display("tb: %s: SETS %0d, core %0d in partition %0d, memory latency %0d, at most %0d misses outstanding",
             cfg.test, cfg.sets, BW_CORE, BW_PART, cfg.mem_latency, BW_OUTSTANDING);
    $display("tb: %s: each sub-case starts unlimited after an idle spell of 200 cycles, so its bucket is full",
             cfg.test);
    fork
      bw_read_monitor();
    join_none
    bw_idle(200);

    // Sub-cases
    most = 0;
    foreach (rates[k]) begin
      what = $sformatf("%s BURST %0d RATE %0d%s", cfg.test, bursts[k], rates[k], seconds[k] ? " two cores" : "");
      bw_subcase(what, bursts[k], rates[k], windows[k], seconds[k], total, margin);
      $display("tb: %s: total %0d reads in %0d cycles against %0d by the rate, worst pair margin %0.2f lines", what,
               total, windows[k] * BW_WINDOW, rates[k] * windows[k], margin);
      if (rates[k] + bursts[k] + BW_STOCK + 1 > most) most = rates[k] + bursts[k] + BW_STOCK + 1;
      bw_idle(200);
    end

    // The stream unlimited must read more than any window bound above, or the
    // rates were not what held it back
    bw_unlimited($sformatf("%s unlimited", cfg.test), -1, most);
    drain();
  endtask

  // Partition 1 at a random small burst and a rate that does not divide
  // 1,024, while the other cores miss and hit at random in unlimited
  // partitions
  task test_bw_burst_random();
    int burst, rate, total, windows;
    real margin;
    logic [APB_DATA_WIDTH-1:0] part;
    pool_t pool;
    bit ok;
    string what, kinds;
    burst = $urandom_range(1, 4);
    do rate = $urandom_range(20, 150); while (1024 % rate == 0);
    windows = 6;

    // Partitions of the other cores, none of them 1
    part = 32'(BW_PART) << (4 * BW_CORE);
    for (int c = 0; c < NUM_CORES; c++)
      if (c != BW_CORE) begin
        int p;
        p = $urandom_range(NUM_PARTS - 2);
        if (p >= BW_PART) p++;
        part[4*c+:3] = 3'(p);
      end
    wait_idle();
    check_first_access();
    reg_write(R_CORE_PART, part, ok);
    if (!ok) return;
    bw_others_unlimited(cfg.test);

    // Other cores: streams of misses or random hits and misses on a shared pool
    pool = shared_pool(48);
    kinds = "";
    foreach (l1[c])
      if (c != BW_CORE) begin
        bit stream;
        int n;
        stream = c == 0 ? 1 : c == 2 ? 0 : $urandom_range(1);
        n = 32'h0100_0000 + (c << 17);
        l1[c].pool = pool;
        l1[c].ops_done = 0;
        l1[c].stream_base = line_addr_t'(n);
        l1[c].stream_count = 0;
        l1[c].stream_on = stream;
        l1[c].random_on = 1;
        kinds = {kinds, $sformatf(" core %0d %s in partition %0d,", c, stream ? "streaming" : "on the pool",
                                  part[4*c+:3])};
      end
    $display("tb: %s: CORE_PART 0x%08h,%s core %0d in partition %0d", cfg.test, part, kinds, BW_CORE, BW_PART);
    fork
      bw_read_monitor();
    join_none
    wait_cycles(500);

    what = $sformatf("%s BURST %0d RATE %0d", cfg.test, burst, rate);
    bw_subcase(what, burst, rate, windows, 0, total, margin);
    $display("tb: %s: total %0d reads in %0d cycles against %0d by the rate, worst pair margin %0.2f lines", what,
             total, windows * BW_WINDOW, rate * windows, margin);
    drain();
  endtask

  // One pair sub-case, with both streams running: BW_RATE1 written
  // unlimited, then BW_BURST1 and BW_RATE1, so partition 1 starts full,
  // while partition 2 keeps its budget. Both streams are counted over the
  // windows from BW_PAIR_SETTLE cycles after the last write. With bank not
  // negative, core 1's stream stops before the budget is written and starts
  // again on that bank alone BW_BANK_IDLE cycles later.
  task automatic bw_pair_subcase(string what, int burst, int rate, output int total, output int pair_total,
                                 input int bank = -1);
    longint written;
    int expected, pair_expected, low, pair_low, pair_high, both_high;
    real margin;
    $display("tb: %s: BW_BURST%0d %0d, BW_RATE%0d %0d (0x%08h) beside BW_BURST%0d %0d, BW_RATE%0d %0d, cores %0d and %0d streaming, %0d windows of %0d cycles",
             what, BW_PART, burst, BW_PART, rate, 32'(rate), BW_PAIR_PART, BW_PAIR_BURST, BW_PAIR_PART,
             BW_PAIR_RATE, BW_CORE, BW_PAIR_CORE, BW_PAIR_WINDOWS, BW_WINDOW);
    wr(R_BW_RATE + 12'(4 * BW_PART), 32'h8000_0000);
    if (bank >= 0) bw_stream_stop(BW_CORE);
    wr(R_BW_BURST + 12'(4 * BW_PART), 32'(burst));
    wr(R_BW_RATE + 12'(4 * BW_PART), 32'(rate));
    written = model.cycle;

    // Start core 1 on one bank after an idle spell, so that the tokens of the
    // full bucket can be parked in banks that its misses never reach
    if (bank >= 0) begin
      wait_cycles(BW_BANK_IDLE);
      bw_stream_start(BW_CORE, BW_BANK_SET, 1, bank);
    end

    // Count both streams
    bw_reads.delete();
    bw_pair_reads.delete();
    bw_full_cycles = 0;
    bw_watch_what = what;
    bw_watch_rate = rate;
    bw_watch_windows = BW_PAIR_WINDOWS;
    bw_watch_pair = 1;
    bw_watch_start = written + BW_PAIR_SETTLE;
    bw_watch_on = 1;
    while (bw_watch_on) next_cycle();
    bw_watch_pair = 0;
    bw_check(what, burst, rate, BW_PAIR_WINDOWS, total, margin);
    pair_total = bw_pair_reads.size();

    // Both partitions wait for every token, so neither bucket is full and
    // neither gain may reach the spare pool. Partition 2 may add to its rate
    // its burst and the BURST + 20 that the specification allows after an
    // idle spell (the pool's 16 lines and 4 more), plus the read at the
    // start. The pair shares one pool, so its total adds the pool once, 4
    // lines and the read at the start for each partition.
    expected = rate * BW_PAIR_WINDOWS;
    pair_expected = BW_PAIR_RATE * BW_PAIR_WINDOWS;
    low = BW_PAIR_PERCENT * expected / 100;
    pair_low = BW_PAIR_PERCENT * pair_expected / 100;
    pair_high = pair_expected + BW_PAIR_BURST + BW_STOCK + 1;
    both_high = expected + pair_expected + burst + BW_PAIR_BURST + BW_POOL + 2 * (BW_STOCK - BW_POOL + 1);
    $display("tb: %s: partition %0d %0d reads (rate gives %0d, at least %0d), partition %0d %0d reads (rate gives %0d, %0d to %0d), pair %0d (at most %0d), %0d cycles with core %0d full",
             what, BW_PART, total, expected, low, BW_PAIR_PART, pair_total, pair_expected, pair_low, pair_high,
             total + pair_total, both_high, bw_full_cycles, BW_CORE);
    if (total < low)
      model.fail($sformatf("%s: partition %0d read %0d lines in %0d cycles, below %0d%% of the %0d that RATE %0d gives",
                           what, BW_PART, total, BW_PAIR_WINDOWS * BW_WINDOW, BW_PAIR_PERCENT, expected, rate));
    if (pair_total < pair_low)
      model.fail($sformatf("%s: partition %0d read %0d lines in %0d cycles, below %0d%% of the %0d that RATE %0d gives",
                           what, BW_PAIR_PART, pair_total, BW_PAIR_WINDOWS * BW_WINDOW, BW_PAIR_PERCENT,
                           pair_expected, BW_PAIR_RATE));
    if (pair_total > pair_high)
      model.fail($sformatf("%s: partition %0d read %0d lines in %0d cycles, above %0d = RATE %0d x %0d + BURST %0d + 20 + 1, although partition %0d had no idle budget to lend",
                           what, BW_PAIR_PART, pair_total, BW_PAIR_WINDOWS * BW_WINDOW, pair_high, BW_PAIR_RATE,
                           BW_PAIR_WINDOWS, BW_PAIR_BURST, BW_PART));
    if (total + pair_total > both_high)
      model.fail($sformatf("%s: partitions %0d and %0d read %0d lines together in %0d cycles, above %0d = both rates, both bursts, the pool of %0d and %0d",
                           what, BW_PART, BW_PAIR_PART, total + pair_total, BW_PAIR_WINDOWS * BW_WINDOW, both_high,
                           BW_POOL, 2 * (BW_STOCK - BW_POOL + 1)));
  endtask

  // Start both pair streams, core 1's on all banks or on one, run the
  // sub-cases one after another on them, then lift both budgets, so that the
  // last misses drain at once, and stop the streams
  task automatic bw_pair_series(int bursts[$], int rates[$], int bank, ref string names[$], ref int totals[$],
                                ref int pair_totals[$]);
    int total, pair_total;
    string what;
    if (bank < 0) bw_stream_start(BW_CORE, 2, 1);
    bw_stream_start(BW_PAIR_CORE, 4, 1);
    foreach (rates[k]) begin
      what = $sformatf("%s BURST %0d RATE %0d%s", cfg.test, bursts[k], rates[k],
                       bank < 0 ? "" : $sformatf(" bank %0d", bank));
      bw_pair_subcase(what, bursts[k], rates[k], total, pair_total, bank);
      names.push_back(what);
      totals.push_back(total);
      pair_totals.push_back(pair_total);
    end
    wr(R_BW_RATE + 12'(4 * BW_PART), 32'h8000_0000);
    wr(R_BW_RATE + 12'(4 * BW_PAIR_PART), 32'h8000_0000);
    bw_stream_stop(BW_CORE);
    bw_stream_stop(BW_PAIR_CORE);
    $display("tb: [%0d] %s: streams stopped, %0d lines asked for by core %0d, %0d by core %0d, %0d evicted by the L1 before their Evict",
             model.cycle, cfg.test, bw_stream_sent[BW_CORE], BW_CORE, bw_stream_sent[BW_PAIR_CORE], BW_PAIR_CORE,
             bw_stream_lost[BW_CORE] + bw_stream_lost[BW_PAIR_CORE]);
  endtask

  // Core 1 in partition 1 at small bursts beside core 2 in partition 2 at
  // BURST 1 RATE 16, both streaming misses that wait for tokens, with BURST 4
  // as the control, then core 1 on bank 0 alone at BURST 1 to 3, where its
  // misses wait in one bank while tokens sit parked in the other three
  task test_bw_wait_pair();
    int bursts[$], rates[$], bank_bursts[$], bank_rates[$], totals[$], pair_totals[$];
    string names[$];
    int most;
    bit ok;
    bursts = '{1, 1, 2, 2, 4};
    rates = '{86, 150, 86, 150, 150};
    bank_bursts = '{1, 2, 3};
    bank_rates = '{86, 86, 86};
    wait_idle();
    check_first_access();
    reg_write(R_CORE_PART, 32'(BW_PART) << (4 * BW_CORE) | 32'(BW_PAIR_PART) << (4 * BW_PAIR_CORE), ok);
    if (!ok) return;
    wr(R_BW_BURST + 12'(4 * BW_PAIR_PART), 32'(BW_PAIR_BURST));
    wr(R_BW_RATE + 12'(4 * BW_PAIR_PART), 32'(BW_PAIR_RATE));
    bw_others_unlimited(cfg.test, BW_PAIR_PART);
    $display("tb: %s: SETS %0d, core %0d in partition %0d, core %0d in partition %0d at BURST %0d RATE %0d, memory latency %0d, at most %0d misses outstanding",
             cfg.test, cfg.sets, BW_CORE, BW_PART, BW_PAIR_CORE, BW_PAIR_PART, BW_PAIR_BURST, BW_PAIR_RATE,
             cfg.mem_latency, BW_OUTSTANDING);
    fork
      bw_read_monitor();
    join_none
    bw_idle(200);

    // Run the sub-cases with core 1 on all banks
    bw_pair_series(bursts, rates, -1, names, totals, pair_totals);

    // Check that core 1 on one bank alone can outrun every one-bank budget
    most = 0;
    foreach (bank_rates[k])
      if (bank_rates[k] + bank_bursts[k] + BW_STOCK + 1 > most)
        most = bank_rates[k] + bank_bursts[k] + BW_STOCK + 1;
    bw_unlimited($sformatf("%s unlimited bank %0d", cfg.test, BW_BANK), BW_BANK, most);

    // Run the sub-cases with core 1 on one bank, partition 2 back at its budget
    wr(R_BW_RATE + 12'(4 * BW_PAIR_PART), 32'(BW_PAIR_RATE));
    bw_pair_series(bank_bursts, bank_rates, BW_BANK, names, totals, pair_totals);

    // Print the counts of every sub-case
    rates = {rates, bank_rates};
    foreach (names[k])
      $display("tb: %s: partition %0d %0d reads of %0d, partition %0d %0d reads of %0d", names[k], BW_PART,
               totals[k], rates[k] * BW_PAIR_WINDOWS, BW_PAIR_PART, pair_totals[k], BW_PAIR_RATE * BW_PAIR_WINDOWS);
    drain();
  endtask
