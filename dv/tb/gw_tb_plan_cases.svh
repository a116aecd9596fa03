// Reset, way mask and shared error cases

  localparam logic [APB_ADDR_WIDTH-1:0] PLAN_MASK_REG = 12'h11C;
  localparam logic [APB_DATA_WIDTH-1:0] PLAN_MASK_RESET = 32'h0000FFFF;

  // One APB transfer whose setup phase is driven with the reset release, so
  // call it in the same time step as reset_dut returns
  task automatic apb_first(string what, bit write, logic [APB_ADDR_WIDTH-1:0] addr,
                           logic [APB_DATA_WIDTH-1:0] wdata, output logic [APB_DATA_WIDTH-1:0] rdata);
    longint setup;
    int waited;
    bit ready;
    apb_vif.psel <= 1'b1;
    apb_vif.penable <= 1'b0;
    apb_vif.pwrite <= write;
    apb_vif.paddr <= addr;
    apb_vif.pwdata <= wdata;
    apb_vif.pstrb <= write ? 4'hF : 4'h0;
    setup = model.cycle + 1;
    @(posedge apb_vif.clk);
    if (sys_vif.rst_n !== 1'b1) model.fail($sformatf("%s: setup phase not in the first cycle after reset", what));
    apb_vif.penable <= 1'b1;
    waited = 0;
    ready = 0;
    do begin
      @(posedge apb_vif.clk);
      waited++;
      if (apb_vif.pready === 1'b1) ready = 1;
    end while (!ready && waited < apb.timeout);
    rdata = apb_vif.prdata;
    if (!ready) model.fail($sformatf("%s: no PREADY for the %s of 0x%03h", what, write ? "write" : "read", addr));
    else if (apb_vif.pslverr === 1'b1)
      model.fail($sformatf("%s: %s of 0x%03h in the first cycle after reset answered PSLVERR", what,
                           write ? "write" : "read", addr));
    else if (waited != 1)
      model.fail($sformatf("%s: %0d wait states in the first transfer after reset, expected none", what,
                           waited - 1));
    apb.idle();
    $display("tb: %s: %s of 0x%03h set up at cycle %0d, %0d cycles to PREADY, data 0x%08h", what,
             write ? "write" : "read", addr, setup, waited, write ? wdata : rdata);
  endtask

  // Read in the first cycle, then write in the first cycle of the next reset
  task apb_first_round(string what, bit traffic, pool_t pool);
    logic [APB_DATA_WIDTH-1:0] value, mask;
    bit ok;

    // Leave a value other than the reset one
    mask = 32'(16'($urandom_range(1, 16'hFFFE)));
    reg_write(PLAN_MASK_REG, mask, ok);

    // Read the reset value in the first cycle
    if (traffic) start_plan_traffic(pool);
    reset_dut(6);
    apb_first(what, 0, PLAN_MASK_REG, '0, value);
    if (value !== PLAN_MASK_RESET)
      model.fail($sformatf("%s: WAY_MASK7 reads 0x%08h in the first cycle after reset, expected 0x%08h", what,
                           value, PLAN_MASK_RESET));
    wait_idle();
    check_first_access();

    // Write in the first cycle and read it back
    if (traffic) start_plan_traffic(pool);
    reset_dut(6);
    apb_first(what, 1, PLAN_MASK_REG, mask, value);
    reg_read(PLAN_MASK_REG, value);
    if (value !== mask)
      model.fail($sformatf("%s: WAY_MASK7 reads 0x%08h after a write of 0x%08h in the first cycle", what,
                           value, mask));
    wait_idle();
    check_first_access();
    reg_write(PLAN_MASK_REG, PLAN_MASK_RESET, ok);
  endtask

  task start_plan_traffic(pool_t pool);
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
      l1[c].random_on = cfg.active[c];
    end
    wait_cycles(400 + $urandom_range(400));
    foreach (l1[c]) l1[c].random_on = 0;
    $display("tb: reset in mid-traffic at cycle %0d", model.cycle);
  endtask

  task test_apb_first_cycle();
    string what;
    pool_t pool;
    what = "apb_first_cycle";
    wait_idle();
    check_first_access();
    pool = shared_pool(12);
    $display("tb: reset released alone");
    apb_first_round(what, 0, pool);
    $display("tb: reset in mid-traffic");
    apb_first_round(what, 1, pool);
    $display("tb: traffic after the resets");
    run_random(pool);
  endtask

  // Memory writes of a group of lines since a cycle
  function int writes_of(line_addr_t lines[$], longint from);
    longint first;
    int n;
    n = 0;
    foreach (lines[i]) n += mem_count(1, lines[i], from, first);
    return n;
  endfunction

  // Store a line from a core and write it back to the L2, so it is dirty
  // there with no L1 copy
  task make_dirty(int core, line_addr_t a);
    op(core, OP_STORE, a);
    wait_idle();
    op(core, OP_EVICT, a);
    wait_idle();
  endtask

  // Narrow partition 1 from ways 8 to 15 to ways 12 to 15 while four of its
  // misses are in flight. Every line is kept dirty, so each eviction shows up
  // as a memory write that names the victim.
  task test_way_mask_shrink();
    string what;
    line_addr_t low[$], mid[$], high[$], early[$], late[$], survivors[$];
    longint t0, t1, t_mask, first;
    int early_mid, late_count, rounds, seen, in_flight;
    what = "way_mask_shrink";
    case_start();
    for (int c = 0; c < 4; c++) set_partition(c, 1);

    // Fill the set way by way with dirty lines
    for (int w = 0; w < WAYS; w++) begin
      line_addr_t a;
      a = fresh_line(case_set, case_bank);
      set_way_mask(1, WAYS'(1) << w);
      make_dirty(w % 4, a);
      if (w < 8) low.push_back(a);
      else if (w < 12) mid.push_back(a);
      else high.push_back(a);
    end
    wait_cycles(300);
    $display("tb: set %0d of bank %0d filled with %0d dirty lines, one per way", case_set, case_bank, WAYS);

    // Start four misses under the old mask
    set_way_mask(1, 16'hFF00);
    t0 = model.cycle;
    for (int c = 0; c < 4; c++) begin
      early.push_back(fresh_line(case_set, case_bank));
      op(c, OP_STORE, early[c]);
    end

    // Narrow the mask once their refills are on the way
    rounds = 0;
    do begin
      wait_cycles(1);
      rounds++;
      seen = 0;
      foreach (early[i]) if (mem_count(0, early[i], t0, first) > 0) seen++;
    end while (seen < early.size() && rounds < 2000);
    if (seen < early.size())
      model.fail($sformatf("%s: only %0d of %0d early misses read memory in %0d cycles", what, seen,
                           early.size(), rounds));
    $display("tb: misses of partition 1 in flight at cycle %0d, narrowing its mask to 0xf000", model.cycle);
    t_mask = model.cycle;
    set_way_mask(1, 16'hF000);
    wait_idle();

    // Check that the write landed before the early grants
    in_flight = 0;
    foreach (early[i]) begin
      tb_event_t found[$];
      grants_of(i, early[i], t0, found);
      if (found.size() > 0 && found[0].cycle > t_mask + 2) in_flight++;
    end
    if (in_flight == 0)
      model.fail($sformatf("%s: corner not reached, every early miss was granted before the mask write", what));
    foreach (early[i]) op(i, OP_EVICT, early[i]);
    wait_idle();
    wait_cycles(300);

    // Check the victims of the early misses
    if (writes_of(low, t0) != 0)
      model.fail($sformatf("%s: %0d lines of ways 0 to 7 written back by misses under mask 0xff00", what,
                           writes_of(low, t0)));
    if (writes_of(mid, t0) + writes_of(high, t0) != early.size())
      model.fail($sformatf("%s: %0d victims written back for %0d misses of dirty lines", what,
                           writes_of(mid, t0) + writes_of(high, t0), early.size()));
    early_mid = writes_of(mid, t0);
    foreach (mid[i]) if (mem_count(1, mid[i], t0, first) == 0) survivors.push_back(mid[i]);
    $display("tb: early misses took %0d ways of 8 to 11 and %0d of 12 to 15", early_mid,
             writes_of(high, t0));

    // Run eight misses under the new mask, one at a time. Every line of the
    // set is dirty, so the one memory write during each miss names its
    // victim, which must sit in a way of the new mask.
    t1 = model.cycle;
    for (int i = 0; i < 8; i++) begin
      line_addr_t victims[$];
      longint t_miss;
      t_miss = model.cycle;
      late.push_back(fresh_line(case_set, case_bank));
      make_dirty(i % 4, late[i]);
      wait_cycles(100);
      foreach (low[k]) if (mem_count(1, low[k], t_miss, first) > 0) victims.push_back(low[k]);
      foreach (mid[k]) if (mem_count(1, mid[k], t_miss, first) > 0) victims.push_back(mid[k]);
      foreach (high[k]) if (mem_count(1, high[k], t_miss, first) > 0) victims.push_back(high[k]);
      foreach (early[k]) if (mem_count(1, early[k], t_miss, first) > 0) victims.push_back(early[k]);
      for (int k = 0; k < i; k++) if (mem_count(1, late[k], t_miss, first) > 0) victims.push_back(late[k]);
      if (victims.size() != 1)
        model.fail($sformatf("%s: late miss %0d of line 0x%0h wrote back %0d lines of the set, expected one victim",
                             what, i, late[i], victims.size()));
      foreach (victims[k]) begin
        bit allowed;
        allowed = 0;
        foreach (high[j]) if (high[j] == victims[k]) allowed = 1;
        foreach (late[j]) if (late[j] == victims[k]) allowed = 1;
        foreach (early[j]) if (early[j] == victims[k]) allowed = 1;
        foreach (survivors[j]) if (survivors[j] == victims[k]) allowed = 0;
        if (!allowed)
          model.fail($sformatf("%s: late miss %0d of line 0x%0h under mask 0xf000 evicted line 0x%0h, which sits in ways 0 to 11",
                               what, i, late[i], victims[k]));
      end
    end
    wait_cycles(300);

    // Only ways 12 to 15 may have changed
    if (writes_of(low, t1) != 0 || writes_of(survivors, t1) != 0)
      model.fail($sformatf("%s: misses under mask 0xf000 evicted %0d lines of ways 0 to 7 and %0d of ways 8 to 11",
                           what, writes_of(low, t1), writes_of(survivors, t1)));
    if (writes_of(early, t1) > early.size() - early_mid)
      model.fail($sformatf("%s: misses under mask 0xf000 evicted %0d early lines, but only %0d of them sit in ways 12 to 15",
                           what, writes_of(early, t1), early.size() - early_mid));
    late_count = writes_of(high, t1) + writes_of(early, t1) + writes_of(late, t1);
    if (late_count != late.size())
      model.fail($sformatf("%s: %0d victims written back for %0d misses under mask 0xf000", what, late_count,
                           late.size()));
    $display("tb: late misses evicted %0d lines of ways 12 to 15", late_count);

    // Lines kept in ways 0 to 11 still hit, and so do the early lines that
    // took ways 8 to 11 under the old mask, which no late miss may evict
    t1 = model.cycle;
    foreach (low[i]) op(7, OP_LOAD, low[i]);
    foreach (survivors[i]) op(6, OP_LOAD, survivors[i]);
    foreach (early[i]) op(5, OP_LOAD, early[i]);
    wait_idle();
    begin
      int early_hits;
      early_hits = 0;
      foreach (early[i]) if (mem_count(0, early[i], t1, first) == 0) early_hits++;
      if (early_hits < early_mid)
        model.fail($sformatf("%s: %0d early lines still hit, but %0d of them took ways 8 to 11, outside the new mask",
                             what, early_hits, early_mid));
      $display("tb: %0d early lines still hit, %0d of them in ways 8 to 11", early_hits, early_mid);
    end
    foreach (early[i]) op(5, OP_EVICT, early[i]);
    wait_idle();
    foreach (low[i])
      if (mem_count(0, low[i], t1, first) != 0)
        model.fail($sformatf("%s: line 0x%0h of ways 0 to 7 missed", what, low[i]));
    foreach (survivors[i])
      if (mem_count(0, survivors[i], t1, first) != 0)
        model.fail($sformatf("%s: line 0x%0h of ways 8 to 11 missed after the mask was narrowed", what,
                             survivors[i]));
    foreach (low[i]) op(7, OP_EVICT, low[i]);
    foreach (survivors[i]) op(6, OP_EVICT, survivors[i]);
    wait_idle();

    // Read every line again, so the scoreboard checks that none was lost
    foreach (mid[i]) op(5, OP_LOAD, mid[i]);
    foreach (high[i]) op(5, OP_LOAD, high[i]);
    foreach (early[i]) op(4, OP_LOAD, early[i]);
    foreach (late[i]) op(4, OP_LOAD, late[i]);
    wait_idle();
    set_way_mask(1, '1);
    $display("tb: every line of the case read back");
    case_end(what);
  endtask

  // A line shared by two cores gets a double-bit error, then two more cores
  // read it and get DataS with the error flag
  task test_error_data_shared();
    string what;
    line_addr_t a;
    int beat, word;
    longint t0, first;
    tb_event_t found[$];
    what = "error_data_shared";
    case_start();
    a = fresh_line($urandom_range(cfg.sets - 1), 1 + $urandom_range(2));
    beat = $urandom_range(1);
    word = $urandom_range(WORDS_PER_BEAT - 1);

    // Share the line between cores 0 and 1
    op(0, OP_LOAD, a);
    wait_idle();
    op(1, OP_LOAD, a);
    wait_idle();
    if (model.state_of(0, a) != L1_S || model.state_of(1, a) != L1_S)
      model.fail($sformatf("%s: line 0x%0h not shared by cores 0 and 1", what, a));
    wait_cycles(20);
    inject_double(a, beat, word);
    $display("tb: shared line 0x%0h in the L2 with a double-bit error in word %0d of beat %0d", a, word, beat);

    // Read it from two more cores
    for (int c = 2; c < 4; c++) begin
      t0 = model.cycle;
      op(c, OP_LOAD, a);
      wait_idle();
      grants_of(c, a, t0, found);
      if (found.size() != 1)
        model.fail($sformatf("%s: core %0d got %0d grants for line 0x%0h, expected one", what, c,
                             found.size(), a));
      else if (found[0].op != int'(RSPDN_DATA_S) || !found[0].err)
        model.fail($sformatf("%s: core %0d got %s%s for shared line 0x%0h, expected DATA_S with the error flag",
                             what, c, grant_name(found[0].op), found[0].err ? " (error)" : "", a));
      if (model.state_of(c, a) != L1_I)
        model.fail($sformatf("%s: core %0d holds line 0x%0h after an error grant", what, c, a));
      if (mem_count(0, a, t0, first) != 0)
        model.fail($sformatf("%s: line 0x%0h read from memory, but a line with a data error stays in place",
                             what, a));
      $display("tb: core %0d load of shared line 0x%0h answered %s%s", c, a,
               found.size() > 0 ? grant_name(found[0].op) : "nothing",
               found.size() > 0 && found[0].err ? " with the error flag" : "");
    end
    check_uncorr_log(what, a, 1);

    // The sharers keep their copies
    if (model.state_of(0, a) != L1_S || model.state_of(1, a) != L1_S)
      model.fail($sformatf("%s: cores 0 and 1 lost their copies of line 0x%0h", what, a));
    op(0, OP_EVICT, a);
    op(1, OP_EVICT, a);
    wait_idle();
    case_end(what);
  endtask
