// I/O port cases

  localparam longint unsigned IO_REGION = 40'h00_0012_0000;
  localparam longint unsigned IO_DIRECTED = 40'h00_0034_0000;
  localparam longint unsigned IO_STREAM = 40'h00_0040_0000;

  int io_bursts = 300;
  int io_depth = 12;
  int io_write_pct = 50;
  bit io_feed_stop;

  function void io_preset();
    case (cfg.test)
      "io_random": begin
        cfg.ops_per_core = 300;
        cfg.store_pct = 50;
        cfg.op_pct = 40;
        cfg.snp_keep_pct = 75;
      end
      "io_directed", "io_data_error": begin
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
        cfg.log_events = 1;
        cfg.max_cycles = 600000;
      end
      "io_saturate": begin
        cfg.ops_per_core = 1 << 30;
        cfg.op_pct = 100;
        cfg.store_pct = 20;
        cfg.l1_sets = 16;
        cfg.evict_permille = 0;
        cfg.max_cycles = 800000;
      end
      "io_reset": cfg.ops_per_core = 150;
      "io_throughput": begin
        cfg.evict_permille = 0;
        cfg.log_events = 0;
        cfg.max_cycles = 800000;
      end
      default: ;
    endcase
    if ($value$plusargs("IO_BURSTS=%d", io_bursts)) ;
    if ($value$plusargs("MEM_B_DELAY=%d", cfg.mem_b_delay_max)) ;
    if ($value$plusargs("L1_WAYS=%d", cfg.l1_ways)) ;
    if ($value$plusargs("EVICT_PERMILLE=%d", cfg.evict_permille)) ;
    if ($test$plusargs("SPLIT_L1")) cfg.split_l1 = 1;
  endfunction

  task run_io(output bit known);
    known = 1;
    case (cfg.test)
      "io_random": test_io_random();
      "io_directed": test_io_directed();
      "io_data_error": test_io_data_error();
      "io_saturate": test_io_saturate();
      "io_reset": test_io_reset();
      "io_throughput": test_io_throughput();
      "io_write_budget": test_io_write_budget();
      default: known = 0;
    endcase
  endtask

  function longint unsigned pa_of(line_addr_t a);
    return {a, 6'b0};
  endfunction

  function void io_status();
    $display("tb:   io: %0d reads and %0d writes open, %0d reads and %0d writes queued, last progress at cycle %0d",
             io.rd_outstanding, io.wr_outstanding, io.ar_q.size(), io.aw_q.size(), io.last_progress);
    $display("tb:   io: ARVALID %b ARREADY %b AWVALID %b AWREADY %b WVALID %b WREADY %b RVALID %b RREADY %b BVALID %b BREADY %b",
             io_vif.arvalid, io_vif.arready, io_vif.awvalid, io_vif.awready, io_vif.wvalid, io_vif.wready,
             io_vif.rvalid, io_vif.rready, io_vif.bvalid, io_vif.bready);
    foreach (io.rd_open[id, i])
      $display("tb:   io: open %s, %0d beats seen, accepted at cycle %0d", io.rd_open[id][i].describe(),
               io.rd_open[id][i].beats_seen, io.rd_open[id][i].accept_cycle);
    foreach (io.wr_open[id, i])
      $display("tb:   io: open %s, last W beat %0s, accepted at cycle %0d", io.wr_open[id][i].describe(),
               io.wr_open[id][i].w_done ? "in" : "not in", io.wr_open[id][i].accept_cycle);
  endfunction

  function void io_summary();
    io.summary();
    $display("io: read beats checked %0d, SLVERR read beats %0d, SLVERR writes %0d, 17th read held %0d cycles, 17th write held %0d cycles",
             io_ref.beats_checked, io_ref.rd_slverr, io_ref.wr_slverr, io.ar_held_full, io.aw_held_full);
    $display("io: slowest read %0d cycles (%s), slowest write %0d cycles (%s)", io_ref.worst_read,
             io_ref.worst_read_name, io_ref.worst_write, io_ref.worst_write_name);
    foreach (io_ref.kinds[k]) $display("io: accepted, %s: %0d", k, io_ref.kinds[k]);
  endfunction

  function void io_final_check();
    if (!io.idle()) model.fail("io: bursts still open or queued at the end of the test");
    if (model.io_pending.num() > 0)
      model.fail($sformatf("io: %0d lines with write line operations never answered", model.io_pending.num()));
    if (io_vif.failures > 0) model.fail($sformatf("io: %0d assertion failures on the I/O port", io_vif.failures));
  endfunction

  function void io_timing(int valid_pct, int ready_pct);
    io.valid_pct  = valid_pct;
    io.rready_pct = ready_pct;
    io.bready_pct = ready_pct;
  endfunction

  function void io_push(gw_tb_io_burst b);
    if (!io.push(b)) model.fail($sformatf("io: %s refused by the master (testbench error)", b.describe()));
  endfunction

  // Whole-line read of one line, four 16-byte beats
  function gw_tb_io_burst io_line_read(line_addr_t a, logic [IO_ID_WIDTH-1:0] id = 8'h40);
    return io.make(0, id, pa_of(a), 3, 4, AXI_BURST_INCR);
  endfunction

  // Write of one line with strobes given per byte of the line
  function gw_tb_io_burst io_line_write(line_addr_t a, logic [GW_IO_LINE_BYTES-1:0] mask,
                                        logic [IO_ID_WIDTH-1:0] id = 8'h41);
    gw_tb_io_burst b;
    b = io.make(1, id, pa_of(a), 3, 4, AXI_BURST_INCR);
    for (int n = 0; n < 4; n++) b.strb[n] = mask[n*16+:16];
    b.build();
    return b;
  endfunction

  // Stash targets
  logic [NUM_CORES-1:0] stash_ctrl_shadow;

  task automatic stash_ctrl(logic [NUM_CORES-1:0] mask);
    bit ok;
    reg_write(R_STASH_CTRL, 32'(mask), ok);
    stash_ctrl_shadow = mask;
  endtask

  // Check an unmapped offset
  task automatic apb_unmapped(logic [APB_ADDR_WIDTH-1:0] addr, bit write);
    logic [APB_DATA_WIDTH-1:0] rdata;
    bit ready, slverr;
    apb.transfer(write, addr, 32'hFFFF_FFFF, rdata, ready, slverr);
    if (!ready) model.fail($sformatf("APB %s of 0x%03h: no PREADY", write ? "write" : "read", addr));
    else if (!slverr || (!write && rdata !== '0))
      model.fail($sformatf("APB %s of unmapped offset 0x%03h answered PSLVERR %0d with data 0x%08h, expected PSLVERR and zero",
                           write ? "write" : "read", addr, slverr, rdata));
  endtask

  // Check the stash registers after reset
  task automatic stash_regs_check(string what);
    logic [APB_DATA_WIDTH-1:0] v;
    rd(R_ID, v);
    if (v !== ID_VALUE) model.fail($sformatf("%s: ID reads 0x%08h, expected 0x%08h", what, v, ID_VALUE));
    rd(R_STASH_CTRL, v);
    if (v !== '0) model.fail($sformatf("%s: STASH_CTRL reads 0x%08h after reset", what, v));
    rd(R_STASH_SENT, v);
    if (v !== '0) model.fail($sformatf("%s: STASH_SENT reads 0x%08h after reset", what, v));
    rd(R_STASH_DROPPED, v);
    if (v !== '0) model.fail($sformatf("%s: STASH_DROPPED reads 0x%08h after reset", what, v));
    wr(R_STASH_CTRL, 32'hFFFF_FFFF);
    rd(R_STASH_CTRL, v);
    if (v !== 32'h0000_00FF) model.fail($sformatf("%s: STASH_CTRL reads 0x%08h after a write of 0xFFFFFFFF", what, v));
    wr(R_STASH_CTRL, 32'h0);
    stash_ctrl_shadow = '0;
    apb_unmapped(R_STASH_CTRL + 12'h8, 0);
    apb_unmapped(R_STASH_CTRL + 12'h8, 1);
    apb_unmapped(R_STASH_DROPPED + 12'h8, 0);
    apb_unmapped(R_STASH_DROPPED + 12'h8, 1);
    wr_refused(R_ID, 32'h0, "ID is read-only");
  endtask

  // Set up random stash traffic
  task automatic stash_random_setup(string what, int pct);
    logic [NUM_CORES-1:0] mask;
    io.stash_pct = pct;
    io.stash_target = $urandom_range(3) == 0 ? $urandom_range(NUM_CORES - 1) : -1;
    foreach (cfg.hint_read_pct[c])
      case ($urandom_range(3))
        0: cfg.hint_read_pct[c] = 0;
        1: cfg.hint_read_pct[c] = 100;
        default: cfg.hint_read_pct[c] = $urandom_range(10, 90);
      endcase
    mask = NUM_CORES'($urandom | $urandom);
    if (io.stash_target >= 0) mask[io.stash_target] = 1'b1;
    if (mask == '0) mask[$urandom_range(NUM_CORES - 1)] = 1'b1;

    // Let a fixed target, or else one enabled core, read some hints
    if (io.stash_target >= 0) cfg.hint_read_pct[io.stash_target] = $urandom_range(30, 100);
    else begin
      int first;
      first = -1;
      for (int c = 0; c < NUM_CORES; c++) if (mask[c] && first < 0) first = c;
      if (cfg.hint_read_pct[first] < 30) cfg.hint_read_pct[first] = $urandom_range(30, 100);
    end
    stash_ctrl(mask);
    $display("tb: %s: %0d%% of I/O writes stash to %s, STASH_CTRL 0x%02h, hint read chance per core %p", what, pct,
             io.stash_target >= 0 ? $sformatf("core %0d", io.stash_target) : "a random core", mask,
             cfg.hint_read_pct);
  endtask

  // Feed line writes and reads of a pool
  bit stash_feed_on;
  longint stash_fed;

  task automatic stash_feed(pool_t lines, int gap);
    while (stash_feed_on) begin
      if (io.queued() < io_depth) begin
        gw_tb_io_burst b;
        line_addr_t a;
        logic [GW_IO_LINE_BYTES-1:0] mask;
        a = lines[$urandom_range(lines.size() - 1)];
        case ($urandom_range(9))
          0, 1: b = io_line_read(a, 8'(8'h58 + $urandom_range(3)));
          2, 3, 4, 5: b = io_line_write(a, '1, 8'(8'h50 + $urandom_range(3)));
          6, 7: b = io_line_write(a, sparse_mask(), 8'(8'h50 + $urandom_range(3)));
          default: b = io_line_write(a, word_mask($urandom_range(7)), 8'(8'h50 + $urandom_range(3)));
        endcase
        io.random_user(b);
        if (io.push(b)) stash_fed++;
      end
      wait_cycles($urandom_range(1, gap));
    end
  endtask

  // Withhold the fwd credits of one enabled target now and then and send it
  // every stash write meanwhile, so that its fwd queues fill and drop hints
  bit fwd_hold_on;
  longint fwd_holds;

  task automatic fwd_credit_holder();
    while (fwd_hold_on) begin
      int c, pct, target;
      int enabled[$];
      wait_cycles($urandom_range(300, 1500));
      if (!fwd_hold_on) break;
      for (int k = 0; k < NUM_CORES; k++) if (stash_ctrl_shadow[k]) enabled.push_back(k);
      if (enabled.size() == 0) continue;
      c = enabled[$urandom_range(enabled.size() - 1)];
      pct = io.stash_pct;
      target = io.stash_target;
      io.stash_pct = 100;
      io.stash_target = c;
      l1[c].hold_fwd_credit = 1;
      fwd_holds++;
      repeat ($urandom_range(200, 600)) if (fwd_hold_on) next_cycle();
      l1[c].hold_fwd_credit = 0;
      io.stash_pct = pct;
      io.stash_target = target;
    end
  endtask

  // Wait until no hint has arrived for a while and every agent is idle,
  // because a hint can start a read after the rest of the traffic ended
  task stash_settle();
    longint seen;
    bit held;
    do begin
      seen = stash.hints_total;
      wait_idle();
      wait_cycles(200);
      held = 0;
      foreach (l1[c]) if (l1[c].hold_fwd_credit) held = 1;
    end while (stash.hints_total != seen || !all_idle() || held);
  endtask

  // Check the stash counters
  task automatic stash_end_check(string what);
    logic [APB_DATA_WIDTH-1:0] sent, dropped;
    stash_settle();
    rd(R_STASH_SENT, sent);
    rd(R_STASH_DROPPED, dropped);
    stash.check_counters(what, sent, dropped);
  endtask

  // Clear the stash counters
  task automatic stash_clear();
    stash_settle();
    wr(R_STASH_SENT, 32'h0);
    wr(R_STASH_DROPPED, 32'h0);
    stash.rebase();
  endtask

  // Event status after a step, with the timeout log when an entry timed out
  bit timeout_seen;
  task io_check_status(string what);
    logic [APB_DATA_WIDTH-1:0] status, info, lo, hi;
    reg_read(R_IRQ_STATUS, status);
    $display("tb: IRQ_STATUS 0x%08h at cycle %0d", status, model.cycle);
    if (status[7] && !timeout_seen) begin
      timeout_seen = 1;
      reg_read(R_TIMEOUT_INFO, info);
      reg_read(R_TIMEOUT_LO, lo);
      reg_read(R_TIMEOUT_LO + 12'h4, hi);
      model.fail($sformatf("%s: a tracker entry timed out, bank %0d entry %0d, line 0x%0h", what, info[9:8],
                           info[4:0], {hi[7:0], lo[31:6]}));
    end
    if (status[6]) model.fail($sformatf("%s: a protocol error was logged", what));
  endtask

  task io_case_end(string what);
    drain();
    io_check_status(what);
  endtask

  // Keep the master busy with random bursts until enough were queued
  task io_feed(int bursts);
    int sent;
    sent = 0;
    while (sent < bursts && !io_feed_stop) begin
      if (io.queued() < io_depth && io.push_random($urandom_range(99) < io_write_pct)) sent++;
      else next_cycle();
    end
  endtask

  // Read every line of a region back through the port
  task io_read_back(longint unsigned base, int lines);
    for (int i = 0; i < lines; i += 4) begin
      io_push(io.make(0, 8'(8'h60 + (i / 4) % 5), base + longint'(i) * 64, 15, 4, AXI_BURST_INCR));
      while (io.queued() >= 16) next_cycle();
    end
    wait_idle();
  endtask

  function longint mem_lines();
    longint n;
    n = 0;
    foreach (mem[p]) n += mem[p].reads_done + mem[p].writes_done;
    return n;
  endfunction

  // Bytes per cycle of the port beside the memory lines moved in a window
  function void io_rate(string what, longint mem_before, longint cycle_before);
    longint cycles;
    real rd, wr, mb;
    cycles = io.last_cycle - io.first_cycle + 1;
    if (io.first_cycle < 0 || cycles <= 0) begin
      model.fail($sformatf("io throughput %s: nothing moved", what));
      return;
    end
    rd = real'(io.rd_bytes) / real'(cycles);
    wr = real'(io.wr_bytes) / real'(cycles);
    mb = real'(mem_lines() - mem_before) * 64.0 / real'(model.cycle - cycle_before);
    $display("io throughput: %s: read %0.2f bytes/cycle (%0.2f GB/s at 480 MHz), write %0.2f bytes/cycle (%0.2f GB/s), over %0d cycles, %0d bytes read and %0d written; memory %0.2f bytes/cycle (%0.2f GB/s) over both ports",
             what, rd, rd * 0.48, wr, wr * 0.48, cycles, io.rd_bytes, io.wr_bytes, mb, mb * 0.48);
  endfunction

  // Random mix of the eight cores and the I/O master on shared lines
  task test_io_random();
    pool_t pool;
    longint mem0, cycle0;
    string corners[$] = '{"read INCR", "read WRAP", "read FIXED", "read narrow", "read unaligned", "read exclusive",
                          "read ending on 4 KiB", "write INCR", "write WRAP", "write FIXED", "write narrow",
                          "write unaligned", "write exclusive", "write ending on 4 KiB", "write line full",
                          "write line partial", "write line touched twice",
                          "read line held in E or M", "write line held in E or M"};
    wait_idle();
    check_first_access();
    io.region_base = IO_REGION;
    io.region_pages = 1;
    io_timing($urandom_range(100, 40), $urandom_range(100, 30));
    stash_regs_check("io_random");
    stash_random_setup("io_random", 30);
    io.long_pct = 8;
    io.wrap_pct = 20;
    io.wrap_inside_pct = 60;
    io.stray_pct = 25;
    for (int i = 0; i < 64; i++) pool.push_back(gw_io_line_of(IO_REGION) + line_addr_t'(i));

    // Add lines of a set that region lines map to, so region lines get evicted
    foreach (pool[i]) if (i < 64 && line_bank(pool[i]) == 1 && line_set(pool[i]) % cfg.sets == 3) begin
      for (int k = 0; k < 20; k++) pool.push_back(fresh_line(3, 1));
      break;
    end
    $display("tb: cores on %0d lines, the I/O master on the 64 lines of 0x%0h, valid %0d%%, ready %0d%%",
             pool.size(), IO_REGION, io.valid_pct, io.rready_pct);
    io.clear_counts();
    mem0 = mem_lines();
    cycle0 = model.cycle;
    io_feed_stop = 0;
    fwd_hold_on = 1;
    fork
      fwd_credit_holder();
    join_none
    fork
      run_random(pool);
      io_feed(io_bursts);
    join
    fwd_hold_on = 0;
    $display("tb: fwd credits of one core withheld %0d times", fwd_holds);
    wait_idle();
    io_rate("random mix with the cores", mem0, cycle0);

    // Share four hot lines between every core and the port
    pool.delete();
    for (int i = 0; i < 4; i++) pool.push_back(gw_io_line_of(IO_REGION + 'h800) + line_addr_t'(i));
    io.region_base = IO_REGION + 'h800;
    io.region_bytes = 256;
    io.long_pct = 0;
    stash_random_setup("io_random, four lines", 50);
    $display("tb: cores and the I/O master on four lines");
    fork
      run_random(pool);
      io_feed(io_bursts / 2);
    join
    wait_idle();

    // Stop taking R and B and check that the cores carry on
    begin
      longint ops;
      int rready_pct;
      rready_pct = io.rready_pct;
      io.rready_pct = 0;
      io.bready_pct = 0;
      foreach (l1[c]) begin
        l1[c].pool = pool;
        l1[c].ops_done = 0;
        l1[c].random_on = 1;
      end
      io_feed_stop = 0;
      fork
        io_feed(48);
      join_none
      wait_cycles(3000);
      io_feed_stop = 1;
      ops = 0;
      foreach (l1[c]) ops += l1[c].ops_done;
      $display("tb: cores did %0d operations on the four lines while the master held RREADY and BREADY low for 3000 cycles with %0d reads and %0d writes open",
               ops, io.rd_outstanding, io.wr_outstanding);
      if (ops < 200)
        model.fail($sformatf("cores did only %0d operations while the I/O master held RREADY and BREADY low", ops));
      io_timing(io.valid_pct, rready_pct);
      drain();
    end
    io.region_base = IO_REGION;
    io.region_bytes = 0;

    // End bursts on the 4 KiB boundary
    io_push(io.make(1, 8'h21, IO_REGION + 'hF00, 15, 4, AXI_BURST_INCR, 1));
    io_push(io.make(0, 8'h22, IO_REGION + 'hFC3, 59, 0, AXI_BURST_INCR));
    io_push(io.make(1, 8'h21, IO_REGION + 'hFE5, 26, 0, AXI_BURST_INCR, 2));
    wait_idle();
    $display("tb: reading the region back through the port");
    io_read_back(IO_REGION, 64);
    $display("tb: %0d I/O bursts answered (%0d reads, %0d writes)", io.reads_done + io.writes_done,
             io.reads_done, io.writes_done);
    if (model.io_commits == 0) model.fail("corner not reached: no I/O write line operation was taken");
    foreach (corners[i])
      if (!io_ref.kinds.exists(corners[i])) model.fail($sformatf("corner not reached: no %s", corners[i]));
    drain();
  endtask

  // Throughput of the port alone over all four banks
  task test_io_throughput();
    longint mem0, cycle0;
    int lines;
    lines = 256;
    wait_idle();
    check_first_access();
    io_timing(100, 100);
    $display("tb: the I/O master alone, 256-byte INCR bursts over %0d lines of all four banks, four ids", lines);

    // Full-line writes that miss go to memory without allocating
    io.clear_counts();
    mem0 = mem_lines();
    cycle0 = model.cycle;
    for (int i = 0; i < lines; i += 4) begin
      io_push(io.make(1, 8'(i / 4 % 4), IO_STREAM + longint'(i) * 64, 15, 4, AXI_BURST_INCR));
      while (io.queued() >= 16) next_cycle();
    end
    wait_idle();
    io_rate("full-line write misses", mem0, cycle0);

    // Reads of lines not in the L2 are served from memory
    io.clear_counts();
    mem0 = mem_lines();
    cycle0 = model.cycle;
    io_read_back(IO_STREAM, lines);
    io_rate("read misses", mem0, cycle0);

    // Bring the lines into the L2 through core 0, then read and write them
    for (int i = 0; i < lines; i++) op(0, OP_LOAD, gw_io_line_of(IO_STREAM) + line_addr_t'(i));
    wait_idle();
    io.clear_counts();
    mem0 = mem_lines();
    cycle0 = model.cycle;
    io_read_back(IO_STREAM, lines);
    io_rate("read hits", mem0, cycle0);
    io.clear_counts();
    mem0 = mem_lines();
    cycle0 = model.cycle;
    for (int i = 0; i < lines; i += 4) begin
      io_push(io.make(1, 8'(i / 4 % 4), IO_STREAM + longint'(i) * 64, 15, 4, AXI_BURST_INCR));
      while (io.queued() >= 16) next_cycle();
    end
    wait_idle();
    io_rate("full-line write hits", mem0, cycle0);

    // Reads and writes together
    io.clear_counts();
    mem0 = mem_lines();
    cycle0 = model.cycle;
    for (int i = 0; i < lines; i += 4) begin
      io_push(io.make(0, 8'(8'h10 + i / 4 % 4), IO_STREAM + longint'(i) * 64, 15, 4, AXI_BURST_INCR));
      io_push(io.make(1, 8'(8'h20 + i / 4 % 4), IO_STREAM + longint'((i + 128) % lines) * 64, 15, 4,
                      AXI_BURST_INCR));
      while (io.queued() >= 16) next_cycle();
    end
    wait_idle();
    io_rate("reads and writes of hits together", mem0, cycle0);
    drain();
  endtask

  // Allow line operations to queue behind a chain of refills of one line,
  // because read misses do not allocate and each goes to memory in turn
  task io_case_start();
    case_start();
    wr(R_TRK_TIMEOUT, 32'd4000);
  endtask

  // Wait for a write's response, then read the line back through the port
  task io_write_and_read(gw_tb_io_burst w, line_addr_t a);
    io_push(w);
    wait_idle();
    if (!w.answered) model.fail($sformatf("io: %s not answered", w.describe()));
    io_push(io_line_read(a));
    wait_idle();
  endtask

  // Flush one line and expect its dirty data in memory
  task io_flush_dirty(string what, line_addr_t a);
    bit completed;
    longint t, first;
    t = model.cycle;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(mnt_addr_cmd(MNT_FLUSH, a, a), completed);
    set_irq_enable(32'h0);
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    expect_count($sformatf("%s: memory writes of line 0x%0h for a Flush after the I/O access left it dirty", what, a),
                 mem_count(1, a, t, first), 1);
  endtask

  function void expect_count(string what, int seen, int expected);
    if (seen != expected) model.fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  // Mask of the eight bytes of one word of a line, leaving out one byte when asked
  function logic [GW_IO_LINE_BYTES-1:0] word_mask(int word, int skip = -1);
    logic [GW_IO_LINE_BYTES-1:0] m;
    m = '0;
    for (int i = 0; i < 8; i++) if (i != skip) m[word*8+i] = 1'b1;
    return m;
  endfunction

  function logic [GW_IO_LINE_BYTES-1:0] sparse_mask();
    logic [GW_IO_LINE_BYTES-1:0] m;
    do m = {$urandom, $urandom} & {$urandom, $urandom}; while (m == '0 || m == '1);
    return m;
  endfunction

  task test_io_directed();
    string what;
    line_addr_t x, y, z, v, u, s;
    longint t0, first;
    gw_tb_io_burst b;
    bit held[NUM_CORES];
    what = "io_directed";
    io_case_start();
    io_timing(80, 70);

    // Partial write to a line modified in an L1
    x = fresh_line(4, 2);
    op(2, OP_STORE, x);
    op(2, OP_STORE, x);
    wait_idle();
    t0 = model.cycle;
    io_write_and_read(io_line_write(x, sparse_mask()), x);
    expect_count($sformatf("%s: SnpInv to core 2 for the partial write to line 0x%0h in M", what, x),
                 snoop_count(2, x, t0, FWD_SNP_INV), 1);
    if (model.state_of(2, x) != L1_I) model.fail($sformatf("%s: core 2 keeps line 0x%0h after the I/O write", what, x));
    op(5, OP_LOAD, x);
    wait_idle();
    $display("tb: partial write over a line in M, merged bytes read back by the port and by core 5");
    io_check_status({what, ", partial write over a line in M"});

    // Partial write to a hit with no L1 copy
    v = fresh_line(5, 3);
    op(1, OP_LOAD, v);
    wait_idle();
    op(1, OP_EVICT, v);
    wait_idle();
    t0 = model.cycle;
    io_write_and_read(io_line_write(v, sparse_mask()), v);
    expect_count($sformatf("%s: memory reads of line 0x%0h after a partial write hit", what, v),
                 mem_count(0, v, t0, first), 0);
    op(6, OP_LOAD, v);
    wait_idle();
    op(6, OP_EVICT, v);
    wait_idle();
    io_flush_dirty(what, v);

    // Partial write to a miss allocates the line
    u = fresh_line(6, 0);
    t0 = model.cycle;
    io_write_and_read(io_line_write(u, sparse_mask()), u);
    op(3, OP_LOAD, u);
    wait_idle();
    expect_count($sformatf("%s: memory reads of line 0x%0h for a partial write miss, a read and a load after it", what, u),
                 mem_count(0, u, t0, first), 1);
    $display("tb: partial write hit and miss done");
    io_check_status({what, ", partial write hit and miss"});

    // Full-line write to a line shared by several cores
    s = fresh_line(7, 1);
    for (int c = 0; c < 3; c++) begin
      op(c, OP_LOAD, s);
      wait_idle();
    end
    for (int c = 0; c < NUM_CORES; c++) held[c] = model.state_of(c, s) != L1_I;
    t0 = model.cycle;
    io_write_and_read(io_line_write(s, '1), s);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (model.state_of(c, s) != L1_I)
        model.fail($sformatf("%s: core %0d holds line 0x%0h after the full-line write", what, c, s));
      if (snoop_count(c, s, t0, FWD_SNP_INV) != int'(held[c]))
        model.fail($sformatf("%s: core %0d %s line 0x%0h and got %0d SnpInv for the full-line write",
                             what, c, held[c] ? "shared" : "did not hold", s, snoop_count(c, s, t0, FWD_SNP_INV)));
    end
    $display("tb: full-line write to line 0x%0h shared by %0d cores", s, held.sum() with (int'(item)));
    expect_count($sformatf("%s: memory reads of line 0x%0h for a full-line write hit", what, s),
                 mem_count(0, s, t0, first), 0);
    op(4, OP_LOAD, s);
    wait_idle();
    op(4, OP_EVICT, s);
    wait_idle();
    io_flush_dirty(what, s);

    // Full-line write miss goes to memory and allocates nothing
    z = fresh_line(8, 2);
    t0 = model.cycle;
    io_push(io.make(1, 8'h42, pa_of(z) + 'h20, 3, 4, AXI_BURST_WRAP));
    io_push(io.make(1, 8'h42, pa_of(z), 63, 0, AXI_BURST_INCR));
    wait_idle();
    wait_cycles(300);
    expect_count($sformatf("%s: memory writes of line 0x%0h after two full-line write misses", what, z),
                 mem_count(1, z, t0, first), 2);
    expect_count($sformatf("%s: memory reads of line 0x%0h for full-line write misses", what, z),
                 mem_count(0, z, t0, first), 0);
    op(5, OP_LOAD, z);
    wait_idle();
    expect_count($sformatf("%s: memory reads of line 0x%0h for a load after full-line write misses", what, z),
                 mem_count(0, z, t0, first), 1);
    $display("tb: full-line writes to a shared line and to a miss done");
    io_check_status({what, ", full-line writes to a shared line and to a miss"});

    // Read of a line in M in an L1
    y = fresh_line(9, 3);
    op(3, OP_STORE, y);
    wait_idle();
    t0 = model.cycle;
    io_push(io_line_read(y));
    wait_idle();
    expect_count($sformatf("%s: SnpShared to core 3 for the read of line 0x%0h in M", what, y),
                 snoop_count(3, y, t0, FWD_SNP_SHARED), 1);
    expect_count($sformatf("%s: memory reads of line 0x%0h for a read of a line in M", what, y),
                 mem_count(0, y, t0, first), 0);
    op(6, OP_LOAD, y);
    wait_idle();
    op(3, OP_EVICT, y);
    op(6, OP_EVICT, y);
    wait_idle();
    io_flush_dirty(what, y);
    $display("tb: read of a line in M done");
    io_check_status({what, ", read of a line in M"});

    // Read miss that does not allocate
    z = fresh_line(10, 0);
    t0 = model.cycle;
    io_push(io_line_read(z));
    wait_idle();
    expect_count($sformatf("%s: memory reads of line 0x%0h for a read miss", what, z), mem_count(0, z, t0, first), 1);
    io_push(io.make(0, 8'h43, pa_of(z) + 8, 1, 3, AXI_BURST_INCR));
    wait_idle();
    expect_count($sformatf("%s: memory reads of line 0x%0h after a second read miss", what, z),
                 mem_count(0, z, t0, first), 2);
    op(1, OP_LOAD, z);
    wait_idle();
    expect_count($sformatf("%s: memory reads of line 0x%0h after a core load behind two read misses", what, z),
                 mem_count(0, z, t0, first), 3);
    $display("tb: read misses allocate nothing");
    io_check_status({what, ", read misses allocate nothing"});

    // Fail refills: the read gets SLVERR, and the partial write leaves its
    // line unchanged while the other line of its burst is written
    z = fresh_line(13, 2);
    gw_tb_mem::fail_next_read[z] = 1;
    io_ref.bad_read[z] = 1;
    io_push(io_line_read(z));
    wait_idle();
    begin
      logic [APB_DATA_WIDTH-1:0] lo;
      reg_read(R_MEM_READ_LO, lo);
      if (lo !== 32'(pa_of(z)))
        model.fail($sformatf("%s: ERR_MEM_READ_LO 0x%08h after a refill error of an I/O read of line 0x%0h", what, lo, z));
    end
    io_ref.bad_read.delete(z);
    io_push(io_line_read(z));
    z = fresh_line(14, 3);
    gw_tb_mem::fail_next_read[z] = 1;
    io_ref.bad_write[z] = 1;
    t0 = model.cycle;
    b = io.make(1, 8'h44, pa_of(z) + 'h30, 3, 4, AXI_BURST_INCR, 1);
    io_push(b);
    wait_idle();
    io_ref.bad_write.delete(z);
    io_push(io_line_read(z));
    io_push(io_line_read(gw_io_line_of(pa_of(z) + 'h40)));
    wait_idle();
    op(2, OP_LOAD, z);
    wait_idle();
    expect_count($sformatf("%s: memory reads of line 0x%0h after a failed partial write miss, a read and a load", what, z),
                 mem_count(0, z, t0, first), 3);
    io_check_status({what, ", refill errors"});

    // Same-id writes to one line with reads behind them, and a line held in M
    x = fresh_line(11, 1);
    y = fresh_line(11, 2);
    op(4, OP_STORE, y);
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      io_push(io.make(1, 8'h51, pa_of(x), 3, 4, AXI_BURST_INCR));
      io_push(io.make(1, 8'h51, pa_of(x) + 8, 1, 3, AXI_BURST_INCR, 1));
      io_push(io.make(0, 8'h52, pa_of(x), 3, 4, AXI_BURST_INCR));
      io_push(io.make(1, 8'h51, pa_of(x) + 'h13, 5, 2, AXI_BURST_INCR, 1));
      io_push(io.make(1, 8'h51, pa_of(y) + 'h20, 1, 4, AXI_BURST_INCR, 2));
      io_push(io.make(0, 8'h51, pa_of(x), 3, 4, AXI_BURST_INCR));
      io_push(io.make(1, 8'h51, pa_of(x) + 'h30, 15, 0, AXI_BURST_INCR, 2));
      io_push(io.make(0, 8'h51, pa_of(y), 3, 4, AXI_BURST_INCR));
      op(round % 2 == 0 ? 4 : 6, round % 2 == 0 ? OP_STORE : OP_LOAD, y);
    end
    wait_idle();
    for (int id = 0; id < 4; id++) io_push(io.make(0, 8'(id * 64 + 1), pa_of(x), 3, 4, AXI_BURST_INCR));
    io_push(io_line_read(y, 8'h53));
    wait_idle();
    $display("tb: same-id writes with reads behind them done");
    io_check_status({what, ", same-id writes with reads behind them"});

    // Bursts of the remaining kinds
    b = io.make(1, 8'h61, pa_of(fresh_line(12, 0)) + 'h20, 7, 4, AXI_BURST_WRAP, 1);
    io_push(b);
    wait_idle();
    io_push(io.make(0, 8'h62, b.addr & ~longint'('h7F), 7, 4, AXI_BURST_INCR));
    io_push(io.make(0, 8'h63, b.addr + 'h10, 7, 4, AXI_BURST_WRAP));
    io_push(io.make(1, 8'h64, pa_of(x), 3, 4, AXI_BURST_FIXED));
    io_push(io.make(0, 8'h65, pa_of(x), 5, 3, AXI_BURST_FIXED));
    io_push(io.make(1, 8'h66, pa_of(x) + 3, 6, 1, AXI_BURST_INCR, 1, 1));
    io_push(io.make(0, 8'h67, pa_of(x) + 5, 9, 0, AXI_BURST_INCR, 0, 1));
    io_push(io.make(1, 8'h68, IO_DIRECTED + 'hFD0, 2, 4, AXI_BURST_INCR, 3));
    io_push(io.make(0, 8'h69, IO_DIRECTED + 'hFC7, 56, 0, AXI_BURST_INCR));
    wait_idle();
    io_push(io.make(0, 8'h6A, IO_DIRECTED + 'hF80, 7, 4, AXI_BURST_INCR));
    io_push(io_line_read(x));
    wait_idle();
    $display("tb: WRAP over two lines, FIXED, exclusive and 4 KiB boundary bursts done");
    io_check_status({what, ", WRAP over two lines"});

    // Full-line write misses on a line whose dirty eviction is still on its
    // way to memory, which must reach memory after it
    begin
      int behind;
      gw_tb_mem::b_delay_max = 200;
      set_partition(6, 4);
      set_way_mask(4, WAYS'(1) << 9);
      behind = mem[0].hazard_writes + mem[1].hazard_writes;
      for (int round = 0; round < 8; round++) begin
        line_addr_t d, e;
        d = fresh_line(22, 1);
        e = fresh_line(22, 1);
        op(6, OP_STORE, d);
        wait_idle();
        op(6, OP_EVICT, d);
        wait_idle();
        t0 = model.cycle;
        op(6, OP_LOAD, e);
        wait_cycles(4 + round * 6);
        io_push(io_line_write(d, '1, 8'h4E));
        wait_idle();
        wait_cycles(450);
        if (mem_count(1, d, t0, first) != 2)
          model.fail($sformatf("%s: round %0d, line 0x%0h written %0d times to memory after its eviction and a full-line I/O write, expected 2",
                               what, round, d, mem_count(1, d, t0, first)));
        op(7, OP_LOAD, d);
        op(6, OP_EVICT, e);
        wait_idle();
      end
      set_way_mask(4, '1);
      set_partition(6, 0);
      gw_tb_mem::b_delay_max = 8;
      $display("tb: full-line write misses behind the dirty eviction of their line done, %0d memory writes behind a write of their line",
               mem[0].hazard_writes + mem[1].hazard_writes - behind);
    end
    io_check_status({what, ", full-line write misses behind an eviction"});

    // Partition counters and memory tokens of the I/O partition
    begin
      logic [APB_DATA_WIDTH-1:0] occ0, occ1, misses;
      longint t1;
      wr(R_IO_PART, 32'd2);
      rd(R_OCCUPANCY + 12'h8, occ0);
      wr(R_MISS_COUNT + 12'h8, 32'd0);
      for (int i = 0; i < 3; i++) io_push(io_line_read(fresh_line(15, i)));
      io_push(io_line_write(fresh_line(15, 3), sparse_mask(), 8'h48));
      io_push(io_line_write(fresh_line(16, 0), '1, 8'h49));
      wait_idle();
      rd(R_OCCUPANCY + 12'h8, occ1);
      rd(R_MISS_COUNT + 12'h8, misses);
      $display("tb: I/O port in partition 2, OCCUPANCY2 %0d then %0d, MISS_COUNT2 %0d", occ0, occ1, misses);
      expect_count($sformatf("%s: MISS_COUNT2 after three read misses, a partial and a full-line write miss of the I/O port", what),
                   int'(misses), 4);
      expect_count($sformatf("%s: lines added to OCCUPANCY2 by the same accesses", what), int'(occ1 - occ0), 1);

      // Eight read misses at one line per 128 cycles with a bucket of one
      wr(R_BW_BURST + 12'h8, 32'd1);
      wr(R_BW_RATE + 12'h8, 32'd8);
      t1 = model.cycle;
      for (int i = 0; i < 8; i++) io_push(io_line_read(fresh_line(17 + i, i % NUM_BANKS), 8'(8'h4A + i % 2)));
      wait_idle();
      $display("tb: eight I/O read misses at 8 lines per 1024 cycles took %0d cycles", model.cycle - t1);
      if (model.cycle - t1 < 7 * 128 - 20)
        model.fail($sformatf("%s: eight I/O read misses at 8 lines per 1024 cycles with a bucket of one took %0d cycles, at least %0d expected",
                             what, model.cycle - t1, 7 * 128 - 20));
      wr(R_BW_RATE + 12'h8, 32'h8000_0000);
      wr(R_BW_BURST + 12'h8, 32'h40);
      wr(R_IO_PART, 32'd0);
    end
    io_check_status({what, ", partition counters and tokens"});

    // Partial write misses into the single way of the I/O partition, each
    // evicting the last one while a core holds it
    begin
      pool_t lines;
      wr(R_IO_PART, 32'd3);
      wr(R_WAY_MASK + 12'hC, 32'h0000_0020);
      t0 = model.cycle;
      for (int i = 0; i < 6; i++) begin
        lines.push_back(fresh_line(20, 2));
        io_push(io_line_write(lines[i], sparse_mask(), 8'h4C));
        wait_idle();
        op(i % NUM_CORES, i % 2 == 1 ? OP_STORE : OP_LOAD, lines[i]);
        wait_idle();
      end
      foreach (lines[i]) io_push(io_line_read(lines[i], 8'h4D));
      wait_idle();
      for (int i = 0; i < 5; i++)
        if (mem_count(1, lines[i], t0, first) < 1)
          model.fail($sformatf("%s: line 0x%0h, written by the port and evicted from the one way of its partition, never reached memory",
                               what, lines[i]));
      foreach (lines[i]) op(7, OP_LOAD, lines[i]);
      wait_idle();
      wr(R_WAY_MASK + 12'hC, 32'h0000_FFFF);
      wr(R_IO_PART, 32'd0);
      $display("tb: six partial write misses through one way of the I/O partition done");
    end
    io_check_status({what, ", partial write misses through one way"});

    // 16 reads and 16 writes open, the 17th held
    io.rready_pct = 0;
    io.bready_pct = 0;
    for (int i = 0; i <= IO_MAX_READS; i++)
      io_push(io.make(0, 8'(i % 5), IO_DIRECTED + 'h1000 + longint'(i) * 'h40, 0, 4, AXI_BURST_INCR));
    for (int i = 0; i <= IO_MAX_WRITES; i++)
      io_push(io.make(1, 8'(i % 5), IO_DIRECTED + 'h2000 + longint'(i) * 'h40, 0, 4, AXI_BURST_INCR));
    wait_cycles(600);
    $display("tb: %0d reads and %0d writes open with RREADY and BREADY low, %0d and %0d queued",
             io.rd_outstanding, io.wr_outstanding, io.ar_q.size(), io.aw_q.size());
    if (io.rd_outstanding != IO_MAX_READS || io.ar_q.size() != 1)
      model.fail($sformatf("%s: %0d reads accepted while none was answered, expected %0d", what,
                           io.rd_outstanding, IO_MAX_READS));
    if (io.wr_outstanding != IO_MAX_WRITES || io.aw_q.size() != 1)
      model.fail($sformatf("%s: %0d writes accepted while none was answered, expected %0d", what,
                           io.wr_outstanding, IO_MAX_WRITES));
    if (io.ar_held_full == 0 || io.aw_held_full == 0)
      model.fail($sformatf("%s: the 17th read or write was never offered while 16 were open", what));
    io_timing(80, 70);
    wait_idle();
    io_case_end(what);
  endtask

  // A line in the L2 with no L1 copy and a double-bit error in one word
  task io_poisoned_line(line_addr_t a, int beat, int word);
    op(0, OP_LOAD, a);
    wait_idle();
    op(0, OP_EVICT, a);
    wait_idle();
    wait_cycles(20);
    inject_double(a, beat, word);
    io_ref.bad_read[a] = 1;
    $display("tb: line 0x%0h in the L2 with a double-bit error in word %0d of beat %0d", a, word, beat);
  endtask

  // Partial writes into a line with a double-bit error in another word
  task test_io_data_error();
    string what;
    logic [APB_DATA_WIDTH-1:0] status, lo;
    bit ok;
    what = "io_data_error";
    io_case_start();
    io_timing(80, 70);
    for (int n = 0; n < 2; n++) begin
      line_addr_t a;
      int bad_word, other_word;
      longint t0, first;
      a = fresh_line($urandom_range(cfg.sets - 1), n + 1);
      bad_word = n * WORDS_PER_BEAT + $urandom_range(WORDS_PER_BEAT - 1);
      other_word = n == 0 ? (bad_word + 1) % WORDS_PER_BEAT : $urandom_range(WORDS_PER_BEAT - 1);
      io_poisoned_line(a, bad_word / WORDS_PER_BEAT, bad_word % WORDS_PER_BEAT);

      // Write into another word of the clean line: SLVERR, nothing written,
      // and the line is dropped, so reads take memory's copy
      t0 = model.cycle;
      io_ref.bad_write[a] = 1;
      io_push(io_line_write(a, word_mask(other_word)));
      wait_idle();
      io_ref.bad_write.delete(a);
      io_ref.bad_read.delete(a);
      reg_read(R_IRQ_STATUS, status);
      reg_read(R_DATA_UNCORR_LO, lo);
      if (!status[3] || lo !== 32'(pa_of(a)))
        model.fail($sformatf("%s: after the partial write into clean line 0x%0h, IRQ_STATUS 0x%08h and ERR_DATA_UNCORR_LO 0x%08h, expected DATA_UNCORR logged for the line",
                             what, a, status, lo));
      io_push(io_line_read(a));
      wait_idle();
      op(1, OP_LOAD, a);
      wait_idle();
      expect_count($sformatf("%s: memory writes of line 0x%0h after the failed partial write", what, a),
                   mem_count(1, a, t0, first), 0);
      expect_count($sformatf("%s: memory reads of line 0x%0h for a read and a load after it was dropped", what, a),
                   mem_count(0, a, t0, first), 2);
      $display("tb: partial write into word %0d of clean line 0x%0h answered SLVERR, the line dropped and read again from memory",
               other_word, a);

      // Make the line dirty, then write around a new error: performed and
      // answered OKAY, and the error stays
      io_push(io_line_write(a, '1));
      wait_idle();
      wait_cycles(20);
      inject_double(a, bad_word / WORDS_PER_BEAT, bad_word % WORDS_PER_BEAT);
      io_ref.bad_read[a] = 1;
      t0 = model.cycle;
      io_write_and_read(io_line_write(a, word_mask(other_word)), a);
      expect_count($sformatf("%s: memory reads of line 0x%0h for the partial write into the dirty line", what, a),
                   mem_count(0, a, t0, first), 0);
      read_poisoned(what, 1, OP_LOAD, a);
      read_poisoned(what, 2, OP_LOAD, a);
      $display("tb: word %0d of dirty line 0x%0h written around the error in word %0d, which still reads as uncorrectable",
               other_word, a, bad_word);

      // Seven of the eight bytes leave the error in place
      io_write_and_read(io_line_write(a, word_mask(bad_word, $urandom_range(7))), a);
      read_poisoned(what, 3, OP_LOAD, a);

      // All eight bytes replace the word, and the line reads clean again
      io_ref.bad_read.delete(a);
      io_push(io_line_write(a, word_mask(bad_word) | word_mask(other_word)));
      wait_idle();
      op(4, OP_LOAD, a);
      wait_idle();
      io_push(io_line_read(a));
      wait_idle();
      $display("tb: word %0d replaced by a write of all its bytes, line 0x%0h reads clean", bad_word, a);
      reg_write_w1c(R_IRQ_STATUS, 32'h8, ok);
    end
    io_single_bit(what);
    io_retired_way(what);
    io_case_end(what);
  endtask

  // Single-bit errors: an I/O read gets corrected data and the row is
  // rewritten, and a merge corrects its base before writing it back
  task io_single_bit(string what);
    line_addr_t a;
    int row;
    logic [APB_DATA_WIDTH-1:0] count, lo;
    logic [639:0] before_row;
    for (int n = 0; n < 2; n++) begin
      a = fresh_line(9 + n, n);
      load_line(0, a);
      find_data_row(a, row);
      if (row < 0) return;
      before_row = ram_dump[row];
      wr(R_DATA_CORR_COUNT, 32'h0);
      ram_flip(RAM_DATA, line_bank(a), row, 3 * 64 + 17);
      if (n == 0) begin
        io_push(io_line_read(a));
        wait_idle();
        io_push(io_line_read(a));
        wait_idle();
      end else begin
        io_write_and_read(io_line_write(a, word_mask(5) | word_mask(0, 2)), a);
        io_push(io_line_read(a));
        wait_idle();
      end
      rd(R_DATA_CORR_COUNT, count);
      rd(R_DATA_CORR_LO, lo);
      $display("tb: single-bit error in line 0x%0h under an I/O %s, ERR_DATA_CORR_COUNT %0d", a,
               n == 0 ? "read" : "partial write", count);
      if (count != 1 || lo !== 32'(pa_of(a)))
        model.fail($sformatf("%s: single-bit error in line 0x%0h under an I/O %s, ERR_DATA_CORR_COUNT %0d and ERR_DATA_CORR_LO 0x%08h, expected 1 and the line",
                             what, a, n == 0 ? "read" : "partial write", count, lo));
      if (n == 0) begin
        ram_read(RAM_DATA, line_bank(a));
        if (ram_dump[row] !== before_row)
          model.fail($sformatf("%s: the row of line 0x%0h was not rewritten corrected after an I/O read", what, a));
      end
      op(1, OP_LOAD, a);
      wait_idle();
      wr(R_IRQ_STATUS, 32'h4);
    end
  endtask

  // Misses in a set with a retired way: SLVERR and nothing performed, while
  // a hit in that set is served
  task io_retired_way(string what);
    logic [639:0] before_row;
    int changed[$];
    int bank, set;
    line_addr_t x, h, y, z, u;
    logic [APB_DATA_WIDTH-1:0] v;
    bit completed;
    longint t0, first;
    bank = 3;
    set = 12;
    h = fresh_line(set, bank);
    load_line(5, h);
    x = fresh_line(set, bank);
    ram_read(RAM_TAG, bank);
    before_row = ram_dump[set];
    op(0, OP_STORE, x);
    wait_idle();
    op(0, OP_EVICT, x);
    wait_idle();
    ram_read(RAM_TAG, bank);
    for (int i = 0; i < 640; i++) if (ram_dump[set][i] !== before_row[i]) changed.push_back(i);
    if (changed.size() < 2) begin
      model.fail($sformatf("%s: installing a dirty line changed fewer than two bits of its tag row", what));
      return;
    end
    ram_flip(RAM_TAG, bank, set, changed[0], changed[1]);
    $display("tb: way %0d of set %0d in bank %0d retired by a double-bit tag error on dirty line 0x%0h", changed[0] / 32,
             set, bank, x);

    // Read, partial and full-line write misses in the set
    y = fresh_line(set, bank);
    z = fresh_line(set, bank);
    u = fresh_line(set, bank);
    io_ref.bad_read[y] = 1;
    io_ref.bad_write[z] = 1;
    io_ref.bad_write[u] = 1;
    t0 = model.cycle;
    io_push(io_line_read(y));
    io_push(io_line_write(z, sparse_mask(), 8'h45));
    io_push(io_line_write(u, '1, 8'h46));
    wait_idle();
    expect_count($sformatf("%s: memory writes of line 0x%0h after a full-line write miss in a set with a retired way", what, u),
                 mem_count(1, u, t0, first), 0);

    // A hit in the set is served
    io_push(io_line_read(h));
    io_push(io.make(1, 8'h47, pa_of(h) + 4, 2, 2, AXI_BURST_INCR, 1));
    wait_idle();
    io_push(io_line_read(h));
    wait_idle();
    io_check_status({what, ", retired way"});

    // Clear the way, taking the memory copy of the lost line
    model.golden[x] = gw_tb_mem::read_line(x);
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(mnt_sw_cmd(MNT_INVAL, set, set, 0, WAYS - 1, 4'(1) << bank), completed);
    set_irq_enable(32'h0);
    model.discard_open.delete();
    model.golden[h] = gw_tb_mem::read_line(h);
    io_ref.bad_read.delete(y);
    io_ref.bad_write.delete(z);
    io_ref.bad_write.delete(u);
    io_push(io_line_read(y));
    io_push(io_line_write(z, sparse_mask(), 8'h45));
    io_push(io_line_write(u, '1, 8'h46));
    wait_idle();
    io_push(io_line_read(z));
    io_push(io_line_read(u));
    io_push(io_line_read(x));
    wait_idle();
    rd(R_IRQ_STATUS, v);
    wr(R_IRQ_STATUS, v);
    $display("tb: misses in a set with a retired way answered SLVERR, served again after a set and way Invalidate");
  endtask

  // Finding 3 of the design review, I/O part: I/O reads and writes complete
  // while every core saturates one bank, with the I/O partition's quota at its
  // reset value and then at zero
  task test_io_saturate();
    pool_t pool;
    longint start;
    wait_idle();
    check_first_access();
    for (int i = 0; i < 256; i++) pool.push_back(fresh_line($urandom_range(511), 0));
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
      l1[c].random_on = 1;
    end
    $display("tb: all cores on bank 0, 256 lines");
    wait_cycles(2000);
    for (int phase = 0; phase < 2; phase++) begin
      longint reads0, writes0;
      if (phase == 1) begin
        wr(R_IO_PART, 32'd1);
        wr(R_SLOT_QUOTA + 12'h4, 32'd0);
        $display("tb: I/O port in partition 1 with a slot quota of zero");
      end
      reads0 = io.reads_done;
      writes0 = io.writes_done;
      start = model.cycle;
      io_timing(100, 100);
      for (int i = 0; i < 48; i++) begin
        line_addr_t a;
        a = i % 2 == 0 ? pool[$urandom_range(pool.size() - 1)] : fresh_line($urandom_range(511), 0);
        if (i % 3 == 0) io_push(io_line_read(a, 8'(8'h70 + i % 4)));
        else if (i % 3 == 1) io_push(io_line_write(a, '1, 8'(8'h74 + i % 4)));
        else io_push(io_line_write(a, sparse_mask(), 8'(8'h74 + i % 4)));
        while (io.queued() >= 8) next_cycle();
      end
      while (!io.idle()) next_cycle();
      $display("tb: phase %0d, %0d I/O reads and %0d writes answered in %0d cycles with every core on bank 0",
               phase, io.reads_done - reads0, io.writes_done - writes0, model.cycle - start);
      if (io.reads_done - reads0 != 16 || io.writes_done - writes0 != 32)
        model.fail($sformatf("io_saturate: phase %0d, %0d reads and %0d writes answered, expected 16 and 32",
                             phase, io.reads_done - reads0, io.writes_done - writes0));
    end
    drain();
  endtask

  // Reset in the middle of I/O traffic, then an access in the first cycle
  // after the sweep
  task test_io_reset();
    pool_t pool;
    longint release_cycle, sweep_end, offset;
    gw_tb_io_burst first[$];
    wait_idle();
    check_first_access();
    io.region_base = IO_REGION;
    io.region_pages = 1;
    io_timing(70, 70);
    for (int i = 0; i < 64; i++) pool.push_back(gw_io_line_of(IO_REGION) + line_addr_t'(i));
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
      l1[c].random_on = 1;
    end
    io_feed_stop = 0;
    fork
      io_feed(1 << 20);
    join_none
    wait_cycles(1500);
    io_feed_stop = 1;
    foreach (l1[c]) l1[c].random_on = 0;
    $display("tb: reset at cycle %0d with %0d I/O reads and %0d writes open", model.cycle, io.rd_outstanding,
             io.wr_outstanding);
    reset_dut(7);
    release_cycle = model.cycle;
    wait_idle();
    check_first_access();
    sweep_end = -1;
    foreach (l1[c]) if (l1[c].first_credit >= 0 && (sweep_end < 0 || l1[c].first_credit < sweep_end))
      sweep_end = l1[c].first_credit;
    offset = sweep_end - release_cycle;
    $display("tb: first credit %0d cycles after the reset was released", offset);

    // Traffic after the reset
    io_feed_stop = 0;
    fork
      run_random(pool);
      io_feed(150);
    join
    wait_idle();
    io_read_back(IO_REGION, 64);

    // Reset again with an access waiting for the cycle the sweep ends
    io.hold_ar = 1;
    io.hold_aw = 1;
    io.hold_w = 1;
    reset_dut(5);
    release_cycle = model.cycle;
    io.hold_ar = 1;
    io.hold_aw = 1;
    io.hold_w = 1;
    first.push_back(io.make(1, 8'h11, IO_REGION + 'h40, 3, 4, AXI_BURST_INCR));
    first.push_back(io.make(0, 8'h12, IO_REGION + 'h40, 3, 4, AXI_BURST_INCR));
    first.push_back(io.make(0, 8'h13, IO_REGION + 'h80, 3, 4, AXI_BURST_INCR));
    foreach (first[i]) io_push(first[i]);
    io_timing(100, 100);
    while (model.cycle < release_cycle + offset - 2) next_cycle();
    io.hold_ar = 0;
    io.hold_aw = 0;
    io.hold_w = 0;
    next_cycle();
    next_cycle();
    $display("tb: AR and AW valid from cycle %0d, the first credit of this sweep expected at %0d", model.cycle,
             release_cycle + offset);
    wait_idle();
    check_first_access();
    foreach (first[i])
      $display("tb: %s accepted at cycle %0d, %0d cycles after the sweep ended", first[i].describe(),
               first[i].accept_cycle, first[i].accept_cycle - release_cycle - offset);
    if (!first[0].answered) model.fail("io_reset: the write offered as the sweep ended was not answered");

    // Reset again with bursts offered all through the sweep
    reset_dut(5);
    first.delete();
    first.push_back(io.make(1, 8'h14, IO_REGION + 'hC0, 7, 4, AXI_BURST_INCR, 1));
    first.push_back(io.make(0, 8'h15, IO_REGION + 'hC0, 7, 4, AXI_BURST_INCR));
    foreach (first[i]) io_push(first[i]);
    wait_idle();
    check_first_access();
    foreach (first[i])
      $display("tb: %s offered from the release of reset, accepted at cycle %0d", first[i].describe(),
               first[i].accept_cycle);
    drain();
  endtask
