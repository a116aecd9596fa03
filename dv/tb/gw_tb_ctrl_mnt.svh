// Maintenance cases

  typedef struct {
    line_addr_t a;
    bit covered;
    line_data_t pre;
    bit dirty;
    l1_state_e held[NUM_CORES];
  } mnt_line_t;

  // Set a line up in one of six states. The installer's partition decides
  // the way. Kinds: 0 dirty in the L2, 1 modified in an L1, 2 shared,
  // 3 clean in the L2, 4 dirty in the L2 and shared, 5 exclusive in an L1.
  task automatic mnt_setup(pool_t lines, int kinds[$], int installers[$], int others[$]);
    foreach (lines[i])
      op(installers[i], (kinds[i] == 0 || kinds[i] == 1 || kinds[i] == 4) ? OP_STORE : OP_LOAD, lines[i]);
    wait_idle();
    foreach (lines[i])
      case (kinds[i])
        0, 3: op(installers[i], OP_EVICT, lines[i]);
        2, 4: op(others[i], OP_LOAD, lines[i]);
        default: ;
      endcase
    wait_idle();
    wait_cycles(20);
  endtask

  function mnt_line_t mnt_snapshot(line_addr_t a, bit covered);
    mnt_line_t s;
    s.a = a;
    s.covered = covered;
    s.pre = gw_tb_mem::read_line(a);
    s.dirty = s.pre !== model.value_of(a);
    for (int c = 0; c < NUM_CORES; c++) s.held[c] = model.state_of(c, a);
    return s;
  endfunction

  // Check the effect of one command on each line, then reload every line
  // from core 7, which holds none of them
  task automatic mnt_check_lines(mnt_cmd_t m, ref mnt_line_t lines[$], input longint t0);
    longint first, t_reload;
    int covered_n, dirty_n, held_n;
    covered_n = 0;
    dirty_n = 0;
    held_n = 0;
    wait_idle();
    foreach (lines[i]) begin
      mnt_line_t s;
      int writes;
      s = lines[i];
      writes = mem_count(1, s.a, t0, first);
      if (s.covered) covered_n++;
      if (s.covered && s.dirty) dirty_n++;
      for (int c = 0; c < NUM_CORES; c++) if (s.covered && s.held[c] != L1_I) held_n++;
      if (!s.covered) begin
        if (writes != 0)
          model.fail($sformatf("%s: line 0x%0h outside the range written to memory %0d times", mnt_name(m), s.a, writes));
        for (int c = 0; c < NUM_CORES; c++)
          if (model.state_of(c, s.a) != s.held[c])
            model.fail($sformatf("%s: core %0d copy of line 0x%0h outside the range went from %s to %s",
                                 mnt_name(m), c, s.a, s.held[c].name(), model.state_of(c, s.a).name()));
        model.discard_open.delete(s.a);
        continue;
      end
      case (m.op)
        MNT_CLEAN: begin
          if (writes != (s.dirty ? 1 : 0))
            model.fail($sformatf("%s: %s line 0x%0h written %0d times", mnt_name(m), s.dirty ? "dirty" : "clean",
                                 s.a, writes));
          for (int c = 0; c < NUM_CORES; c++) begin
            l1_state_e now;
            now = model.state_of(c, s.a);
            if ((s.held[c] == L1_S && now != L1_S) || (s.held[c] == L1_I && now != L1_I)
                || now == L1_M || now == L1_E)
              model.fail($sformatf("%s: core %0d copy of line 0x%0h went from %s to %s", mnt_name(m), c, s.a,
                                   s.held[c].name(), now.name()));
          end
        end
        MNT_FLUSH: begin
          if (writes != (s.dirty ? 1 : 0))
            model.fail($sformatf("%s: %s line 0x%0h written %0d times", mnt_name(m), s.dirty ? "dirty" : "clean",
                                 s.a, writes));
          for (int c = 0; c < NUM_CORES; c++)
            if (model.state_of(c, s.a) != L1_I)
              model.fail($sformatf("%s: core %0d still holds line 0x%0h in %s", mnt_name(m), c, s.a,
                                   model.state_of(c, s.a).name()));
        end
        default: begin
          if (writes != 0)
            model.fail($sformatf("%s: line 0x%0h written to memory %0d times", mnt_name(m), s.a, writes));
          if (gw_tb_mem::read_line(s.a) !== s.pre)
            model.fail($sformatf("%s: memory copy of line 0x%0h changed", mnt_name(m), s.a));
          for (int c = 0; c < NUM_CORES; c++)
            if (model.state_of(c, s.a) != L1_I)
              model.fail($sformatf("%s: core %0d still holds line 0x%0h in %s", mnt_name(m), c, s.a,
                                   model.state_of(c, s.a).name()));
          // Take the memory copy as the line's value
          model.golden[s.a] = gw_tb_mem::read_line(s.a);
          model.discard_open.delete(s.a);
        end
      endcase
      if (m.op != MNT_INVAL && gw_tb_mem::read_line(s.a) !== model.value_of(s.a))
        model.fail($sformatf("%s: memory lacks the latest data of line 0x%0h", mnt_name(m), s.a));
    end

    // Reload, with covered lines gone after Invalidate and Flush only
    t_reload = model.cycle;
    foreach (lines[i]) op(7, OP_LOAD, lines[i].a);
    wait_idle();
    foreach (lines[i]) begin
      int reads, expect_reads;
      reads = mem_count(0, lines[i].a, t_reload, first);
      expect_reads = (lines[i].covered && m.op != MNT_CLEAN) ? 1 : 0;
      if (reads != expect_reads)
        model.fail($sformatf("%s: reload of %s line 0x%0h read memory %0d times, expected %0d", mnt_name(m),
                             lines[i].covered ? "covered" : "uncovered", lines[i].a, reads, expect_reads));
    end
    foreach (lines[i]) op(7, OP_EVICT, lines[i].a);
    wait_idle();
    $display("tb: %s checked on %0d lines, %0d covered, %0d of them dirty, %0d L1 copies among them",
             mnt_name(m), lines.size(), covered_n, dirty_n, held_n);
  endtask

  // One directed command over freshly set-up lines
  task automatic mnt_directed_case(mnt_cmd_t m, pool_t lines, int installers[$], bit covered[$]);
    int kinds[$], others[$];
    mnt_line_t snap[$];
    bit completed;
    longint t0;
    foreach (lines[i]) begin
      kinds.push_back((i + m.op) % 6);
      others.push_back((i % 3 == 0) ? 2 : (i % 3 == 1) ? 3 : 6);
    end
    mnt_setup(lines, kinds, installers, others);
    foreach (lines[i]) snap.push_back(mnt_snapshot(lines[i], covered[i]));
    t0 = model.cycle;
    mnt_run(m, completed);
    if (!completed) return;
    mnt_check_lines(m, snap, t0);
  endtask

  // Effects of each operation on each kind of line, with no traffic
  task test_mnt_directed();
    line_addr_t base;
    pool_t lines;
    int installers[$];
    bit covered[$];
    mnt_cmd_t m;
    wait_idle();
    check_first_access();
    set_irq_enable(32'(1) << IRQ_MNT_DONE);

    // Run address ranges inside a group of consecutive lines
    for (int o = MNT_CLEAN; o <= MNT_FLUSH; o++) begin
      base = line_addr_t'(34'h0_0100_0000) + line_addr_t'(o * 256);
      lines.delete();
      installers.delete();
      covered.delete();
      for (int i = 0; i < 24; i++) begin
        lines.push_back(base + line_addr_t'(i));
        installers.push_back(i % 2);
        covered.push_back(i >= 4 && i <= 19);
      end
      m = mnt_addr_cmd(o, base + 4, base + 19);
      $display("tb: address range case, %s", mnt_name(m));
      mnt_directed_case(m, lines, installers, covered);
    end

    // Run set and way ranges over ways 4 to 7, where cores 0 and 4 install
    // and cores 1 and 5 never do
    wr(R_CORE_PART, 32'h0021_0021);
    wr(R_WAY_MASK + 12'h4, 32'h0000_00F0);
    wr(R_WAY_MASK + 12'h8, 32'h0000_FF0F);
    for (int o = MNT_CLEAN; o <= MNT_FLUSH; o++) begin
      lines.delete();
      installers.delete();
      covered.delete();
      for (int b = 1; b < NUM_BANKS; b++)
        for (int s = 2; s <= 6; s++)
          for (int k = 0; k < 4; k++) begin
            int who;
            who = (k == 0) ? 0 : (k == 1) ? 4 : (k == 2) ? 1 : 5;
            lines.push_back(fresh_line(s, b));
            installers.push_back(who);
            covered.push_back(k < 2 && (b == 1 || b == 2) && s >= 3 && s <= 5);
          end
      m = mnt_sw_cmd(o, 3, 5, 4, 7, 4'b0110);
      $display("tb: set and way case, %s", mnt_name(m));
      mnt_directed_case(m, lines, installers, covered);
    end
    wr(R_CORE_PART, 32'h0);
    wr(R_WAY_MASK + 12'h4, 32'h0000_FFFF);
    wr(R_WAY_MASK + 12'h8, 32'h0000_FFFF);

    // Run whole-cache commands
    for (int o = MNT_CLEAN; o <= MNT_FLUSH; o++) begin
      lines.delete();
      installers.delete();
      covered.delete();
      for (int i = 0; i < 36; i++) begin
        lines.push_back(fresh_line($urandom_range(cfg.sets - 1), i % NUM_BANKS));
        installers.push_back(i % 2);
        covered.push_back(1);
      end
      m = mnt_all_cmd(o);
      $display("tb: whole cache case, %s", mnt_name(m));
      mnt_directed_case(m, lines, installers, covered);
    end

    // Empty the cache again, because the reloads refilled it
    begin
      bit completed;
      $display("tb: whole-cache Flush after the reloads");
      mnt_run(mnt_all_cmd(MNT_FLUSH), completed);
    end
    check_memory_holds_all("mnt_directed");
    check_occupancy_zero("mnt_directed");
    drain();
  endtask

  // Register rules: reset values, refused starts and writes, the interrupt,
  // DONE and COUNT cleared by START, and the rate
  task test_mnt_regs();
    logic [APB_DATA_WIDTH-1:0] v, status, count;
    mnt_cmd_t m;
    bit completed;
    longint t0, t1;
    int polls, last_count;
    wait_idle();
    check_first_access();

    $display("tb: reset values of the maintenance registers");
    for (int r = 0; r < 10; r++) begin
      logic [APB_ADDR_WIDTH-1:0] addr;
      addr = R_MNT_CTRL + 12'(4 * r);
      rd(addr, v);
      if (v !== (addr == R_MNT_RATE ? 32'h1 : 32'h0))
        model.fail($sformatf("maintenance register 0x%03h reads 0x%08h after reset", addr, v));
    end

    $display("tb: refused starts");
    wr(R_MNT_START_LO, addr_lo(line_addr_t'(34'h1000)));
    wr(R_MNT_START_HI, 32'h0);
    wr(R_MNT_END_LO, addr_lo(line_addr_t'(34'h1003)));
    wr(R_MNT_END_HI, 32'h0);
    wr(R_MNT_SET_RANGE, 32'h0001_0000);
    wr(R_MNT_WAY_RANGE, 32'h0001_0100);
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(0, RANGE_ALL, 1), "OP zero");
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_CLEAN, 3, 1), "RANGE 3");
    wr(R_MNT_END_LO, addr_lo(line_addr_t'(34'h0FFF)));
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_ADDR, 1), "address range ends before it starts");
    wr(R_MNT_START_HI, 32'h1);
    wr(R_MNT_START_LO, 32'h0);
    wr(R_MNT_END_HI, 32'h0);
    wr(R_MNT_END_LO, 32'hFFFF_FFC0);
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_CLEAN, RANGE_ADDR, 1), "end below start by the high word");
    wr(R_MNT_SET_RANGE, {7'b0, 9'd2, 7'b0, 9'd3});
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_INVAL, RANGE_SET_WAY, 1), "set LAST below FIRST");
    wr(R_MNT_SET_RANGE, {7'b0, 9'(cfg.sets), 7'b0, 9'd0});
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_INVAL, RANGE_SET_WAY, 1), "set at SETS");
    wr(R_MNT_SET_RANGE, {7'b0, 9'd1, 7'b0, 9'd1});
    wr(R_MNT_WAY_RANGE, 32'h0001_0205);
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_SET_WAY, 1), "way LAST below FIRST");
    wr(R_MNT_WAY_RANGE, 32'h0000_0F00);
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_SET_WAY, 1), "no bank selected");
    rd(R_MNT_STATUS, status);
    rd(R_IRQ_STATUS, v);
    if (status != 0 || v[IRQ_MNT_DONE])
      model.fail($sformatf("refused starts left MNT_STATUS 0x%08h and IRQ_STATUS 0x%08h", status, v));

    $display("tb: read-only registers");
    wr_refused(R_MNT_STATUS, 32'h3, "MNT_STATUS is read-only");
    wr_refused(R_MNT_COUNT, 32'h5, "MNT_COUNT is read-only");

    $display("tb: a write with START clear sets OP and RANGE only");
    wr(R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_SET_WAY, 0));
    rd(R_MNT_CTRL, v);
    if (v !== mnt_ctrl_word(MNT_FLUSH, RANGE_SET_WAY, 0))
      model.fail($sformatf("MNT_CTRL reads 0x%08h after a write of 0x%08h", v, mnt_ctrl_word(MNT_FLUSH, RANGE_SET_WAY, 0)));
    rd(R_MNT_STATUS, status);
    if (status != 0) model.fail($sformatf("a write with START clear started a command, MNT_STATUS 0x%08h", status));

    $display("tb: a slow command, with writes while busy");
    set_irq_enable(32'h0);
    m = mnt_sw_cmd(MNT_CLEAN, 1, 1, 0, WAYS - 1, 4'b0100, 300);
    mnt_program(m);
    t0 = model.cycle;
    wr(R_MNT_CTRL, mnt_ctrl_word(m.op, m.range, 1));
    rd(R_MNT_CTRL, v);
    if (v[31]) model.fail("MNT_CTRL.START reads as one");
    rd(R_MNT_STATUS, status);
    if (status[1:0] != 2'b01)
      model.fail($sformatf("MNT_STATUS 0x%08h right after START, expected BUSY set and DONE clear", status));
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_ALL, 1), "START while BUSY");
    wr_refused(R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_ALL, 0), "MNT_CTRL while BUSY");
    wr_refused(R_MNT_START_LO, 32'h40, "range register while BUSY");
    wr_refused(R_MNT_START_HI, 32'h1, "range register while BUSY");
    wr_refused(R_MNT_END_LO, 32'h80, "range register while BUSY");
    wr_refused(R_MNT_END_HI, 32'h1, "range register while BUSY");
    wr_refused(R_MNT_SET_RANGE, 32'h0003_0002, "range register while BUSY");
    wr_refused(R_MNT_WAY_RANGE, 32'h000F_0F00, "range register while BUSY");
    wr(R_MNT_RATE, 32'd200);
    last_count = 0;
    polls = 0;
    do begin
      wait_cycles(97);
      rd(R_MNT_STATUS, status);
      rd(R_MNT_COUNT, count);
      if (int'(count) < last_count || count > 16)
        model.fail($sformatf("MNT_COUNT went from %0d to %0d while running 16 line operations", last_count, count));
      last_count = int'(count);
      polls++;
      if (status[0] && status[1]) model.fail("MNT_STATUS shows BUSY and DONE together");
    end while (status[0] && polls < 400);
    t1 = model.cycle;
    if (status[1:0] != 2'b10) model.fail($sformatf("MNT_STATUS 0x%08h at the end of the slow command", status));
    if (count != 16) model.fail($sformatf("MNT_COUNT %0d after 16 line operations", count));
    if (t1 - t0 < 15 * 200)
      model.fail($sformatf("16 line operations at an interval of at least 200 cycles ended after %0d cycles", t1 - t0));
    rd(R_IRQ_STATUS, v);
    if (!v[IRQ_MNT_DONE]) model.fail("IRQ_STATUS.MNT_DONE clear after the command ended");
    if (apb_vif.irq !== 1'b0) model.fail("o_irq high with IRQ_ENABLE zero");

    $display("tb: the interrupt follows IRQ_ENABLE");
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    wait_cycles(2);
    if (apb_vif.irq !== 1'b1) model.fail("o_irq low with MNT_DONE set and enabled");
    set_irq_enable(32'h0);
    wait_cycles(2);
    if (apb_vif.irq !== 1'b0) model.fail("o_irq high after IRQ_ENABLE was cleared");
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    wait_cycles(2);
    if (apb_vif.irq !== 1'b0) model.fail("o_irq high after MNT_DONE was cleared");
    rd(R_IRQ_STATUS, v);
    if (v[IRQ_MNT_DONE]) model.fail("IRQ_STATUS.MNT_DONE still set after a write of one");

    $display("tb: interval 0 acts as 1, and START clears DONE and COUNT");
    m = mnt_addr_cmd(MNT_FLUSH, line_addr_t'(34'h2000), line_addr_t'(34'h203F), 0);
    mnt_run(m, completed);
    m = mnt_addr_cmd(MNT_INVAL, line_addr_t'(34'h2000), line_addr_t'(34'h2001), 40);
    mnt_program(m);
    wr(R_MNT_CTRL, mnt_ctrl_word(m.op, m.range, 1));
    rd(R_MNT_STATUS, status);
    rd(R_MNT_COUNT, count);
    if (status[1] || count > 1)
      model.fail($sformatf("START left MNT_STATUS 0x%08h and MNT_COUNT %0d from the last command", status, count));
    wait_cycles(200);
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);

    $display("tb: rate of a 64-line command at interval 20");
    m = mnt_addr_cmd(MNT_CLEAN, line_addr_t'(34'h3000), line_addr_t'(34'h303F), 20);
    mnt_run(m, completed);
    drain();
  endtask

  // Shared pool of consecutive lines and lines aliasing their sets
  function pool_t mnt_pool(line_addr_t base, int run, int alias_count);
    pool_t p;
    for (int i = 0; i < run; i++) p.push_back(base + line_addr_t'(i));
    for (int j = 1; j <= alias_count; j++)
      for (int i = 0; i < run; i += 2) p.push_back(base + line_addr_t'(i + j * NUM_BANKS * cfg.sets));
    return p;
  endfunction

  function mnt_cmd_t mnt_random_cmd(line_addr_t base, int span);
    mnt_cmd_t m;
    int kind, o, f, n, sf, sl;
    o = 1 + $urandom_range(2);
    kind = $urandom_range(9);
    if (kind < 5) begin
      f = $urandom_range(span - 1);
      n = $urandom_range(span);
      m = mnt_addr_cmd(o, base + line_addr_t'(f), base + line_addr_t'(f + n));
    end else if (kind < 9) begin
      sf = $urandom_range(cfg.sets - 1);
      sl = sf + $urandom_range(cfg.sets - 1 - sf);
      if (o == MNT_INVAL) begin
        int wf;
        wf = $urandom_range(WAYS - 1);
        m = mnt_sw_cmd(o, sf, sl, wf, wf + $urandom_range(WAYS - 1 - wf), 4'($urandom_range(1, 15)));
      end else m = mnt_sw_cmd(o, sf, sl, 0, WAYS - 1, 4'($urandom_range(1, 15)));
    end else m = mnt_all_cmd(o);
    m.interval = ($urandom_range(3) == 0) ? $urandom_range(2, 6) : $urandom_range(1);
    return m;
  endfunction

  int mnt_loads;

  // Random commands while every core runs loads, stores and evictions on a
  // shared pool; cores 4 to 7 share two ways, so victims are written back
  task test_mnt_traffic();
    pool_t pool;
    line_addr_t base;
    bit traffic_over, completed;
    wait_idle();
    check_first_access();
    gw_tb_mem::b_delay_max = 200;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    wr(R_CORE_PART, 32'h1111_0000);
    wr(R_WAY_MASK + 12'h4, 32'h0000_0003);
    lock_set(16'h000C);
    base = line_addr_t'(34'h0_0200_0000);
    pool = mnt_pool(base, 32, 2);
    mnt_universe = pool;
    $display("tb: random traffic on %0d lines with maintenance commands alongside, ways 2 and 3 locked", pool.size());
    traffic_over = 0;
    fork
      begin
        // Run the traffic again until five commands have met it, because
        // command lengths vary with the seed and the simulator
        do run_random(pool); while (mnt_commands < 5);
        traffic_over = 1;
      end
      while (!traffic_over) begin
        // Load into partition 0, which has ways 2 and 3 locked, or into
        // partition 1, which has none and ends every Load short
        if ($urandom_range(3) == 0) begin
          int first, part;
          bit short_seen;
          first = $urandom_range(47);
          part = $urandom_range(1);
          lock_load(base + line_addr_t'(first), base + line_addr_t'(first + $urandom_range(16)), part, completed,
                    short_seen, $urandom_range(1, 3));
          if (completed && part == 1 && !short_seen)
            model.fail("mnt_traffic: a Load into partition 1, whose mask holds no locked way, ended without LOAD_SHORT");
          mnt_loads++;
        end else mnt_run(mnt_random_cmd(base, 48), completed);
        if (!completed) break;
        wait_cycles($urandom_range(150));
      end
    join
    $display("tb: traffic done, %0d commands, %0d of them Loads, %0d lines seen with their memory copy after an Invalidate",
             mnt_commands, mnt_loads, model.discards_seen);
    if (mnt_commands < 5) model.fail($sformatf("only %0d maintenance commands ran alongside the traffic", mnt_commands));
    mnt_final_flush(pool);
  endtask

  // Whole-cache Flush with no traffic, then every line read back
  task automatic mnt_final_flush(pool_t pool);
    bit completed;
    $display("tb: whole-cache Flush with no traffic");
    mnt_run(mnt_all_cmd(MNT_FLUSH), completed);
    if (!completed) return;
    check_memory_holds_all(cfg.test);
    check_occupancy_zero(cfg.test);
    reload_all(pool);
    drain();
  endtask

  // Traffic, then a whole-cache Flush after which memory holds every line
  // that was ever written
  task test_mnt_flush_all();
    pool_t pool;
    wait_idle();
    check_first_access();
    gw_tb_mem::b_delay_max = 200;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    pool = mnt_pool(line_addr_t'(34'h0_0300_0000), 64, 3);
    $display("tb: random traffic on %0d lines", pool.size());
    run_random(pool);
    mnt_final_flush(pool);
  endtask

  // Every core on bank 0 while ranges run over the same lines
  task test_mnt_bank_saturate();
    pool_t pool;
    line_addr_t base;
    bit traffic_over, completed;
    int round;
    wait_idle();
    check_first_access();
    gw_tb_mem::b_delay_max = 200;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    base = line_addr_t'(34'h0_0400_0000);
    for (int i = 0; i < 256; i++) pool.push_back(base + line_addr_t'(NUM_BANKS * i));
    mnt_universe = pool;
    $display("tb: all cores on bank 0, 256 lines, with maintenance ranges over them");
    traffic_over = 0;
    round = 0;
    fork
      begin
        run_random(pool);
        traffic_over = 1;
      end
      while (!traffic_over) begin
        mnt_cmd_t m;
        case (round % 3)
          0: m = mnt_addr_cmd(MNT_CLEAN, base, base + line_addr_t'(NUM_BANKS * 255));
          1: m = mnt_sw_cmd(MNT_FLUSH, 0, cfg.sets - 1, 0, WAYS - 1, 4'b0001);
          default: m = mnt_addr_cmd(MNT_FLUSH, base + line_addr_t'(NUM_BANKS * 64), base + line_addr_t'(NUM_BANKS * 191));
        endcase
        mnt_run(m, completed);
        if (!completed) break;
        round++;
      end
    join
    $display("tb: %0d maintenance ranges completed under saturation", round);
    if (round < 2) model.fail($sformatf("only %0d maintenance ranges completed while the cores saturated bank 0", round));
    mnt_final_flush(pool);
  endtask
