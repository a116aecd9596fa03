// Way locking cases

  // Line kinds before a Load
  localparam int LK_ABSENT = 0;
  localparam int LK_CLEAN = 1;
  localparam int LK_SHARED = 2;
  localparam int LK_DIRTY = 3;
  localparam int LK_MODIFIED = 4;
  localparam int LK_DIRTY_MODIFIED = 5;

  int lock_core_part[NUM_CORES];

  function bit lock_test();
    return cfg.test.len() > 5 && cfg.test.substr(0, 4) == "lock_";
  endfunction

  function void lock_preset();
    if (!lock_test()) return;
    cfg.log_events = 1;
    cfg.evict_permille = 0;
    cfg.snp_keep_pct = 100;
    cfg.max_cycles = 1500000;
    case (cfg.test)
      "lock_traffic": begin
        cfg.evict_permille = 20;
        cfg.snp_keep_pct = 50;
        cfg.store_pct = 40;
        cfg.ops_per_core = 250;
      end
      default: ;
    endcase
  endfunction

  task run_lock(output bit known);
    known = 1;
    case (cfg.test)
      "lock_regs": test_lock_regs();
      "lock_load_absent": test_lock_load_kind(LK_ABSENT);
      "lock_load_clean": test_lock_load_kind(LK_CLEAN);
      "lock_load_dirty": test_lock_load_kind(LK_DIRTY);
      "lock_load_modified": test_lock_load_kind(LK_MODIFIED);
      "lock_load_in_locked": test_lock_load_in_locked();
      "lock_over_capacity": test_lock_over_capacity();
      "lock_short_mask": test_lock_short_mask();
      "lock_retired": test_lock_retired();
      "lock_refill_error": test_lock_refill_error();
      "lock_move_uncorr": test_lock_move_uncorr();
      "lock_write_in_flight": test_lock_write_in_flight();
      "lock_stream": test_lock_stream();
      "lock_flush_all": test_lock_flush_all();
      "lock_traffic": test_lock_traffic();
      default: known = 0;
    endcase
    if (known) model.lock.summary();
  endtask

  // Start from the state reset_dut leaves: one line per core in partition 0
  task automatic lock_begin();
    wait_idle();
    check_first_access();
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    model.lock.clear();
    foreach (lock_core_part[c]) lock_core_part[c] = 0;
    for (int c = 0; c < NUM_CORES; c++) model.lock.install(make_line(7, c, c % NUM_BANKS), 0);
    lock_occupancy_base();
    for (int p = 0; p < NUM_PARTS; p++)
      if (model.lock.base[p] != 0)
        model.fail($sformatf("OCCUPANCY%0d differs from the lines the first loads installed by %0d", p,
                             model.lock.base[p]));
    lock_replaced_clear();
  endtask

  task automatic lock_core_parts(logic [APB_DATA_WIDTH-1:0] value);
    wr(R_CORE_PART, value);
    foreach (lock_core_part[c]) lock_core_part[c] = int'(value[4*c+:3]);
    wait_cycles(3);
  endtask

  // Put a line into one of the kinds, installed by core
  task automatic lock_prepare(line_addr_t a, int kind, int core);
    case (kind)
      LK_CLEAN: begin
        op(core, OP_LOAD, a);
        wait_idle();
        op(core, OP_EVICT, a);
      end
      LK_SHARED: op(core, OP_LOAD, a);
      LK_DIRTY: begin
        op(core, OP_STORE, a);
        wait_idle();
        op(core, OP_EVICT, a);
      end
      LK_MODIFIED: op(core, OP_STORE, a);
      LK_DIRTY_MODIFIED: begin
        op(core, OP_STORE, a);
        wait_idle();
        op(core, OP_EVICT, a);
        wait_idle();
        op(core, OP_STORE, a);
      end
      default: ;
    endcase
    wait_idle();
    if (kind != LK_ABSENT && !model.lock.present(a)) model.lock.install(a, lock_core_part[core]);
  endtask

  // Run a command with the interrupt enabled for MNT_DONE only, because the
  // error checks leave IRQ_ENABLE at other values
  task automatic lock_mnt_run(mnt_cmd_t m, output bit completed);
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(m, completed);
  endtask

  // Snoops of any kind to any core for a line since a cycle
  function int lock_snoops(line_addr_t a, longint from);
    int n;
    n = 0;
    for (int c = 0; c < NUM_CORES; c++)
      n += snoop_count(c, a, from, FWD_SNP_INV) + snoop_count(c, a, from, FWD_SNP_SHARED);
    return n;
  endfunction

  // Read lines from a core that holds none of them and count their memory
  // reads, then drop the copies again
  task automatic lock_read_all(pool_t lines, int core, output int missed[$]);
    longint t, first;
    missed.delete();
    foreach (lines[i]) begin
      t = model.cycle;
      op(core, OP_LOAD, lines[i]);
      wait_idle();
      if (mem_count(0, lines[i], t, first) != 0) missed.push_back(i);
      op(core, OP_EVICT, lines[i]);
      wait_idle();
    end
  endtask

  task automatic lock_expect_hits(pool_t lines, int core, string what);
    int missed[$];
    lock_read_all(lines, core, missed);
    foreach (missed[i])
      model.fail($sformatf("%s: line 0x%0h read from memory, so it had left the L2", what, lines[missed[i]]));
    $display("tb: %s: %0d of %0d lines still in the L2", what, lines.size() - missed.size(), lines.size());
  endtask

  // Stream misses of one core into the sets of the lines, count lines per set
  task automatic lock_stream_sets(pool_t lines, int core, int count);
    bit seen[int];
    foreach (lines[i]) begin
      int key;
      key = line_bank(lines[i]) * cfg.sets + set_of(lines[i]);
      if (seen.exists(key)) continue;
      seen[key] = 1;
      for (int k = 0; k < count; k++) begin
        line_addr_t x;
        x = fresh_line(set_of(lines[i]), line_bank(lines[i]));
        op(core, OP_LOAD, x);
        op(core, OP_EVICT, x);
      end
      wait_idle();
    end
    $display("tb: %0d misses streamed into each of %0d sets", count, seen.size());
  endtask

  // Memory traffic of lines since a cycle
  function void lock_no_mem(pool_t lines, longint from, string what);
    longint first;
    foreach (lines[i]) begin
      int r, w;
      r = mem_count(0, lines[i], from, first);
      w = mem_count(1, lines[i], from, first);
      if (r != 0 || w != 0)
        model.fail($sformatf("%s: line 0x%0h read %0d and written %0d times at the memory port", what, lines[i], r, w));
    end
  endfunction

  task automatic lock_expect_short(bit seen, bit expected, string what);
    if (seen != expected)
      model.fail($sformatf("%s: MNT_STATUS.LOAD_SHORT %0d, expected %0d", what, seen, expected));
  endtask

  // Register rules of way locking
  task test_lock_regs();
    logic [APB_DATA_WIDTH-1:0] v;
    bit taken, completed, short_seen;
    longint count;
    line_addr_t x;
    lock_begin();

    $display("tb: reset values");
    rd(R_ID, v);
    if (v !== ID_VALUE) model.fail($sformatf("ID reads 0x%08h, expected 0x%08h", v, ID_VALUE));
    rd(R_WAY_LOCK, v);
    if (v !== 32'h0) model.fail($sformatf("WAY_LOCK reads 0x%08h after reset", v));
    rd(R_LOCK_REPLACED, v);
    if (v !== 32'h0) model.fail($sformatf("LOCK_REPLACED reads 0x%08h after reset", v));
    rd(R_MNT_STATUS, v);
    if (v[MNT_STATUS_LOAD_SHORT]) model.fail("MNT_STATUS.LOAD_SHORT set after reset");

    $display("tb: WAY_LOCK refusals with every mask at 0xFFFF");
    lock_write(32'h0000_FFFF, taken, "every way locked");
    lock_write(32'h0000_FFFE, taken, "way 0 left unlocked");
    lock_write(32'hFFFF_0003, taken, "bits 31:16 are reserved");
    way_mask_write(1, 32'h0000_0003, taken, "mask of locked ways only");
    way_mask_write(1, 32'h0000_0000, taken, "mask of zero");
    way_mask_write(1, 32'h0000_0007, taken, "one unlocked way in the mask");
    lock_write(32'h0000_0007, taken, "partition 1 left without an unlocked way");
    lock_write(32'h0000_0006, taken, "partition 1 keeps way 0");
    way_mask_write(7, 32'h0000_8000, taken, "unused partition 7 on way 15");
    lock_write(32'h0000_8006, taken, "unused partition 7 left without an unlocked way");
    way_mask_write(7, 32'h0000_C000, taken, "partition 7 on ways 14 and 15");
    lock_write(32'h0000_8006, taken, "partition 7 keeps way 14");
    way_mask_write(7, 32'h0000_8000, taken, "partition 7 on locked way 15 only");
    way_mask_write(0, 32'h0001_0006, taken, "partition 0 on locked ways, reserved bit set");
    way_mask_write(0, 32'h0000_FFFF, taken, "partition 0 back to every way");
    lock_write(32'h0, taken, "everything unlocked");
    for (int p = 1; p < NUM_PARTS; p++) way_mask_set(p, 16'hFFFF);

    $display("tb: MNT_CTRL with OP 4 and PART");
    x = fresh_line(3, 1);
    wr(R_MNT_START_LO, addr_lo(x));
    wr(R_MNT_START_HI, addr_hi(x));
    wr(R_MNT_END_LO, addr_lo(x));
    wr(R_MNT_END_HI, addr_hi(x));
    wr(R_MNT_SET_RANGE, 32'h0000_0000);
    wr(R_MNT_WAY_RANGE, 32'h0001_0F00);
    for (int o = 5; o <= 7; o++) wr_refused(R_MNT_CTRL, mnt_ctrl_word(o, RANGE_ADDR, 1), $sformatf("OP %0d", o));
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_LOAD, RANGE_SET_WAY, 1, 2), "Load by set and way");
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_LOAD, RANGE_ALL, 1, 2), "Load of the whole cache");
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_LOAD, 3, 1, 2), "Load with RANGE 3");
    rd(R_MNT_STATUS, v);
    if (v != 0) model.fail($sformatf("refused Load starts left MNT_STATUS 0x%08h", v));
    wr(R_MNT_CTRL, mnt_ctrl_word(MNT_LOAD, RANGE_ADDR, 0, 5));
    rd(R_MNT_CTRL, v);
    if (v !== mnt_ctrl_word(MNT_LOAD, RANGE_ADDR, 0, 5))
      model.fail($sformatf("MNT_CTRL reads 0x%08h after a write of 0x%08h", v, mnt_ctrl_word(MNT_LOAD, RANGE_ADDR, 0, 5)));
    wr(R_MNT_CTRL, 32'h0000_F8CB);
    rd(R_MNT_CTRL, v);
    if (v !== {21'b0, 3'b000, 2'b0, 2'b00, 1'b0, 3'b011})
      model.fail($sformatf("MNT_CTRL reads 0x%08h after a write of 0x0000F8CB, expected the reserved bits to read zero", v));
    wr(R_MNT_CTRL, 32'h0);
    rd(R_MNT_STATUS, v);
    if (v != 0) model.fail($sformatf("writes with START clear left MNT_STATUS 0x%08h", v));

    $display("tb: LOAD_SHORT is sticky until an accepted START");
    way_mask_set(2, 16'h00F0);
    lock_set(16'h0003);
    lock_load(x, x, 2, completed, short_seen);
    lock_expect_short(short_seen, 1, "Load into a partition without a locked way");
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(6, RANGE_ADDR, 1), "OP 6");
    rd(R_MNT_STATUS, v);
    if (!v[MNT_STATUS_LOAD_SHORT]) model.fail("a refused START cleared MNT_STATUS.LOAD_SHORT");
    wr_refused(R_MNT_STATUS, 32'h0, "MNT_STATUS is read-only");
    lock_mnt_run(mnt_addr_cmd(MNT_CLEAN, x, x), completed);
    if (mnt_last_status[MNT_STATUS_LOAD_SHORT]) model.fail("an accepted Clean START left MNT_STATUS.LOAD_SHORT set");

    $display("tb: LOCK_REPLACED is cleared by any write");
    lock_replaced_read(count);
    if (count != 0) model.fail($sformatf("LOCK_REPLACED reads %0d with nothing displaced", count));
    wr(R_LOCK_REPLACED, 32'h1234_5678);
    lock_replaced_read(count);
    if (count != 0) model.fail($sformatf("LOCK_REPLACED reads %0d after a write", count));

    $display("tb: refused writes while a Load runs");
    way_mask_set(1, 16'h0007);
    x = fresh_line(0, 0);
    lock_load_start(x, x + line_addr_t'(31), 1, 40);
    rd(R_MNT_STATUS, v);
    if (!v[0]) model.fail($sformatf("MNT_STATUS 0x%08h right after a Load START", v));
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_LOAD, RANGE_ADDR, 0, 3), "PART while BUSY");
    lock_write(32'h0000_0007, taken, "while a Load runs, partition 1 left without an unlocked way");
    begin
      logic [APB_DATA_WIDTH-1:0] status;
      lock_wait_done(200000, status);
      if (status[1:0] != 2'b10) model.fail($sformatf("MNT_STATUS 0x%08h after the Load", status));
    end
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    drain();
  endtask

  // Load of lines of one kind into partition 1 on locked ways 0 and 1
  task automatic test_lock_load_kind(int kind);
    pool_t lines;
    int holders[$];
    l1_state_e held[$];
    longint t0, miss_before, first;
    logic [APB_DATA_WIDTH-1:0] v;
    bit completed, short_seen;
    string what;
    line_addr_t base;
    lock_begin();
    what = cfg.test;
    way_mask_set(1, 16'h0007);
    lock_set(16'h0003);

    // Consecutive lines, one per set of each bank, installed by cores 0 to 3
    base = make_line(next_tag + 1, 0, 0);
    next_tag += 2;
    for (int i = 0; i < 16; i++) begin
      lines.push_back(base + line_addr_t'(i));
      holders.push_back(i % 4);
    end
    foreach (lines[i]) lock_prepare(lines[i], kind == LK_CLEAN && i % 2 == 1 ? LK_SHARED : kind, holders[i]);
    foreach (lines[i]) held.push_back(model.state_of(holders[i], lines[i]));
    lock_occupancy_check({what, ", before the Load"});
    rd(R_MISS_COUNT + 12'h4, v);
    miss_before = longint'(v);

    // Load them into partition 1
    t0 = model.cycle;
    lock_load(lines[0], lines[$], 1, completed, short_seen);
    if (!completed) return;
    lock_expect_short(short_seen, 0, what);
    foreach (lines[i]) begin
      line_addr_t none[$];
      load_kind_e k;
      k = model.lock.load_expect(lines[i], 2, 0, none);
      model.lock.load_apply(lines[i], 1, k, '0, 0);
      lock_cover_events[k == LOAD_REFILL ? LOCK_COVER_REFILL : LOCK_COVER_MOVE]++;
    end
    wait_cycles(20);

    // Check memory traffic, snoops and L1 states of the Load
    foreach (lines[i]) begin
      int reads, writes;
      reads = mem_count(0, lines[i], t0, first);
      writes = mem_count(1, lines[i], t0, first);
      if (reads != (kind == LK_ABSENT ? 1 : 0) || writes != 0)
        model.fail($sformatf("%s: line 0x%0h read %0d and written %0d times by the Load, expected %0d and 0", what,
                             lines[i], reads, writes, kind == LK_ABSENT ? 1 : 0));
      if (lock_snoops(lines[i], t0) != 0)
        model.fail($sformatf("%s: the Load snooped line 0x%0h", what, lines[i]));
      if (model.state_of(holders[i], lines[i]) != held[i])
        model.fail($sformatf("%s: core %0d copy of line 0x%0h went from %s to %s", what, holders[i], lines[i],
                             held[i].name(), model.state_of(holders[i], lines[i]).name()));
    end
    rd(R_MISS_COUNT + 12'h4, v);
    if (longint'(v) != miss_before)
      model.fail($sformatf("%s: MISS_COUNT1 went from %0d to %0d, Load refills are not misses", what, miss_before, v));
    lock_occupancy_check({what, ", after the Load"});
    lock_replaced_check(what);

    // A modified copy is written back into the locked way
    if (kind == LK_MODIFIED) begin
      foreach (lines[i]) op(holders[i], OP_STORE, lines[i]);
      wait_idle();
      foreach (lines[i]) op(holders[i], OP_EVICT, lines[i]);
      wait_idle();
      lock_no_mem(lines, t0, {what, ", PutM after the Load"});
    end

    // Fill every set with misses of partition 0, then read the lines again
    lock_stream_sets(lines, 5, 20);
    foreach (lines[i]) if (snoop_count(holders[i], lines[i], t0, FWD_SNP_INV) != 0)
      model.fail($sformatf("%s: line 0x%0h recalled from core %0d by misses after the Load", what, lines[i], holders[i]));
    lock_expect_hits(lines, 6, {what, ", after streaming misses"});

    // Empty the cache and check memory
    begin
      lock_mnt_run(mnt_all_cmd(MNT_FLUSH), completed);
      model.lock.flush_all();
      check_memory_holds_all(what);
      check_occupancy_zero(what);
    end
    drain();
  endtask

  // A Load of lines already in locked ways changes nothing
  task test_lock_load_in_locked();
    pool_t lines;
    longint t0;
    bit completed, short_seen;
    line_addr_t base;
    lock_begin();
    way_mask_set(1, 16'h0007);
    way_mask_set(2, 16'h000B);
    lock_set(16'h0003);
    base = make_line(next_tag + 1, 0, 0);
    next_tag += 2;
    for (int i = 0; i < 16; i++) lines.push_back(base + line_addr_t'(i));
    foreach (lines[i]) lock_prepare(lines[i], i % 3 == 0 ? LK_DIRTY : i % 3 == 1 ? LK_CLEAN : LK_ABSENT, i % 4);
    lock_load(lines[0], lines[$], 1, completed, short_seen);
    if (!completed) return;
    foreach (lines[i]) begin
      line_addr_t none[$];
      model.lock.load_apply(lines[i], 1, model.lock.load_expect(lines[i], 2, 0, none), '0, 0);
    end
    lock_occupancy_check("first Load");

    // The same lines again, into partition 1 and then partition 2
    for (int part = 1; part <= 2; part++) begin
      t0 = model.cycle;
      lock_load(lines[0], lines[$], part, completed, short_seen);
      if (!completed) return;
      lock_expect_short(short_seen, 0, $sformatf("second Load into partition %0d", part));
      foreach (lines[i]) begin
        line_addr_t none[$];
        load_kind_e k;
        k = model.lock.load_expect(lines[i], 2, 0, none);
        if (k != LOAD_IN_LOCKED) model.fail("lock_load_in_locked: the model lost a loaded line (testbench error)");
        model.lock.load_apply(lines[i], part, k, '0, 0);
      end
      lock_cover_events[LOCK_COVER_IN_LOCKED]++;
      lock_no_mem(lines, t0, $sformatf("Load into partition %0d of loaded lines", part));
      foreach (lines[i])
        if (lock_snoops(lines[i], t0) != 0) model.fail($sformatf("Load of a loaded line snooped line 0x%0h", lines[i]));
      lock_occupancy_check($sformatf("Load into partition %0d of lines loaded into partition 1", part));
      lock_replaced_check("Load of loaded lines");
    end
    lock_stream_sets(lines, 5, 20);
    lock_expect_hits(lines, 6, "loaded lines after streaming misses");
    drain();
  endtask

  // More lines of one set than locked ways: later Loads displace earlier ones
  task test_lock_over_capacity();
    pool_t lines;
    int holders[$];
    bit displaced[$];
    int displaced_n, missed[$];
    bit completed, short_seen;
    longint t0, first;
    lock_begin();
    way_mask_set(1, 16'h0007);
    lock_set(16'h0003);
    gw_tb_mem::b_delay_max = 150;

    // Five lines of bank 1, set 5, each dirty in the L2 and modified in an L1
    for (int i = 0; i < 5; i++) begin
      lines.push_back(fresh_line(5, 1));
      holders.push_back(i % 4);
      displaced.push_back(0);
    end
    foreach (lines[i]) lock_prepare(lines[i], LK_DIRTY_MODIFIED, holders[i]);

    // Load them one at a time
    foreach (lines[i]) begin
      line_addr_t candidates[$], victim;
      load_kind_e k;
      int found;
      t0 = model.cycle;
      k = model.lock.load_expect(lines[i], 2, 0, candidates);
      lock_load(lines[i], lines[i], 1, completed, short_seen);
      if (!completed) return;
      lock_expect_short(short_seen, 0, $sformatf("Load %0d of one set", i));
      wait_cycles(20);

      // Find the displaced line by its recall and writeback
      found = 0;
      foreach (lines[j]) begin
        int recalls, writes;
        if (j == i) continue;
        recalls = snoop_count(holders[j], lines[j], t0, FWD_SNP_INV);
        writes = mem_count(1, lines[j], t0, first);
        if (recalls == 0 && writes == 0) continue;
        found++;
        victim = lines[j];
        displaced[j] = 1;
        if (candidates.size() == 0 || !(lines[j] inside {candidates}))
          model.fail($sformatf("Load %0d of one set displaced line 0x%0h, which was not in a locked way", i, lines[j]));
        if (recalls != 1 || writes != 1)
          model.fail($sformatf("Load %0d displaced line 0x%0h with %0d recalls and %0d memory writes, expected one each",
                               i, lines[j], recalls, writes));
        if (model.state_of(holders[j], lines[j]) != L1_I)
          model.fail($sformatf("displaced line 0x%0h still held by core %0d", lines[j], holders[j]));
        foreach (mem[p])
          if (mem[p].b_done.exists(lines[j]) && mem[p].b_done[lines[j]] > mnt_done_cycle)
            model.fail($sformatf("Load completed at cycle %0d before the write response of displaced line 0x%0h at %0d",
                                 mnt_done_cycle, lines[j], mem[p].b_done[lines[j]]));
        if (gw_tb_mem::read_line(lines[j]) !== model.value_of(lines[j]))
          model.fail($sformatf("displaced line 0x%0h: memory lacks its modified data", lines[j]));
      end
      if (found != (candidates.size() > 0 ? 1 : 0))
        model.fail($sformatf("Load %0d of one set displaced %0d lines, expected %0d", i, found,
                             candidates.size() > 0 ? 1 : 0));
      if (snoop_count(holders[i], lines[i], t0, FWD_SNP_INV) + snoop_count(holders[i], lines[i], t0, FWD_SNP_SHARED) != 0)
        model.fail($sformatf("Load %0d snooped the holder of its own line", i));
      model.lock.load_apply(lines[i], 1, k, victim, found == 1);
      if (found == 1) lock_cover_events[LOCK_COVER_DISPLACE]++;
      lock_replaced_check($sformatf("Load %0d of one set", i));
      lock_occupancy_check($sformatf("Load %0d of one set", i));
    end
    displaced_n = 0;
    foreach (displaced[i]) displaced_n += displaced[i];
    $display("tb: %0d of %0d lines of the set displaced from the two locked ways", displaced_n, lines.size());

    // Read every line from a core that never held it; only the displaced miss
    t0 = model.cycle;
    lock_read_all(lines, 6, missed);
    foreach (lines[i]) begin
      bit was_missed;
      was_missed = i inside {missed};
      if (was_missed != displaced[i])
        model.fail($sformatf("line 0x%0h, %s, %s on a read after the Loads", lines[i],
                             displaced[i] ? "displaced" : "kept in a locked way", was_missed ? "missed" : "hit"));
    end
    lock_mnt_run(mnt_all_cmd(MNT_FLUSH), completed);
    model.lock.flush_all();
    check_memory_holds_all(cfg.test);
    reload_all(lines);
    drain();
  endtask

  // A Load into a partition whose mask holds no locked way
  task test_lock_short_mask();
    pool_t lines, present;
    bit completed, short_seen;
    longint t0;
    int missed[$];
    line_addr_t base;
    lock_begin();
    way_mask_set(2, 16'h00F0);
    lock_set(16'h0003);
    base = make_line(next_tag + 1, 0, 0);
    next_tag += 2;
    for (int i = 0; i < 12; i++) lines.push_back(base + line_addr_t'(i));
    foreach (lines[i]) begin
      lock_prepare(lines[i], i % 3 == 0 ? LK_ABSENT : i % 3 == 1 ? LK_DIRTY : LK_SHARED, i % 4);
      if (i % 3 != 0) present.push_back(lines[i]);
    end
    lock_occupancy_check("before the Load");
    t0 = model.cycle;
    lock_load(lines[0], lines[$], 2, completed, short_seen);
    if (!completed) return;
    lock_expect_short(short_seen, 1, "Load into partition 2 without a locked way");
    foreach (lines[i]) begin
      line_addr_t none[$];
      model.lock.load_apply(lines[i], 2, model.lock.load_expect(lines[i], 0, 0, none), '0, 0);
    end
    lock_no_mem(lines, t0, "short Load");
    foreach (lines[i]) if (lock_snoops(lines[i], t0) != 0) model.fail($sformatf("short Load snooped line 0x%0h", lines[i]));
    lock_occupancy_check("after the short Load");
    lock_replaced_check("short Load");
    lock_read_all(lines, 6, missed);
    foreach (lines[i])
      if ((i inside {missed}) != (i % 3 == 0))
        model.fail($sformatf("line 0x%0h %s after a short Load", lines[i], i inside {missed} ? "missed" : "hit"));
    drain();
  endtask

  // Tag rows of a bank set before and after a change, as bit positions
  task automatic lock_tag_changes(int bank, int set, logic [639:0] row_before, ref int changed[$]);
    ram_read(RAM_TAG, bank);
    changed.delete();
    for (int i = 0; i < 640; i++) if (ram_dump[set][i] !== row_before[i]) changed.push_back(i);
  endtask

  // Retired locked ways: the Load ends short, a set and way Invalidate
  // clears the way, and a Load then succeeds
  task test_lock_retired();
    line_addr_t x, y, z, w;
    logic [639:0] row_before;
    logic [APB_DATA_WIDTH-1:0] v;
    int changed[$], way_bits[$], bank, set;
    bit completed, short_seen;
    longint t0, first;
    if (cfg.sets != 16) begin
      model.fail("lock_retired needs SETS 16");
      return;
    end
    lock_begin();
    way_mask_set(1, 16'h0003);
    lock_set(16'h0001);
    bank = 3;
    set = 12;

    // A dirty line moved into locked way 0
    x = fresh_line(set, bank);
    lock_prepare(x, LK_DIRTY, 0);
    ram_read(RAM_TAG, bank);
    row_before = ram_dump[set];
    lock_load(x, x, 1, completed, short_seen);
    lock_expect_short(short_seen, 0, "move into locked way 0");
    wait_cycles(10);
    lock_tag_changes(bank, set, row_before, changed);
    foreach (changed[i]) if (changed[i] / 32 == 0) way_bits.push_back(changed[i]);
    if (way_bits.size() < 2) begin
      model.fail($sformatf("the move into locked way 0 changed %0d bits of its tag", way_bits.size()));
      return;
    end

    // Two bits of its tag flipped; the next Load of the set retires the way
    y = fresh_line(set, bank);
    lock_prepare(y, LK_CLEAN, 1);
    ram_flip(RAM_TAG, bank, set, way_bits[0], way_bits[1]);
    model.golden[x] = gw_tb_mem::read_line(x);
    model.lock.drop(x);
    t0 = model.cycle;
    lock_load(y, y, 1, completed, short_seen);
    lock_expect_short(short_seen, 1, "Load in a set whose only locked way is retired");
    expect_event(1, 0, "double-bit tag error on a locked dirty way");
    rd(R_TAG_FATAL_LOC, v);
    if (v[29:28] != 2'(bank) || v[24:16] != 9'(set) || v[3:0] != 4'd0)
      model.fail($sformatf("ERR_TAG_FATAL_LOC 0x%08h, expected bank %0d set %0d way 0", v, bank, set));
    clear_event(1, "double-bit tag error on a locked dirty way");
    lock_occupancy_base();

    // A set and way Invalidate clears it, and the Load then succeeds
    lock_mnt_run(mnt_sw_cmd(MNT_INVAL, set, set, 0, 0, 4'(1) << bank), completed);
    lock_load(y, y, 1, completed, short_seen);
    lock_expect_short(short_seen, 0, "Load after the retired way was cleared");
    lock_stream_sets('{y}, 5, 20);
    lock_expect_hits('{y}, 6, "line loaded after the retired way was cleared");

    // An absent line in a set with a retired way, beside an unlocked way
    $display("tb: absent line in a set with a retired way");
    way_mask_set(1, 16'h0007);
    lock_set(16'h0003);
    set = 9;
    z = fresh_line(set, bank);
    lock_prepare(z, LK_DIRTY, 0);
    ram_read(RAM_TAG, bank);
    row_before = ram_dump[set];
    lock_load(z, z, 1, completed, short_seen);
    wait_cycles(10);
    lock_tag_changes(bank, set, row_before, changed);
    way_bits.delete();
    begin
      int way;
      way = -1;
      foreach (changed[i]) if (changed[i] / 32 < 2) way = changed[i] / 32;
      if (way < 0) begin
        model.fail("the move changed no tag bit of locked ways 0 and 1");
        return;
      end
      foreach (changed[i]) if (changed[i] / 32 == way) way_bits.push_back(changed[i]);
    end
    if (way_bits.size() < 2) begin
      model.fail("the move changed fewer than two tag bits of its locked way");
      return;
    end
    ram_flip(RAM_TAG, bank, set, way_bits[0], way_bits[1]);
    model.golden[z] = gw_tb_mem::read_line(z);
    w = fresh_line(set, bank);
    t0 = model.cycle;
    lock_load(w, w, 1, completed, short_seen);
    lock_expect_short(short_seen, 1, "Load of an absent line in a set with a retired way");
    if (mem_count(0, w, t0, first) != 0) model.fail("the absent line was refilled in a set with a retired way");
    rd(R_IRQ_STATUS, v);
    wr(R_IRQ_STATUS, v);
    lock_mnt_run(mnt_sw_cmd(MNT_INVAL, set, set, 0, WAYS - 1, 4'(1) << bank), completed);
    lock_load(w, w, 1, completed, short_seen);
    lock_expect_short(short_seen, 0, "Load of the absent line after the Invalidate");
    drain();
  endtask

  // A refill error under a Load
  task test_lock_refill_error();
    line_addr_t a;
    bit completed, short_seen;
    longint t0, first;
    lock_begin();
    way_mask_set(1, 16'h0007);
    lock_set(16'h0003);
    a = fresh_line(6, 2);
    gw_tb_mem::fail_next_read[a] = 1;
    t0 = model.cycle;
    lock_load(a, a, 1, completed, short_seen);
    lock_expect_short(short_seen, 1, "refill error under a Load");
    if (mem_count(0, a, t0, first) != 1) model.fail("the Load did not read its absent line once");
    if (model.take_read_error(a) == 0) model.fail("the memory read error of the Load was not seen at the port");
    expect_event(IRQ_MEM_READ, 0, "refill error under a Load");
    expect_addr_log(R_MEM_READ_LO, a, "refill error under a Load");
    clear_event(IRQ_MEM_READ, "refill error under a Load");
    lock_occupancy_check("after the refill error");
    lock_replaced_check("refill error");

    // The line is still absent, and a Load then succeeds
    t0 = model.cycle;
    lock_load(a, a, 1, completed, short_seen);
    lock_expect_short(short_seen, 0, "Load after the refill error");
    model.lock.install(a, 1, 1);
    lock_occupancy_check("after the second Load");
    lock_stream_sets('{a}, 5, 20);
    lock_expect_hits('{a}, 6, "line loaded after a refill error");
    drain();
  endtask

  // A move of a dirty line with a double-bit data word
  task test_lock_move_uncorr();
    line_addr_t x;
    line_data_t value_before;
    int row, grants_before;
    bit completed, short_seen;
    longint t0, first;
    if (cfg.sets != 16) begin
      model.fail("lock_move_uncorr needs SETS 16");
      return;
    end
    lock_begin();
    way_mask_set(1, 16'h0007);
    lock_set(16'h0003);
    x = fresh_line(4, 2);
    lock_prepare(x, LK_DIRTY, 0);
    value_before = model.value_of(x);
    find_data_row(x, row);
    if (row < 0) return;
    ram_flip(RAM_DATA, 2, row, 130, 133);

    // The move logs DATA_UNCORR and keeps the error
    lock_load(x, x, 1, completed, short_seen);
    lock_expect_short(short_seen, 0, "move of a line with a double-bit word");
    expect_event(3, 0, "move of a line with a double-bit word");
    expect_addr_log(R_DATA_UNCORR_LO, x, "move of a line with a double-bit word");
    clear_event(3, "move of a line with a double-bit word");
    model.poisoned[x] = 1;
    grants_before = model.error_grants;
    t0 = model.cycle;
    op(6, OP_LOAD, x);
    wait_idle();
    if (model.error_grants != grants_before + 1) model.fail("a read of the moved line got no error grant");
    if (mem_count(0, x, t0, first) != 0) model.fail("a read of the moved line missed");
    expect_event(3, 0, "read of the moved line");
    clear_event(3, "read of the moved line");

    // A Flush writes the line as read and logs DATA_UNCORR again
    begin
      line_data_t as_read;
      as_read = value_before;
      as_read[130] = ~as_read[130];
      as_read[133] = ~as_read[133];
      model.corrupt(x, as_read);
    end
    t0 = model.cycle;
    lock_mnt_run(mnt_addr_cmd(MNT_FLUSH, x, x), completed);
    wait_cycles(20);
    expect_event(3, 0, "Flush of the moved line");
    expect_addr_log(R_DATA_UNCORR_LO, x, "Flush of the moved line");
    clear_event(3, "Flush of the moved line");
    if (mem_count(1, x, t0, first) != 1) model.fail("the Flush did not write the moved line once");
    begin
      line_data_t expected;
      expected = value_before;
      expected[130] = ~expected[130];
      expected[133] = ~expected[133];
      if (gw_tb_mem::read_line(x) !== expected && gw_tb_mem::read_line(x) !== value_before)
        model.fail("memory holds neither the line as read nor its value after the Flush");
      if (gw_tb_mem::read_line(x) !== expected)
        model.fail("memory was not written with the line as read, with its two flipped bits");
    end
    model.poisoned.delete(x);
    model.golden[x] = gw_tb_mem::read_line(x);
    grants_before = model.error_grants;
    op(6, OP_LOAD, x);
    wait_idle();
    if (model.error_grants != grants_before) model.fail("a read from memory after the Flush got an error grant");
    drain();
  endtask

  // WAY_LOCK written while misses are in flight
  task test_lock_write_in_flight();
    pool_t before_lines, set_lines[int], streamed;
    int keys[$], missed[$];
    longint t_write, first;
    bit traffic_over;
    lock_begin();
    way_mask_set(0, 16'h00FF);
    gw_tb_mem::b_delay_max = 60;

    // Eight lines in each of four sets of bank 2 fill ways 0 to 7
    for (int s = 0; s < 4; s++) begin
      keys.push_back(s);
      for (int k = 0; k < 8; k++) begin
        line_addr_t x;
        x = fresh_line(s + 4, 2);
        set_lines[s].push_back(x);
        before_lines.push_back(x);
        op(k % 4, OP_LOAD, x);
        op(k % 4, OP_EVICT, x);
      end
    end
    wait_idle();

    // Lock ways 0 to 3 while cores 0 to 3 stream misses into the sets
    traffic_over = 0;
    fork
      begin
        for (int r = 0; r < 12; r++) begin
          for (int s = 0; s < 4; s++) begin
            line_addr_t x;
            x = fresh_line(s + 4, 2);
            streamed.push_back(x);
            op(r % 4, OP_LOAD, x);
            op(r % 4, OP_EVICT, x);
          end
          wait_cycles(15);
        end
        wait_idle();
        traffic_over = 1;
      end
      begin
        bit taken;
        wait_cycles(60);
        lock_write(32'h0000_000F, taken, "with misses in flight");
        t_write = model.cycle;
      end
    join

    // Lines requested up to the third cycle after the write may sit in
    // locked ways, so count them with the lines from before
    foreach (streamed[i])
      if (model.req_sent.exists(streamed[i]) && model.req_sent[streamed[i]] < t_write + 3) begin
        before_lines.push_back(streamed[i]);
        set_lines[set_of(streamed[i]) - 4].push_back(streamed[i]);
      end

    // Stream more misses, then count survivors per set from core 7
    lock_stream_sets(before_lines, 5, 24);
    foreach (keys[k]) begin
      int hits;
      lock_read_all(set_lines[keys[k]], 7, missed);
      hits = set_lines[keys[k]].size() - missed.size();
      $display("tb: set %0d of bank 2: %0d of %0d lines from before the lock still hit", keys[k] + 4, hits,
               set_lines[keys[k]].size());
      if (hits < 4)
        model.fail($sformatf("set %0d of bank 2: only %0d lines from before the lock still hit, the four locked ways hold at least four",
                             keys[k] + 4, hits));
    end
    drain();
  endtask

  // Streaming misses of two partitions after a Load never evict loaded lines
  task test_lock_stream();
    pool_t lines;
    bit completed, short_seen;
    line_addr_t base;
    lock_begin();
    way_mask_set(1, 16'h0007);
    lock_set(16'h0003);
    lock_core_parts(32'h0000_1010);
    base = make_line(next_tag + 1, 0, 0);
    next_tag += 4;
    for (int i = 0; i < 2 * NUM_BANKS * cfg.sets; i++) lines.push_back(base + line_addr_t'(i));
    foreach (lines[i]) if (i % 4 == 1) lock_prepare(lines[i], i % 8 == 1 ? LK_DIRTY : LK_CLEAN, 2);
    lock_load(lines[0], lines[$], 1, completed, short_seen);
    if (!completed) return;
    lock_expect_short(short_seen, 0, "Load of two lines per set");
    foreach (lines[i]) begin
      line_addr_t none[$];
      model.lock.load_apply(lines[i], 1, model.lock.load_expect(lines[i], 2, 0, none), '0, 0);
    end
    lock_occupancy_check("after the Load");
    lock_replaced_check("Load of two lines per set");

    // Cores 0 and 2 miss in partition 0, cores 1 and 3 in partition 1
    for (int c = 0; c < 4; c++) begin
      l1[c].stream_base = line_addr_t'((c + 16) << 20);
      l1[c].stream_count = 0;
      l1[c].stream_on = 1;
      l1[c].random_on = 1;
      l1[c].pool = lines;
    end
    wait_cycles(30000);
    drain();
    lock_replaced_check("streaming misses");
    lock_expect_hits(lines, 7, "loaded lines after streaming misses of partitions 0 and 1");
  endtask

  // A whole-cache Flush empties locked ways, which stay locked
  task test_lock_flush_all();
    pool_t lines;
    bit completed, short_seen;
    longint t0, first;
    int missed[$];
    line_addr_t base;
    lock_begin();
    way_mask_set(1, 16'h0007);
    lock_set(16'h0003);
    base = make_line(next_tag + 1, 0, 0);
    next_tag += 2;
    for (int i = 0; i < 32; i++) lines.push_back(base + line_addr_t'(i));
    foreach (lines[i]) lock_prepare(lines[i], i % 2 == 0 ? LK_DIRTY : LK_MODIFIED, i % 4);
    lock_load(lines[0], lines[$], 1, completed, short_seen);
    if (!completed) return;
    foreach (lines[i]) begin
      line_addr_t none[$];
      model.lock.load_apply(lines[i], 1, model.lock.load_expect(lines[i], 2, 0, none), '0, 0);
    end
    lock_occupancy_check("after the Load");

    // Flush everything; memory holds every dirty line and reads miss
    lock_mnt_run(mnt_all_cmd(MNT_FLUSH), completed);
    model.lock.flush_all();
    check_memory_holds_all(cfg.test);
    check_occupancy_zero(cfg.test);
    lock_read_all(lines, 6, missed);
    if (missed.size() != lines.size())
      model.fail($sformatf("%0d of %0d loaded lines hit after a whole-cache Flush", lines.size() - missed.size(),
                           lines.size()));

    // Misses fill only unlocked ways, so a Load finds both locked ways empty
    lock_mnt_run(mnt_all_cmd(MNT_FLUSH), completed);
    lock_stream_sets('{lines[0]}, 5, 20);
    lock_replaced_clear();
    t0 = model.cycle;
    begin
      line_addr_t two[$];
      two.push_back(fresh_line(set_of(lines[0]), line_bank(lines[0])));
      two.push_back(fresh_line(set_of(lines[0]), line_bank(lines[0])));
      foreach (two[i]) begin
        lock_load(two[i], two[i], 1, completed, short_seen);
        lock_expect_short(short_seen, 0, "Load into an emptied locked way");
      end
      lock_replaced_check("two Loads into locked ways emptied by a Flush");
      lock_expect_hits(two, 6, "lines loaded into emptied locked ways");
    end
    drain();
  endtask

  // Loads beside core traffic on the same lines, with OCCUPANCY checked
  // against the residency after each command
  task test_lock_traffic();
    pool_t loadable, pool;
    line_addr_t base;
    bit loaded[line_addr_t];
    int first_part[line_addr_t];
    bit completed, short_seen;
    int commands;
    lock_begin();
    way_mask_set(1, 16'h0007);
    way_mask_set(2, 16'h000B);
    lock_set(16'h0003);
    gw_tb_mem::b_delay_max = 150;

    // Two loadable lines and four core-only lines per set
    base = make_line(next_tag + 1, 0, 0);
    next_tag += 4;
    for (int i = 0; i < 2 * NUM_BANKS * cfg.sets; i++) loadable.push_back(base + line_addr_t'(i));
    pool = loadable;
    for (int i = 0; i < 4 * NUM_BANKS * cfg.sets; i++) pool.push_back(fresh_line(i / NUM_BANKS % cfg.sets, i % NUM_BANKS));
    mnt_universe = pool;
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
    end

    for (commands = 0; commands < 8; commands++) begin
      int f, n, part;
      f = $urandom_range(loadable.size() - 1);
      n = $urandom_range(1, 48);
      if (f + n > loadable.size()) n = loadable.size() - f;
      part = 1 + commands % 2;
      foreach (l1[c]) l1[c].random_on = 1;
      wait_cycles($urandom_range(200));
      lock_load(loadable[f], loadable[f+n-1], part, completed, short_seen);
      if (!completed) return;
      lock_expect_short(short_seen, 0, "Load beside traffic");
      for (int i = f; i < f + n; i++)
        if (!loaded.exists(loadable[i])) begin
          loaded[loadable[i]] = 1;
          first_part[loadable[i]] = part;
        end
      drain();

      // Lines read from memory are in the L2, tagged by their first Load or partition 0
      model.lock.clear();
      foreach (mem[p])
        foreach (mem[p].ar_log[i]) begin
          line_addr_t a;
          a = mem[p].ar_log[i].addr;
          if (!model.lock.present(a)) model.lock.install(a, 0);
        end
      foreach (first_part[a]) model.lock.install(a, first_part[a], 1);
      lock_occupancy_check($sformatf("after Load %0d beside traffic", commands));
      lock_replaced_check("Loads beside traffic");
    end
    $display("tb: %0d Loads beside traffic, %0d lines loaded", commands, loaded.size());
    mnt_final_flush(pool);
  endtask
