// Way locking measurements

  localparam int LOCK_WORK_LINES = 1024;
  localparam int LOCK_AHEAD = 4;

  // Load refills outstanding per bank, seen at the memory ports
  int load_refills_open[NUM_BANKS];
  int load_refills_most[NUM_BANKS];
  longint load_refills_seen;
  bit load_watch;
  line_addr_t load_watch_first;
  line_addr_t load_watch_last;

  function void lock_measure_preset();
    case (cfg.test)
      "lock_measure": begin
        cfg.log_events = 0;
        cfg.l1_sets = 64;
        cfg.mem_jitter = 0;
        cfg.credit_hold_pct = 0;
        cfg.proc_hold_pct = 0;
        cfg.credit_delay_max = 0;
        cfg.max_outstanding = 16;
        cfg.op_pct = 100;
        cfg.store_pct = 0;
        cfg.evict_permille = 0;
        cfg.mem_ready_pct = 100;
        cfg.ops_per_core = 1 << 30;
        cfg.max_cycles = 600000;
      end
      "lock_quota": begin
        cfg.log_events = 0;
        cfg.mem_jitter = 0;
        cfg.credit_hold_pct = 0;
        cfg.proc_hold_pct = 0;
        cfg.credit_delay_max = 0;
        cfg.max_outstanding = 8;
        cfg.op_pct = 60;
        cfg.store_pct = 0;
        cfg.evict_permille = 0;
        cfg.mem_ready_pct = 100;
        cfg.ops_per_core = 1 << 30;
        cfg.watchdog_cycles = 20000;
        cfg.max_cycles = 600000;
      end
      default: ;
    endcase
  endfunction

  task run_lock_measure(output bit known);
    known = 1;
    case (cfg.test)
      "lock_measure": test_lock_measure();
      "lock_quota": test_lock_quota();
      default: known = 0;
    endcase
  endtask

  // Count the refills of lines in the watched range from AR to the last R
  // beat, per bank. Read ids name the bank bit and the entry, so a refill is
  // matched to its data by port and id.
  task load_refill_monitor();
    line_addr_t open_line[NUM_MEM_PORTS][int];
    forever begin
      next_cycle();
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (mem_vif[p].rvalid === 1'b1 && mem_vif[p].rready === 1'b1 && mem_vif[p].rlast === 1'b1
            && open_line[p].exists(int'(mem_vif[p].rid))) begin
          load_refills_open[line_bank(open_line[p][int'(mem_vif[p].rid)])]--;
          open_line[p].delete(int'(mem_vif[p].rid));
        end
        if (mem_vif[p].arvalid === 1'b1 && mem_vif[p].arready === 1'b1) begin
          line_addr_t a;
          int b;
          a = mem_vif[p].araddr[PA_WIDTH-1:LINE_OFFSET_BITS];
          if (!load_watch || a < load_watch_first || a > load_watch_last) continue;
          b = line_bank(a);
          open_line[p][int'(mem_vif[p].arid)] = a;
          load_refills_open[b]++;
          load_refills_seen++;
          if (load_refills_open[b] > load_refills_most[b]) load_refills_most[b] = load_refills_open[b];
        end
      end
    end
  endtask

  // Wait for MNT_DONE and return MNT_STATUS, with the interrupt cleared
  task automatic lock_load_wait(string what, int lines, longint limit, output bit completed,
                                output logic [APB_DATA_WIDTH-1:0] status);
    logic [APB_DATA_WIDTH-1:0] count;
    longint t0;
    t0 = model.cycle;
    completed = 0;
    status = '0;
    while (model.cycle - t0 < limit) begin
      next_cycle();
      if (apb_vif.irq === 1'b1) begin
        completed = 1;
        break;
      end
    end
    if (!completed) begin
      model.fail($sformatf("%s: no MNT_DONE within %0d cycles of the Load", what, limit));
      return;
    end
    rd(R_MNT_STATUS, status);
    rd(R_MNT_COUNT, count);
    if (status[1:0] != 2'b10)
      model.fail($sformatf("%s: MNT_STATUS 0x%08h after MNT_DONE, expected BUSY clear and DONE set", what, status));
    if (count != 32'(lines))
      model.fail($sformatf("%s: MNT_COUNT %0d after a Load of %0d lines", what, count, lines));
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    $display("tb: [%0d] %s: Load done, MNT_STATUS 0x%08h, %0d line operations", model.cycle, what, status, count);
  endtask

  // A line of core 0's own stream in the set of a line of the working
  // set, with tags spread over 64 MiB
  function line_addr_t own_stream_line(line_addr_t work_line);
    int unsigned n;
    n = l1[0].stream_count++;
    return make_line(longint'(32'h4000) + longint'(n % 512), line_set(work_line), line_bank(work_line));
  endfunction

  // A real-time core in a four-way partition whose 64 KiB working set was
  // loaded into two locked ways, against seven streaming cores and its own
  // misses
  task test_lock_measure();
    string what;
    pool_t work;
    line_addr_t base;
    logic [APB_DATA_WIDTH-1:0] occupancy_before, occupancy_after, misses_before, misses_after, replaced;
    longint t_load, t_phase;
    line_addr_t order[$];
    int steps, accesses, misses, not_refilled, late_reads;
    bit ok, all_ok, completed, short_seen;
    what = "lock_measure";
    steps = 256;
    if ($value$plusargs("LOCK_STEPS=%d", steps)) ;
    if (cfg.sets < 512) $display("tb: note, the case is stated for the full-size cache and SETS is %0d", cfg.sets);

    // Partitions, masks and the lock
    all_ok = 1;
    reg_write(R_CORE_PART, 32'h1111_1110, ok);
    all_ok &= ok;
    reg_write(R_WAY_MASK, 32'h0000_000F, ok);
    all_ok &= ok;
    reg_write(R_WAY_MASK + 12'h4, 32'h0000_FFF0, ok);
    all_ok &= ok;
    reg_write(R_WAY_LOCK, 32'h0000_0003, ok);
    all_ok &= ok;
    if (!all_ok) begin
      model.fail($sformatf("%s: the control block did not take the configuration, so the measurement was not run", what));
      return;
    end
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    wait_idle();
    check_first_access();
    $display("tb: %s: core 0 in partition 0 with way mask 0x000f, cores 1 to 7 in partition 1 with way mask 0xfff0, WAY_LOCK 0x0003",
             what);

    // Load the working set into the locked ways
    base = line_addr_t'(32'h0010_0000);
    for (int i = 0; i < LOCK_WORK_LINES; i++) work.push_back(base + line_addr_t'(i));
    rd(R_OCCUPANCY, occupancy_before);
    rd(R_MISS_COUNT, misses_before);
    t_load = model.cycle;
    lock_load(work[0], work[$], 0, completed, short_seen);
    if (!completed) return;
    if (short_seen) model.fail($sformatf("%s: LOAD_SHORT set by a Load of %0d absent lines into two empty locked ways",
                                         what, LOCK_WORK_LINES));
    not_refilled = 0;
    foreach (work[i]) if (!model.refilled_since(work[i], t_load)) not_refilled++;
    if (not_refilled != 0)
      model.fail($sformatf("%s: %0d lines of the working set were not read from memory by the Load", what, not_refilled));
    rd(R_OCCUPANCY, occupancy_after);
    rd(R_MISS_COUNT, misses_after);
    if (occupancy_after != occupancy_before + LOCK_WORK_LINES)
      model.fail($sformatf("%s: OCCUPANCY0 went from %0d to %0d over a Load of %0d absent lines", what,
                           occupancy_before, occupancy_after, LOCK_WORK_LINES));
    if (misses_after != misses_before)
      model.fail($sformatf("%s: MISS_COUNT0 went from %0d to %0d over the Load, which refills count no miss", what,
                           misses_before, misses_after));
    $display("tb: %s: %0d lines loaded in %0d cycles, OCCUPANCY0 %0d", what, LOCK_WORK_LINES, model.cycle - t_load,
             occupancy_after);

    // Seven streaming cores, each over its own 8 MiB
    for (int c = 1; c < NUM_CORES; c++) begin
      int n;
      n = 32'h0100_0000 + (c << 17);
      l1[c].stream_base = line_addr_t'(n);
      l1[c].stream_count = 0;
      l1[c].stream_on = 1;
      l1[c].random_on = 1;
    end
    l1[0].stream_count = 0;
    wait_cycles(1000);

    // Read the working set in a random order. Ahead of each read, core 0
    // misses once in the set of each of the next four lines to be read, so
    // every line read has met four misses of partition 0 in its set since
    // the one before, enough to evict it from four ways that were not locked.
    for (int i = 0; i < steps; i++) order.push_back(work[$urandom_range(work.size() - 1)]);
    t_phase = model.cycle;
    accesses = 0;
    misses = 0;
    for (int i = -LOCK_AHEAD; i < steps; i++) begin
      tb_op_t o;
      line_addr_t a;
      longint t;
      int samples;
      for (int j = i + 1; j <= i + LOCK_AHEAD; j++) if (j >= 0 && j < steps) op(0, OP_LOAD, own_stream_line(order[j]), 0);
      if (i < 0) continue;
      a = order[i];
      o.kind = OP_LOAD;
      o.addr = a;
      o.word = $urandom_range(WORDS_PER_LINE - 1);
      o.measure = 1;
      samples = l1[0].lat_samples.size();
      t = model.cycle;
      l1[0].directed.push_back(o);
      do next_cycle(); while (l1[0].directed.size() > 0 || l1[0].line_txn.exists(a));
      if (l1[0].lat_samples.size() == samples) continue;
      accesses++;
      if (model.refilled_since(a, t)) begin
        misses++;
        if (misses <= 5)
          model.fail($sformatf("%s: read of loaded line 0x%0h at cycle %0d missed to memory", what, a, t));
      end
      if (i % 100 == 99)
        $display("tb: %s: %0d working set reads, %0d reached the L2, %0d missed, %0d misses of core 0 in their sets",
                 what, i + 1, accesses, misses, l1[0].stream_count);
    end
    drain();

    // No line of the working set was read from memory after the Load
    late_reads = 0;
    foreach (work[i]) if (model.refilled_since(work[i], t_phase)) late_reads++;
    rd(R_LOCK_REPLACED, replaced);
    if (replaced != 0)
      model.fail($sformatf("%s: LOCK_REPLACED reads %0d with one Load and no displacement", what, replaced));
    $display("tb: %s: %0d cycles of streams, %0d misses of core 0 in the sets of the lines it read, %0d lines of the working set read from memory",
             what, model.cycle - t_phase, l1[0].stream_count, late_reads);
    report("locked working set hit rate",
           $sformatf("%0.2f%% (%0d of %0d L2 reads of the 1,024 loaded lines hit, %0d lines read from memory)",
                     accesses > 0 ? real'(accesses - misses) / accesses * 100.0 : 0.0, accesses - misses, accesses,
                     late_reads), "100%", accesses > 0 && misses == 0 && late_reads == 0);
  endtask

  // Start and time one whole-line I/O read of a random line of a region
  task automatic quota_io_reads(int count, longint unsigned region, ref longint sum, ref int done, ref longint worst);
    gw_tb_io_burst open[$];
    int sent;
    sent = 0;
    while (sent < count || open.size() > 0) begin
      if (sent < count && open.size() < 4 && io.queued() < 4) begin
        gw_tb_io_burst b;
        b = io.make(0, 8'(8'h50 + sent % 4), region + longint'($urandom_range(16383)) * 64, 3, 4, AXI_BURST_INCR);
        io_push(b);
        open.push_back(b);
        sent++;
      end
      next_cycle();
      for (int i = open.size() - 1; i >= 0; i--)
        if (open[i].beats_seen > open[i].len) begin
          longint took;
          took = model.cycle - open[i].accept_cycle;
          sum += took;
          done++;
          if (took > worst) worst = took;
          open.delete(i);
        end
    end
  endtask

  // A Load of 64 KiB of absent lines into a throttled partition with a
  // quota of four entries, beside I/O reads and misses of other partitions
  task test_lock_quota();
    string what;
    line_addr_t first, last;
    longint sum_alone, sum_load, worst_alone, worst_load, t0;
    int done_alone, done_load, reads, quota, rate, most;
    logic [APB_DATA_WIDTH-1:0] status, occupancy_before, occupancy_after, misses_before, misses_after;
    bit ok, all_ok, completed;
    what = "lock_quota";
    reads = 400;
    quota = 4;
    rate = 64;
    if ($value$plusargs("QUOTA_READS=%d", reads)) ;
    if (cfg.sets < 512) $display("tb: note, the case is stated for the full-size cache and SETS is %0d", cfg.sets);

    // Cores 0 to 3 in partition 0, 4 to 7 in partition 2, the I/O port in
    // partition 3, and partition 1 throttled with two locked ways
    all_ok = 1;
    reg_write(R_CORE_PART, 32'h2222_0000, ok);
    all_ok &= ok;
    reg_write(R_IO_PART, 32'h3, ok);
    all_ok &= ok;
    reg_write(R_WAY_MASK + 12'h4, 32'h0000_000F, ok);
    all_ok &= ok;
    reg_write(R_WAY_LOCK, 32'h0000_0003, ok);
    all_ok &= ok;
    reg_write(R_SLOT_QUOTA + 12'h4, 32'(quota), ok);
    all_ok &= ok;
    reg_write(R_BW_BURST + 12'h4, 32'd64, ok);
    all_ok &= ok;
    reg_write(R_BW_RATE + 12'h4, 32'(rate), ok);
    all_ok &= ok;
    if (!all_ok) begin
      model.fail($sformatf("%s: the control block did not take the configuration, so the case was not run", what));
      return;
    end
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    wait_idle();
    check_first_access();
    io_timing(100, 100);
    $display("tb: %s: partition 1 with WAY_MASK 0x000f, WAY_LOCK 0x0003, SLOT_QUOTA %0d, BW_RATE %0d lines per 1024 cycles, BW_BURST 64",
             what, quota, rate);

    // Misses of partitions 0 and 2 on every core
    foreach (l1[c]) begin
      int n;
      n = 32'h0200_0000 + (c << 17);
      l1[c].stream_base = line_addr_t'(n);
      l1[c].stream_count = 0;
      l1[c].stream_on = 1;
      l1[c].random_on = 1;
    end
    wait_cycles(1000);

    // I/O reads alone with the misses
    sum_alone = 0;
    done_alone = 0;
    worst_alone = 0;
    t0 = model.cycle;
    quota_io_reads(reads, 40'h00_4000_0000, sum_alone, done_alone, worst_alone);
    $display("tb: %s: %0d I/O reads without the Load in %0d cycles, mean latency %0.1f cycles, worst %0d", what,
             done_alone, model.cycle - t0, real'(sum_alone) / done_alone, worst_alone);

    // The same beside the Load, with its refills counted per bank
    first = line_addr_t'(32'h0030_0000);
    last = first + line_addr_t'(LOCK_WORK_LINES - 1);
    load_watch_first = first;
    load_watch_last = last;
    foreach (load_refills_open[b]) begin
      load_refills_open[b] = 0;
      load_refills_most[b] = 0;
    end
    load_refills_seen = 0;
    load_watch = 1;
    fork
      load_refill_monitor();
    join_none
    rd(R_OCCUPANCY + 12'h4, occupancy_before);
    rd(R_MISS_COUNT + 12'h4, misses_before);
    lock_load_start(first, last, 1, 1);
    t0 = model.cycle;
    sum_load = 0;
    done_load = 0;
    worst_load = 0;
    quota_io_reads(reads, 40'h00_4100_0000, sum_load, done_load, worst_load);
    $display("tb: %s: %0d I/O reads beside the Load in %0d cycles, mean latency %0.1f cycles, worst %0d", what,
             done_load, model.cycle - t0, real'(sum_load) / done_load, worst_load);
    rd(R_MNT_STATUS, status);
    if (!status[0])
      $display("tb: %s: note, the Load ended before the I/O reads did, so part of them ran without it", what);
    lock_load_wait(what, LOCK_WORK_LINES, 400000, completed, status);
    load_watch = 0;
    drain();
    if (status[MNT_STATUS_LOAD_SHORT])
      model.fail($sformatf("%s: LOAD_SHORT set by a Load of absent lines into empty locked ways", what));
    rd(R_OCCUPANCY + 12'h4, occupancy_after);
    rd(R_MISS_COUNT + 12'h4, misses_after);
    if (occupancy_after != occupancy_before + LOCK_WORK_LINES || misses_after != misses_before)
      model.fail($sformatf("%s: over a Load of %0d absent lines into partition 1, OCCUPANCY1 went from %0d to %0d and MISS_COUNT1 from %0d to %0d",
                           what, LOCK_WORK_LINES, occupancy_before, occupancy_after, misses_before, misses_after));

    // At most four Load entries of partition 1 and the maintenance source's
    // own one in each bank, so at most five refills
    most = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      $display("tb: %s: bank %0d had at most %0d Load refills outstanding", what, b, load_refills_most[b]);
      if (load_refills_most[b] > quota + 1)
        model.fail($sformatf("%s: bank %0d had %0d Load refills outstanding, but SLOT_QUOTA1 %0d and the maintenance source's entry allow %0d",
                             what, b, load_refills_most[b], quota, quota + 1));
      if (load_refills_most[b] > most) most = load_refills_most[b];
    end
    if (load_refills_seen != LOCK_WORK_LINES)
      model.fail($sformatf("%s: %0d refills of the Load's lines, expected one for each of %0d absent lines", what,
                           load_refills_seen, LOCK_WORK_LINES));
    if (most < 2) model.fail($sformatf("%s: corner not reached, no bank had two Load refills outstanding", what));
    report("I/O read latency beside a throttled Load",
           $sformatf("mean %0.1f cycles against %0.1f without the Load (worst %0d against %0d), at most %0d Load refills outstanding per bank",
                     real'(sum_load) / (done_load > 0 ? done_load : 1), real'(sum_alone) / (done_alone > 0 ? done_alone : 1),
                     worst_load, worst_alone, most), "none stated", 1);
  endtask
