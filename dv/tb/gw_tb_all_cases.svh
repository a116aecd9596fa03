// Everything at once

  localparam int ALL_TRAFFIC_SETS = 13;
  localparam int ALL_QUIET_SET = 14;
  localparam int ALL_IO_LINES = 44;

  // Streams read lines 0 to 43 of their pages, the sets of the I/O lines,
  // and DISTANCE stays at 12 or below, so that no prefetch reaches line 56
  // of a page or above, which lies in the quiet sets 14 and 15
  localparam int ALL_PAGE_TOP = ALL_IO_LINES - 1;
  localparam int ALL_PF_DISTANCE = 12;

  longint all_counts[string];
  bit all_pause;
  bit all_paused[2];
  bit all_over;
  bit all_flipped[string];
  line_addr_t all_lines[$];
  int all_round;
  logic [15:0] all_lock;

  function void all_preset();
    if (cfg.test != "all_mix") return;
    cfg.split_l1 = 1;
    cfg.l1_ways = 2;
    cfg.ops_per_core = 1200;
    cfg.op_pct = 40;
    cfg.store_pct = 45;
    cfg.evict_permille = 20;
    cfg.snp_keep_pct = 60;
    cfg.credit_hold_pct = 20;
    cfg.proc_hold_pct = 15;
    cfg.mem_ready_pct = 70;
    cfg.mem_rd_err_pct = 2;
    cfg.mem_wr_err_pct = 5;
    cfg.mem_b_delay_max = 160;
    cfg.watchdog_cycles = 10000;
    cfg.max_cycles = 900000;
  endfunction

  task run_all(output bit known);
    known = cfg.test == "all_mix";
    if (known) test_all_mix();
  endtask

  function void all_count(string what, longint n = 1);
    if (!all_counts.exists(what)) all_counts[what] = 0;
    all_counts[what] += n;
  endfunction

  function longint counted(string what);
    return all_counts.exists(what) ? all_counts[what] : 0;
  endfunction

  // Counts of every kind of event, taken from the agents and the model
  function void all_gather(ref longint n[string]);
    n = all_counts;
    n["maintenance commands"] = mnt_commands;
    n["core ops"] = 0;
    n["core fetches"] = 0;
    n["core grants"] = 0;
    n["core error grants"] = 0;
    n["snoops"] = 0;
    foreach (l1[c]) begin
      n["core ops"] += l1[c].ops_done;
      n["core fetches"] += l1[c].n_fetches;
      n["core grants"] += l1[c].n_grants;
      n["core error grants"] += l1[c].n_error_grants;
      n["snoops"] += l1[c].n_snoops;
    end
    n["io reads"] = io.reads_done;
    n["io writes"] = io.writes_done;
    n["memory read errors"] = mem[0].read_errors + mem[1].read_errors;
    n["memory write errors"] = mem[0].write_errors + mem[1].write_errors;
    n["read errors answered"] = model.read_errors_taken;
    n["memory copy after Invalidate"] = model.discards_seen;
    n["memory copy after write error"] = model.losses_seen;
    n["io writes seen before response"] = model.io_seen_early;
    n["io writes ordered by id"] = model.io_order_commits;
    n["older value written behind full-line writes"] = model.io_old_writebacks;
    n["io writes dropped with their line"] = model.io_lost_writes;
    n["writes answered SLVERR on a refill error"] = model.claims_min;
    n["stash hints"] = stash.hints_total;
    n["stash hint reads"] = 0;
    foreach (l1[c]) n["stash hint reads"] += l1[c].n_hint_reads;
    n["page stream reads"] = page_reads();
    if (cfg.at_pct > 0) begin
      n["atomics"] = model.at_log.size();
      n["atomics with the error flag"] = model.at_errors;
      n["atomics shown before their AtomicData"] = model.at_seen_early;
    end
  endfunction

  function void all_show(string when);
    longint n[string];
    string s;
    all_gather(n);
    s = "";
    foreach (n[k]) s = {s, $sformatf(", %s %0d", k, n[k])};
    $display("tb: [%0d] %s%s", model.cycle, when, s);
  endfunction

  task all_monitor();
    while (!all_over) begin
      wait_cycles(5000);
      all_show("events");
    end
  endtask

  // Quiet lines of one bank, in sets no traffic reaches
  function line_addr_t quiet_line(int bank);
    return fresh_line(ALL_QUIET_SET + $urandom_range(cfg.sets - 1 - ALL_QUIET_SET), bank);
  endfunction

  // Register writes under traffic
  task all_reg_write();
    int p, kind;
    bit ok;
    p = $urandom_range(NUM_PARTS - 1);
    kind = $urandom_range(9);
    case (kind)
      0: begin
        logic [31:0] v;
        v = '0;
        for (int c = 0; c < NUM_CORES; c++) v[4*c+:3] = 3'($urandom_range(3));
        reg_write(R_CORE_PART, v, ok);
        all_count("writes of CORE_PART");
      end
      1: begin
        reg_write(R_IO_PART, 32'($urandom_range(3)), ok);
        all_count("writes of IO_PART");
      end
      2: all_mask_write(p);
      3: begin
        reg_write(R_SLOT_QUOTA + 12'(4 * p), 32'($urandom_range(16)), ok);
        all_count("writes of SLOT_QUOTA");
      end
      4: begin
        reg_write(R_BW_RATE + 12'(4 * p), $urandom_range(2) == 0 ? 32'h8000_0000 : 32'($urandom_range(64, 512)), ok);
        all_count("writes of BW_RATE");
      end
      5: begin
        reg_write(R_BW_BURST + 12'(4 * p), 32'($urandom_range(2, 64)), ok);
        all_count("writes of BW_BURST");
      end
      7: begin
        stash_ctrl(NUM_CORES'($urandom));
        all_count("writes of STASH_CTRL");
      end
      8: all_lock_write();
      9: all_pf_write(p, pf_random_value(ALL_PF_DISTANCE, 30, 20));
      default: begin
        reg_write(R_TRK_TIMEOUT, $urandom_range(1) ? 32'h0 : 32'($urandom_range(300, 3000)), ok);
        all_count("writes of TRK_TIMEOUT");
      end
    endcase
  endtask

  // Keep an unlocked way in most masks, and let the others be refused
  task all_mask_write(int p);
    logic [15:0] m;
    bit taken;
    m = 16'($urandom);
    if ($urandom_range(2) == 0) m = 16'(1) << $urandom_range(15);
    if (m == 0) m = 16'h0F00;
    if ((m & ~all_lock) == 0 && $urandom_range(4) != 0) begin
      int w;
      do w = $urandom_range(WAYS - 1); while (all_lock[w]);
      m[w] = 1'b1;
    end
    way_mask_write(p, 32'(m), taken);
    all_count(taken ? "writes of WAY_MASK" : "writes of WAY_MASK refused");
  endtask

  // Lock a few ways, none, or all of them, which is always refused
  task all_lock_write();
    logic [APB_DATA_WIDTH-1:0] v;
    bit taken;
    case ($urandom_range(5))
      0: v = '0;
      1: v = 32'h0000_FFFF;
      default: v = 32'(16'($urandom) & 16'($urandom) & 16'($urandom));
    endcase
    if ($urandom_range(3) == 0) v[31:16] = 16'($urandom);
    lock_write(v, taken);
    if (taken) all_lock = v[15:0];
    all_count(taken ? "writes of WAY_LOCK" : "writes of WAY_LOCK refused");
  endtask

  task automatic all_pf_write(int p, logic [APB_DATA_WIDTH-1:0] v);
    bit taken;
    pf_ctrl_write(p, v, taken);
    all_count(taken ? "writes of PF_CTRL" : "writes of PF_CTRL refused");
  endtask

  // Prefetching on, with random fields, for the partitions the cores use
  task automatic all_pf_setup();
    for (int p = 0; p < 4; p++) all_pf_write(p, pf_random_value(ALL_PF_DISTANCE, 0, 20));
  endtask

  // Writes that every seed makes early, whatever the random writes reach:
  // a refused WAY_LOCK, three WAY_MASK writes that keep several ways, and a
  // refused PF_CTRL
  task automatic all_reg_first();
    bit taken;
    lock_write(32'h0000_FFFF, taken);
    if (taken) all_lock = 16'hFFFF;
    all_count(taken ? "writes of WAY_LOCK" : "writes of WAY_LOCK refused");
    for (int i = 0; i < 3; i++) begin
      logic [15:0] m;
      wait_cycles($urandom_range(40, 300));
      m = 16'($urandom) | (16'h000F << (4 * $urandom_range(3)));
      way_mask_write($urandom_range(NUM_PARTS - 1), 32'(m), taken);
      all_count(taken ? "writes of WAY_MASK" : "writes of WAY_MASK refused");
    end
    all_pf_write($urandom_range(NUM_PARTS - 1), pf_random_value(ALL_PF_DISTANCE, 100));
  endtask

  task all_reg_thread();
    all_reg_first();
    while (!all_over) begin
      if (all_pause) begin
        all_paused[0] = 1;
        next_cycle();
        continue;
      end
      all_paused[0] = 0;
      all_reg_write();
      wait_cycles($urandom_range(40, 300));
    end
    all_paused[0] = 1;
  endtask

  // Wait until the L2 has taken every request of core 7 from its buffer and
  // one lookup pass (80 cycles at 32 entries) has gone by. A tag error
  // injected before an Evict is decided finds the line still held by the
  // core, and the way is retired instead of invalidated.
  task all_settle();
    bit was_on;
    was_on = l1[7].random_on;
    l1[7].random_on = 0;
    while (l1[7].req_q.size() > 0 || l1[7].req_credits < REQ_CREDITS) next_cycle();
    l1[7].random_on = was_on;
    wait_cycles(80);
  endtask

  // Install a clean line of a quiet set from core 7 and return the bits of
  // its tag row that changed, which all belong to the new line's entry
  // because the rest of the row is unchanged
  task automatic all_place(line_addr_t a, ref int bits[$]);
    logic [639:0] old_row;
    logic [639:0] old_rows[64];
    ram_read(RAM_TAG, line_bank(a));
    old_row = ram_dump[line_set(a) % cfg.sets];
    for (int r = 0; r < 64; r++) old_rows[r] = ram_dump[r];

    // Load again after an error grant from a memory read error
    for (int tries = 0; tries < 4 && !model.any_holder(a); tries++) begin
      op(7, OP_LOAD, a);
      while (l1[7].directed.size() > 0 || l1[7].line_txn.exists(a)) next_cycle();
    end
    op(7, OP_EVICT, a);
    op(7, OP_IEVICT, a);
    while (l1[7].directed.size() > 0 || l1[7].req_q.size() > 0 || model.any_holder(a)) next_cycle();
    all_settle();

    // Install a line of the other quiet set too, because the last write of
    // a tag row can be held back until the next write of the same RAM
    begin
      line_addr_t f;
      f = fresh_line(line_set(a) % cfg.sets == ALL_QUIET_SET ? ALL_QUIET_SET + 1 : ALL_QUIET_SET, line_bank(a));
      op(7, OP_LOAD, f);
      while (l1[7].directed.size() > 0 || l1[7].line_txn.exists(f)) next_cycle();
      op(7, OP_EVICT, f);
      while (l1[7].directed.size() > 0 || l1[7].req_q.size() > 0 || model.any_holder(f)) next_cycle();
      all_settle();
    end
    ram_read(RAM_TAG, line_bank(a));
    bits.delete();
    for (int i = 0; i < WAYS * 32; i++)
      if (old_row[i] !== ram_dump[line_set(a) % cfg.sets][i]) bits.push_back(i);
    if (bits.size() < 2) begin
      $display("tb: installing line 0x%0h changed %0d bits of its tag row, so the tag case is left out", a,
               bits.size());
      for (int r = 0; r < 64; r++)
        if (old_rows[r] !== ram_dump[r]) $display("tb:   tag row %0d of bank %0d changed", r, line_bank(a));
      all_count("tag cases left out");
    end
  endtask

  // Load a quiet line from core 7 and return whether memory was read for it
  task automatic all_reload(line_addr_t a, output bit refilled);
    longint t;
    t = model.cycle;
    op(7, OP_LOAD, a);
    while (l1[7].directed.size() > 0 || l1[7].line_txn.exists(a)) next_cycle();
    refilled = model.refilled_since(a, t);
    op(7, OP_EVICT, a);
    op(7, OP_IEVICT, a);
    while (l1[7].directed.size() > 0 || l1[7].req_q.size() > 0 || model.any_holder(a)) next_cycle();
    all_settle();
  endtask

  // Flip one bit of a data row of a line under traffic, never twice in one word
  task all_data_single();
    line_addr_t a;
    line_data_t d;
    int rows[$];
    int word;
    string key;
    a = all_lines[$urandom_range(all_lines.size() - 1)];
    d = model.value_of(a);
    ram_read(RAM_DATA, line_bank(a));
    for (int r = 0; r < 2048; r++) if (ram_dump[r][BEAT_WIDTH-1:0] === d[BEAT_WIDTH-1:0]) rows.push_back(r);
    if (rows.size() != 1) return;
    word = $urandom_range(WORDS_PER_BEAT - 1);
    key = $sformatf("d%0d.%0d.%0d", line_bank(a), rows[0], word);
    if (all_flipped.exists(key)) return;
    all_flipped[key] = 1;
    ram_flip(RAM_DATA, line_bank(a), rows[0], word * 64 + $urandom_range(63));
    all_count("single-bit data errors injected");
  endtask

  // A corrected tag error on a quiet line: the line still hits
  task all_tag_single_quiet();
    line_addr_t a;
    int bits[$];
    bit refilled;
    logic [APB_DATA_WIDTH-1:0] count_old, count_new;
    a = quiet_line(3);
    all_place(a, bits);
    if (bits.size() < 2) return;
    rd(R_TAG_CORR_COUNT, count_old);
    ram_flip(RAM_TAG, 3, line_set(a) % cfg.sets, bits[$urandom_range(bits.size() - 1)]);
    all_reload(a, refilled);
    rd(R_TAG_CORR_COUNT, count_new);
    if (refilled)
      model.fail($sformatf("all_mix: line 0x%0h missed after a single-bit error in its tag", a));
    if (count_new == count_old)
      model.fail($sformatf("all_mix: ERR_TAG_CORR_COUNT stayed %0d after a single-bit error in the tag of line 0x%0h",
                           count_old, a));
    all_count("single-bit tag errors on quiet lines");
  endtask

  // A double-bit tag error on a clean way with no L1 copy: the way is
  // invalidated and logged, and the line is read from memory again. Which
  // bits of the row the check bits cover is not specified, so two bits of
  // the new entry are first each shown to be corrected alone.
  task all_tag_double();
    line_addr_t a;
    int bits[$];
    int covered[$];
    int set;
    bit refilled;
    logic [APB_DATA_WIDTH-1:0] status, loc, count_old, count_new;
    a = quiet_line(3);
    set = line_set(a) % cfg.sets;
    rd(R_IRQ_STATUS, status);
    if (status[1]) wr(R_IRQ_STATUS, 32'h2);
    all_place(a, bits);
    bits.shuffle();
    foreach (bits[i]) begin
      if (covered.size() == 2 || i >= 6) break;
      rd(R_TAG_CORR_COUNT, count_old);
      ram_flip(RAM_TAG, 3, set, bits[i]);
      all_reload(a, refilled);
      rd(R_TAG_CORR_COUNT, count_new);
      if (refilled) model.fail($sformatf("all_mix: line 0x%0h missed after a single-bit error in its tag row", a));
      if (count_new != count_old) covered.push_back(bits[i]);
    end
    if (covered.size() < 2) begin
      $display("tb: no two corrected bits found in the tag entry of line 0x%0h, double-bit case left out", a);
      all_count("tag cases left out");
      return;
    end
    ram_flip(RAM_TAG, 3, set, covered[0], covered[1]);
    all_reload(a, refilled);
    rd(R_IRQ_STATUS, status);
    rd(R_TAG_FATAL_LOC, loc);
    if (!refilled)
      model.fail($sformatf("all_mix: line 0x%0h hit after a double-bit error in its tag", a));
    if (!status[1] || loc[29:28] != 2'd3 || loc[24:16] != 9'(set))
      model.fail($sformatf("all_mix: double-bit error in the tag of line 0x%0h, set %0d, bank 3: IRQ_STATUS 0x%08h, ERR_TAG_FATAL_LOC 0x%08h",
                           a, set, status, loc));
    wr(R_IRQ_STATUS, 32'h2);
    all_count("double-bit tag errors");
  endtask

  // A double-bit data error in a clean quiet line: an error grant, the log,
  // then a Flush drops the line and a reload is clean
  task all_data_double();
    line_addr_t a;
    int bits[$];
    bit refilled, completed;
    logic [APB_DATA_WIDTH-1:0] status;
    line_addr_t logged;
    longint errors_before;
    a = quiet_line(2);
    rd(R_IRQ_STATUS, status);
    if (status[3]) wr(R_IRQ_STATUS, 32'h8);
    all_place(a, bits);
    inject_double(a, $urandom_range(1), $urandom_range(WORDS_PER_BEAT - 1));
    model.poisoned[a] = 1;
    errors_before = l1[7].n_error_grants;
    all_reload(a, refilled);
    if (l1[7].n_error_grants == errors_before || refilled)
      model.fail($sformatf("all_mix: load of line 0x%0h with a double-bit data error got no error grant or read memory",
                           a));
    rd(R_IRQ_STATUS, status);
    rd_addr_log(R_DATA_UNCORR_LO, logged);
    if (!status[3] || logged != a)
      model.fail($sformatf("all_mix: double-bit data error in line 0x%0h, IRQ_STATUS 0x%08h, ERR_DATA_UNCORR holds line 0x%0h",
                           a, status, logged));
    wr(R_IRQ_STATUS, 32'h8);
    mnt_run(mnt_addr_cmd(MNT_FLUSH, a, a), completed);
    model.poisoned.delete(a);
    all_reload(a, refilled);
    if (!refilled) model.fail($sformatf("all_mix: line 0x%0h hit after a Flush", a));
    all_count("double-bit data errors");
  endtask

  // Every operation over every kind of range first, then random commands,
  // with an error injected between them
  task all_mnt_thread(line_addr_t base);
    bit completed;
    while (!all_over) begin
      mnt_cmd_t m;
      int k;
      if (all_pause) begin
        all_paused[1] = 1;
        next_cycle();
        continue;
      end
      all_paused[1] = 0;
      k = all_round % 9;
      if (all_round < 9 || $urandom_range(1)) begin
        m = mnt_random_cmd(base, ALL_IO_LINES);
        m.op = 1 + k % 3;
        if (k / 3 == 0) m = mnt_addr_cmd(m.op, base + line_addr_t'($urandom_range(20)),
                                         base + line_addr_t'($urandom_range(20, ALL_IO_LINES - 1)), m.interval);
        else if (k / 3 == 1) begin
          int sf, wf;
          sf = $urandom_range(cfg.sets - 1);
          wf = $urandom_range(WAYS - 1);
          m = mnt_sw_cmd(m.op, sf, sf + $urandom_range(cfg.sets - 1 - sf), m.op == MNT_INVAL ? wf : 0,
                         m.op == MNT_INVAL ? wf + $urandom_range(WAYS - 1 - wf) : WAYS - 1,
                         4'($urandom_range(1, 15)), m.interval);
        end else m = mnt_all_cmd(m.op, m.interval);
      end else m = mnt_random_cmd(base, ALL_IO_LINES);
      mnt_run(m, completed);
      if (!completed) break;
      all_count($sformatf("maintenance %s %s", m.op == MNT_CLEAN ? "Clean" : m.op == MNT_INVAL ? "Invalidate" : "Flush",
                      m.range == RANGE_ADDR ? "address" : m.range == RANGE_SET_WAY ? "set and way" : "whole cache"));
      if (all_round >= 9) begin
        all_load(base, completed);
        if (!completed) break;
      end
      case (all_round % 5)
        0: all_tag_single_quiet();
        1: all_data_double();
        2: all_tag_double();
        default: all_data_single();
      endcase
      all_round++;
      wait_cycles($urandom_range(200));
    end
    all_paused[1] = 1;
  endtask

  // A Load of a random range of the I/O lines, or of one other line of the
  // traffic, into a random partition. A refill that meets a memory read error
  // ends the Load short with no grant to answer the error, so each read
  // error of the range during a short Load may stay unanswered.
  task all_load(line_addr_t base, output bit completed);
    line_addr_t first, last;
    int part, interval, errors_before[NUM_MEM_PORTS], errors;
    bit short_seen;
    if ($urandom_range(3) != 0) begin
      first = base + line_addr_t'($urandom_range(ALL_IO_LINES - 1));
      last = first + line_addr_t'($urandom_range(int'(base + line_addr_t'(ALL_IO_LINES - 1) - first)));
    end else begin
      first = all_lines[ALL_IO_LINES + $urandom_range(all_lines.size() - 1 - ALL_IO_LINES)];
      last = first;
    end
    part = $urandom_range(NUM_PARTS - 1);
    interval = ($urandom_range(3) == 0) ? $urandom_range(2, 6) : $urandom_range(1);
    foreach (mem[p]) errors_before[p] = mem[p].read_error_lines.size();
    lock_load(first, last, part, completed, short_seen, interval);
    if (!completed) return;
    all_count("maintenance Load address");
    if (short_seen) begin
      errors = 0;
      foreach (mem[p])
        for (int i = errors_before[p]; i < mem[p].read_error_lines.size(); i++)
          if (mem[p].read_error_lines[i] >= first && mem[p].read_error_lines[i] <= last) errors++;
      model.load_errors_max += errors;
      all_count("Loads ended short");
    end
  endtask

  // Stop the control threads, reset with the cores and the I/O master busy,
  // and access every port in the first cycle it can take a transfer
  task all_reset(pool_t pools[NUM_CORES]);
    logic [APB_DATA_WIDTH-1:0] value;
    gw_tb_io_burst first[$];
    all_pause = 1;
    while (!all_paused[0] || !all_paused[1]) next_cycle();
    wait_cycles(200 + $urandom_range(300));
    io_feed_stop = 1;
    foreach (l1[c]) l1[c].random_on = 0;
    $display("tb: reset at cycle %0d with %0d I/O reads and %0d writes open", model.cycle, io.rd_outstanding,
             io.wr_outstanding);
    reset_dut(6);
    all_lock = '0;
    apb_first("all_mix", 0, R_WAY_MASK, '0, value);
    if (value !== 32'h0000_FFFF)
      model.fail($sformatf("all_mix: WAY_MASK0 reads 0x%08h in the first cycle after reset", value));
    first.push_back(io.make(1, 8'h31, IO_REGION + 'h40, 3, 4, AXI_BURST_INCR));
    first.push_back(io.make(0, 8'h32, IO_REGION + 'h40, 3, 4, AXI_BURST_INCR));
    foreach (first[i]) io_push(first[i]);
    core_part_shadow = '0;
    wait_idle();
    check_first_access();
    stash_ctrl(NUM_CORES'($urandom));
    all_pf_setup();
    foreach (first[i])
      if (!first[i].answered && first[i].write) model.fail($sformatf("all_mix: %s offered from the reset release not answered",
                                                                     first[i].describe()));
    all_count("resets in mid-traffic");
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    $display("tb: traffic after the reset");
    foreach (l1[c]) begin
      l1[c].pool = pools[c];
      l1[c].random_on = 1;
    end
    all_pause = 0;
  endtask

  task test_all_mix();
    pool_t shared, pools[NUM_CORES];
    line_addr_t base;
    bit done;
    string corners[$] = '{"read INCR", "read WRAP", "read FIXED", "read narrow", "read unaligned", "read exclusive",
                          "write INCR", "write WRAP", "write FIXED", "write narrow", "write unaligned",
                          "write exclusive", "write line full", "write line partial",
                          "read line held in E or M", "write line held in E or M"};
    longint n[string];
    int minimum[string];
    wait_idle();
    check_first_access();
    gw_tb_mem::b_delay_max = 160;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    stash_regs_check("all_mix");
    stash_random_setup("all_mix", 30);

    // Lines: the I/O region, shared lines and private lines, all in the
    // traffic sets, so the quiet sets hold only the injected cases
    base = gw_io_line_of(IO_REGION);
    for (int i = 0; i < ALL_IO_LINES; i++) shared.push_back(base + line_addr_t'(i));
    for (int i = 0; i < 16; i++) shared.push_back(fresh_line($urandom_range(ALL_TRAFFIC_SETS - 1), i % NUM_BANKS));
    all_lines = shared;
    foreach (l1[c]) begin
      pools[c] = shared;
      for (int i = 0; i < 6; i++) begin
        line_addr_t a;
        a = fresh_line($urandom_range(ALL_TRAFFIC_SETS - 1), (c + i) % NUM_BANKS);
        pools[c].push_back(a);
        all_lines.push_back(a);
      end
    end
    mnt_universe = all_lines;

    // The I/O master on the region, every burst kind
    io.region_base = IO_REGION;
    io.region_bytes = ALL_IO_LINES * 64 - 320;
    io.long_pct = 0;
    io.wrap_pct = 20;
    io.wrap_inside_pct = 50;
    io.stray_pct = 20;
    io_timing(60, 60);
    $display("tb: all_mix: %0d shared lines and 6 private lines per core, split L1s, the I/O master on %0d of them, maintenance, register writes, memory errors and injected RAM errors",
             shared.size(), ALL_IO_LINES);

    page_streams("all_mix", $urandom_range(2, 4), '1, '{base}, ALL_PAGE_TOP, 30, 70);
    all_pf_setup();

    all_over = 0;
    all_pause = 0;
    all_lock = '0;
    fork
      all_monitor();
      all_reg_thread();
      all_mnt_thread(base);
    join_none
    foreach (l1[c]) begin
      l1[c].pool = pools[c];
      l1[c].ops_done = 0;
      l1[c].random_on = 1;
    end
    io_feed_stop = 0;
    fork
      io_feed(1 << 20);
    join_none

    // First half, a reset, then the second half
    do begin
      wait_cycles(100);
      done = 1;
      foreach (l1[c]) if (l1[c].ops_done < cfg.ops_per_core / 2) done = 0;
    end while (!done);
    all_show("events before the reset");
    all_reset(pools);
    io_feed_stop = 0;
    fork
      io_feed(1 << 20);
    join_none
    foreach (l1[c]) l1[c].ops_done = 0;
    do begin
      wait_cycles(100);
      done = 1;
      foreach (l1[c]) if (l1[c].ops_done < cfg.ops_per_core / 2) done = 0;
      if (all_round < 12) done = 0;
    end while (!done);

    // Wind down and read everything back
    all_pause = 1;
    while (!all_paused[0] || !all_paused[1]) next_cycle();
    all_over = 1;
    io_feed_stop = 1;
    drain();
    ctrl_defaults();
    io_read_back(IO_REGION, ALL_IO_LINES);
    reload_all(all_lines);
    pf_counters_check("all_mix");
    all_show("events at the end");

    // Minimum counts of each kind of event
    all_gather(n);
    minimum["core fetches"] = 100;
    minimum["core error grants"] = 2;
    minimum["io reads"] = 100;
    minimum["io writes"] = 100;
    minimum["memory read errors"] = 3;
    minimum["memory write errors"] = 3;
    minimum["memory copy after Invalidate"] = 1;
    minimum["writes of CORE_PART"] = 2;
    minimum["writes of WAY_MASK"] = 3;
    minimum["writes of SLOT_QUOTA"] = 3;
    minimum["writes of BW_RATE"] = 3;
    minimum["writes of BW_BURST"] = 2;
    minimum["writes of TRK_TIMEOUT"] = 2;
    minimum["writes of STASH_CTRL"] = 2;
    minimum["stash hints"] = 10;
    minimum["stash hint reads"] = 2;
    minimum["single-bit data errors injected"] = 1;
    minimum["single-bit tag errors on quiet lines"] = 1;
    minimum["double-bit tag errors"] = 1;
    minimum["double-bit data errors"] = 1;
    minimum["resets in mid-traffic"] = 1;
    minimum["maintenance Load address"] = 3;
    minimum["writes of WAY_LOCK"] = 2;
    minimum["writes of WAY_LOCK refused"] = 1;
    minimum["writes of PF_CTRL"] = 1;
    minimum["writes of PF_CTRL refused"] = 1;
    if (cfg.at_pct > 0) minimum["atomics"] = 100;
    foreach (minimum[k])
      if (!n.exists(k) || n[k] < minimum[k])
        model.fail($sformatf("all_mix: %0d events of kind \"%s\", at least %0d required", n.exists(k) ? n[k] : 0, k,
                             minimum[k]));
    for (int o = 1; o <= 3; o++)
      for (int r = 0; r < 3; r++) begin
        string k;
        k = $sformatf("maintenance %s %s", o == MNT_CLEAN ? "Clean" : o == MNT_INVAL ? "Invalidate" : "Flush",
                      r == RANGE_ADDR ? "address" : r == RANGE_SET_WAY ? "set and way" : "whole cache");
        if (counted(k) == 0) model.fail($sformatf("all_mix: no %s", k));
      end
    foreach (corners[i])
      if (!io_ref.kinds.exists(corners[i])) model.fail($sformatf("all_mix: corner not reached, no %s", corners[i]));
    drain();
  endtask
