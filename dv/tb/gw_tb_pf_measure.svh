// Prefetcher measurements

  localparam logic [APB_ADDR_WIDTH-1:0] R_PF_CTRL = 12'h180;
  localparam logic [APB_ADDR_WIDTH-1:0] R_PF_FILLS = 12'h360;
  localparam logic [APB_ADDR_WIDTH-1:0] R_PF_USEFUL = 12'h380;
  localparam int PF_BUDGET_WINDOW = 1024;
  localparam int PF_BUDGET_CONTROL = 4;

  // Sequential read feeders, one stream per core
  bit pf_feed_on;
  line_addr_t pf_feed_base[NUM_CORES];
  int unsigned pf_feed_next[NUM_CORES];
  int unsigned pf_feed_span;
  int unsigned pf_feed_limit;

  // Memory reads of a watched range, counted per window
  bit pf_watch_on;
  line_addr_t pf_watch_first;
  line_addr_t pf_watch_last;
  longint pf_watch_start;
  longint pf_watch_total;
  int pf_window_reads[$];

  // Prefetch settings, with plusarg overrides
  int pf_degree = 4;
  int pf_distance = 32;
  bit pf_adapt = 0;

  function void pf_measure_preset();
    case (cfg.test)
      "pf_seq", "pf_budget", "isolation_pf": begin
        cfg.log_events = 0;
        cfg.mem_jitter = 0;
        cfg.credit_hold_pct = 0;
        cfg.proc_hold_pct = 0;
        cfg.credit_delay_max = 0;
        cfg.op_pct = 100;
        cfg.store_pct = 0;
        cfg.evict_permille = 0;
        cfg.mem_ready_pct = 100;
        cfg.ops_per_core = 1 << 30;
        cfg.max_outstanding = cfg.test == "isolation_pf" ? 16 : 2;
        cfg.max_cycles = cfg.test == "pf_seq" ? 8000000 : 2000000;
      end
      default: ;
    endcase
  endfunction

  task run_pf_measure(output bit known);
    int v;
    known = 1;
    if ($value$plusargs("PF_DEGREE=%d", v)) pf_degree = v;
    if ($value$plusargs("PF_DISTANCE=%d", v)) pf_distance = v;
    if ($value$plusargs("PF_ADAPT=%d", v)) pf_adapt = v != 0;
    case (cfg.test)
      "pf_seq": test_pf_seq();
      "pf_budget": test_pf_budget();
      "isolation_pf": test_isolation_pf();
      default: known = 0;
    endcase
  endtask

  function logic [APB_DATA_WIDTH-1:0] pf_ctrl_value(bit adapt, int degree, int distance);
    return {18'b0, 6'(distance), 1'b0, 3'(degree), 2'b0, adapt, 1'b1};
  endfunction

  function string pf_ctrl_text(logic [APB_DATA_WIDTH-1:0] v);
    return $sformatf("0x%08h (EN %0d, ADAPT %0d, DEGREE %0d, DISTANCE %0d, CUR_DISTANCE %0d)", v, v[0], v[1], v[6:4],
                     v[13:8], v[21:16]);
  endfunction

  // Turn prefetching on for a partition. CUR_DISTANCE reads back as
  // DISTANCE right after the write.
  task automatic pf_enable(int part, output bit ok);
    logic [APB_DATA_WIDTH-1:0] value, expected, rdata;
    bit ready, slverr;
    value = pf_ctrl_value(pf_adapt, pf_degree, pf_distance);
    expected = value | (32'(pf_distance) << 16);
    apb.transfer(1, R_PF_CTRL + 12'(4 * part), value, rdata, ready, slverr);
    ok = ready && !slverr;
    if (!ok) begin
      model.fail($sformatf("PF_CTRL%0d write of 0x%08h not taken (PREADY %0d, PSLVERR %0d)", part, value, ready, slverr));
      return;
    end
    rd(R_PF_CTRL + 12'(4 * part), rdata);
    if (rdata !== expected) begin
      model.fail($sformatf("PF_CTRL%0d reads %s after writing 0x%08h, expected %s", part, pf_ctrl_text(rdata), value,
                           pf_ctrl_text(expected)));
      ok = 0;
    end
    $display("tb: PF_CTRL%0d written %s", part, pf_ctrl_text(expected));
  endtask

  // Clear a partition's miss and prefetch counters
  task automatic pf_clear_counts(int part);
    wr(R_MISS_COUNT + 12'(4 * part), 32'h0);
    wr(R_PF_FILLS + 12'(4 * part), 32'h0);
    wr(R_PF_USEFUL + 12'(4 * part), 32'h0);
  endtask

  task automatic pf_read_counts(int part, output logic [APB_DATA_WIDTH-1:0] misses,
                                output logic [APB_DATA_WIDTH-1:0] fills, output logic [APB_DATA_WIDTH-1:0] useful);
    rd(R_MISS_COUNT + 12'(4 * part), misses);
    rd(R_PF_FILLS + 12'(4 * part), fills);
    rd(R_PF_USEFUL + 12'(4 * part), useful);
  endtask

  // Keep a few sequential reads queued on each core of the mask. Each
  // core reads from its own base, wrapping at the span, until the limit.
  task automatic pf_feed(bit [NUM_CORES-1:0] cores);
    while (pf_feed_on) begin
      foreach (l1[c])
        if (cores[c])
          while (l1[c].directed.size() < 8 && pf_feed_next[c] < pf_feed_limit) begin
            op(c, OP_LOAD, pf_feed_base[c] + line_addr_t'(pf_feed_next[c] % pf_feed_span),
               int'(pf_feed_next[c] % WORDS_PER_LINE));
            pf_feed_next[c]++;
          end
      next_cycle();
    end
  endtask

  task automatic pf_feed_start(bit [NUM_CORES-1:0] cores, line_addr_t base, int unsigned core_stride,
                               int unsigned span, int unsigned limit);
    foreach (l1[c]) begin
      pf_feed_base[c] = base + line_addr_t'(c * core_stride);
      pf_feed_next[c] = 0;
    end
    pf_feed_span = span;
    pf_feed_limit = limit;
    pf_feed_on = 1;
    fork
      pf_feed(cores);
    join_none
  endtask

  // Count the AR handshakes of lines in the watched range, per window
  task pf_read_monitor();
    forever begin
      next_cycle();
      if (!pf_watch_on) continue;
      for (int p = 0; p < NUM_MEM_PORTS; p++)
        if (mem_vif[p].arvalid === 1'b1 && mem_vif[p].arready === 1'b1) begin
          line_addr_t a;
          int w;
          a = mem_vif[p].araddr[PA_WIDTH-1:LINE_OFFSET_BITS];
          if (a < pf_watch_first || a > pf_watch_last) continue;
          w = int'((model.cycle - pf_watch_start) / PF_BUDGET_WINDOW);
          while (pf_window_reads.size() <= w) pf_window_reads.push_back(0);
          pf_window_reads[w]++;
          pf_watch_total++;
        end
    end
  endtask

  // Read a range of lines in order on one core and return the cycles taken
  // and the lines read. With a stop time, no read is started after it.
  task automatic pf_seq_read(string what, int core, line_addr_t base, int lines, longint stop_after,
                             output longint cycles, output int lines_read);
    longint t0;
    int shown;
    t0 = model.cycle;
    pf_feed_start(8'(1) << core, base, 0, lines, lines);
    shown = 0;
    while (pf_feed_on && (pf_feed_next[core] < lines || !all_idle())) begin
      next_cycle();
      if (pf_feed_next[core] >= shown + 8192) begin
        shown += 8192;
        $display("tb: [%0d] %s: %0d of %0d lines asked for, %0d cycles", model.cycle, what, shown, lines,
                 model.cycle - t0);
      end
      if (stop_after > 0 && model.cycle - t0 >= stop_after) pf_feed_on = 0;
    end
    cycles = model.cycle - t0;
    pf_feed_on = 0;
    wait_idle();
    lines_read = int'(pf_feed_next[core]);
    if (lines_read < lines)
      $display("tb: [%0d] %s: stopped after %0d cycles with %0d of %0d lines read", model.cycle, what, cycles,
               lines_read, lines);
    else
      $display("tb: [%0d] %s: %0d lines read in %0d cycles, %0.2f cycles per line", model.cycle, what, lines, cycles,
               real'(cycles) / lines);
  endtask

  // One core reads 4 MiB in order with at most two reads outstanding, with
  // prefetching on and then off. The second run reads another range after
  // a whole-cache Flush, so both start from an empty cache. It stops once
  // it has taken twice the cycles of the first, which decides the target,
  // unless +PF_SEQ_FULL asks for its whole length.
  task test_pf_seq();
    string what;
    int lines, read_on, read_off;
    line_addr_t base_off, base_on;
    longint cycles_off, cycles_on, stop_after;
    logic [APB_DATA_WIDTH-1:0] misses_off, fills_off, useful_off, misses_on, fills_on, useful_on, ctrl;
    bit ok, completed, full;
    what = "pf_seq";
    lines = 65536;
    if ($value$plusargs("PF_SEQ_LINES=%d", lines)) ;
    full = $test$plusargs("PF_SEQ_FULL");
    base_on = line_addr_t'(32'h0050_0000);
    base_off = line_addr_t'(32'h0040_0000);
    $display("tb: %s: SETS %0d. A read in order meets each line once, so the cache size does not change the figure.",
             what, cfg.sets);
    cfg.active = 8'h01;
    wait_idle();
    check_first_access();
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    $display("tb: %s: core 0 alone in partition 0, %0d lines read in order, at most %0d reads outstanding, memory latency %0d cycles",
             what, lines, cfg.max_outstanding, cfg.mem_latency);
    rd(R_PF_CTRL, ctrl);
    if (ctrl != 0) model.fail($sformatf("%s: PF_CTRL0 reads %s after reset, expected zero", what, pf_ctrl_text(ctrl)));

    // Prefetching on
    pf_enable(0, ok);
    if (!ok) begin
      model.fail($sformatf("%s: the control block did not take PF_CTRL0, so the measurement was not run", what));
      return;
    end
    pf_clear_counts(0);
    $display("tb: %s: prefetching on, lines 0x%0h to 0x%0h", what, base_on, base_on + line_addr_t'(lines - 1));
    pf_seq_read({what, " on"}, 0, base_on, lines, 0, cycles_on, read_on);
    pf_read_counts(0, misses_on, fills_on, useful_on);
    rd(R_PF_CTRL, ctrl);
    $display("tb: %s: prefetching on: MISS_COUNT0 %0d, PF_FILLS0 %0d, PF_USEFUL0 %0d, PF_CTRL0 %s", what, misses_on,
             fills_on, useful_on, pf_ctrl_text(ctrl));

    // Empty the cache and turn prefetching off
    $display("tb: %s: whole-cache Flush", what);
    mnt_run(mnt_all_cmd(MNT_FLUSH), completed);
    if (!completed) return;
    wr(R_PF_CTRL, 32'h0);
    rd(R_PF_CTRL, ctrl);
    if (ctrl[0] !== 1'b0) model.fail($sformatf("%s: PF_CTRL0 reads %s after writing zero", what, pf_ctrl_text(ctrl)));
    wait_cycles(4);
    pf_clear_counts(0);

    // Prefetching off, over another range
    stop_after = full ? 0 : 2 * cycles_on;
    $display("tb: %s: prefetching off, lines 0x%0h to 0x%0h, %s", what, base_off, base_off + line_addr_t'(lines - 1),
             full ? "to the end" : $sformatf("stopping after %0d cycles", stop_after));
    pf_seq_read({what, " off"}, 0, base_off, lines, stop_after, cycles_off, read_off);
    pf_read_counts(0, misses_off, fills_off, useful_off);
    $display("tb: %s: prefetching off: MISS_COUNT0 %0d, PF_FILLS0 %0d, PF_USEFUL0 %0d", what, misses_off, fills_off,
             useful_off);
    if (misses_off != 32'(read_off))
      model.fail($sformatf("%s: MISS_COUNT0 %0d after reading %0d absent lines with prefetching off", what, misses_off,
                           read_off));
    if (fills_off != 0 || useful_off != 0)
      model.fail($sformatf("%s: PF_FILLS0 %0d and PF_USEFUL0 %0d with prefetching off", what, fills_off, useful_off));
    drain();
    if (read_off < lines)
      report("sequential read time with prefetching",
             $sformatf("below 0.5 of the time without (%0d cycles for %0d lines, against a run without prefetching stopped unfinished after %0d cycles with %0d lines read)",
                       cycles_on, lines, cycles_off, read_off), "at most half", cycles_on * 2 <= cycles_off);
    else
      report("sequential read time with prefetching",
             $sformatf("%0.3f of the time without (%0d against %0d cycles for %0d lines)",
                       real'(cycles_on) / real'(cycles_off), cycles_on, cycles_off, lines),
             "at most half", cycles_on * 2 <= cycles_off);
    report("sequential read misses with prefetching",
           $sformatf("%0.2f%% of the lines read (MISS_COUNT0 %0d of %0d lines)", real'(misses_on) * 100.0 / lines,
                     misses_on, lines), "at most 10%", longint'(misses_on) * 10 <= longint'(lines));
  endtask

  // The isolation case with partition 1 prefetching and its seven cores
  // reading their regions in order
  task test_isolation_pf();
    bit ok, all_ok;
    int steps;
    pool_t pool;
    real hit_alone, lat_alone, hit_loaded, lat_loaded;
    logic [APB_DATA_WIDTH-1:0] misses, fills, useful, ctrl;
    longint t0;
    steps = 1500;
    if ($value$plusargs("CHASE_STEPS=%d", steps)) ;
    $display("tb: isolation_pf configuration: core 0 in partition 0 with way mask 0x000f, cores 1 to 7 in partition 1 with way mask 0xfff0, bandwidth unlimited and slot quotas 16 (reset values)");
    $display("tb: core 0 chases pointers over a 192 KiB working set (3072 lines), cores 1 to 7 read their own 8 MiB in order, partition 1 prefetching");
    if (cfg.sets < 512) $display("tb: note, the target is stated for the full-size cache and SETS is %0d", cfg.sets);

    // Configure the partitions and partition 1's prefetching
    all_ok = 1;
    reg_write(R_CORE_PART, 32'h1111_1110, ok);
    all_ok &= ok;
    reg_write(R_WAY_MASK, 32'h0000_000F, ok);
    all_ok &= ok;
    reg_write(R_WAY_MASK + 12'h4, 32'h0000_FFF0, ok);
    all_ok &= ok;
    pf_enable(1, ok);
    all_ok &= ok;
    if (!all_ok) begin
      model.fail("isolation_pf: the control block did not take the configuration, so the measurement was not run");
      return;
    end
    wait_idle();
    check_first_access();

    // Warm the working set with parallel loads
    for (int i = 0; i < 3072; i++) begin
      line_addr_t x;
      int n;
      n = 32'h0010_0000 + i;
      x = line_addr_t'(n);
      pool.push_back(x);
      op(0, OP_LOAD, x);
    end
    wait_idle();
    chase_phase(pool, steps, "chaser alone", hit_alone, lat_alone);

    // Seven cores, each reading its own 8 MiB of a 64 MiB region in order
    pf_clear_counts(1);
    t0 = model.cycle;
    pf_feed_start(8'hFE, line_addr_t'(32'h0100_0000), 32'h2_0000, 32'h2_0000, 32'hFFFF_FFFF);
    wait_cycles(2000);
    chase_phase(pool, steps, "chaser with streams", hit_loaded, lat_loaded);
    pf_feed_on = 0;
    drain();
    pf_read_counts(1, misses, fills, useful);
    rd(R_PF_CTRL + 12'h4, ctrl);
    begin
      longint streamed;
      streamed = 0;
      for (int c = 1; c < NUM_CORES; c++) streamed += pf_feed_next[c];
      $display("tb: isolation_pf: partition 1 read %0d lines in %0d cycles, MISS_COUNT1 %0d, PF_FILLS1 %0d, PF_USEFUL1 %0d, PF_CTRL1 %s",
               streamed, model.cycle - t0, misses, fills, useful, pf_ctrl_text(ctrl));
    end
    if (fills == 0) model.fail("isolation_pf: corner not reached, partition 1 installed no prefetched line");
    report("isolation hit rate with prefetching streams",
           $sformatf("%0.2f%% of standalone (%0.2f%% against %0.2f%%)", hit_alone > 0 ? hit_loaded / hit_alone * 100.0 : 0.0,
                     hit_loaded * 100.0, hit_alone * 100.0), "at least 98% of standalone",
           hit_alone > 0 && hit_loaded >= 0.98 * hit_alone);
    report("isolation latency with prefetching streams",
           $sformatf("%0.2f times standalone (%0.1f against %0.1f cycles)", lat_alone > 0 ? lat_loaded / lat_alone : 0.0,
                     lat_loaded, lat_alone), "at most 1.25 times standalone",
           lat_alone > 0 && lat_loaded <= 1.25 * lat_alone);
  endtask

  // A partition with a bandwidth budget reads in order with prefetching on.
  // Its demand misses alone stay below the rate, so the prefetches raise
  // its reads toward it. The same streams then run unlimited for comparison.
  task test_pf_budget();
    string what;
    int rate, burst, windows, cores, window_bound, total, worst, worst_window, after_first;
    logic [APB_DATA_WIDTH-1:0] misses, fills, useful, misses_all, fills_all;
    int limited[$];
    int control;
    bit [NUM_CORES-1:0] mask;
    line_addr_t base;
    real mean;
    bit ok, all_ok;
    what = "pf_budget";
    rate = 64;
    burst = 4;
    windows = 24;
    cores = 2;
    if ($value$plusargs("PF_BUDGET_WINDOWS=%d", windows)) ;
    if ($value$plusargs("PF_BUDGET_CORES=%d", cores)) ;
    mask = NUM_CORES'((1 << cores) - 1);
    cfg.active = mask;
    base = line_addr_t'(32'h0060_0000);

    // Cores of the mask in partition 1, the rest idle in partition 0
    all_ok = 1;
    reg_write(R_CORE_PART, 32'h1111_1111 & ((32'h1 << (4 * cores)) - 1), ok);
    all_ok &= ok;
    reg_write(R_BW_BURST + 12'h4, 32'(burst), ok);
    all_ok &= ok;
    reg_write(R_BW_RATE + 12'h4, 32'(rate), ok);
    all_ok &= ok;
    pf_enable(1, ok);
    all_ok &= ok;
    if (!all_ok) begin
      model.fail($sformatf("%s: the control block did not take the configuration, so the case was not run", what));
      return;
    end
    wait_idle();
    check_first_access();
    pf_clear_counts(1);

    // Let the bucket, the spare pool and the bank stocks fill
    wait_cycles(2 * PF_BUDGET_WINDOW);

    // The stock after an idle spell is BURST + 20 lines. One gain is added
    // because the windows are not aligned with the regulator's gain instants.
    window_bound = rate + burst + 20 + 1;
    $display("tb: %s: cores 0 to %0d in partition 1, BW_RATE1 %0d lines per %0d cycles, BW_BURST1 %0d, every other partition unlimited, at most %0d reads outstanding per core",
             what, cores - 1, rate, PF_BUDGET_WINDOW, burst, cfg.max_outstanding);
    $display("tb: %s: bound per window RATE + BURST + 20 + 1 = %0d lines, after k windows BURST + 20 + 1 + k * RATE",
             what, window_bound);

    // Count the reads of the streams in windows from their start
    pf_watch_first = base;
    pf_watch_last = base + line_addr_t'(cores * 32'h2_0000 - 1);
    pf_window_reads.delete();
    pf_watch_total = 0;
    pf_watch_start = model.cycle;
    pf_watch_on = 1;
    fork
      pf_read_monitor();
    join_none
    pf_feed_start(mask, base, 32'h2_0000, 32'h2_0000, 32'hFFFF_FFFF);
    wait_cycles(windows * PF_BUDGET_WINDOW);
    limited = pf_window_reads;
    while (limited.size() < windows) limited.push_back(0);
    pf_read_counts(1, misses, fills, useful);

    // Check every window and the running total
    total = 0;
    after_first = 0;
    worst = 0;
    worst_window = 0;
    for (int w = 0; w < windows; w++) begin
      int allowed;
      total += limited[w];
      if (w > 0) after_first += limited[w];
      allowed = burst + 20 + 1 + (w + 1) * rate;
      $display("tb: %s: window %0d: %0d memory reads, %0d in windows 0 to %0d (bound %0d)", what, w, limited[w], total,
               w, allowed);
      if (w > 0 && limited[w] > worst) begin
        worst = limited[w];
        worst_window = w;
      end
      if (limited[w] > window_bound)
        model.fail($sformatf("%s: window %0d had %0d memory reads, above the bound of %0d at RATE %0d BURST %0d", what,
                             w, limited[w], window_bound, rate, burst));
      if (total > allowed)
        model.fail($sformatf("%s: windows 0 to %0d had %0d memory reads, above the bound of %0d", what, w, total,
                             allowed));
    end
    mean = real'(after_first) / real'(windows - 1);
    $display("tb: %s: %0.2f reads per window after the first against RATE %0d, then MISS_COUNT1 %0d, PF_FILLS1 %0d, PF_USEFUL1 %0d",
             what, mean, rate, misses, fills, useful);
    if (fills == 0) model.fail($sformatf("%s: corner not reached, no prefetched line was installed", what));

    // The same streams unlimited must read more than the bound allows, or
    // the budget did not hold them back
    reg_write(R_BW_RATE + 12'h4, 32'h8000_0000, ok);
    wait_cycles(100);
    pf_window_reads.delete();
    pf_watch_start = model.cycle;
    wait_cycles(PF_BUDGET_CONTROL * PF_BUDGET_WINDOW);
    control = 0;
    for (int w = 0; w < PF_BUDGET_CONTROL && w < pf_window_reads.size(); w++) control += pf_window_reads[w];
    $display("tb: %s: unlimited, %0.2f memory reads per window over %0d windows", what,
             real'(control) / PF_BUDGET_CONTROL, PF_BUDGET_CONTROL);
    if (control <= PF_BUDGET_CONTROL * window_bound)
      model.fail($sformatf("%s: corner not reached, the streams read only %0.2f lines per window unlimited, not above the bound of %0d",
                           what, real'(control) / PF_BUDGET_CONTROL, window_bound));

    // Every read of the streams is a miss or a prefetch fill of partition 1
    pf_feed_on = 0;
    wait_idle();
    wait_cycles(200);
    pf_watch_on = 0;
    pf_read_counts(1, misses_all, fills_all, useful);
    $display("tb: %s: %0d memory reads of the streams in all, MISS_COUNT1 %0d, PF_FILLS1 %0d", what, pf_watch_total,
             misses_all, fills_all);
    if (pf_watch_total != longint'(misses_all) + longint'(fills_all))
      model.fail($sformatf("%s: %0d memory reads of partition 1 without errors, but MISS_COUNT1 %0d and PF_FILLS1 %0d",
                           what, pf_watch_total, misses_all, fills_all));
    drain();
    report("memory reads of a throttled partition with prefetching",
           $sformatf("worst window after the first %0d reads (window %0d), %0.2f per window on average, PF_FILLS1 %0d, MISS_COUNT1 %0d",
                     worst, worst_window, mean, fills, misses),
           $sformatf("at most RATE + BURST + 20 + 1 = %0d per window", window_bound), worst <= window_bound);
  endtask
