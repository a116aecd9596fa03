// Prefetch cases

  gw_tb_pf_streams pf_ref;

  // What the case expects of each line since its start: memory reads, and
  // whether the line is in the L2 and was put there by a prefetch not used
  // since (with the prefetch's partition)
  int pf_expect[line_addr_t];
  bit pf_present[line_addr_t];
  int pf_prefetched[line_addr_t];

  // Lines whose prefetch the case expects dropped, or to fail its read, and
  // banks in which every prefetch of a partition is dropped
  bit pf_drop[line_addr_t];
  bit pf_fail[line_addr_t];
  logic [NUM_BANKS-1:0] pf_drop_banks[NUM_PARTS];

  // Whether the events of a partition train, and the counts the case expects
  bit pf_train_on[NUM_PARTS];
  int pf_fills[NUM_PARTS];
  int pf_uses[NUM_PARTS];
  int pf_misses[NUM_PARTS];
  bit pf_exact;
  line_addr_t pf_pages[$];
  longint pf_t0;

  localparam logic [APB_ADDR_WIDTH-1:0] PF_R_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] PF_R_SLOT_QUOTA = 12'h120;
  localparam logic [APB_ADDR_WIDTH-1:0] PF_R_BW_RATE = 12'h140;
  localparam logic [APB_ADDR_WIDTH-1:0] PF_R_BW_BURST = 12'h160;
  localparam logic [APB_DATA_WIDTH-1:0] PF_ID_VALUE = 32'h4757_0005;

  function bit pf_test();
    return cfg.test.len() > 3 && cfg.test.substr(0, 2) == "pf_";
  endfunction

  function bit pf_io_test();
    return cfg.test == "pf_drop_busy" || cfg.test == "pf_drop_wb";
  endfunction

  function void pf_preset();
    if (!pf_test()) return;
    cfg.log_events = 1;
    cfg.evict_permille = 0;
    cfg.snp_keep_pct = 100;
    cfg.l1_sets = 16;
    cfg.max_cycles = 1500000;
  endfunction

  task run_pf(output bit known);
    known = 1;
    case (cfg.test)
      "pf_stream_up": test_pf_stream("stream upwards", 1, 4, 24, 2, 6);
      "pf_stream_down": test_pf_stream("stream downwards", -1, 58, 24, 3, 5);
      "pf_page_end": test_pf_page_end();
      "pf_drop_busy": test_pf_drop_busy();
      "pf_drop_hit": test_pf_drop_hit();
      "pf_drop_token": test_pf_drop_token();
      "pf_drop_victim": test_pf_drop_victim();
      "pf_drop_wb": test_pf_drop_wb();
      "pf_drop_retired": test_pf_drop_retired();
      "pf_drop_queue": test_pf_drop_queue();
      "pf_quota": test_pf_quota();
      "pf_evict_unused": test_pf_evict_unused();
      "pf_meet_inflight": test_pf_meet_inflight();
      "pf_fill_error": test_pf_fill_error();
      "pf_ctrl_live": test_pf_ctrl_live();
      "pf_lock": test_pf_lock();
      "pf_throttle": test_pf_throttle();
      default: known = 0;
    endcase
  endtask

  // Wrappers for any test: PF_CTRL writes under the refusal rule, and the
  // counter check once traffic has drained
  task automatic pf_ctrl_write(int part, logic [APB_DATA_WIDTH-1:0] value, output bit taken, input string why = "");
    model.pf.ctrl_write(apb, part, value, taken, why);
  endtask

  task automatic pf_counters_clear();
    model.pf.counters_clear(apb);
  endtask

  task automatic pf_counters_check(string what);
    model.pf.counters_check(apb, what);
  endtask

  // Start from the state reset_dut leaves, with the counters cleared
  task automatic pf_begin();
    wait_idle();
    check_first_access();
    pf_ref = new();
    pf_expect.delete();
    pf_present.delete();
    pf_prefetched.delete();
    pf_drop.delete();
    pf_fail.delete();
    pf_pages.delete();
    foreach (pf_fills[p]) begin
      pf_drop_banks[p] = '0;
      pf_train_on[p] = 0;
      pf_fills[p] = 0;
      pf_uses[p] = 0;
      pf_misses[p] = 0;
    end
    pf_exact = 1;
    pf_counters_clear();
    pf_t0 = model.cycle;
  endtask

  // Prefetching on for a partition, a write that must be taken
  task automatic pf_set(int part, bit adapt, int degree, int distance);
    bit taken;
    pf_ctrl_write(part, pf_ctrl_word(1, adapt, degree, distance), taken);
    if (!taken)
      model.fail($sformatf("PF_CTRL%0d with DEGREE %0d and DISTANCE %0d was needed by the case and refused", part,
                           degree, distance));
    pf_ref.set_ctrl(part, degree, distance);
    pf_train_on[part] = 1;
    wait_cycles(3);
  endtask

  task automatic pf_core_parts(logic [APB_DATA_WIDTH-1:0] value);
    wr(R_CORE_PART, value);
    foreach (pf_ref.part_of[c]) pf_ref.part_of[c] = int'(value[4*c+:3]);
    wait_cycles(3);
  endtask

  function line_addr_t pf_new_page();
    next_tag++;
    return make_line(next_tag, 0, 0);
  endfunction

  task automatic pf_watch(line_addr_t base);
    pf_pages.push_back(base);
  endtask

  // A training event of the reference, with the lines it asks for taken
  // as fetched unless the case expects them dropped or present
  function void pf_train(int core, line_addr_t a);
    line_addr_t asked[$];
    string s;
    int part;
    part = pf_ref.part_of[core];
    if (!pf_train_on[part]) return;
    pf_ref.event_at(core, a, asked);
    s = "";
    foreach (asked[i]) begin
      line_addr_t x;
      x = asked[i];
      if (pf_present.exists(x) || pf_drop.exists(x) || pf_drop_banks[part][line_bank(x)]) begin
        s = {s, $sformatf(" %0d (dropped)", pf_index_of(x))};
        continue;
      end
      s = {s, $sformatf(" %0d", pf_index_of(x))};
      if (!pf_expect.exists(x)) pf_expect[x] = 0;
      pf_expect[x]++;
      if (pf_fail.exists(x)) continue;
      pf_present[x] = 1;
      pf_prefetched[x] = part;
      pf_fills[part]++;
    end
    if (asked.size() > 0)
      $display("tb: [%0d] core %0d event at index %0d asks%s", model.cycle, core, pf_index_of(a), s);
  endfunction

  // Take a read the core has been granted: a first use of a prefetched
  // line, a hit on another present line (no event), or a miss
  function void pf_note(int core, line_addr_t a);
    int part;
    part = pf_ref.part_of[core];
    if (pf_prefetched.exists(a)) begin
      pf_uses[pf_prefetched[a]]++;
      pf_prefetched.delete(a);
      pf_train(core, a);
    end else if (!pf_present.exists(a)) begin
      if (!pf_expect.exists(a)) pf_expect[a] = 0;
      pf_expect[a]++;
      pf_misses[part]++;
      pf_present[a] = 1;
      pf_train(core, a);
    end
  endfunction

  // A line that left the L2 unseen at the ports
  function void pf_gone(line_addr_t a);
    pf_present.delete(a);
    pf_prefetched.delete(a);
  endfunction

  // Wait for one core only, because other cores or the I/O master may be
  // held on purpose
  task automatic pf_wait_core(int core);
    do next_cycle(); while (!l1[core].idle());
  endtask

  task automatic pf_read(int core, line_addr_t a, int settle = 100);
    op(core, OP_LOAD, a);
    pf_wait_core(core);
    pf_note(core, a);
    wait_cycles(settle);
  endtask

  task automatic pf_read_evict(int core, line_addr_t a);
    pf_read(core, a, 0);
    op(core, OP_EVICT, a);
    pf_wait_core(core);
  endtask

  // Wait for the first memory read of a line since the case began, and for
  // its last beat when asked
  task automatic pf_wait_read(line_addr_t a, bit done, string what);
    longint t0;
    bit seen;
    t0 = model.cycle;
    seen = 0;
    while (!seen && model.cycle - t0 < 3000) begin
      next_cycle();
      if (model.pf.line_reads.exists(a))
        foreach (model.pf.line_reads[a][i]) begin
          int s;
          s = model.pf.line_reads[a][i];
          if (model.pf.reads.exists(s) && model.pf.reads[s].ar >= pf_t0 && (!done || model.pf.reads[s].done >= 0)) seen = 1;
        end
    end
    if (!seen) model.fail($sformatf("%s: no memory read of line 0x%0h %s within 3000 cycles", what, a,
                                    done ? "ended" : "started"));
  endtask

  // Memory reads of every watched page and of the lines just past its ends,
  // and of every line the case expects read, against the expectation
  function void pf_check_reads(string what);
    bit seen[line_addr_t];
    longint first;
    foreach (pf_pages[i]) begin
      for (int k = -1; k <= PF_PAGE_LINES; k++) seen[pf_pages[i] + line_addr_t'(k)] = 1;
    end
    foreach (pf_expect[a]) seen[a] = 1;
    foreach (seen[a]) begin
      int n, e;
      n = mem_count(0, a, pf_t0, first);
      e = pf_expect.exists(a) ? pf_expect[a] : 0;
      if (n != e)
        model.fail($sformatf("%s: line 0x%0h (page index %0d) read %0d times from memory, expected %0d", what, a,
                             pf_index_of(a), n, e));
    end
  endfunction

  // The counters against the case's own expectation, then the general check
  task automatic pf_expect_counters(string what);
    logic [APB_DATA_WIDTH-1:0] v;
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd(PF_REG_FILLS + 12'(4 * p), v);
      if (pf_exact && v != 32'(pf_fills[p]))
        model.fail($sformatf("%s: PF_FILLS%0d reads %0d, expected %0d", what, p, v, pf_fills[p]));
      rd(PF_REG_USEFUL + 12'(4 * p), v);
      if (pf_exact && v != 32'(pf_uses[p]))
        model.fail($sformatf("%s: PF_USEFUL%0d reads %0d, expected %0d", what, p, v, pf_uses[p]));
      rd(PF_REG_MISS + 12'(4 * p), v);
      if (pf_exact && v != 32'(pf_misses[p]))
        model.fail($sformatf("%s: MISS_COUNT%0d reads %0d, expected %0d", what, p, v, pf_misses[p]));
    end
    if (pf_exact)
      for (int p = 0; p < NUM_PARTS; p++)
        if (pf_fills[p] + pf_uses[p] + pf_misses[p] > 0)
          $display("tb: %s: partition %0d expected PF_FILLS %0d, PF_USEFUL %0d, MISS_COUNT %0d", what, p, pf_fills[p],
                   pf_uses[p], pf_misses[p]);
    pf_counters_check(what);
  endtask

  task automatic pf_end(string what);
    drain();
    model.pf.wait_quiet();
    pf_check_reads({what, ", at the end"});
    pf_expect_counters(what);
    case_end(what);
  endtask

  // Reads of a page from one core, each followed by the page's reads
  // checked against the reference
  task automatic pf_walk(string what, int core, line_addr_t base, int start, int dir, int count);
    for (int k = 0; k < count; k++) begin
      line_addr_t a;
      a = base + line_addr_t'(start + dir * k);
      pf_read(core, a);
      pf_check_reads($sformatf("%s, after the read of index %0d", what, start + dir * k));
    end
  endtask

  // A stream found and fetched ahead: every event asks for DEGREE lines
  // from the next line on, no further than DISTANCE from the last line read
  task automatic test_pf_stream(string what, int dir, int start, int count, int degree, int distance);
    line_addr_t base;
    pf_begin();
    pf_set(0, 0, degree, distance);
    base = pf_new_page();
    pf_watch(base);
    $display("tb: %s from index %0d, DEGREE %0d, DISTANCE %0d", what, start, degree, distance);
    pf_walk(what, 0, base, start, dir, count);
    pf_end(what);
  endtask

  // Streams reaching either end of their page ask for nothing past it
  task test_pf_page_end();
    line_addr_t up, down;
    pf_begin();
    pf_set(0, 0, 4, 8);
    up = pf_new_page();
    down = pf_new_page();
    pf_watch(up);
    pf_watch(down);
    pf_walk("stream up to the page end", 0, up, 50, 1, 14);
    pf_walk("stream down to the page start", 1, down, 13, -1, 14);
    pf_end("page_end");
  endtask

  // Busy line: a core's miss, then an I/O partial write, hold the line when
  // its prefetch is admitted
  task test_pf_drop_busy();
    line_addr_t base, t;
    logic [GW_IO_LINE_BYTES-1:0] mask;
    pf_begin();
    pf_set(0, 0, 2, 4);
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    pf_read(0, base + 40);
    gw_tb_mem::hold_r[t] = 1;
    op(1, OP_LOAD, t);
    pf_wait_read(t, 0, "drop_busy, core 1's miss");
    pf_expect[t] = 1;
    pf_present[t] = 1;
    pf_misses[0]++;
    pf_train(1, t);
    pf_read(0, base + 41);
    pf_check_reads("drop_busy, prefetch of a line under a core's miss");
    gw_tb_mem::hold_r.delete(t);
    wait_idle();
    wait_cycles(200);
    pf_check_reads("drop_busy, after core 1's miss ended");
    pf_read(0, t);
    pf_read(0, base + 43);
    pf_check_reads("drop_busy, reads of the lines asked for");

    // The same with an I/O partial write miss, whose refill holds the line
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    pf_read(0, base + 40);
    gw_tb_mem::hold_r[t] = 1;
    mask = '0;
    mask[7:0] = 8'hFF;
    io_push(io_line_write(t, mask));
    pf_wait_read(t, 0, "drop_busy, the I/O write's refill");
    pf_expect[t] = 1;
    pf_misses[0]++;
    pf_present[t] = 1;
    pf_read(0, base + 41);
    pf_check_reads("drop_busy, prefetch of a line under an I/O write");
    gw_tb_mem::hold_r.delete(t);
    wait_idle();
    wait_cycles(200);
    pf_check_reads("drop_busy, after the I/O write");
    pf_end("drop_busy");
  endtask

  // Hit: a line already in the L2 is not read again, and reading it later
  // is no first use
  task test_pf_drop_hit();
    line_addr_t base;
    pf_begin();
    pf_set(0, 0, 2, 4);
    base = pf_new_page();
    pf_watch(base);
    pf_read_evict(2, base + 42);
    pf_read(0, base + 40);
    pf_read(0, base + 41);
    pf_check_reads("drop_hit, prefetch of a present line");
    pf_read(0, base + 42);
    pf_read(0, base + 43);
    pf_check_reads("drop_hit, reads of the lines asked for");
    pf_end("drop_hit");
  endtask

  // No token: the event comes from a miss that took the partition's last
  // token while younger misses of the partition wait in the prefetches' banks
  task test_pf_drop_token();
    line_addr_t base, x2, x3;
    pf_begin();
    pf_set(0, 0, 2, 4);
    base = pf_new_page();
    pf_watch(base);
    wr(PF_R_BW_BURST, 32'd1);
    wr(PF_R_BW_RATE, 32'd1);
    wait_cycles(20);
    pf_read(0, base + 40);
    x2 = fresh_line(9, 2);
    x3 = fresh_line(9, 3);
    op(0, OP_LOAD, base + 41);
    wait_cycles(8);
    op(1, OP_LOAD, x2);
    op(2, OP_LOAD, x3);
    wait_idle();
    pf_drop[base + 42] = 1;
    pf_drop[base + 43] = 1;
    pf_note(0, base + 41);
    pf_note(1, x2);
    pf_note(2, x3);
    wait_cycles(200);
    pf_check_reads("drop_token, prefetches with the partition's misses waiting for tokens");

    // Unlimited again, the stream goes on from its next line
    wr(PF_R_BW_RATE, 32'h8000_0000);
    wr(PF_R_BW_BURST, 32'd64);
    wait_cycles(3);
    pf_read(0, base + 42);
    pf_read(0, base + 43);
    pf_check_reads("drop_token, after the budget was lifted");
    pf_end("drop_token");
  endtask

  // No victim: the only way of the partition's mask in the set is the
  // victim of another miss, held until its fill
  task test_pf_drop_victim();
    line_addr_t base, t, x;
    pf_begin();
    pf_set(0, 0, 2, 4);
    way_mask_set(0, 16'h0001);
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    x = fresh_line(set_of(t), line_bank(t));
    pf_read(0, base + 40);
    gw_tb_mem::hold_r[x] = 1;
    op(1, OP_LOAD, x);
    pf_wait_read(x, 0, "drop_victim, core 1's miss in the set");
    pf_drop[t] = 1;
    pf_read(0, base + 41);
    pf_check_reads("drop_victim, prefetch into a set whose only way is claimed");
    gw_tb_mem::hold_r.delete(x);
    wait_idle();
    pf_note(1, x);
    wait_cycles(200);
    pf_check_reads("drop_victim, after the miss filled");
    way_mask_set(0, 16'hFFFF);
    pf_end("drop_victim");
  endtask

  // No writeback slot: the victim is dirty and the bank's writeback buffer
  // is full of full-line I/O write misses while write addresses are held
  task test_pf_drop_wb();
    line_addr_t base, t, y;
    pf_begin();
    pf_set(0, 0, 2, 4);
    way_mask_set(0, 16'h0001);
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    y = fresh_line(set_of(t), line_bank(t));
    op(2, OP_STORE, y);
    wait_idle();
    pf_note(2, y);
    op(2, OP_EVICT, y);
    wait_idle();
    pf_read(0, base + 40);
    gw_tb_mem::hold_aw[1] = 1;
    for (int i = 0; i < 17; i++) begin
      line_addr_t w;
      w = fresh_line((set_of(t) + 1 + i % (cfg.sets - 1)) % cfg.sets, line_bank(t));
      io_push(io_line_write(w, '1, 8'(8'h20 + i % 4)));
    end
    wait_cycles(400);
    pf_drop[t] = 1;
    pf_read(0, base + 41);
    pf_check_reads("drop_wb, prefetch whose dirty victim finds no writeback slot");
    gw_tb_mem::hold_aw[1] = 0;
    wait_idle();
    wait_cycles(200);
    pf_check_reads("drop_wb, after the writes drained");
    way_mask_set(0, 16'hFFFF);
    pf_end("drop_wb");
  endtask

  // Retired way: a double-bit error in the tag of a dirty line retires its
  // way at the next lookup of the set, and a prefetch into the set is dropped
  task test_pf_drop_retired();
    line_addr_t base, t, h, d;
    logic [639:0] row_before;
    int changed[$], bits[$], count[WAYS], way, bank, set;
    if (cfg.sets != 16) begin
      model.fail("pf_drop_retired needs SETS 16");
      return;
    end
    pf_begin();
    pf_set(0, 0, 2, 4);
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    bank = line_bank(t);
    set = set_of(t);
    h = fresh_line(set, bank);
    d = fresh_line(set, bank);

    // A clean line to hit, then a dirty line whose tag entry is found by
    // the change its installation makes. A later write of the tag RAM
    // brings each row into the RAM model.
    pf_read_evict(3, h);
    pf_read_evict(3, fresh_line((set + 3) % cfg.sets, bank));
    ram_read(RAM_TAG, bank);
    row_before = ram_dump[set];
    op(2, OP_STORE, d);
    wait_idle();
    pf_note(2, d);
    op(2, OP_EVICT, d);
    wait_idle();
    pf_read_evict(3, fresh_line((set + 5) % cfg.sets, bank));
    lock_tag_changes(bank, set, row_before, changed);
    foreach (count[w]) count[w] = 0;
    foreach (changed[i]) if (changed[i] / 32 < WAYS) count[changed[i]/32]++;
    way = 0;
    foreach (count[w]) if (count[w] > count[way]) way = w;
    foreach (changed[i]) if (changed[i] / 32 == way) bits.push_back(changed[i]);
    if (bits.size() < 2) begin
      model.fail($sformatf("drop_retired: the dirty line's installation changed %0d bits of its tag entry", bits.size()));
      return;
    end
    ram_flip(RAM_TAG, bank, set, bits[0], bits[1]);
    model.golden[d] = gw_tb_mem::read_line(d);
    $display("tb: tag bits %0d and %0d of way %0d flipped in set %0d of bank %0d", bits[0], bits[1], way, set, bank);

    // A hit in the set retires the way
    pf_read_evict(3, h);
    expect_event(1, 0, "drop_retired, double-bit tag error on a dirty way");
    clear_event(1, "drop_retired");

    pf_read(0, base + 40);
    pf_drop[t] = 1;
    pf_read(0, base + 41);
    pf_check_reads("drop_retired, prefetch into a set with a retired way");
    pf_end("drop_retired");
  endtask

  // Full queue: bank 3 cannot admit while cores 1 to 7 hold 14 of its
  // shared entries with misses whose reads are held, so its queue keeps the
  // first four lines asked for and drops the rest
  task test_pf_drop_queue();
    line_addr_t base, held[$];
    longint first;
    pf_begin();
    pf_set(0, 0, 4, 32);
    base = pf_new_page();
    pf_watch(base);
    for (int c = 1; c < NUM_CORES; c++)
      for (int s = 0; s < 4; s++) begin
        line_addr_t x;
        x = fresh_line(8 + s, 3);
        gw_tb_mem::hold_r[x] = 1;
        op(c, OP_LOAD, x);
        held.push_back(x);
      end
    foreach (held[i]) pf_wait_read(held[i], 0, "drop_queue, misses holding bank 3");
    pf_drop_banks[0] = 4'b1000;
    pf_read(0, base + 0);
    pf_read(0, base + 1);
    pf_read(0, base + 2);
    pf_read(0, base + 4);
    pf_read(0, base + 5);
    pf_read(0, base + 6);
    pf_read(0, base + 8);

    // Lines of bank 3 read so far: none
    for (int k = 3; k < PF_PAGE_LINES; k += 4)
      if (mem_count(0, base + line_addr_t'(k), pf_t0, first) != 0)
        model.fail($sformatf("drop_queue: line of index %0d read while its bank could not admit", k));

    // The first four lines of bank 3 are fetched once it can admit again
    pf_drop_banks[0] = '0;
    foreach (held[i]) gw_tb_mem::hold_r.delete(held[i]);
    wait_idle();
    foreach (held[i]) pf_note(1 + i / 4, held[i]);
    for (int k = 3; k <= 15; k += 4) begin
      line_addr_t x;
      x = base + line_addr_t'(k);
      if (!pf_expect.exists(x)) pf_expect[x] = 0;
      pf_expect[x]++;
      pf_present[x] = 1;
      pf_prefetched[x] = 0;
      pf_fills[0]++;
    end
    wait_cycles(300);
    pf_check_reads("drop_queue, after bank 3 took its queue");
    pf_end("drop_queue");
  endtask

  // One partition at its slot quota (zero, then two held by misses in bank
  // 0) while another partition's stream prefetches into the same banks
  task test_pf_quota();
    line_addr_t p1, q1, p2, q2, held[$];
    int uses_before;
    pf_begin();
    pf_core_parts(32'h0003_3000);
    pf_set(0, 0, 4, 8);
    pf_set(3, 0, 4, 8);

    // Quota zero: every prefetch of partition 3 is dropped at the queue head
    wr(PF_R_SLOT_QUOTA + 12'hC, 32'd0);
    wait_cycles(3);
    pf_drop_banks[3] = 4'b1111;
    p1 = pf_new_page();
    q1 = pf_new_page();
    pf_watch(p1);
    pf_watch(q1);
    uses_before = pf_uses[0];
    for (int k = 0; k < 16; k++) begin
      pf_read(4, q1 + line_addr_t'(k));
      pf_read(0, p1 + line_addr_t'(k));
    end
    pf_check_reads("quota, partition 3 at a quota of zero");
    $display("tb: quota zero: partition 0's stream found %0d of its 16 reads prefetched", pf_uses[0] - uses_before);

    // Quota two, held in bank 0 by core 3's misses
    wr(PF_R_SLOT_QUOTA + 12'hC, 32'd2);
    wait_cycles(3);
    for (int s = 0; s < 4; s++) begin
      line_addr_t x;
      x = fresh_line(8 + s, 0);
      gw_tb_mem::hold_r[x] = 1;
      op(3, OP_LOAD, x);
      held.push_back(x);
    end
    foreach (held[i]) pf_wait_read(held[i], 0, "quota, core 3's misses in bank 0");
    pf_drop_banks[3] = 4'b0001;
    p2 = pf_new_page();
    q2 = pf_new_page();
    pf_watch(p2);
    pf_watch(q2);
    uses_before = pf_uses[0];
    for (int k = 0; k < 16; k++) begin
      pf_read(4, q2 + line_addr_t'(k));
      pf_read(0, p2 + line_addr_t'(k));
    end
    pf_check_reads("quota, partition 3 at its quota of two in bank 0");
    $display("tb: quota two: partition 0's stream found %0d of its 16 reads prefetched", pf_uses[0] - uses_before);
    foreach (held[i]) gw_tb_mem::hold_r.delete(held[i]);
    wait_idle();
    foreach (held[i]) pf_note(3, held[i]);
    wr(PF_R_SLOT_QUOTA + 12'hC, 32'd16);
    pf_end("quota");
  endtask

  // A prefetched line left unused stays the next victim of its set
  task test_pf_evict_unused();
    line_addr_t base, t, a1, b1, q;
    pf_begin();
    pf_set(0, 0, 1, 4);
    way_mask_set(0, 16'h0003);
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    a1 = fresh_line(set_of(t), line_bank(t));
    b1 = fresh_line(set_of(t), line_bank(t));
    q = fresh_line(set_of(t), line_bank(t));
    pf_read_evict(3, a1);
    pf_read_evict(3, b1);
    pf_read(0, base + 40);
    pf_read(0, base + 41);
    pf_wait_read(t, 1, "evict_unused, the prefetch's fill");
    wait_cycles(20);
    pf_gone(a1);

    // The next miss in the set takes the prefetched line's way, and the
    // other line stays
    pf_read_evict(3, q);
    pf_gone(t);
    pf_read_evict(3, b1);
    pf_check_reads("evict_unused, after a miss in the set");
    pf_read(0, t);
    pf_read_evict(3, a1);
    pf_check_reads("evict_unused, reads of the evicted lines");
    way_mask_set(0, 16'hFFFF);
    pf_end("evict_unused");
  endtask

  // A core request meeting its line's prefetch in flight waits for the fill
  // and hits, with no second memory read
  task test_pf_meet_inflight();
    line_addr_t base, t;
    longint t_req, first;
    tb_event_t g[$];
    pf_begin();
    pf_set(0, 0, 1, 4);
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    gw_tb_mem::hold_r[t] = 1;
    pf_read(0, base + 40);
    pf_read(0, base + 41);
    pf_wait_read(t, 0, "meet_inflight, the prefetch");
    t_req = model.cycle;
    op(0, OP_LOAD, t);
    wait_cycles(200);
    grants_of(0, t, t_req, g);
    if (g.size() != 0) model.fail("meet_inflight: the read was granted while its line's prefetch waited for its data");
    if (mem_count(0, t, pf_t0, first) != 1)
      model.fail($sformatf("meet_inflight: line read %0d times while its prefetch was in flight", mem_count(0, t, pf_t0, first)));
    gw_tb_mem::hold_r.delete(t);
    wait_idle();
    grants_of(0, t, t_req, g);
    if (g.size() != 1 || g[0].err) model.fail("meet_inflight: expected one grant without the error flag");
    pf_note(0, t);
    wait_cycles(100);
    pf_check_reads("meet_inflight");
    pf_end("meet_inflight");
  endtask

  // A prefetch fill with a refill error: MEM_READ logged with the line,
  // nothing installed, and the line's read then misses. Then the same error
  // while a core request waits for the prefetch.
  task test_pf_fill_error();
    line_addr_t base, t, t2;
    longint t_req, first;
    tb_event_t g[$];
    pf_begin();
    pf_set(0, 0, 1, 4);
    wr(R_IRQ_STATUS, 32'h0000_01FF);
    base = pf_new_page();
    pf_watch(base);
    t = base + 42;
    gw_tb_mem::fail_next_read[t] = 1;
    pf_fail[t] = 1;
    pf_read(0, base + 40);
    pf_read(0, base + 41);
    pf_wait_read(t, 1, "fill_error, the prefetch");
    wait_cycles(50);
    expect_event(IRQ_MEM_READ, 0, "fill_error, prefetch refill error");
    expect_addr_log(R_MEM_READ_LO, t, "fill_error, prefetch refill error");
    if (model.error_grants != 0) model.fail("fill_error: a prefetch's refill error was answered by an error grant");
    pf_read(0, t);
    pf_check_reads("fill_error, read after the failed prefetch");

    // The error while a request waits: the request reads the line itself
    base = pf_new_page();
    pf_watch(base);
    t2 = base + 42;
    gw_tb_mem::hold_r[t2] = 1;
    gw_tb_mem::fail_next_read[t2] = 1;
    pf_fail[t2] = 1;
    pf_read(0, base + 40);
    pf_read(0, base + 41);
    pf_wait_read(t2, 0, "fill_error, the second prefetch");
    t_req = model.cycle;
    op(0, OP_LOAD, t2);
    wait_cycles(100);
    gw_tb_mem::hold_r.delete(t2);
    wait_idle();
    grants_of(0, t2, t_req, g);
    if (g.size() != 1 || g[0].err) model.fail("fill_error: the waiting read did not get one grant without the error flag");
    if (mem_count(0, t2, t_req, first) != 1)
      model.fail($sformatf("fill_error: line read %0d times after the waiting request, expected its own read once",
                           mem_count(0, t2, t_req, first)));
    pf_note(0, t2);
    wait_cycles(100);
    pf_check_reads("fill_error, request that met the failed prefetch");
    expect_event(IRQ_MEM_READ, 1, "fill_error, second refill error");
    expect_addr_log(R_MEM_READ_LO, t, "fill_error, the log keeps the first error");
    clear_event(IRQ_MEM_READ, "fill_error");
    if (model.error_grants != 0) model.fail("fill_error: a prefetch's refill error was answered by an error grant");
    pf_end("fill_error");
  endtask

  // PF_CTRL rules, and writes while a stream runs
  task test_pf_ctrl_live();
    logic [APB_DATA_WIDTH-1:0] v;
    line_addr_t base;
    bit taken;
    int k;
    pf_begin();

    $display("tb: reset values and refusals");
    rd(PF_R_ID, v);
    if (v !== PF_ID_VALUE) model.fail($sformatf("ID reads 0x%08h, expected 0x%08h", v, PF_ID_VALUE));
    for (int p = 0; p < NUM_PARTS; p++) begin
      model.pf.ctrl_check(apb, p, "reset value");
      rd(PF_REG_FILLS + 12'(4 * p), v);
      if (v != 0) model.fail($sformatf("PF_FILLS%0d reads 0x%08h after reset", p, v));
      rd(PF_REG_USEFUL + 12'(4 * p), v);
      if (v != 0) model.fail($sformatf("PF_USEFUL%0d reads 0x%08h after reset", p, v));
    end
    pf_ctrl_write(5, pf_ctrl_word(1, 0, 0, 8), taken, "DEGREE 0 with EN");
    pf_ctrl_write(5, pf_ctrl_word(1, 1, 5, 8), taken, "DEGREE 5 with EN");
    pf_ctrl_write(5, pf_ctrl_word(1, 0, 7, 8), taken, "DEGREE 7 with EN");
    pf_ctrl_write(5, pf_ctrl_word(1, 0, 2, 0), taken, "DISTANCE 0 with EN");
    pf_ctrl_write(5, pf_ctrl_word(1, 0, 2, 33), taken, "DISTANCE 33 with EN");
    pf_ctrl_write(5, pf_ctrl_word(1, 1, 4, 63), taken, "DISTANCE 63 with EN");
    pf_ctrl_write(5, pf_ctrl_word(0, 1, 0, 0), taken, "EN clear, fields taken as written");
    pf_ctrl_write(5, pf_ctrl_word(0, 0, 7, 63), taken, "EN clear with DEGREE 7 and DISTANCE 63");
    pf_ctrl_write(5, pf_ctrl_word(1, 1, 4, 32) | 32'hFFFF_C08C, taken, "reserved and CUR_DISTANCE bits set");
    pf_ctrl_write(5, pf_ctrl_word(1, 0, 1, 1), taken, "the smallest values");
    pf_ctrl_write(5, 32'h0, taken, "off");

    $display("tb: a stream under PF_CTRL writes");
    pf_set(0, 0, 1, 4);
    base = pf_new_page();
    pf_watch(base);
    k = 0;
    for (; k < 6; k++) pf_read(0, base + line_addr_t'(k));
    pf_ctrl_write(0, pf_ctrl_word(1, 0, 5, 12), taken, "DEGREE 5 while the stream runs");
    pf_ctrl_write(0, pf_ctrl_word(1, 0, 3, 40), taken, "DISTANCE 40 while the stream runs");
    pf_ctrl_write(0, pf_ctrl_word(1, 0, 3, 12), taken, "DEGREE 3 and DISTANCE 12 while the stream runs");
    pf_ref.set_ctrl(0, 3, 12);
    wait_cycles(3);
    for (; k < 12; k++) pf_read(0, base + line_addr_t'(k));
    pf_check_reads("ctrl_live, after DEGREE 3 and DISTANCE 12");

    // Off: no event trains, while first uses still count
    pf_ctrl_write(0, pf_ctrl_word(0, 0, 0, 0), taken, "EN clear while the stream runs");
    pf_train_on[0] = 0;
    wait_cycles(3);
    for (; k < 30; k++) pf_read(0, base + line_addr_t'(k));
    pf_check_reads("ctrl_live, with prefetching off");

    // On again: the stream kept its state and goes on ahead of the next read
    pf_ctrl_write(0, pf_ctrl_word(1, 0, 2, 6), taken, "EN set again with DEGREE 2 and DISTANCE 6");
    pf_ref.set_ctrl(0, 2, 6);
    pf_train_on[0] = 1;
    wait_cycles(3);
    for (; k < 44; k++) pf_read(0, base + line_addr_t'(k));
    pf_check_reads("ctrl_live, after prefetching was set on again");

    // Counters clear on any write. Wait for the last event's prefetches
    // first, because a fill that lands after the clear counts again.
    model.pf.wait_quiet();
    wr(PF_REG_FILLS, 32'h1234_5678);
    rd(PF_REG_FILLS, v);
    if (v != 0) model.fail($sformatf("PF_FILLS0 reads %0d right after a write", v));
    wr(PF_REG_USEFUL, 32'hFFFF_FFFF);
    rd(PF_REG_USEFUL, v);
    if (v != 0) model.fail($sformatf("PF_USEFUL0 reads %0d right after a write", v));
    pf_fills[0] = 0;
    pf_uses[0] = 0;
    pf_end("ctrl_live");
  endtask

  // Prefetches beside a Load into locked ways never take a locked way, so
  // every loaded line stays and is never read from memory again
  task test_pf_lock();
    line_addr_t load_base, pages[$], loaded[$];
    logic [APB_DATA_WIDTH-1:0] status;
    longint t_done, first;
    pf_begin();
    pf_exact = 0;
    pf_set(0, 0, 4, 16);
    way_mask_set(0, 16'h000F);
    lock_set(16'h0003);
    next_tag++;
    load_base = make_line(next_tag, 0, 0);
    next_tag++;
    for (int i = 0; i < 2 * PF_PAGE_LINES; i++) loaded.push_back(load_base + line_addr_t'(i));
    for (int i = 0; i < 6; i++) pages.push_back(pf_new_page());

    // Three streams beside the Load, three more after it
    lock_load_start(load_base, load_base + line_addr_t'(2 * PF_PAGE_LINES - 1), 0);
    for (int c = 0; c < 3; c++)
      for (int k = 0; k < PF_PAGE_LINES; k++) op(c, OP_LOAD, pages[c] + line_addr_t'(k));
    lock_wait_done(200000, status);
    if (status[MNT_STATUS_LOAD_SHORT]) model.fail($sformatf("lock: the Load ended short, MNT_STATUS 0x%08h", status));
    wait_idle();
    t_done = model.cycle;
    for (int c = 0; c < 3; c++)
      for (int k = 0; k < PF_PAGE_LINES; k++) op(c, OP_LOAD, pages[3+c] + line_addr_t'(k));
    wait_idle();
    model.pf.wait_quiet();
    foreach (loaded[i])
      if (mem_count(0, loaded[i], t_done, first) != 0)
        model.fail($sformatf("lock: loaded line 0x%0h read from memory after the Load", loaded[i]));
    lock_expect_hits(loaded, 5, "lock, loaded lines after six streams");
    lock_set(16'h0000);
    way_mask_set(0, 16'hFFFF);
    pf_end("lock");
  endtask

  // Accuracy throttle: fills never used halve the distance in use at the
  // end of a window of 256 fills, and fills all used double it back
  task automatic pf_throttle_expect(output int cur, output bit near);
    longint ev_cycle[$];
    int ev_kind[$];
    int fills, used, distance;
    near = 0;
    foreach (model.pf.reads[s])
      if (model.pf.reads[s].pf && !model.pf.reads[s].err && model.pf.reads[s].done > model.pf.ctrl_cycle[0]) begin
        if (model.pf.reads[s].by_core || model.pf.reads[s].by_io || model.pf.reads[s].by_load) near = 1;
        ev_cycle.push_back(model.pf.reads[s].done);
        ev_kind.push_back(0);
        if (model.pf.reads[s].by_core && model.pf.reads[s].used) begin
          ev_cycle.push_back(model.pf.reads[s].use_cycle);
          ev_kind.push_back(1);
        end
      end
    foreach (model.pf.uses[i])
      if (model.pf.uses[i].lo > model.pf.ctrl_cycle[0]) begin
        ev_cycle.push_back(model.pf.uses[i].hi - 8);
        ev_kind.push_back(1);
      end

    // Take the events in cycle order
    distance = int'(model.pf.ctrl[0][13:8]);
    cur = distance;
    fills = 0;
    used = 0;
    while (ev_cycle.size() > 0) begin
      int k;
      k = 0;
      foreach (ev_cycle[i]) if (ev_cycle[i] < ev_cycle[k] || (ev_cycle[i] == ev_cycle[k] && ev_kind[i] > ev_kind[k])) k = i;
      if (ev_kind[k] == 0) fills++;
      else used++;
      ev_cycle.delete(k);
      ev_kind.delete(k);
      if (fills == PF_TB_WINDOW) begin
        if ((used >= PF_TB_LOW - 4 && used < PF_TB_LOW + 4) || (used >= PF_TB_HIGH - 4 && used < PF_TB_HIGH + 4)) near = 1;
        $display("tb: throttle window of %0d fills ends with %0d first uses", fills, used);
        if (used < PF_TB_LOW) cur = cur / 2 > 1 ? cur / 2 : 1;
        else if (used >= PF_TB_HIGH) cur = 2 * cur < distance ? 2 * cur : distance;
        fills = 0;
        used = 0;
      end
    end
  endtask

  task automatic pf_throttle_check(string what);
    logic [APB_DATA_WIDTH-1:0] v, fills;
    int cur;
    bit near;
    drain();
    model.pf.wait_quiet();
    pf_throttle_expect(cur, near);
    rd(PF_REG_CTRL, v);
    rd(PF_REG_FILLS, fills);
    $display("tb: throttle %s: PF_FILLS0 %0d, CUR_DISTANCE %0d, expected %0d from the ports", what, fills, v[21:16], cur);
    if (near)
      model.fail($sformatf("throttle %s: a window ended within four first uses of a threshold, or a fill may have been a demand read, so the case cannot decide the distance",
                           what));
    else if (int'(v[21:16]) != cur)
      model.fail($sformatf("throttle %s: CUR_DISTANCE %0d, expected %0d", what, v[21:16], cur));
  endtask

  // A core touches two lines of each of its pages, so every page gives
  // fills that are never used
  task automatic pf_unused_core(int core, int pages);
    for (int n = 0; n < pages; n++) begin
      line_addr_t base;
      int i0;
      base = pf_new_page();
      i0 = (int'(base[15:11]) * 6) % 56;
      op(core, OP_LOAD, base + line_addr_t'(i0));
      pf_wait_core(core);
      op(core, OP_LOAD, base + line_addr_t'(i0 + 1));
      pf_wait_core(core);
    end
  endtask

  task automatic pf_unused_pages(int pages);
    fork
      pf_unused_core(0, pages);
      pf_unused_core(1, pages);
      pf_unused_core(2, pages);
      pf_unused_core(3, pages);
    join
  endtask

  task test_pf_throttle();
    logic [APB_DATA_WIDTH-1:0] v;
    int rounds;
    pf_begin();
    pf_exact = 0;
    pf_set(0, 1, 4, 32);
    model.pf.ctrl_check(apb, 0, "throttle, after the write");

    // Unused fills until at least one window has ended
    rounds = 0;
    do begin
      pf_unused_pages(4);
      model.pf.wait_quiet();
      rd(PF_REG_FILLS, v);
      rounds++;
    end while (v < PF_TB_WINDOW && rounds < 12);
    pf_throttle_check("after unused fills");

    // One core reads whole pages one line at a time, using every fill
    rounds = 0;
    do begin
      line_addr_t base;
      base = pf_new_page();
      for (int k = 0; k < PF_PAGE_LINES; k++) begin
        op(0, OP_LOAD, base + line_addr_t'(k));
        pf_wait_core(0);
      end
      model.pf.wait_quiet();
      rd(PF_REG_FILLS, v);
      rounds++;
    end while (v < 2 * PF_TB_WINDOW + 32 && rounds < 12);
    pf_throttle_check("after used fills");

    // A write sets the distance in use to DISTANCE again
    begin
      bit taken;
      pf_ctrl_write(0, pf_ctrl_word(1, 1, 4, 24), taken, "throttle, a new DISTANCE");
      rd(PF_REG_CTRL, v);
      if (v[21:16] != 6'd24) model.fail($sformatf("throttle: CUR_DISTANCE %0d after a write of DISTANCE 24", v[21:16]));
    end
    pf_end("throttle");
  endtask
