// Environment, tests and measurements

class gw_tb_env;
  gw_tb_cfg cfg;
  gw_tb_model model;
  gw_tb_l1 l1[NUM_CORES];
  gw_tb_mem mem[NUM_MEM_PORTS];
  gw_tb_apb apb;
  gw_tb_io_scoreboard io_ref;
  gw_tb_io_master io;
  gw_tb_stash stash;
  bit io_on;

  longint cycles_done;
  bit in_reset;
  longint reset_start;
  bit reset_checked;
  int misses;
  longint next_tag;
  string results[$];
  bit measure_missed;

  function new(int sets);
    cfg = new();
    cfg.sets = sets;
    next_tag = 64;
  endfunction

  // Presets per test, ahead of the plusargs
  function void preset();
    case (cfg.test)
      "smoke": begin
        cfg.ops_per_core = 30;
        cfg.op_pct = 20;
      end
      "random_mix": cfg.ops_per_core = 400;
      "at_random": begin
        cfg.ops_per_core = 400;
        cfg.at_pct = 25;
        cfg.evict_permille = 30;
        cfg.mem_rd_err_pct = 1;
      end
      "random_init": cfg.ops_per_core = 100;
      "credits_min": begin
        cfg.ops_per_core = 300;
        cfg.rspdn_depth = 2;
        cfg.fwd_depth = 2;
        cfg.credit_hold_pct = 30;
      end
      "dr1_victim_hit": begin
        cfg.ops_per_core = 300;
        cfg.store_pct = 30;
        cfg.op_pct = 50;
      end
      "dr3_bank_saturate": begin
        cfg.ops_per_core = 300;
        cfg.op_pct = 100;
        cfg.store_pct = 20;
        cfg.l1_sets = 16;
        cfg.evict_permille = 0;
      end
      "dr6_busy_set": begin
        cfg.ops_per_core = 300;
        cfg.op_pct = 100;
        cfg.store_pct = 60;
      end
      "evict_mix", "evict_dirty", "evict_shared", "evict_hazard": begin
        cfg.ops_per_core = cfg.test == "evict_hazard" ? 120 : cfg.test == "evict_dirty" ? 800 : 600;
        cfg.l1_ways = 4;
        cfg.evict_permille = cfg.test == "evict_dirty" ? 30 : 10;
        cfg.store_pct = cfg.test == "evict_dirty" ? 70 : cfg.test == "evict_shared" ? 10 : 40;
        cfg.mem_b_delay_max = cfg.test == "evict_hazard" ? 200 : 120;
      end
      "split_l1": begin
        cfg.split_l1 = 1;
        cfg.snp_keep_pct = 100;
        cfg.ops_per_core = 600;
        cfg.l1_ways = 4;
        cfg.evict_permille = 20;
        cfg.log_events = 1;
      end
      "mem_err": begin
        cfg.ops_per_core = 300;
        cfg.mem_rd_err_pct = 5;
        cfg.mem_wr_err_pct = 5;
      end
      "recall_upgrade", "data_error": begin
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
        cfg.log_events = 1;
      end
      "putm_snoop", "dual_upgrade", "evict_race": begin
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
      end
      "way_mask_shrink", "error_data_shared": begin
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
        cfg.log_events = 1;
      end
      "latency": begin
        cfg.mem_jitter = 0;
        cfg.credit_hold_pct = 0;
        cfg.proc_hold_pct = 0;
        cfg.credit_delay_max = 0;
        cfg.mem_ready_pct = 100;
        cfg.evict_permille = 0;
      end
      "bandwidth": begin
        cfg.mem_jitter = 0;
        cfg.l1_sets = 64;
        cfg.credit_hold_pct = 20;
        cfg.proc_hold_pct = 0;
        cfg.credit_delay_max = 0;
        cfg.max_outstanding = 16;
        cfg.op_pct = 100;
        cfg.store_pct = 0;
        cfg.evict_permille = 0;
        cfg.mem_ready_pct = 100;
        cfg.ops_per_core = 1 << 30;
      end
      "fairness", "isolation": begin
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
        cfg.max_cycles = 2000000;
      end
      "model_two_misses_adjacent", "model_two_misses_two_apart", "model_victim_undecided",
          "model_claimed_way_chain": begin
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
        cfg.log_events = 1;
      end
      "model_putm_wback_credit": begin
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
        cfg.rspdn_depth = 2;
        cfg.log_events = 1;
      end
      default: begin
        ctrl_preset();
        io_preset();
        all_preset();
        bound_preset();
        stash_preset();
        lock_preset();
        lock_measure_preset();
        pf_preset();
        pfx_preset();
        pf_measure_preset();
        at_preset();
        at_measure_preset();
        bw_preset();
      end
    endcase
  endfunction

  task run();
    if ($value$plusargs("TEST=%s", cfg.test)) ;
    preset();
    cfg.read_plusargs();
    $display("tb: test %s starting", cfg.test);
    cfg.show();
`ifdef GW_GLS
    // Refuse the cases that read or change the RAM models' contents
    if (cfg.test == "data_error" || cfg.test == "ctrl_errors" || cfg.test == "io_data_error")
      $fatal(1, "TEST FAILED: test %s reaches into the RAM models and is not available at gate level", cfg.test);
    if (cfg.test == "error_data_shared")
      $fatal(1, "TEST FAILED: test %s reaches into the RAM models and is not available at gate level", cfg.test);
`endif
    model = new(cfg);

    // Creating an object draws on the thread's random state, so restore it
    // to keep the stimulus of every test as it was before the stash checks
    begin
      process self;
      string state;
      self = process::self();
      state = self.get_randstate();
      stash = new(model);
      model.lock = new(cfg.sets);
      self.set_randstate(state);
    end
    model.stash = stash;
    for (int c = 0; c < NUM_CORES; c++) l1[c] = new(cfg, model, c);
    for (int p = 0; p < NUM_MEM_PORTS; p++) mem[p] = new(cfg, model, p);
    apb = new(cfg);
    apb.idle();

    // Keep the I/O master idle unless an I/O case runs. The random mix and
    // the life bound cases send stash writes.
    io_on = cfg.test.substr(0, 2) == "io_" || cfg.test == "all_mix" || cfg.test == "random_mix"
      || cfg.test.substr(0, 5) == "bound_" || stash_test() || cfg.test == "lock_quota" || pf_io_test()
      || pfx_test();
    if (cfg.test inside {"ctrl_errors", "io_data_error", "tag_held"}) model.strict_errors = 0;
    model.io_track = io_on;
    io_ref = new(model);
    io = new(io_vif, io_ref);
    io.reset();
    fork
      tick_loop();
    join_none
    reset_dut(10);
    case (cfg.test)
      "smoke", "random_init": test_random(shared_pool(8));
      "random_mix": test_random_mix();
      "at_random": test_at_random();
      "credits_min": test_random(shared_pool(12));
      "dr1_victim_hit": test_victim_hit();
      "dr3_bank_saturate": test_bank_saturate();
      "dr6_busy_set": test_random(set_pool(24, 2, 9));
      "mem_err": test_mem_err();
      "evict_mix", "evict_dirty", "evict_shared", "evict_hazard": test_evict(cfg.test);
      "putm_snoop": test_putm_snoop();
      "dual_upgrade": test_dual_upgrade();
      "evict_race": test_evict_race();
      "recall_upgrade": test_recall_upgrade();
      "data_error": test_data_error();
      "split_l1": test_split_l1();
      "reset_mid": test_reset_mid();
      "latency": test_latency();
      "bandwidth": test_bandwidth();
      "fairness": test_fairness();
      "isolation": test_isolation();
      "model_two_misses_adjacent": test_model_two_misses_adjacent();
      "model_two_misses_two_apart": test_model_two_misses_two_apart();
      "model_victim_undecided": test_model_victim_undecided();
      "model_claimed_way_chain": test_model_claimed_way_chain();
      "model_putm_wback_credit": test_model_putm_wback_credit();
      "apb_first_cycle": test_apb_first_cycle();
      "way_mask_shrink": test_way_mask_shrink();
      "error_data_shared": test_error_data_shared();
      default: begin
        bit known;
        run_ctrl(known);
        if (!known) run_io(known);
        if (!known) run_all(known);
        if (!known) run_bound(known);
        if (!known) run_stash(known);
        if (!known) run_lock(known);
        if (!known) run_lock_measure(known);
        if (!known) run_pf(known);
        if (!known) run_pfx(known);
        if (!known) run_pf_measure(known);
        if (!known) run_at(known);
        if (!known) run_at_measure(known);
        if (!known) run_bw(known);
        if (!known) model.fail($sformatf("unknown test %s", cfg.test));
      end
    endcase
    finish();
  endtask

  // One cycle of every agent, in a fixed order
  task tick_loop();
    forever begin
      @(posedge sys_vif.clk);
      model.cycle++;
      if (in_reset && cfg.test == "apb_first_cycle") begin
        check_reset_outputs();
        cycles_done++;
        continue;
      end
      if (in_reset && (cfg.test == "reset_mid" || cfg.test == "random_init" || cfg.test == "io_reset"
                       || cfg.test == "all_mix"))
        check_reset_outputs();
      else begin
        stash.apb_sample(apb_vif, model.cycle);
        foreach (l1[c]) if (cfg.active[c]) l1[c].sample();
        foreach (mem[p]) mem[p].sample();
        if (io_on) begin
          io_ref.cycle = model.cycle;
          io.sample();
          if (io.idle()) io.last_progress = model.cycle;
          else if (io.last_progress == model.cycle) model.progress();
        end
        foreach (l1[c]) if (cfg.active[c]) l1[c].process();
        foreach (l1[c]) if (cfg.active[c]) l1[c].drive();
        foreach (mem[p]) mem[p].drive();
        if (io_on) io.drive();
        model.end_cycle();
        watchdog();
      end
      if (model.cycle % 5000 == 0)
        $display("tb: cycle %0d, %0d loads checked, %0d stores, %0d errors", model.cycle,
                 model.loads_checked, model.stores, model.errors);
      cycles_done++;
    end
  endtask

  // Every valid and credit output is low from the first edge that samples reset
  function void check_reset_outputs();
    string bad;
    if (reset_checked || model.cycle < reset_start + 2) return;
    bad = "";
    foreach (l1[c]) if (!l1[c].outputs_low()) bad = {bad, $sformatf(" core%0d", c)};
    foreach (mem[p]) if (!mem[p].outputs_low()) bad = {bad, $sformatf(" memory%0d", p)};
    if (io_vif.awready !== 1'b0 || io_vif.wready !== 1'b0 || io_vif.arready !== 1'b0
        || io_vif.bvalid !== 1'b0 || io_vif.rvalid !== 1'b0)
      bad = {bad, " I/O slave"};
    if (apb_vif.pready !== 1'b0) bad = {bad, $sformatf(" o_apb_pready=%b", apb_vif.pready)};
    if (apb_vif.irq !== 1'b0) bad = {bad, $sformatf(" o_irq=%b", apb_vif.irq)};
    if (bad != "") begin
      model.fail($sformatf("outputs not low in reset:%s", bad));
      reset_checked = 1;
    end
  endfunction

  function bit all_idle();
    foreach (l1[c]) if (cfg.active[c] && !l1[c].idle()) return 0;
    if (io_on && !io.idle()) return 0;
    return 1;
  endfunction

  function void watchdog();
    if (all_idle()) model.progress();
    if (model.cycle - model.last_progress > longint'(cfg.watchdog_cycles)) begin
      $display("tb: watchdog, no request completed in %0d cycles", cfg.watchdog_cycles);
      foreach (l1[c]) if (cfg.active[c]) $display("tb:   %s", l1[c].status());
      if (io_on) io_status();
      summary();
      $fatal(1, "TEST FAILED: watchdog expired at cycle %0d", model.cycle);
    end
    if (io_on && !io.idle() && model.cycle - io.last_progress > longint'(cfg.watchdog_cycles)) begin
      $display("tb: watchdog, no I/O beat, address or response in %0d cycles", cfg.watchdog_cycles);
      io_status();
      summary();
      $fatal(1, "TEST FAILED: I/O watchdog expired at cycle %0d", model.cycle);
    end
    if (model.cycle > cfg.max_cycles) begin
      summary();
      $fatal(1, "TEST FAILED: cycle limit %0d reached", cfg.max_cycles);
    end
  endfunction

  // Wait on a count of the agents' cycles, not on a named event. Verilator
  // clears an event's trigger whenever a process starts to wait on it, so a
  // thread that began to wait at the edge after the trigger made every other
  // waiter miss that cycle.
  task automatic next_cycle();
    longint seen;
    seen = cycles_done;
    wait (cycles_done != seen);
  endtask

  task wait_cycles(int n);
    repeat (n) next_cycle();
  endtask

  task wait_idle();
    do next_cycle(); while (!all_idle());
  endtask

  // Reset the L2 with the cores and the memory, then queue one load per core
  // so that each core sends in the cycle its first credit arrives
  task reset_dut(int cycles);
    in_reset = 1;
    reset_start = model.cycle;
    reset_checked = 0;
    sys_vif.rst_n <= 1'b0;
    foreach (l1[c]) l1[c].reset();
    foreach (mem[p]) mem[p].reset();
    model.reset(gw_tb_mem::store);
    stash.reset(model.cycle);
    if (io != null) begin
      io.reset();
      io_ref.restart();
    end
    wait_cycles(cycles);
    sys_vif.rst_n <= 1'b1;
    in_reset = 0;
    foreach (l1[c])
      if (cfg.active[c]) begin
        tb_op_t o;
        l1[c].start_credits(model.cycle + 1 + longint'($urandom_range(8)));
        o.kind = OP_LOAD;
        o.addr = make_line(7, c, c % NUM_BANKS);
        o.word = c % WORDS_PER_LINE;
        o.measure = 0;
        l1[c].directed.push_back(o);
      end
    model.progress();
    $display("tb: reset released at cycle %0d", model.cycle);
  endtask

  // Every core's first request must leave in the cycle of its first credit
  function void check_first_access();
    foreach (l1[c])
      if (cfg.active[c]) begin
        if (l1[c].first_credit < 0)
          model.fail($sformatf("core %0d: no request credit after reset", c));
        else if (l1[c].first_send != l1[c].first_credit)
          model.fail($sformatf("core %0d: first credit at cycle %0d but first request at %0d", c,
                               l1[c].first_credit, l1[c].first_send));
      end
  endfunction

  // Address pools
  function line_addr_t fresh_line(int set, int bank);
    next_tag++;
    return make_line(next_tag, set, bank);
  endfunction

  function void shared_pool_fill(ref line_addr_t pool[$], input int n);
    for (int i = 0; i < n; i++) pool.push_back(fresh_line($urandom_range(511), i % NUM_BANKS));
  endfunction

  typedef line_addr_t pool_t[$];

  function pool_t shared_pool(int n);
    pool_t p;
    shared_pool_fill(p, n);
    return p;
  endfunction

  function pool_t set_pool(int n, int bank, int set);
    pool_t p;
    for (int i = 0; i < n; i++) p.push_back(fresh_line(set, bank));
    return p;
  endfunction

  function void op(int core, tb_op_e kind, line_addr_t a, int word = -1);
    tb_op_t o;
    o.kind = kind;
    o.addr = a;
    o.word = word < 0 ? $urandom_range(WORDS_PER_LINE - 1) : word;
    o.measure = 0;
    l1[core].directed.push_back(o);
  endfunction

  // Queue a directed atomic, which waits in the core's queue like any operation
  function void atomic(int core, line_addr_t a, atomic_t at);
    tb_op_t o;
    o.kind = TB_ATOMIC;
    o.addr = a;
    o.word = 0;
    o.measure = 0;
    o.at = at;
    l1[core].directed.push_back(o);
  endfunction

  // Atomics of every core answered so far
  function int atomics_answered();
    return model.at_log.size();
  endfunction

  // Random traffic on a pool until every core has done its operations
  task run_random(pool_t pool);
    bit done;
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
      l1[c].random_on = cfg.active[c];
    end
    do begin
      wait_cycles(100);
      done = 1;
      foreach (l1[c]) if (cfg.active[c] && l1[c].ops_done < cfg.ops_per_core) done = 0;
    end while (!done);
    drain();
  endtask

  task drain();
    foreach (l1[c]) begin
      l1[c].random_on = 0;
      l1[c].stream_on = 0;
    end
    wait_idle();
    wait_cycles(50);
  endtask

  task test_random(pool_t pool);
    wait_idle();
    check_first_access();
    $display("tb: random traffic on %0d lines", pool.size());
    run_random(pool);
  endtask

  // Random traffic with stash writes
  task test_random_stash(pool_t pool);
    wait_idle();
    check_first_access();
    stash_regs_check(cfg.test);
    stash_random_setup(cfg.test, 60);
    io_timing($urandom_range(100, 50), $urandom_range(100, 50));
    $display("tb: random traffic on %0d lines, with I/O writes and reads of them", pool.size());
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
      l1[c].random_on = cfg.active[c];
    end
    stash_feed_on = 1;
    fwd_hold_on = 1;
    fork
      stash_feed(pool, 20);
      fwd_credit_holder();
    join_none
    do wait_cycles(100);
    while (!ops_reached(cfg.ops_per_core));
    stash_feed_on = 0;
    fwd_hold_on = 0;
    $display("tb: %0d I/O bursts offered beside the cores, fwd credits of one core withheld %0d times", stash_fed,
             fwd_holds);
    drain();
  endtask

  function bit ops_reached(int n);
    foreach (l1[c]) if (cfg.active[c] && l1[c].ops_done < n) return 0;
    return 1;
  endfunction

  // Random traffic on one full set, then rounds in which several misses to
  // that set and hits on its resident lines leave in the same cycle
  task test_victim_hit();
    pool_t pool;
    wait_idle();
    check_first_access();
    pool = set_pool(40, 1, 5);
    $display("tb: random traffic on 40 lines of one set");
    run_random(pool);
    $display("tb: misses and hits to one set in the same cycle");
    for (int round = 0; round < 24; round++) begin
      for (int c = 0; c < NUM_CORES; c++)
        if (c < 5) op(c, OP_LOAD, fresh_line(5, 1));
        else op(c, (round % 2 == 1) ? OP_STORE : OP_LOAD, pool[$urandom_range(pool.size() - 1)]);
      wait_idle();
    end
    drain();
  endtask

  task test_bank_saturate();
    pool_t pool;
    wait_idle();
    check_first_access();
    for (int i = 0; i < 256; i++) pool.push_back(fresh_line($urandom_range(511), 0));
    $display("tb: all cores on bank 0, 256 lines");
    $display("tb: I/O traffic beside a saturated bank runs in io_saturate and maintenance ranges in mnt_bank_saturate");
    run_random(pool);
  endtask

  task test_mem_err();
    pool_t pool;
    wait_idle();
    check_first_access();
    pool = set_pool(40, 3, 17);
    shared_pool_fill(pool, 24);
    $display("tb: random traffic with memory read and write errors");
    run_random(pool);
    if (mem[0].read_errors + mem[1].read_errors == 0 || model.error_grants == 0)
      model.fail("corner not reached: no memory read error turned into an error grant");
    if (mem[0].write_errors + mem[1].write_errors == 0)
      model.fail("corner not reached: no memory write error");
  endtask

  function longint sum_count(string what);
    longint s;
    s = 0;
    foreach (l1[c])
      case (what)
        "putm": s += l1[c].n_snp_putm;
        "upgrade": s += l1[c].n_snp_upgrade;
        "stale": s += l1[c].n_snp_stale;
        "reload": s += l1[c].n_evict_reload;
        default: ;
      endcase
    return s;
  endfunction

  // PutM crossing SnpInv and SnpShared
  task test_putm_snoop();
    pool_t pool;
    wait_idle();
    check_first_access();
    pool = shared_pool(32);
    for (int i = 0; i < 64; i++) begin
      int a, b, da, db;
      line_addr_t x;
      x = pool[i%pool.size()];
      a = $urandom_range(NUM_CORES - 1);
      b = (a + 1 + $urandom_range(NUM_CORES - 2)) % NUM_CORES;
      op(a, OP_STORE, x);
      wait_idle();
      da = $urandom_range(3);
      db = $urandom_range(3);
      fork
        begin
          wait_cycles(da);
          op(a, OP_EVICT, x);
        end
        begin
          wait_cycles(db);
          op(b, (i % 2 == 1) ? OP_STORE : OP_LOAD, x);
        end
      join
      wait_idle();
    end
    drain();
    $display("tb: snoops answered from the writeback buffer: %0d", sum_count("putm"));
    if (sum_count("putm") == 0) model.fail("corner not reached: no snoop found a PutM pending");
  endtask

  // Two or more cores upgrading S to M in the same cycle
  task test_dual_upgrade();
    pool_t pool;
    int same_cycle;
    same_cycle = 0;
    wait_idle();
    check_first_access();
    pool = shared_pool(32);
    for (int i = 0; i < 48; i++) begin
      line_addr_t x;
      int n;
      x = pool[i%pool.size()];
      n = 2 + (i % 3);
      for (int c = 0; c < n; c++) begin
        op((i + c) % NUM_CORES, OP_LOAD, x);
        wait_idle();
      end
      for (int c = 0; c < n; c++) op((i + c) % NUM_CORES, OP_STORE, x);
      wait_idle();
      for (int c = 1; c < n; c++)
        if (l1[i%NUM_CORES].upgrade_sent.exists(x) && l1[(i+c)%NUM_CORES].upgrade_sent.exists(x)
            && l1[i%NUM_CORES].upgrade_sent[x] == l1[(i+c)%NUM_CORES].upgrade_sent[x]) begin
          same_cycle++;
          break;
        end
      op((i + n) % NUM_CORES, OP_LOAD, x);
      wait_idle();
    end
    drain();
    $display("tb: lines upgraded by two cores in one cycle: %0d, Upgrades that met a SnpInv: %0d",
             same_cycle, sum_count("upgrade"));
    if (same_cycle == 0) model.fail("corner not reached: no two Upgrades in the same cycle");
    if (sum_count("upgrade") == 0) model.fail("corner not reached: no SnpInv found an Upgrade pending");
  endtask

  // Evict followed at once by a request, and Evict crossing a snoop
  task test_evict_race();
    pool_t pool;
    wait_idle();
    check_first_access();
    pool = shared_pool(32);
    for (int i = 0; i < 64; i++) begin
      int a, b;
      line_addr_t x;
      x = pool[i%pool.size()];
      a = $urandom_range(NUM_CORES - 1);
      b = (a + 1 + $urandom_range(NUM_CORES - 2)) % NUM_CORES;
      op(a, OP_LOAD, x);
      wait_idle();
      if (i % 2 == 0) op(a, OP_EVICT_RELOAD, x);
      else begin
        op(a, OP_EVICT, x);
        op(b, (i % 4 == 1) ? OP_STORE : OP_LOAD, x);
      end
      wait_idle();
    end
    drain();
    $display("tb: Evict then request %0d, stale snoops %0d", sum_count("reload"), sum_count("stale"));
    if (sum_count("reload") == 0) model.fail("corner not reached: no Evict followed by a request");
    if (sum_count("stale") == 0) model.fail("corner not reached: no snoop crossed an Evict");
  endtask

  // Reset in the middle of traffic, then a clean restart
  task test_reset_mid();
    pool_t pool;
    wait_idle();
    check_first_access();
    pool = shared_pool(12);
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
      l1[c].random_on = cfg.active[c];
    end
    wait_cycles(1500);
    $display("tb: reset in mid-traffic at cycle %0d", model.cycle);
    foreach (l1[c]) l1[c].random_on = 0;
    reset_dut(7);
    wait_idle();
    check_first_access();
    $display("tb: traffic after the reset");
    run_random(pool);
  endtask

  // Unloaded hit latency
  task test_latency();
    longint mn, mx, sum;
    int n;
    cfg.active = 8'h01;
    wait_idle();
    check_first_access();
    for (int i = 0; i < 16; i++) begin
      line_addr_t x;
      tb_op_t o;
      x = fresh_line($urandom_range(511), i % NUM_BANKS);
      op(0, OP_LOAD, x);
      wait_idle();
      op(0, OP_EVICT, x);
      wait_idle();
      wait_cycles(100);
      o.kind = OP_LOAD;
      o.addr = x;
      o.word = 0;
      o.measure = 1;
      l1[0].directed.push_back(o);
      wait_idle();
      wait_cycles(20);
    end
    drain();
    mn = 1 << 30;
    mx = 0;
    sum = 0;
    n = l1[0].lat_samples.size();
    foreach (l1[0].lat_samples[i]) begin
      sum += l1[0].lat_samples[i];
      if (l1[0].lat_samples[i] < mn) mn = l1[0].lat_samples[i];
      if (l1[0].lat_samples[i] > mx) mx = l1[0].lat_samples[i];
    end
    if (n == 0) begin
      model.fail("latency: no sample");
      return;
    end
    report("unloaded hit latency", $sformatf("%0d cycles worst, %0d best, %0.1f mean, %0d samples",
                                             mx, mn, real'(sum) / n, n),
           "first beat at most 14 cycles after acceptance", mx <= 14);
  endtask

  // Sustained hit bandwidth
  task test_bandwidth();
    longint beats0, beats1, c0;
    int lines_per_core;
    pool_t pools[NUM_CORES];
    lines_per_core = 512;
    if (cfg.sets < 512) $display("tb: note, the target is stated for the full-size cache and SETS is %0d", cfg.sets);
    wait_idle();
    check_first_access();
    $display("tb: warming %0d lines per core", lines_per_core);
    foreach (l1[c]) begin
      for (int i = 0; i < lines_per_core; i++) begin
        line_addr_t x;
        int n;
        n = (c + 1) * 4096 + i;
        x = line_addr_t'(n);
        pools[c].push_back(x);
        op(c, OP_LOAD, x);
      end
    end
    wait_idle();
    $display("tb: warm at cycle %0d, random reads that hit", model.cycle);
    foreach (l1[c]) begin
      l1[c].pool = pools[c];
      l1[c].ops_done = 0;
      l1[c].random_on = 1;
    end
    wait_cycles(1000);
    beats0 = 0;
    foreach (l1[c]) beats0 += l1[c].beats_in;
    c0 = model.cycle;
    wait_cycles(3000);
    beats1 = 0;
    foreach (l1[c]) beats1 += l1[c].beats_in;
    begin
      real bw;
      longint cycles;
      cycles = model.cycle - c0;
      bw = real'(beats1 - beats0) * 32.0 / (real'(cycles) * 128.0) * 100.0;
      drain();
      report("sustained hit bandwidth", $sformatf("%0.1f%% of 128 bytes per cycle over %0d cycles", bw,
                                                  cycles), "at least 85%", bw >= 85.0);
    end
  endtask

  // Fairness of misses in 10,000-cycle windows
  task test_fairness();
    int windows;
    longint prev[NUM_CORES];
    bit ok;
    real worst;
    windows = 3;
    if ($value$plusargs("WINDOWS=%d", windows)) ;
    wait_idle();
    check_first_access();
    foreach (l1[c]) begin
      int n;
      n = (c + 8) << 17;
      l1[c].stream_base = line_addr_t'(n);
      l1[c].stream_count = 0;
      l1[c].stream_on = 1;
      l1[c].random_on = 1;
    end
    wait_cycles(2000);
    foreach (l1[c]) prev[c] = l1[c].n_grants;
    ok = 1;
    worst = 1.0e9;
    for (int w = 0; w < windows; w++) begin
      longint got[NUM_CORES];
      longint total;
      string s;
      wait_cycles(10000);
      total = 0;
      s = "";
      foreach (l1[c]) begin
        got[c] = l1[c].n_grants - prev[c];
        prev[c] = l1[c].n_grants;
        total += got[c];
        s = {s, $sformatf(" %0d", got[c])};
      end
      $display("tb: fairness window %0d, misses per core:%s", w, s);
      foreach (l1[c]) begin
        real share;
        share = total > 0 ? real'(got[c]) / (real'(total) / NUM_CORES) : 0.0;
        if (share < worst) worst = share;
        if (share < 0.9) ok = 0;
      end
    end
    drain();
    report("fairness", $sformatf("worst core %0.1f%% of an equal share over %0d windows", worst * 100.0,
                                 windows), "at least 90% in every 10,000-cycle window", ok);
  endtask

  // Register write that must be taken
  task automatic reg_write(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] value,
                           output bit ok);
    logic [APB_DATA_WIDTH-1:0] rdata;
    bit ready, slverr;
    apb.transfer(1, addr, value, rdata, ready, slverr);
    ok = ready && !slverr;
    if (!ready) model.fail($sformatf("APB write of 0x%03h: no PREADY", addr));
    else if (slverr) model.fail($sformatf("APB write of 0x%03h refused with PSLVERR", addr));
    else begin
      apb.transfer(0, addr, '0, rdata, ready, slverr);
      if (!ready || slverr || rdata !== value) begin
        model.fail($sformatf("APB register 0x%03h reads 0x%08h after writing 0x%08h", addr, rdata,
                             value));
        ok = 0;
      end
    end
  endtask

  // One chase step on core 0; returns its latency from acceptance to data
  task automatic chase(line_addr_t x, output longint latency, output bit l2_access);
    tb_op_t o;
    int samples_before;
    o.kind = OP_LOAD;
    o.addr = x;
    o.word = 0;
    o.measure = 1;
    samples_before = l1[0].lat_samples.size();
    l1[0].directed.push_back(o);
    do next_cycle(); while (l1[0].directed.size() > 0 || l1[0].outstanding > 0);
    l2_access = l1[0].lat_samples.size() > samples_before;
    latency = l2_access ? l1[0].lat_samples[$] : 0;
  endtask

  task automatic chase_phase(pool_t pool, int steps, string name, output real hit_rate,
                             output real mean_latency);
    int hits, accesses;
    longint sum, latency;
    bit l2_access;
    hits = 0;
    accesses = 0;
    sum = 0;
    for (int i = 0; i < steps; i++) begin
      chase(pool[$urandom_range(pool.size() - 1)], latency, l2_access);
      if (l2_access) begin
        accesses++;
        sum += latency;
        if (latency < longint'(cfg.mem_latency)) hits++;
      end
    end
    hit_rate = accesses > 0 ? real'(hits) / accesses : 0.0;
    mean_latency = accesses > 0 ? real'(sum) / accesses : 0.0;
    $display("tb: %s: %0d L2 accesses, hit rate %0.2f%%, mean latency %0.1f cycles", name, accesses,
             hit_rate * 100.0, mean_latency);
  endtask

  // Isolation of a pointer-chasing core in a four-way partition
  task test_isolation();
    bit ok, all_ok;
    int steps;
    pool_t pool;
    real hit_alone, lat_alone, hit_loaded, lat_loaded;
    steps = 1500;
    if ($value$plusargs("CHASE_STEPS=%d", steps)) ;
    $display("tb: isolation configuration: core 0 in partition 0 with way mask 0x000f, cores 1 to 7 in partition 1 with way mask 0xfff0, bandwidth unlimited and slot quotas 16 (reset values)");
    $display("tb: core 0 chases pointers over a 192 KiB working set (3072 lines), cores 1 to 7 stream misses across 64 MiB");
    if (cfg.sets < 512) $display("tb: note, the target is stated for the full-size cache and SETS is %0d", cfg.sets);

    // Configure the partitions
    all_ok = 1;
    reg_write(12'h020, 32'h1111_1110, ok);
    all_ok &= ok;
    reg_write(12'h100, 32'h0000_000F, ok);
    all_ok &= ok;
    reg_write(12'h104, 32'h0000_FFF0, ok);
    all_ok &= ok;
    if (!all_ok) begin
      model.fail("isolation: the control block did not take the partition configuration, so the measurement was not run");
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

    // Seven streaming cores, each over its own 8 MiB of a 64 MiB region
    for (int c = 1; c < NUM_CORES; c++) begin
      int n;
      n = 32'h0100_0000 + (c << 17);
      l1[c].stream_base = line_addr_t'(n);
      l1[c].stream_count = 0;
      l1[c].stream_on = 1;
      l1[c].random_on = 1;
    end
    wait_cycles(2000);
    chase_phase(pool, steps, "chaser with streams", hit_loaded, lat_loaded);
    drain();
    report("isolation hit rate", $sformatf("%0.2f%% of standalone (%0.2f%% against %0.2f%%)",
                                          hit_alone > 0 ? hit_loaded / hit_alone * 100.0 : 0.0,
                                          hit_loaded * 100.0, hit_alone * 100.0),
           "at least 98% of standalone", hit_alone > 0 && hit_loaded >= 0.98 * hit_alone);
    report("isolation latency", $sformatf("%0.2f times standalone (%0.1f against %0.1f cycles)",
                                         lat_alone > 0 ? lat_loaded / lat_alone : 0.0, lat_loaded,
                                         lat_alone), "at most 1.25 times standalone",
           lat_alone > 0 && lat_loaded <= 1.25 * lat_alone);
  endtask

  function void report(string what, string figure, string target, bit pass);
    string line;
    line = $sformatf("measure: %s %s: %s (target %s)", what, pass ? "PASS" : "MISS", figure, target);
    $display("%s", line);
    results.push_back(line);
    if (!pass) measure_missed = 1;
  endfunction

  function void summary();
    $display("tb: summary of test %s at cycle %0d", cfg.test, model.cycle);
    foreach (l1[c]) if (cfg.active[c]) l1[c].summary();
    foreach (mem[p]) mem[p].summary();
    if (io_on) io_summary();
    stash.summary();
    model.summary();
    foreach (results[i]) $display("%s", results[i]);
  endfunction

  `include "gw_tb_cases.svh"
  `include "gw_tb_evict_cases.svh"
  `include "gw_tb_data_cases.svh"
  `include "gw_tb_ctrl_cases.svh"
  `include "gw_tb_io_cases.svh"
  `include "gw_tb_io_budget.svh"
  `include "gw_tb_plan_cases.svh"
  `include "gw_tb_all_cases.svh"
  `include "gw_tb_bound_cases.svh"
  `include "gw_tb_stash_cases.svh"
  `include "gw_tb_lock_cases.svh"
  `include "gw_tb_lock_measure.svh"
  `include "gw_tb_pf_cases.svh"
  `include "gw_tb_pfx_cases.svh"
  `include "gw_tb_pf_measure.svh"
  `include "gw_tb_at_cases.svh"
  `include "gw_tb_at_measure.svh"
  `include "gw_tb_bw_cases.svh"

  task finish();
    if (stash.used) stash_end_check("end of test");
    if (model.errors == 0) foreach (l1[c]) if (cfg.active[c]) l1[c].final_check();
    if (io_on) io_final_check();
    if (model.errors == 0) model.check_read_errors();
    summary();
    if (model.errors > 0) $fatal(1, "TEST FAILED: %0d errors", model.errors);
    if (measure_missed) $fatal(1, "TEST FAILED: a measured target was missed");
    $display("TEST PASSED");
    $finish;
  endtask
endclass
