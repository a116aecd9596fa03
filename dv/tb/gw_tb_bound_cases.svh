// Entry life bound cases

  localparam int T_SNP = 0;
  localparam int T_ACK = 1;
  localparam int T_RD = 2;
  localparam int T_WR = 3;
  localparam int T_CREDIT = 4;
  localparam int T_TOKEN = 5;
  localparam int T_KINDS = 6;

  // Response times of the environment, stated by plusarg and seen at the ports
  longint env_stated[T_KINDS];
  longint env_seen[T_KINDS];
  longint env_count[T_KINDS];
  bit env_watch;
  bit bound_traffic_on;
  longint bound_loads;
  longint bound_loads_short;

  // Port monitor state
  longint mon_snp[NUM_CORES][int];
  longint mon_grant[NUM_CORES][int];
  bit mon_up_second[NUM_CORES];
  bit mon_dn_second[NUM_CORES];
  longint mon_dn_msgs[NUM_CORES][$];
  longint mon_rd[NUM_MEM_PORTS][int];
  int mon_aw_ids[NUM_MEM_PORTS][$];
  longint mon_wr[NUM_MEM_PORTS][int];
  int most_writes_open[NUM_MEM_PORTS];
  longint credits_held_cycles[NUM_CORES];
  int most_waiting[NUM_BANKS];
  longint watched_cycles;

  function string env_time_name(int k);
    case (k)
      T_SNP: return "T_S";
      T_ACK: return "T_A";
      T_RD: return "T_R";
      T_WR: return "T_W";
      T_CREDIT: return "T_C";
      default: return "T_K";
    endcase
  endfunction

  function string env_plusarg(int k);
    case (k)
      T_SNP: return "GW_T_SNP=%d";
      T_ACK: return "GW_T_ACK=%d";
      T_RD: return "GW_T_RD=%d";
      T_WR: return "GW_T_WR=%d";
      T_CREDIT: return "GW_T_CREDIT=%d";
      default: return "GW_T_TOKEN=%d";
    endcase
  endfunction

  function void bound_preset();
    case (cfg.test)
      "bound_rsp_full", "bound_wb_full", "bound_tokens", "bound_mnt_claimed": begin
        cfg.proc_hold_pct = 0;
        cfg.credit_hold_pct = 0;
        cfg.credit_delay_max = 2;
        cfg.mem_jitter = 40;
        cfg.watchdog_cycles = 20000;
        cfg.max_cycles = 2000000;
        cfg.snp_keep_pct = 50;
        if (cfg.test == "bound_rsp_full") begin
          cfg.rspdn_depth = 4;
          cfg.ops_per_core = 2000;
          cfg.op_pct = 100;
          cfg.max_outstanding = 16;
          cfg.l1_sets = 16;
          cfg.l1_ways = 4;
          cfg.store_pct = 40;
          cfg.evict_permille = 10;
        end
        if (cfg.test == "bound_wb_full") begin
          cfg.ops_per_core = 1200;
          cfg.op_pct = 60;
          cfg.store_pct = 80;
          cfg.l1_ways = 4;
          cfg.evict_permille = 20;
          cfg.mem_ready_pct = 60;
          cfg.mem_b_delay_max = 400;
          cfg.max_outstanding = 4;
        end
        if (cfg.test == "bound_tokens") begin
          cfg.max_outstanding = 8;
          cfg.op_pct = 100;
          cfg.store_pct = 30;
          cfg.evict_permille = 0;
          cfg.ops_per_core = 400;
        end
        if (cfg.test == "bound_mnt_claimed") begin
          cfg.max_outstanding = 1;
          cfg.l1_ways = 8;
          cfg.op_pct = 100;
          cfg.evict_permille = 0;
        end
      end
      "tag_held": begin
        cfg.max_errors = 40;
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
        cfg.log_events = 1;
        cfg.active = 8'h7F;
        cfg.max_cycles = 800000;
      end
      "io_poison_evict": begin
        cfg.max_errors = 40;
        cfg.snp_keep_pct = 100;
        cfg.evict_permille = 0;
        cfg.log_events = 1;
        cfg.max_cycles = 600000;
      end
      "timeout_flood": begin
        cfg.evict_permille = 0;
        cfg.log_events = 1;
        cfg.active = 8'h7F;
        cfg.max_cycles = 800000;
      end
      default: ;
    endcase
  endfunction

  task run_bound(output bit known);
    known = 1;
`ifdef GW_GLS
    // Refuse the cases that need the tracker probe or the RAM models
    if (cfg.test.substr(0, 5) == "bound_" || cfg.test == "tag_held" || cfg.test == "io_poison_evict")
      $fatal(1, "TEST FAILED: test %s reaches into the RTL hierarchy and is not available at gate level", cfg.test);
`endif
    case (cfg.test)
      "bound_rsp_full": test_bound_rsp_full();
      "bound_wb_full": test_bound_wb_full();
      "bound_tokens": test_bound_tokens();
      "bound_mnt_claimed": test_bound_mnt_claimed();
      "tag_held": test_tag_held();
      "io_poison_evict": test_io_poison_evict();
      "timeout_flood": test_timeout_flood();
      default: known = 0;
    endcase
  endtask

  // Transactions of a core sent to one bank and not yet answered
  function int core_waiting(int c, int bank);
    int n;
    n = 0;
    foreach (l1[c].pend[t]) begin
      if (l1[c].pend[t].kind == PEND_NONE || line_bank(l1[c].pend[t].addr) != bank) continue;
      if (l1[c].pend[t].kind == PEND_PUTM) begin
        bit queued;
        queued = 0;
        foreach (l1[c].wb_q[i]) if (int'(l1[c].wb_q[i].txn) == t) queued = 1;
        if (!queued) n++;
      end else if (l1[c].pend[t].accept_cycle >= 0) n++;
    end
    return n;
  endfunction

  // Note the longest response time of one kind
  function void env_see(int k, longint t);
    env_count[k]++;
    if (t > env_seen[k]) env_seen[k] = t;
  endfunction

  // Measure the environment's response times at the ports of the L2
  task env_monitor();
    forever begin
      next_cycle();
      if (!env_watch) continue;
      watched_cycles++;
      for (int b = 0; b < NUM_BANKS; b++)
        if (l1[0].rspdn_given == 0 && core_waiting(0, b) > most_waiting[b]) most_waiting[b] = core_waiting(0, b);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (cfg.active[c] && l1[c].rspdn_given == 0) credits_held_cycles[c]++;
        if (core_vif[c].fwd_valid === 1'b1 && core_vif[c].fwd.op != FWD_STASH_HINT)
          mon_snp[c][int'(core_vif[c].fwd.l2_txn)] = model.cycle;

        // Snoop answers and CompAck, timed at their last beat
        if (core_vif[c].rspup_valid === 1'b1) begin
          rspup_msg_t m;
          int id;
          m = core_vif[c].rspup;
          id = int'(m.l2_txn);
          if (mon_up_second[c]) mon_up_second[c] = 0;
          else if (is_data_rspup(m.op)) mon_up_second[c] = 1;
          if (!mon_up_second[c]) begin
            if (m.op == RSPUP_COMP_ACK) begin
              if (mon_grant[c].exists(id)) env_see(T_ACK, model.cycle - mon_grant[c][id]);
              mon_grant[c].delete(id);
            end else begin
              if (mon_snp[c].exists(id)) env_see(T_SNP, model.cycle - mon_snp[c][id]);
              mon_snp[c].delete(id);
            end
          end
        end

        // Grants timed from their last beat, credits matched oldest first
        if (core_vif[c].rspdn_valid === 1'b1) begin
          rspdn_hdr_t h;
          h = core_vif[c].rspdn.hdr;
          if (mon_dn_second[c]) begin
            mon_dn_second[c] = 0;
            if (h.op != RSPDN_ATOMIC_DATA) mon_grant[c][int'(h.l2_txn)] = model.cycle;
          end else begin
            mon_dn_msgs[c].push_back(model.cycle);
            if (is_two_beat_rspdn(h.op)) mon_dn_second[c] = 1;
            else if (h.op == RSPDN_GRANT_M) mon_grant[c][int'(h.l2_txn)] = model.cycle;
          end
        end
        if (core_vif[c].rspdn_credit === 1'b1 && mon_dn_msgs[c].size() > 0)
          env_see(T_CREDIT, model.cycle - mon_dn_msgs[c].pop_front());
      end

      // Refills from AR to the last R beat, writebacks from the last W beat to B
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (mem[p].writes_open.size() > most_writes_open[p]) most_writes_open[p] = mem[p].writes_open.size();
        if (mem_vif[p].arvalid === 1'b1 && mem_vif[p].arready === 1'b1)
          mon_rd[p][int'(mem_vif[p].arid)] = model.cycle;
        if (mem_vif[p].rvalid === 1'b1 && mem_vif[p].rready === 1'b1 && mem_vif[p].rlast === 1'b1
            && mon_rd[p].exists(int'(mem_vif[p].rid))) begin
          env_see(T_RD, model.cycle - mon_rd[p][int'(mem_vif[p].rid)]);
          mon_rd[p].delete(int'(mem_vif[p].rid));
        end
        if (mem_vif[p].awvalid === 1'b1 && mem_vif[p].awready === 1'b1)
          mon_aw_ids[p].push_back(int'(mem_vif[p].awid));
        if (mem_vif[p].wvalid === 1'b1 && mem_vif[p].wready === 1'b1 && mem_vif[p].wlast === 1'b1
            && mon_aw_ids[p].size() > 0)
          mon_wr[p][mon_aw_ids[p].pop_front()] = model.cycle;
        if (mem_vif[p].bvalid === 1'b1 && mem_vif[p].bready === 1'b1 && mon_wr[p].exists(int'(mem_vif[p].bid))) begin
          env_see(T_WR, model.cycle - mon_wr[p][int'(mem_vif[p].bid)]);
          mon_wr[p].delete(int'(mem_vif[p].bid));
        end
      end
    end
  endtask

  // Unit U and life bound L of the specification's progress rule
  function longint bound_unit();
    return 6 * longint'(TRK_ENTRIES + 48) + 2 * env_stated[T_SNP] + env_stated[T_ACK] + env_stated[T_RD]
      + env_stated[T_WR] + env_stated[T_TOKEN] + 16 * env_stated[T_CREDIT];
  endfunction

  function longint bound_life(int others);
    return longint'(others + 4) * bound_unit();
  endfunction

  // Read the stated response times; every one must be given
  function bit read_env_times();
    bit ok;
    ok = 1;
    for (int k = 0; k < T_KINDS; k++) begin
      int v;
      if ($value$plusargs(env_plusarg(k), v)) env_stated[k] = longint'(v);
      else begin
        model.fail($sformatf("response time %s not stated (plusarg +%s)", env_time_name(k),
                             env_plusarg(k).substr(0, env_plusarg(k).len() - 3)));
        ok = 0;
      end
    end
    if (!$test$plusargs("GW_TRK_BOUND"))
      $display("tb: +GW_TRK_BOUND not given, so the tracker's own bound assertion is off");
    return ok;
  endfunction

  // Start the check with nothing in flight: stated times, the timeout set
  // to the bound, which no entry may reach, and the probe armed
  task automatic bound_begin(string what);
    bit ok;
    longint limit;
    wait_idle();
    foreach (l1[c]) while (l1[c].rspdn_ret.size() > 0 || l1[c].fwd_ret.size() > 0) wait_cycles(1);
    wait_cycles(4);
    if (!read_env_times()) return;
    limit = bound_life(TRK_ENTRIES - 1);
    if (limit >= 64'hFFFF_FFFF) model.fail($sformatf("%s: bound %0d does not fit TRK_TIMEOUT", what, limit));
    reg_write(R_TRK_TIMEOUT, 32'(limit), ok);
    gw_tb_life_pkg::clear();
    gw_tb_life_pkg::bound = int'(limit);
    foreach (env_seen[k]) begin
      env_seen[k] = 0;
      env_count[k] = 0;
    end
    watched_cycles = 0;
    foreach (most_writes_open[p]) most_writes_open[p] = 0;
    foreach (most_waiting[b]) most_waiting[b] = 0;
    foreach (mon_dn_msgs[c]) begin
      credits_held_cycles[c] = 0;
      mon_dn_msgs[c].delete();
      mon_snp[c].delete();
      mon_grant[c].delete();
      mon_up_second[c] = 0;
      mon_dn_second[c] = 0;
    end
    env_watch = 1;
    fork
      env_monitor();
    join_none
    $display("tb: %s: U %0d cycles, bound L %0d cycles at A = %0d (the probe cannot see frees, so A is taken at its largest), TRK_TIMEOUT %0d",
             what, bound_unit(), limit, TRK_ENTRIES - 1, limit);
    for (int k = 0; k < T_KINDS; k++) $display("tb: %s: stated %s %0d cycles", what, env_time_name(k), env_stated[k]);
  endtask

  // Check every life and the environment once the traffic has drained
  task automatic bound_end(string what);
    logic [APB_DATA_WIDTH-1:0] status, info;
    line_addr_t a;
    longint worst, limit;
    drain();
    wait_cycles(200);
    env_watch = 0;
    limit = bound_life(TRK_ENTRIES - 1);

    // Environment within its stated times, or the bound does not apply
    for (int k = 0; k < T_KINDS; k++) begin
      $display("tb: %s: %s longest seen %0d cycles over %0d responses, stated %0d", what, env_time_name(k),
               env_seen[k], env_count[k], env_stated[k]);
      if (k != T_TOKEN && env_seen[k] > env_stated[k])
        model.fail($sformatf("%s: the testbench broke its stated %s (%0d seen, %0d stated), so the bound does not apply",
                             what, env_time_name(k), env_seen[k], env_stated[k]));
    end

    $display("tb: %s: most memory writes open on one port %0d and %0d, of %0d writeback slots behind each port",
             what, most_writes_open[0], most_writes_open[1], 2 * WB_BUF_LINES);
    for (int c = 0; c < NUM_CORES; c++)
      if (credits_held_cycles[c] * 10 > watched_cycles)
        $display("tb: %s: the L2 held no rsp down credit of core %0d in %0d of %0d cycles", what, c,
                 credits_held_cycles[c], watched_cycles);

    // Lives seen by the probe, against the bound and the bound the seen times give
    worst = gw_tb_life_pkg::worst_with_open();
    begin
      longint seen_unit;
      seen_unit = 6 * longint'(TRK_ENTRIES + 48) + 2 * env_seen[T_SNP] + env_seen[T_ACK] + env_seen[T_RD]
        + env_seen[T_WR] + env_stated[T_TOKEN] + 16 * env_seen[T_CREDIT];
      $display("tb: %s: with the response times seen, U would be %0d and L at A = %0d would be %0d", what, seen_unit,
               TRK_ENTRIES - 1, longint'(TRK_ENTRIES + 3) * seen_unit);
    end
    $display("tb: %s: %0d allocations, %0d lives closed by a reuse of the entry", what, gw_tb_life_pkg::allocs,
             gw_tb_life_pkg::lives);
    for (int s = 0; s < gw_tb_life_pkg::SOURCES; s++)
      if (gw_tb_life_pkg::source_allocs[s] > 0)
        $display("tb: %s: %0d allocations for %s", what, gw_tb_life_pkg::source_allocs[s], gw_tb_life_pkg::source_name(s));
    $display("tb: %s: worst entry life %0d cycles to its last act at the tracker (bank %0d entry %0d, %s), bound %0d",
             what, worst, gw_tb_life_pkg::worst_bank, gw_tb_life_pkg::worst_entry,
             gw_tb_life_pkg::worst_source >= 0 ? gw_tb_life_pkg::source_name(gw_tb_life_pkg::worst_source) : "none",
             limit);
    $display("tb: %s: longest time from an allocation to the next allocation of its entry %0d cycles", what,
             gw_tb_life_pkg::worst_reuse);
    if (gw_tb_life_pkg::allocs == 0) model.fail($sformatf("%s: the probe saw no allocation", what));
    foreach (gw_tb_life_pkg::violations[i]) model.fail($sformatf("%s: %s", what, gw_tb_life_pkg::violations[i]));

    // The tracker's own timeout, set to the bound
    rd(R_IRQ_STATUS, status);
    if (status[IRQ_TIMEOUT]) begin
      rd(R_TIMEOUT_INFO, info);
      rd_addr_log(R_TIMEOUT_LO, a);
      model.fail($sformatf("%s: bank %0d entry %0d (line 0x%0h) reached TRK_TIMEOUT %0d, the bound", what,
                           info[9:8], info[4:0], a, limit));
    end
    if (status[IRQ_PROTOCOL]) model.fail($sformatf("%s: protocol error logged, IRQ_STATUS 0x%08h", what, status));
    gw_tb_life_pkg::bound = 0;
    wr(R_TRK_TIMEOUT, 32'h0);
    $display("tb: %s: entry lives checked, worst %0d of %0d cycles", what, worst, limit);
  endtask

  // Random traffic with one pool per core
  task run_pools(pool_t pools[NUM_CORES]);
    bit done;
    foreach (l1[c]) begin
      l1[c].pool = pools[c];
      l1[c].ops_done = 0;
      l1[c].random_on = cfg.active[c];
    end
    do begin
      wait_cycles(100);
      done = 1;
      foreach (l1[c]) if (cfg.active[c] && !l1[c].stream_on && l1[c].ops_done < cfg.ops_per_core) done = 0;
    end while (!done);
  endtask

  // Hold one core's rsp down credits most of the time
  task hold_credits(int core, int hold, int open);
    while (bound_traffic_on) begin
      l1[core].hold_rspdn = 1;
      wait_cycles(hold);
      l1[core].hold_rspdn = 0;
      wait_cycles(open);
    end
    l1[core].hold_rspdn = 0;
  endtask

  // Stash writes beside the traffic. STASH_CTRL is set before the bound
  // applies, because no register may be written during an entry's life.
  task automatic bound_stash_setup(string what);
    stash_regs_check(what);
    stash_random_setup(what, 50);
    io_timing(80, 100);
  endtask

  task automatic bound_stash_feed(pool_t lines);
    stash_feed_on = 1;
    fork
      stash_feed(lines, 60);
    join_none
  endtask

  // Loads of one to four lines from a random line of a pool while the
  // traffic runs. WAY_LOCK is written before the bound applies, because no
  // configuration register may be written during an entry's life.
  task automatic bound_load_feed(string what, pool_t lines, int parts[$], int gap);
    while (bound_traffic_on) begin
      line_addr_t a;
      bit completed, short_seen;
      a = lines[$urandom_range(lines.size() - 1)];
      lock_load(a, a + line_addr_t'($urandom_range(3)), parts[$urandom_range(parts.size() - 1)], completed, short_seen,
                $urandom_range(1, 4));
      if (!completed) break;
      bound_loads++;
      if (short_seen) bound_loads_short++;
      wait_cycles($urandom_range(gap / 2, gap));
    end
    $display("tb: %s: %0d Loads beside the traffic, %0d of them short", what, bound_loads, bound_loads_short);
    if (bound_loads == 0) model.fail($sformatf("%s: no Load ran beside the traffic", what));
  endtask

  // Page streams on a few cores with prefetching on for their partitions.
  // PF_CTRL is the one register that the bound lets the test write under
  // traffic, because it reaches no bank.
  task automatic bound_pf_setup(string what, bit [NUM_CORES-1:0] allowed, logic [APB_DATA_WIDTH-1:0] core_part);
    stream_core_part = core_part;
    page_streams(what, $urandom_range(2, 3), allowed, '{fresh_page()}, PAGE_LINES - 1, 20, 60);
    stream_pf_setup(what, 32, 0);
  endtask

  task automatic bound_pf_writes(string what);
    pf_writes_on = 1;
    fork
      pf_write_thread(what, 300, 2000, 32);
    join_none
  endtask

  function void bound_pf_stop(string what);
    pf_writes_on = 0;
    page_streams_stop();
    $display("tb: %s: %0d page stream reads", what, page_reads());
  endfunction

  // One core's response buffer kept full while the others hit its lines
  task test_bound_rsp_full();
    pool_t pool;
    pool_t pools[NUM_CORES];
    string what;
    what = "bound_rsp_full";
    wait_idle();
    check_first_access();
    lock_set(16'h0003);
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    bound_stash_setup(what);
    bound_pf_setup(what, 8'hFE, 32'h0);
    bound_begin(what);

    // Put every line in bank 0, so that core 0 can have more transactions
    // there than its eight response slots of the bank
    for (int i = 0; i < 40; i++) pool.push_back(fresh_line(i % cfg.sets, 0));
    foreach (pools[c]) pools[c] = pool;
    l1[0].store_pct_override = 70;
    $display("tb: %s: core 0 returns rsp down credits only 20 of every 220 cycles, all cores on %0d shared lines of bank 0",
             what, pool.size());
    bound_stash_feed(pool);
    bound_pf_writes(what);
    bound_traffic_on = 1;
    fork
      hold_credits(0, 200, 20);
      begin
        run_pools(pools);
        stash_feed_on = 0;
        bound_traffic_on = 0;
      end
      bound_load_feed(what, pool, '{0, 1}, 400);
    join
    bound_pf_stop(what);
    l1[0].store_pct_override = -1;
    $display("tb: %s: core 0 %0d grants, %0d snoops, the other cores %0d grants", what, l1[0].n_grants,
             l1[0].n_snoops, sum_grants() - l1[0].n_grants);
    $display("tb: %s: at most %0d transactions of core 0 waited for an answer from bank 0 while the L2 held no credit of it, against eight response slots",
             what, most_waiting[0]);
    if (most_waiting[0] <= RSP_LINES_PER_CORE)
      model.fail($sformatf("%s: core 0 never had more than %0d transactions in bank 0, so its response slots there never ran out",
                           what, RSP_LINES_PER_CORE));
    bound_end(what);
    pf_counters_check(what);
    set_irq_enable(32'h0);
  endtask

  function longint sum_grants();
    longint s;
    s = 0;
    foreach (l1[c]) s += l1[c].n_grants;
    return s;
  endfunction

  // The writeback buffer kept full by dirty evictions from four partitions,
  // with a set and way Flush among them
  task test_bound_wb_full();
    pool_t pools[NUM_CORES];
    pool_t parts[4];
    string what;
    bit completed;
    longint writes_before;
    what = "bound_wb_full";
    wait_idle();
    check_first_access();

    // Configure four partitions of eight ways, two cores each
    wr(R_CORE_PART, 32'h3322_1100);
    wr(R_WAY_MASK + 12'h0, 32'h0000_00FF);
    wr(R_WAY_MASK + 12'h4, 32'h0000_FF00);
    wr(R_WAY_MASK + 12'h8, 32'h0000_0FF0);
    wr(R_WAY_MASK + 12'hC, 32'h0000_F00F);
    lock_set(16'h0101);
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    bound_stash_setup(what);
    bound_pf_setup(what, 8'hFF, 32'h3322_1100);
    bound_begin(what);

    // Build 64 lines per partition over two sets of every bank, twice what
    // the ways of those sets can hold
    for (int p = 0; p < 4; p++)
      for (int i = 0; i < 64; i++) parts[p].push_back(fresh_line(1 + i % 2, (i / 2) % NUM_BANKS));
    foreach (pools[c]) pools[c] = parts[c/2];
    foreach (parts[p]) mnt_universe = {mnt_universe, parts[p]};
    writes_before = mem_writes();
    $display("tb: %s: stores on 256 lines in two sets per bank, write responses up to %0d cycles late", what,
             cfg.mem_b_delay_max);
    bound_stash_feed(mnt_universe);
    bound_pf_writes(what);
    bound_traffic_on = 1;
    fork
      begin
        run_pools(pools);
        stash_feed_on = 0;
        bound_traffic_on = 0;
      end
      begin
        wait_cycles(3000);
        mnt_run(mnt_sw_cmd(MNT_FLUSH, 1, 2, 0, WAYS - 1, 4'hF), completed);
        bound_load_feed(what, mnt_universe, '{0, 1, 2, 3}, 600);
      end
    join
    bound_pf_stop(what);
    $display("tb: %s: %0d lines written to memory", what, mem_writes() - writes_before);
    if (mem_writes() - writes_before < 200)
      model.fail($sformatf("%s: only %0d memory writes, so the writeback buffer was not kept busy", what,
                           mem_writes() - writes_before));
    bound_end(what);
    pf_counters_check(what);
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    set_irq_enable(32'h0);
  endtask

  // One partition starved of tokens while idle partitions lend spare ones
  task test_bound_tokens();
    pool_t pools[NUM_CORES];
    pool_t hot;
    string what;
    logic [APB_DATA_WIDTH-1:0] misses[4];
    longint t0;
    what = "bound_tokens";
    wait_idle();
    check_first_access();

    // Partition 1 at 4 lines per 1024 cycles, 2 at 32, 3 at 64 and idle
    wr(R_CORE_PART, 32'h3300_2110);
    wr(R_BW_BURST + 12'h4, 32'd2);
    wr(R_BW_RATE + 12'h4, 32'd4);
    wr(R_BW_BURST + 12'h8, 32'd4);
    wr(R_BW_RATE + 12'h8, 32'd32);
    wr(R_BW_BURST + 12'hC, 32'd4);
    wr(R_BW_RATE + 12'hC, 32'd64);
    for (int p = 0; p < 4; p++) wr(R_MISS_COUNT + 12'(4 * p), 32'h0);
    lock_set(16'h0003);
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    bound_stash_setup(what);
    bound_pf_setup(what, 8'hF1, 32'h3300_2110);
    bound_begin(what);
    if (env_stated[T_TOKEN] < 256)
      model.fail($sformatf("%s: stated T_K %0d, but partition 1 gains one token every 256 cycles", what,
                           env_stated[T_TOKEN]));

    // Streams of misses from partitions 1 and 2, hits from partition 0 and 3
    hot = shared_pool(16);
    foreach (pools[c]) pools[c] = hot;
    for (int c = 1; c <= 3; c++) begin
      int n;
      n = (c + 16) << 17;
      l1[c].stream_base = line_addr_t'(n);
      l1[c].stream_count = 0;
      l1[c].stream_on = 1;
    end
    $display("tb: %s: cores 1 and 2 (partition 1) and 3 (partition 2) stream misses, the others work on 16 lines",
             what);
    t0 = model.cycle;
    bound_stash_feed(hot);
    bound_pf_writes(what);
    bound_traffic_on = 1;
    fork
      begin
        run_pools(pools);
        wait_cycles(20000);
        foreach (l1[c]) l1[c].stream_on = 0;
        stash_feed_on = 0;
        bound_traffic_on = 0;
      end
      bound_load_feed(what, hot, '{1, 3}, 2000);
    join
    bound_pf_stop(what);
    for (int p = 0; p < 4; p++) rd(R_MISS_COUNT + 12'(4 * p), misses[p]);
    $display("tb: %s: misses per partition over %0d cycles: %0d %0d %0d %0d", what, model.cycle - t0, misses[0],
             misses[1], misses[2], misses[3]);
    if (misses[1] == 0) model.fail($sformatf("%s: partition 1 completed no miss", what));
    if (misses[1] > (model.cycle - t0) * 100 / 1024 + 40)
      model.fail($sformatf("%s: partition 1 read %0d lines, more than its rate and every spare token allow", what,
                           misses[1]));
    bound_end(what);
    pf_counters_check(what);
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    set_irq_enable(32'h0);
  endtask

  // Set and way Flushes on ways that misses of one set keep claiming
  task test_bound_mnt_claimed();
    string what;
    int bank, set, waited;
    longint worst, limit;
    what = "bound_mnt_claimed";
    waited = 0;
    bank = 1;
    set = 6;
    wait_idle();
    check_first_access();

    // Cores 1 and 2 in partition 1 with three ways, so that their two misses
    // keep two of the three claimed and never all three
    wr(R_CORE_PART, 32'h0000_0110);
    wr(R_WAY_MASK + 12'h4, 32'h0000_0070);
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    bound_stash_setup(what);
    bound_pf_setup(what, 8'hF9, 32'h0000_0110);
    bound_begin(what);
    limit = bound_life(TRK_ENTRIES - 1);
    $display("tb: %s: cores 1 and 2 miss on set %0d of bank %0d, one miss each in flight, in a mask of ways 4 to 6",
             what, set, bank);
    for (int c = 1; c <= 2; c++) begin
      l1[c].stream_set = set;
      l1[c].stream_bank = bank;
      l1[c].stream_tag = 1000 * c;
      l1[c].stream_on = 1;
      l1[c].random_on = 1;
    end
    foreach (l1[c]) if (stream_cores[c]) l1[c].random_on = 1;
    bound_stash_feed(shared_pool(16));
    bound_pf_writes(what);
    wait_cycles(2000);

    // Each Flush must complete within 6 L for its wait and L for its own life
    worst = 0;
    for (int i = 0; i < 12; i++) begin
      mnt_cmd_t m;
      bit completed;
      longint t0, took;
      m = mnt_sw_cmd(MNT_FLUSH, set, set, 4 + i % 3, 4 + i % 3, 4'(1) << bank);
      t0 = model.cycle;
      mnt_run_bounded(m, 7 * limit, completed, took);
      if (took > worst) worst = took;
      if (took > 60) waited++;
      if (!completed) break;
      wait_cycles($urandom_range(50, 200));
    end
    stash_feed_on = 0;
    bound_pf_stop(what);
    foreach (l1[c]) begin
      l1[c].stream_on = 0;
      l1[c].random_on = 0;
      l1[c].stream_set = -1;
    end
    $display("tb: %s: worst set and way Flush %0d cycles from START to MNT_DONE, bound %0d (6 L + L)", what, worst,
             7 * limit);
    $display("tb: %s: %0d of 12 Flushes took over 60 cycles, so they found their way claimed", what, waited);
    if (waited == 0) model.fail($sformatf("%s: no Flush found its way claimed, so the case was not reached", what));
    bound_end(what);
    pf_counters_check(what);
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    set_irq_enable(32'h0);
  endtask

  // Start a command and wait for MNT_DONE up to a limit
  task automatic mnt_run_bounded(mnt_cmd_t m, longint limit, output bit completed, output longint took);
    logic [APB_DATA_WIDTH-1:0] status, count;
    longint t0;
    mnt_program(m);
    t0 = model.cycle;
    wr(R_MNT_CTRL, mnt_ctrl_word(m.op, m.range, 1));
    completed = 0;
    while (model.cycle - t0 <= limit) begin
      next_cycle();
      if (apb_vif.irq === 1'b1) begin
        completed = 1;
        break;
      end
    end
    took = model.cycle - t0;
    if (!completed) begin
      model.fail($sformatf("%s: no MNT_DONE within %0d cycles of START", mnt_name(m), limit));
      return;
    end
    rd(R_MNT_STATUS, status);
    rd(R_MNT_COUNT, count);
    if (status[1:0] != 2'b10 || count != 1)
      model.fail($sformatf("%s: MNT_STATUS 0x%08h and MNT_COUNT %0d at MNT_DONE", mnt_name(m), status, count));
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    $display("tb: [%0d] %s done %0d cycles after START", model.cycle, mnt_name(m), took);
  endtask

  `include "gw_tb_claimed_cases.svh"
