// Stashing cases

  // Cycle and counter values at the start of a step
  typedef struct {
    longint cycle;
    longint sent;
    longint dropped;
  } stash_mark_t;

  function bit stash_test();
    return cfg.test.len() > 6 && cfg.test.substr(0, 5) == "stash_";
  endfunction

  function void stash_preset();
    if (!stash_test()) return;
    cfg.snp_keep_pct = 100;
    cfg.evict_permille = 0;
    cfg.log_events = 1;
    cfg.max_cycles = 600000;
    case (cfg.test)
      "stash_putm": cfg.rspdn_depth = 2;
      "stash_evict_queued": cfg.op_pct = 100;
      "stash_measure": begin
        cfg.mem_jitter = 0;
        cfg.credit_hold_pct = 0;
        cfg.proc_hold_pct = 0;
        cfg.credit_delay_max = 0;
        cfg.mem_ready_pct = 100;
      end
      default: ;
    endcase
  endfunction

  task run_stash(output bit known);
    known = 1;
    case (cfg.test)
      "stash_hit": test_stash_hit();
      "stash_miss_victim": test_stash_miss_victim();
      "stash_partial_m": test_stash_partial_m();
      "stash_evict_queued": test_stash_evict_queued();
      "stash_putm": test_stash_putm();
      "stash_fwd_full": test_stash_fwd_full();
      "stash_fwd_other_core": test_stash_fwd_other_core();
      "stash_disabled": test_stash_disabled();
      "stash_slverr": test_stash_slverr();
      "stash_burst": test_stash_burst();
      "stash_poison": test_stash_poison();
      "stash_same_id": test_stash_same_id();
      "stash_measure": test_stash_measure();
      "stash_wb_order": test_stash_wb_order();
      default: known = 0;
    endcase
  endtask

  // Ask for a stash in a write burst's AWUSER
  function void stash_tag(gw_tb_io_burst b, int target, bit stash = 1);
    b.user = {stash, 3'(target)};
  endfunction

  function gw_tb_io_burst stash_line_write(line_addr_t a, logic [GW_IO_LINE_BYTES-1:0] mask, int target,
                                           logic [IO_ID_WIDTH-1:0] id = 8'h31);
    gw_tb_io_burst b;
    b = io_line_write(a, mask, id);
    stash_tag(b, target);
    return b;
  endfunction

  // Share of hints a core answers with ReadShared when the core rules allow it
  function void hint_reads(int core, int pct);
    cfg.hint_read_pct[core] = pct;
  endfunction

  task automatic stash_enable(logic [NUM_CORES-1:0] mask);
    wr(R_STASH_CTRL, 32'(mask));

    // Give the new value the three cycles it needs to reach queued line operations
    wait_cycles(4);
  endtask

  task automatic stash_mark(output stash_mark_t m);
    logic [APB_DATA_WIDTH-1:0] v;
    rd(R_STASH_SENT, v);
    m.sent = longint'(v);
    rd(R_STASH_DROPPED, v);
    m.dropped = longint'(v);
    m.cycle = model.cycle;
  endtask

  task automatic stash_deltas(stash_mark_t m, output int sent, output int dropped);
    logic [APB_DATA_WIDTH-1:0] s, d;
    rd(R_STASH_SENT, s);
    rd(R_STASH_DROPPED, d);
    sent = int'(longint'(s) - m.sent);
    dropped = int'(longint'(d) - m.dropped);
  endtask

  task automatic stash_expect_counts(string what, stash_mark_t m, int sent, int dropped);
    int s, d;
    stash_deltas(m, s, d);
    $display("tb: %s: STASH_SENT +%0d, STASH_DROPPED +%0d", what, s, d);
    if (s != sent || d != dropped)
      model.fail($sformatf("%s: STASH_SENT +%0d and STASH_DROPPED +%0d, expected +%0d and +%0d", what, s, d,
                           sent, dropped));
  endtask

  function int hints_at(int core, line_addr_t a, longint from);
    return snoop_count(core, a, from, FWD_STASH_HINT);
  endfunction

  function int hints_elsewhere(int core, line_addr_t a, longint from);
    int n;
    n = 0;
    for (int c = 0; c < NUM_CORES; c++) if (c != core) n += hints_at(c, a, from);
    return n;
  endfunction

  function void expect_hints(string what, int core, line_addr_t a, longint from, int n);
    if (hints_at(core, a, from) != n)
      model.fail($sformatf("%s: core %0d got %0d hints for line 0x%0h, expected %0d", what, core,
                           hints_at(core, a, from), a, n));
    if (hints_elsewhere(core, a, from) != 0)
      model.fail($sformatf("%s: %0d hints for line 0x%0h reached cores other than core %0d", what,
                           hints_elsewhere(core, a, from), a, core));
  endfunction

  function void expect_no_hint(string what, line_addr_t a, longint from);
    if (hints_at(0, a, from) + hints_elsewhere(0, a, from) != 0)
      model.fail($sformatf("%s: %0d hints for line 0x%0h, expected none", what,
                           hints_at(0, a, from) + hints_elsewhere(0, a, from), a));
  endfunction

  function longint first_hint(int core, line_addr_t a, longint from);
    foreach (l1[core].fwd_log[i])
      if (l1[core].fwd_log[i].cycle >= from && l1[core].fwd_log[i].addr == a
          && l1[core].fwd_log[i].op == int'(FWD_STASH_HINT))
        return l1[core].fwd_log[i].cycle;
    return -1;
  endfunction

  function void expect_mem(string what, bit write, line_addr_t a, longint from, int n);
    longint first;
    expect_count($sformatf("%s: memory %s of line 0x%0h", what, write ? "writes" : "reads", a),
                 mem_count(write, a, from, first), n);
  endfunction

  // Hints leave after the line operation is done, which can be after the write response
  task stash_quiet();
    wait_idle();
    wait_cycles(40);
    wait_idle();
  endtask

  task automatic wait_until_snooped(string what, int core, line_addr_t a, longint from, fwd_op_e kind);
    int waited;
    waited = 0;
    while (snoop_count(core, a, from, kind) == 0 && waited < 2000) begin
      next_cycle();
      waited++;
    end
    if (waited >= 2000)
      model.fail($sformatf("%s: no %s for line 0x%0h reached core %0d within 2000 cycles", what, kind.name(),
                           a, core));
  endtask

  // Load a line that the core must hold in its L1
  task automatic expect_l1_hit(string what, int core, line_addr_t a, int word = -1);
    longint reqs, hits;
    reqs = l1[core].n_reqs;
    hits = l1[core].n_hits;
    op(core, OP_LOAD, a, word);
    wait_idle();
    if (l1[core].n_reqs != reqs || l1[core].n_hits != hits + 1)
      model.fail($sformatf("%s: core %0d missed its L1 on stashed line 0x%0h", what, core, a));
  endtask

  task automatic stash_case_start();
    io_case_start();
    io_timing(80, 70);
    for (int c = 0; c < NUM_CORES; c++) hint_reads(c, 0);
  endtask

  task automatic stash_occupancy(int part, output longint occupancy, output longint misses);
    logic [APB_DATA_WIDTH-1:0] v;
    rd(R_OCCUPANCY + 12'(4 * part), v);
    occupancy = longint'(v);
    rd(R_MISS_COUNT + 12'(4 * part), v);
    misses = longint'(v);
  endtask

  // Full-line stash hits, read back by the target
  task test_stash_hit();
    string what;
    line_addr_t a, s;
    stash_mark_t m;
    int target;
    what = "stash_hit";
    target = 3;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);

    // Stash a line with no L1 copy
    a = fresh_line(3, 1);
    load_line(0, a);
    stash_mark(m);
    io_push(stash_line_write(a, '1, target));
    stash_quiet();
    expect_hints(what, target, a, m.cycle, 1);
    void'(expect_grant(what, target, a, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    expect_mem(what, 0, a, m.cycle, 0);
    stash_expect_counts({what, ", line with no L1 copy"}, m, 1, 0);
    expect_l1_hit(what, target, a);
    $display("tb: full-line stash hit on line 0x%0h, hint at core %0d, read and hit in its L1", a, target);

    // Stash a line shared by three cores
    s = fresh_line(5, 2);
    foreach (l1[c])
      if (c >= 1 && c <= 3) begin
        op(c, OP_LOAD, s);
        wait_idle();
      end
    stash_mark(m);
    io_push(stash_line_write(s, '1, target, 8'h32));
    stash_quiet();
    for (int c = 1; c <= 3; c++)
      expect_count($sformatf("%s: SnpInv to core %0d for the stash write over its S copy of line 0x%0h", what,
                             c, s), snoop_count(c, s, m.cycle, FWD_SNP_INV), 1);
    expect_hints(what, target, s, m.cycle, 1);
    void'(expect_grant(what, target, s, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    expect_mem(what, 0, s, m.cycle, 0);
    stash_expect_counts({what, ", shared line"}, m, 1, 0);
    expect_l1_hit(what, target, s);
    if (model.state_of(1, s) != L1_I || model.state_of(2, s) != L1_I)
      model.fail($sformatf("%s: a sharer of line 0x%0h kept its copy over the stash write", what, s));
    io_push(io_line_read(a));
    io_push(io_line_read(s));
    wait_idle();
    $display("tb: full-line stash hit on line 0x%0h shared by cores 1 to 3, hint at core %0d", s, target);

    // Stash over another core's M copy
    a = fresh_line(9, 0);
    op(5, OP_STORE, a);
    wait_idle();
    stash_mark(m);
    io_push(stash_line_write(a, '1, target, 8'h33));
    stash_quiet();
    expect_count($sformatf("%s: SnpInv to core 5 holding line 0x%0h in M", what, a), snoop_count(5, a, m.cycle,
                                                                                                 FWD_SNP_INV), 1);
    expect_hints(what, target, a, m.cycle, 1);
    void'(expect_grant(what, target, a, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    expect_mem(what, 0, a, m.cycle, 0);
    stash_expect_counts({what, ", line in M at another core"}, m, 1, 0);
    io_push(io_line_read(a));
    wait_idle();
    $display("tb: full-line stash hit on line 0x%0h held in M by core 5, hint at core %0d", a, target);
    io_case_end(what);
  endtask

  // Full-line stash miss evicting a dirty victim that an L1 holds in M
  task test_stash_miss_victim();
    string what;
    line_addr_t v, a;
    stash_mark_t m;
    longint occ1, occ2, miss1, miss2, occ1_after, occ2_after, miss1_after, miss2_after, t1;
    int target, owner, bank, set, way;
    what = "stash_miss_victim";
    target = 2;
    owner = 4;
    bank = 2;
    set = 7;
    way = 5;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);

    // Give the I/O partition and the owner's partition one way of the set
    set_partition(owner, 2);
    set_way_mask(2, WAYS'(1) << way);
    set_way_mask(1, WAYS'(1) << way);
    wr(R_IO_PART, 32'd1);
    v = fresh_line(set, bank);
    op(owner, OP_STORE, v);
    wait_idle();
    if (model.state_of(owner, v) != L1_M)
      model.fail($sformatf("%s: setup left line 0x%0h in %s at core %0d, expected M", what, v,
                           model.state_of(owner, v).name(), owner));
    stash_occupancy(1, occ1, miss1);
    stash_occupancy(2, occ2, miss2);

    // Stash a line of the same set into that way
    a = fresh_line(set, bank);
    stash_mark(m);
    io_push(stash_line_write(a, '1, target));
    stash_quiet();
    wait_cycles(200);
    expect_count($sformatf("%s: SnpInv recalling victim 0x%0h from core %0d", what, v, owner),
                 snoop_count(owner, v, m.cycle, FWD_SNP_INV), 1);
    if (model.state_of(owner, v) != L1_I)
      model.fail($sformatf("%s: core %0d keeps victim 0x%0h", what, owner, v));
    expect_mem({what, ", dirty victim written back"}, 1, v, m.cycle, 1);
    expect_mem({what, ", stashed line never read"}, 0, a, m.cycle, 0);
    expect_hints(what, target, a, m.cycle, 1);
    void'(expect_grant(what, target, a, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    stash_expect_counts(what, m, 1, 0);
    stash_occupancy(1, occ1_after, miss1_after);
    stash_occupancy(2, occ2_after, miss2_after);
    $display("tb: OCCUPANCY1 %0d to %0d, OCCUPANCY2 %0d to %0d, MISS_COUNT1 %0d to %0d", occ1, occ1_after, occ2,
             occ2_after, miss1, miss1_after);
    expect_count({what, ": lines added to OCCUPANCY1 by the stash miss"}, int'(occ1_after - occ1), 1);
    expect_count({what, ": lines taken from OCCUPANCY2 by the eviction"}, int'(occ2 - occ2_after), 1);
    expect_count({what, ": MISS_COUNT1 change for a stash miss"}, int'(miss1_after - miss1), 0);
    expect_l1_hit(what, target, a);
    $display("tb: full-line stash miss of line 0x%0h evicted dirty line 0x%0h from core %0d, core %0d read it from the L2",
             a, v, owner, target);

    // Flush the stashed line, which is dirty
    io_flush_dirty(what, a);

    // Load the victim back from memory
    t1 = model.cycle;
    op(5, OP_LOAD, v);
    wait_idle();
    expect_mem({what, ", victim loaded again"}, 0, v, t1, 1);
    io_push(io_line_read(a));
    wait_idle();
    wr(R_IO_PART, 32'd0);
    set_partition(owner, 0);
    set_way_mask(1, '1);
    set_way_mask(2, '1);
    stash_miss_tokens(what, target);
    io_case_end(what);
  endtask

  // Full-line stash misses wait for memory tokens of the I/O partition, so
  // eight of them take seven refills of a one-line bucket at 8 lines per
  // 1024 cycles
  task stash_miss_tokens(string what, int target);
    line_addr_t lines[8];
    stash_mark_t m;
    longint occ, misses, occ_after, misses_after, t1, took;
    wr(R_IO_PART, 32'd3);
    stash_occupancy(3, occ, misses);
    wr(R_BW_BURST + 12'hC, 32'd1);
    wr(R_BW_RATE + 12'hC, 32'd8);
    stash_mark(m);
    t1 = model.cycle;
    foreach (lines[i]) begin
      lines[i] = fresh_line(8 + i, i % NUM_BANKS);
      io_push(stash_line_write(lines[i], '1, target, 8'(8'h50 + i % 2)));
    end
    wait_idle_io();
    took = model.cycle - t1;
    $display("tb: eight full-line stash misses at 8 lines per 1024 cycles with a bucket of one took %0d cycles", took);
    if (took < 7 * 128 - 20)
      model.fail($sformatf("%s: eight full-line stash misses at 8 lines per 1024 cycles with a bucket of one took %0d cycles, at least %0d expected",
                           what, took, 7 * 128 - 20));
    stash_quiet();
    foreach (lines[i]) begin
      expect_hints(what, target, lines[i], m.cycle, 1);
      expect_mem({what, ", stash miss under a token budget"}, 0, lines[i], m.cycle, 0);
    end
    stash_expect_counts({what, ", stash misses under a token budget"}, m, 8, 0);
    stash_occupancy(3, occ_after, misses_after);
    expect_count({what, ": lines added to OCCUPANCY3 by eight stash misses"}, int'(occ_after - occ), 8);
    expect_count({what, ": MISS_COUNT3 change for eight stash misses"}, int'(misses_after - misses), 0);
    wr(R_BW_RATE + 12'hC, 32'h8000_0000);
    wr(R_BW_BURST + 12'hC, 32'h40);
    wr(R_IO_PART, 32'd0);
  endtask

  // Partial stash writes over lines in M, at the target and at another core
  task test_stash_partial_m();
    string what;
    line_addr_t x, y, z;
    stash_mark_t m;
    int target, other;
    what = "stash_partial_m";
    target = 2;
    other = 5;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);

    // Stash over the target's M copy
    x = fresh_line(4, 0);
    op(target, OP_STORE, x);
    op(target, OP_STORE, x);
    wait_idle();
    stash_mark(m);
    io_push(stash_line_write(x, sparse_mask(), target));
    stash_quiet();
    expect_count($sformatf("%s: SnpInv to core %0d holding line 0x%0h in M", what, target, x),
                 snoop_count(target, x, m.cycle, FWD_SNP_INV), 1);
    expect_hints(what, target, x, m.cycle, 1);
    void'(expect_grant(what, target, x, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    expect_mem(what, 0, x, m.cycle, 0);
    stash_expect_counts({what, ", line in M at the target"}, m, 1, 0);
    expect_l1_hit(what, target, x);
    $display("tb: partial stash write over line 0x%0h in M at core %0d, merged line read back by it", x, target);

    // Stash over another core's M copy
    y = fresh_line(6, 3);
    op(other, OP_STORE, y);
    wait_idle();
    stash_mark(m);
    io_push(stash_line_write(y, sparse_mask(), target, 8'h33));
    stash_quiet();
    expect_count($sformatf("%s: SnpInv to core %0d holding line 0x%0h in M", what, other, y),
                 snoop_count(other, y, m.cycle, FWD_SNP_INV), 1);
    if (model.state_of(other, y) != L1_I)
      model.fail($sformatf("%s: core %0d keeps line 0x%0h after the stash write", what, other, y));
    expect_hints(what, target, y, m.cycle, 1);
    void'(expect_grant(what, target, y, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    expect_mem(what, 0, y, m.cycle, 0);
    stash_expect_counts({what, ", line in M at another core"}, m, 1, 0);
    expect_l1_hit(what, target, y);
    $display("tb: partial stash write over line 0x%0h in M at core %0d, merged line read by core %0d", y, other,
             target);

    // Stash a partial miss
    z = fresh_line(8, 1);
    stash_mark(m);
    io_push(stash_line_write(z, sparse_mask(), target, 8'h34));
    stash_quiet();
    expect_mem({what, ", partial stash miss refilled once"}, 0, z, m.cycle, 1);
    expect_hints(what, target, z, m.cycle, 1);
    void'(expect_grant(what, target, z, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    stash_expect_counts({what, ", partial miss"}, m, 1, 0);
    io_push(io_line_read(x));
    io_push(io_line_read(y));
    io_push(io_line_read(z));
    wait_idle();
    op(6, OP_LOAD, x);
    op(6, OP_LOAD, y);
    wait_idle();
    io_case_end(what);
  endtask

  // Wait until one core and the I/O master are idle, ignoring background traffic
  task automatic wait_core_quiet(int core);
    do next_cycle(); while (!l1[core].idle() || !io.idle());
  endtask

  // A store must reach every other holder of the line with SnpInv
  task automatic stash_store_check(string what, int round, int writer, line_addr_t a);
    bit held[NUM_CORES];
    longint t1;
    foreach (held[c]) held[c] = c != writer && model.state_of(c, a) != L1_I;
    t1 = model.cycle;
    op(writer, OP_STORE, a);
    wait_core_quiet(writer);
    void'(expect_grant(what, writer, a, t1, RSPDN_DATA_M, RSPDN_DATA_M));
    foreach (held[c])
      if (held[c] && snoop_count(c, a, t1, FWD_SNP_INV) != 1)
        model.fail($sformatf("%s: round %0d, core %0d held line 0x%0h but got %0d SnpInv when core %0d wrote it",
                             what, round, c, a, snoop_count(c, a, t1, FWD_SNP_INV), writer));
    op(writer, OP_EVICT, a);
    wait_core_quiet(writer);
  endtask

  // Hint reaching a target whose Evict of the line waits in the L2. The
  // target's answer to the stash write's SnpInv is held until its Evict has
  // left, so the Evict meets the line busy and waits for the write. The hint
  // is sent when the write is done, and the hint-caused ReadShared must be
  // taken after the waiting Evict. In odd rounds another core's read of the
  // line waits beside them, so the line stays busy a while longer. When the
  // Evict is decided is not seen at the ports, so the check is the directory
  // afterwards, where a store by a third core must invalidate every holder.
  task test_stash_evict_queued();
    string what;
    pool_t background;
    int target, reader, writer, bank, stale0;
    what = "stash_evict_queued";
    target = 3;
    reader = 0;
    writer = 1;
    bank = 1;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);

    // Keep the bank busy with cores 4 to 7
    for (int i = 0; i < 24; i++) background.push_back(fresh_line((i * 5) % cfg.sets, bank));
    for (int c = 4; c < NUM_CORES; c++) begin
      l1[c].pool = background;
      l1[c].ops_done = 0;
      l1[c].random_on = 1;
    end
    cfg.ops_per_core = 1 << 30;
    for (int round = 0; round < 16; round++) begin
      line_addr_t x;
      stash_mark_t m;
      longint t_evict, t_release, t_hint;
      tb_event_t found[$];
      bit beside;
      x = fresh_line((3 * round + 2) % cfg.sets, bank);
      beside = round % 2 == 1;
      op(target, OP_LOAD, x);
      wait_core_quiet(target);
      stale0 = int'(l1[target].n_snp_stale);

      // Hold snoops at the target, stash the line, and evict it under the held SnpInv
      l1[target].hold_fwd = 1;
      stash_mark(m);
      io_push(stash_line_write(x, round % 4 < 2 ? '1 : sparse_mask(), target));
      wait_until_snooped(what, target, x, m.cycle, FWD_SNP_INV);
      op(target, OP_EVICT, x);
      while (l1[target].directed.size() > 0 || l1[target].req_q.size() > 0) next_cycle();
      t_evict = model.cycle;
      if (beside) op(reader, OP_LOAD, x);
      wait_cycles(round % 4);
      t_release = model.cycle;
      l1[target].hold_fwd = 0;
      wait_core_quiet(target);
      wait_core_quiet(reader);
      wait_cycles(40);
      wait_core_quiet(target);
      wait_core_quiet(reader);

      t_hint = first_hint(target, x, m.cycle);
      expect_hints(what, target, x, m.cycle, 1);
      if (t_hint >= 0 && t_hint <= t_release)
        model.fail($sformatf("%s: round %0d, hint for line 0x%0h at cycle %0d, before core %0d could answer the write's SnpInv at %0d",
                             what, round, x, t_hint, target, t_release));
      if (int'(l1[target].n_snp_stale) != stale0 + 1)
        model.fail($sformatf("%s: round %0d, the SnpInv of line 0x%0h did not cross the Evict of core %0d", what,
                             round, x, target));
      grants_of(target, x, m.cycle, found);
      if (found.size() != 1 || found[0].err
          || !(found[0].op == int'(RSPDN_DATA_E) || (beside && found[0].op == int'(RSPDN_DATA_S))))
        model.fail($sformatf("%s: round %0d, core %0d got %0d grants for line 0x%0h after the hint, first %s, expected one DataE%s",
                             what, round, target, found.size(), x, found.size() > 0 ? grant_name(found[0].op) : "none",
                             beside ? " or DataS" : ""));
      if (beside) void'(expect_grant(what, reader, x, m.cycle, RSPDN_DATA_E, RSPDN_DATA_S));
      stash_expect_counts($sformatf("%s, round %0d", what, round), m, 1, 0);
      $display("tb: round %0d, Evict of line 0x%0h left at cycle %0d, hint at %0d, %s at %0d%s", round, x, t_evict,
               t_hint, found.size() > 0 ? grant_name(found[0].op) : "no grant", found.size() > 0 ? found[0].cycle : -1,
               beside ? $sformatf(", core %0d read the line beside it", reader) : "");

      // Check the directory with a store
      stash_store_check(what, round, writer, x);
    end
    for (int c = 4; c < NUM_CORES; c++) l1[c].random_on = 0;
    io_case_end(what);
  endtask

  // Hint finding the target's PutM of the line awaiting WbAck, held back by
  // rsp down credits the target keeps
  task test_stash_putm();
    string what;
    int target, reader, bank;
    what = "stash_putm";
    target = 2;
    reader = 5;
    bank = 0;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);
    for (int round = 0; round < 6; round++) begin
      line_addr_t x;
      stash_mark_t m;
      longint t_rel, t_fwd, last, t1;
      int reads;
      tb_event_t found[$];
      x = fresh_line((5 * round + 1) % cfg.sets, bank);
      op(target, OP_STORE, x);
      wait_idle();
      wait_cycles(20);

      // Use up both rsp down credits of the target with grants for other lines
      l1[target].hold_rspdn = 1;
      op(target, OP_LOAD, fresh_line(round % cfg.sets, 1));
      op(target, OP_LOAD, fresh_line(round % cfg.sets, 1));
      wait_idle();
      wait_cycles(4);
      if (l1[target].rspdn_given != 0)
        model.fail($sformatf("%s: round %0d, the L2 still holds %0d rsp down credits of core %0d", what, round,
                             l1[target].rspdn_given, target));

      // Stash over the line in M, then send its PutM under the held SnpInv
      l1[target].hold_fwd = 1;
      stash_mark(m);
      io_push(stash_line_write(x, round % 2 == 0 ? sparse_mask() : '1, target));
      wait_until_snooped(what, target, x, m.cycle, FWD_SNP_INV);
      op(target, OP_EVICT, x);
      while (l1[target].directed.size() > 0 || l1[target].wb_q.size() > 0 || l1[target].wb_beat != 0) next_cycle();
      wait_cycles(round % 3);
      t_fwd = model.cycle;
      l1[target].hold_fwd = 0;
      while (!io.idle()) next_cycle();
      begin
        int waited;
        waited = 0;
        while (hints_at(target, x, m.cycle) == 0 && waited < 1000) begin
          next_cycle();
          waited++;
        end
      end
      wait_cycles(40);
      expect_hints(what, target, x, m.cycle, 1);
      if (first_hint(target, x, m.cycle) >= 0 && first_hint(target, x, m.cycle) <= t_fwd)
        model.fail($sformatf("%s: round %0d, hint for line 0x%0h before core %0d could answer the write's SnpInv", what,
                             round, x, target));
      if (!l1[target].line_txn.exists(x) || l1[target].pend[l1[target].line_txn[x]].kind != PEND_PUTM)
        model.fail($sformatf("%s: round %0d, the PutM of line 0x%0h no longer awaits WbAck when the hint arrived",
                             what, round, x));
      grants_of(target, x, m.cycle, found);
      if (found.size() != 0)
        model.fail($sformatf("%s: round %0d, core %0d read line 0x%0h while its PutM awaited WbAck", what, round,
                             target, x));

      // Return the credits and expect WbAck alone
      t_rel = model.cycle;
      l1[target].hold_rspdn = 0;
      wait_idle();
      wait_cycles(40);
      wait_idle();
      expect_count($sformatf("%s: round %0d, WbAck for the PutM of line 0x%0h", what, round, x),
                   wback_count(target, x, m.cycle, last), 1);
      if (last >= 0 && last < t_rel)
        model.fail($sformatf("%s: round %0d, WbAck at cycle %0d before the credits were returned at %0d", what,
                             round, last, t_rel));
      grants_of(target, x, m.cycle, found);
      if (found.size() != 0 || l1[target].hints_for(x, m.cycle, reads) != 1 || reads != 0)
        model.fail($sformatf("%s: round %0d, core %0d read line 0x%0h after a hint it had to drop", what, round,
                             target, x));
      stash_expect_counts($sformatf("%s, round %0d", what, round), m, 1, 0);

      // Read the merged line from another core
      t1 = model.cycle;
      op(reader, OP_LOAD, x);
      wait_idle();
      void'(expect_grant(what, reader, x, t1, RSPDN_DATA_E, RSPDN_DATA_E));
      op(reader, OP_EVICT, x);
      wait_idle();
      $display("tb: round %0d, hint for line 0x%0h dropped by core %0d while its PutM awaited WbAck", round, x,
               target);
    end
    io_case_end(what);
  endtask

  // Hints dropped while the target keeps its fwd credits, and a snoop of
  // the same bank and core waiting for the credits
  task test_stash_fwd_full();
    string what;
    pool_t lines;
    line_addr_t y;
    stash_mark_t m;
    int target, writer, bank, credits, sent, dropped, arrived, n;
    longint t1;
    tb_event_t found[$];
    what = "stash_fwd_full";
    target = 6;
    writer = 3;
    bank = 1;
    n = 10;
    stash_case_start();
    stash_enable(8'hFF);
    y = fresh_line(2, bank);
    op(target, OP_LOAD, y);
    wait_idle();
    wait_cycles(40);
    for (int i = 0; i < n; i++) lines.push_back(fresh_line((i + 4) % cfg.sets, bank));

    // Withhold the target's fwd credits
    credits = l1[target].fwd_given;
    $display("tb: the L2 holds %0d fwd credits of core %0d", credits, target);
    if (credits != cfg.fwd_depth)
      model.fail($sformatf("%s: the L2 holds %0d fwd credits of core %0d at rest, expected %0d", what, credits,
                           target, cfg.fwd_depth));
    l1[target].hold_fwd_credit = 1;
    stash_mark(m);
    foreach (lines[i]) io_push(stash_line_write(lines[i], '1, target, 8'h35));
    wait_idle_io();
    wait_cycles(100);
    stash_deltas(m, sent, dropped);
    arrived = 0;
    foreach (lines[i]) arrived += hints_at(target, lines[i], m.cycle);
    $display("tb: %0d stash writes to bank %0d with core %0d holding its fwd credits: STASH_SENT +%0d, STASH_DROPPED +%0d, %0d hints delivered",
             n, bank, target, sent, dropped, arrived);
    if (sent + dropped != n)
      model.fail($sformatf("%s: STASH_SENT +%0d and STASH_DROPPED +%0d for %0d stash line operations", what, sent,
                           dropped, n));
    // One hint per credit reaches the core, one more waits in the bank's
    // one-entry hint slot for the core, and the rest find the slot taken
    if (sent != credits + 1)
      model.fail($sformatf("%s: STASH_SENT +%0d, expected %0d, the hints delivered under credit and one in the slot",
                           what, sent, credits + 1));
    if (arrived != credits)
      model.fail($sformatf("%s: %0d hints reached core %0d while it held its credits, expected %0d", what, arrived,
                           target, credits));

    // Stash to another bank, whose hint slot for the core is empty
    begin
      line_addr_t w;
      stash_mark_t m2;
      w = fresh_line(3, (bank + 1) % NUM_BANKS);
      stash_mark(m2);
      io_push(stash_line_write(w, '1, target, 8'h36));
      wait_idle_io();
      wait_cycles(60);
      stash_expect_counts({what, ", another bank"}, m2, 1, 0);
      expect_count($sformatf("%s: hints for line 0x%0h of bank %0d delivered with no credit", what, w,
                             line_bank(w)), hints_at(target, w, m2.cycle), 0);
      lines.push_back(w);
      sent++;
    end

    // Store from another core, which needs a SnpInv to the target
    t1 = model.cycle;
    op(writer, OP_STORE, y);
    wait_cycles(300);
    grants_of(writer, y, t1, found);
    if (found.size() != 0)
      model.fail($sformatf("%s: core %0d was granted line 0x%0h before core %0d could take its SnpInv", what,
                           writer, y, target));

    // Return the credits
    l1[target].hold_fwd_credit = 0;
    stash_quiet();
    arrived = 0;
    foreach (lines[i]) arrived += hints_at(target, lines[i], m.cycle);
    if (arrived != sent)
      model.fail($sformatf("%s: %0d hints reached core %0d, STASH_SENT counted %0d", what, arrived, target, sent));
    foreach (lines[i]) expect_hints(what, target, lines[i], m.cycle, hints_at(target, lines[i], m.cycle));
    expect_count($sformatf("%s: SnpInv to core %0d for line 0x%0h after the credits returned", what, target, y),
                 snoop_count(target, y, t1, FWD_SNP_INV), 1);
    void'(expect_grant(what, writer, y, t1, RSPDN_DATA_M, RSPDN_DATA_M));
    stash_expect_counts(what, m, sent, dropped);
    foreach (lines[i]) io_push(io_line_read(lines[i]));
    wait_idle();
    stash_fwd_race(what, target, writer, bank);
    io_case_end(what);
  endtask

  // Snoop of a bank for another core while the target withholds its fwd
  // credits, its hint slot in that bank is taken and a snoop for it waits.
  // The snoops of each bank are queued per core, so the other core's SnpInv
  // is expected without waiting for the target's credits.
  task test_stash_fwd_other_core();
    string what;
    pool_t lines;
    line_addr_t y, z;
    stash_mark_t m;
    int target, writer, owner, other_writer, bank, sent, dropped, n;
    longint t1, t2, t_release;
    tb_event_t g;
    what = "stash_fwd_other_core";
    target = 6;
    writer = 3;
    owner = 5;
    other_writer = 4;
    bank = 1;
    n = cfg.fwd_depth + 4;
    stash_case_start();
    stash_enable(8'hFF);

    // Give the target one line and another core a second line of the bank
    y = fresh_line(2, bank);
    z = fresh_line(3, bank);
    op(target, OP_LOAD, y);
    op(owner, OP_LOAD, z);
    wait_idle();
    wait_cycles(40);
    for (int i = 0; i < n; i++) lines.push_back(fresh_line((i + 5) % cfg.sets, bank));

    // Fill the target's credits and its hint slot in the bank
    l1[target].hold_fwd_credit = 1;
    stash_mark(m);
    foreach (lines[i]) io_push(stash_line_write(lines[i], '1, target, 8'h38));
    wait_idle_io();
    wait_cycles(100);
    stash_deltas(m, sent, dropped);
    $display("tb: %0d stash writes to bank %0d with core %0d holding its fwd credits: STASH_SENT +%0d, STASH_DROPPED +%0d",
             n, bank, target, sent, dropped);

    // A store that needs a SnpInv to the target, which waits for the credits
    t1 = model.cycle;
    op(writer, OP_STORE, y);
    wait_cycles(60);

    // A store that needs a SnpInv to another core of the same bank
    t2 = model.cycle;
    op(other_writer, OP_STORE, z);
    wait_cycles(400);
    t_release = model.cycle;
    $display("tb: %0d cycles after the second store, core %0d has %0d SnpInv for line 0x%0h",
             t_release - t2, owner, snoop_count(owner, z, t2, FWD_SNP_INV), z);
    if (snoop_count(owner, z, t2, FWD_SNP_INV) != 1)
      model.fail($sformatf("%s: core %0d got no SnpInv for line 0x%0h of bank %0d in %0d cycles while core %0d withheld its fwd credits",
                           what, owner, z, bank, t_release - t2, target));

    // Return the credits and let everything finish
    l1[target].hold_fwd_credit = 0;
    stash_quiet();
    g = expect_grant(what, other_writer, z, t2, RSPDN_DATA_M, RSPDN_DATA_M);
    if (g.cycle >= t_release)
      model.fail($sformatf("%s: core %0d granted line 0x%0h at cycle %0d, only after core %0d returned its fwd credits at cycle %0d",
                           what, other_writer, z, g.cycle, target, t_release));
    void'(expect_grant(what, writer, y, t1, RSPDN_DATA_M, RSPDN_DATA_M));
    foreach (lines[i]) io_push(io_line_read(lines[i]));
    wait_idle();
    io_case_end(what);
  endtask

  // A hint and a snoop of one bank for one core meet while the core
  // withholds its fwd credits and the bank's hint slot for the core is
  // taken. The store that needs the snoop starts a little later in each
  // round, so the two meet in about the same cycle somewhere in the sweep.
  // Hints never enter the snoop queue, so the hint is dropped in every
  // round whatever its timing, and the snoop waits only for the credits.
  task stash_fwd_race(string what, int target, int writer, int bank);
    int queued, lost;
    queued = 0;
    lost = 0;
    io_timing(100, 100);
    for (int round = 0; round < 32; round++) begin
      line_addr_t y, p;
      pool_t fill;
      stash_mark_t m;
      int sent, dropped, arrived, delay;
      longint t1, t_release;
      tb_event_t g;
      delay = round;
      y = fresh_line(round % cfg.sets, bank);
      op(target, OP_LOAD, y);
      wait_idle();
      wait_cycles(20);
      if (l1[target].fwd_given != cfg.fwd_depth)
        model.fail($sformatf("%s: race %0d, the L2 holds %0d fwd credits of core %0d at rest, expected %0d", what,
                             round, l1[target].fwd_given, target, cfg.fwd_depth));

      // Fill the credits and the hint slot
      for (int i = 0; i <= cfg.fwd_depth; i++) fill.push_back(fresh_line((round + i + 1) % cfg.sets, bank));
      p = fresh_line((round + 9) % cfg.sets, bank);
      l1[target].hold_fwd_credit = 1;
      stash_mark(m);
      foreach (fill[i]) io_push(stash_line_write(fill[i], '1, target, 8'h37));
      wait_idle_io();
      wait_cycles(40);

      // Meet the hint of one more stash write with the store's SnpInv
      t1 = model.cycle;
      io_push(stash_line_write(p, '1, target, 8'h37));
      wait_cycles(delay);
      op(writer, OP_STORE, y);
      wait_idle_io();
      wait_cycles(200);
      t_release = model.cycle;
      l1[target].hold_fwd_credit = 0;
      stash_quiet();
      stash_deltas(m, sent, dropped);
      arrived = hints_at(target, p, m.cycle);
      foreach (fill[i]) arrived += hints_at(target, fill[i], m.cycle);
      if (sent != cfg.fwd_depth + 1 || dropped != 1 || arrived != sent)
        model.fail($sformatf("%s: race %0d, %0d hints arrived, STASH_SENT +%0d and STASH_DROPPED +%0d for %0d stash line operations",
                             what, round, arrived, sent, dropped, cfg.fwd_depth + 2));
      expect_count($sformatf("%s: race %0d, SnpInv to core %0d for line 0x%0h", what, round, target, y),
                   snoop_count(target, y, t1, FWD_SNP_INV), 1);
      g = expect_grant(what, writer, y, t1, RSPDN_DATA_M, RSPDN_DATA_M);
      if (g.cycle >= 0 && g.cycle < t_release)
        model.fail($sformatf("%s: race %0d, core %0d granted line 0x%0h at cycle %0d while core %0d withheld its credits",
                             what, round, writer, y, g.cycle, target));
      if (hints_at(target, p, m.cycle) == 1) queued++;
      else lost++;
      $display("tb: race %0d, store %0d cycles after the stash write, the hint %s", round, delay,
               hints_at(target, p, m.cycle) == 1 ? "took the slot" : "was dropped");
      op(writer, OP_EVICT, y);
      wait_idle();
    end
    $display("tb: %0d races of a hint for a taken slot and a snoop: the hint took the slot %0d times and was dropped %0d times",
             queued + lost, queued, lost);
    if (queued != 0)
      model.fail($sformatf("%s: a hint was sent from a taken slot in %0d of %0d races", what, queued, queued + lost));
  endtask

  task wait_idle_io();
    while (!io.idle()) next_cycle();
  endtask

  // Stash writes to a disabled target are plain writes
  task test_stash_disabled();
    string what;
    line_addr_t z, y, v, w;
    stash_mark_t m;
    gw_tb_io_burst b;
    longint occ0, miss0, occ0_after, miss0_after, occ1, miss1, occ1_after, miss1_after, t1;
    int target, named;
    what = "stash_disabled";
    target = 5;
    named = 2;
    stash_case_start();
    stash_enable(8'hFF & ~(8'(1) << target));
    hint_reads(target, 100);
    hint_reads(named, 100);

    // Stash a full-line miss to a disabled target
    z = fresh_line(9, 0);
    stash_occupancy(0, occ0, miss0);
    stash_mark(m);
    io_push(stash_line_write(z, '1, target));
    stash_quiet();
    wait_cycles(300);
    stash_occupancy(0, occ0_after, miss0_after);
    expect_mem({what, ", full-line miss to a disabled target"}, 1, z, m.cycle, 1);
    expect_mem({what, ", full-line miss to a disabled target"}, 0, z, m.cycle, 0);
    expect_no_hint(what, z, m.cycle);
    expect_count({what, ": OCCUPANCY0 change for a full-line miss to a disabled target"}, int'(occ0_after - occ0),
                 0);
    stash_expect_counts({what, ", full-line miss"}, m, 0, 0);
    t1 = model.cycle;
    op(6, OP_LOAD, z);
    wait_idle();
    expect_mem({what, ", load after the write, line not allocated"}, 0, z, t1, 1);

    // Stash a partial hit to a disabled target
    y = fresh_line(10, 1);
    load_line(1, y);
    stash_mark(m);
    io_push(stash_line_write(y, sparse_mask(), target, 8'h36));
    stash_quiet();
    expect_no_hint(what, y, m.cycle);
    stash_expect_counts({what, ", partial hit"}, m, 0, 0);

    // Name an enabled core without the stash bit
    b = io_line_write(y, '1, 8'h37);
    stash_tag(b, named, 0);
    stash_mark(m);
    io_push(b);
    stash_quiet();
    expect_no_hint(what, y, m.cycle);
    stash_expect_counts({what, ", stash bit clear"}, m, 0, 0);

    // Enable the target again
    stash_enable(8'hFF);
    stash_mark(m);
    io_push(stash_line_write(y, sparse_mask(), target, 8'h38));
    stash_quiet();
    expect_hints(what, target, y, m.cycle, 1);
    void'(expect_grant(what, target, y, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    stash_expect_counts({what, ", target enabled again"}, m, 1, 0);

    // Clear the target between the AW handshake and the data. The line
    // operation is then queued after the change and sends no hint.
    io.hold_w = 1;
    b = stash_line_write(y, '1, target, 8'h39);
    stash_mark(m);
    io_push(b);
    while (!b.accepted) next_cycle();
    stash_enable(8'hFF & ~(8'(1) << target));
    io.hold_w = 0;
    stash_quiet();
    expect_no_hint({what, ", target cleared before the line operation was queued"}, y, m.cycle);
    stash_expect_counts({what, ", target cleared before the data"}, m, 0, 0);

    // Clear the target while a queued line operation waits for a snoop
    // answer. The operation keeps the value it was queued with.
    stash_enable(8'hFF);
    op(3, OP_STORE, y);
    wait_idle();
    l1[3].hold_fwd = 1;
    stash_mark(m);
    io_push(stash_line_write(y, sparse_mask(), target, 8'h3A));
    wait_until_snooped(what, 3, y, m.cycle, FWD_SNP_INV);
    stash_enable(8'hFF & ~(8'(1) << target));
    l1[3].hold_fwd = 0;
    stash_quiet();
    expect_hints({what, ", target cleared after the line operation was queued"}, target, y, m.cycle, 1);
    stash_expect_counts({what, ", target cleared after the line operation was queued"}, m, 1, 0);

    // Clear the target while a queued full-line miss waits for the recall
    // of its victim. The miss still allocates its line and sends its hint.
    stash_enable(8'hFF);
    set_partition(3, 2);
    set_way_mask(2, WAYS'(1) << 6);
    set_way_mask(1, WAYS'(1) << 6);
    wr(R_IO_PART, 32'd1);
    v = fresh_line(11, 3);
    op(3, OP_STORE, v);
    wait_idle();
    w = fresh_line(11, 3);
    stash_occupancy(1, occ1, miss1);
    l1[3].hold_fwd = 1;
    stash_mark(m);
    io_push(stash_line_write(w, '1, target, 8'h3B));
    wait_until_snooped(what, 3, v, m.cycle, FWD_SNP_INV);
    stash_enable(8'hFF & ~(8'(1) << target));
    l1[3].hold_fwd = 0;
    stash_quiet();
    wait_cycles(200);
    stash_occupancy(1, occ1_after, miss1_after);
    expect_hints({what, ", target cleared while a queued miss waited"}, target, w, m.cycle, 1);
    expect_mem({what, ", queued stash miss, line allocated"}, 1, w, m.cycle, 0);
    expect_mem({what, ", queued stash miss, line allocated"}, 0, w, m.cycle, 0);
    expect_mem({what, ", dirty victim of the queued stash miss"}, 1, v, m.cycle, 1);
    expect_count({what, ": lines added to OCCUPANCY1 by the queued stash miss"}, int'(occ1_after - occ1), 1);
    stash_expect_counts({what, ", target cleared while a queued miss waited"}, m, 1, 0);
    t1 = model.cycle;
    op(6, OP_LOAD, w);
    wait_idle();
    expect_mem({what, ", load of the line the queued stash miss allocated"}, 0, w, t1, 0);
    wr(R_IO_PART, 32'd0);
    set_partition(3, 0);
    set_way_mask(1, '1);
    set_way_mask(2, '1);
    io_push(io_line_read(w));
    io_push(io_line_read(y));
    io_push(io_line_read(z));
    wait_idle();
    io_case_end(what);
  endtask

  // Stash writes answered SLVERR send no hint for the failed line operations
  task test_stash_slverr();
    string what;
    line_addr_t x, z, n;
    stash_mark_t m;
    gw_tb_io_burst b;
    int target;
    longint t1;
    what = "stash_slverr";
    target = 4;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);

    // Send a FIXED stash burst
    x = fresh_line(11, 2);
    load_line(0, x);
    b = io.make(1, 8'h39, pa_of(x), 3, 4, AXI_BURST_FIXED);
    stash_tag(b, target);
    stash_mark(m);
    io_push(b);
    stash_quiet();
    expect_no_hint(what, x, m.cycle);
    stash_expect_counts({what, ", FIXED burst"}, m, 0, 0);
    $display("tb: FIXED stash burst answered, no hint");

    // Fail the refill of one line of a stash burst
    z = fresh_line(14, 3);
    n = gw_io_line_of(pa_of(z) + 'h40);
    gw_tb_mem::fail_next_read[z] = 1;
    io_ref.bad_write[z] = 1;
    b = io.make(1, 8'h3A, pa_of(z) + 'h30, 3, 4, AXI_BURST_INCR);
    stash_tag(b, target);
    stash_mark(m);
    io_push(b);
    stash_quiet();
    io_ref.bad_write.delete(z);
    expect_no_hint({what, ", line whose refill failed"}, z, m.cycle);
    expect_hints({what, ", performed line of the failed burst"}, target, n, m.cycle, 1);
    void'(expect_grant(what, target, n, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
    stash_expect_counts({what, ", refill error"}, m, 1, 0);
    t1 = model.cycle;
    io_push(io_line_read(z));
    io_push(io_line_read(n));
    wait_idle();
    op(2, OP_LOAD, z);
    wait_idle();
    expect_mem({what, ", line left unchanged by the failed write"}, 0, z, t1, 2);
    $display("tb: stash burst over lines 0x%0h and 0x%0h answered SLVERR, hint for the performed line alone", z, n);
    stash_retired_way(what, target);
    io_case_end(what);
  endtask

  // A full-line stash miss in a set with a retired way is answered SLVERR,
  // installs nothing and sends no hint. Once a set and way Invalidate has
  // cleared the way, the same write allocates and is hinted.
  task stash_retired_way(string what, int target);
    logic [639:0] before_row;
    logic [APB_DATA_WIDTH-1:0] v;
    int changed[$];
    int bank, set;
    line_addr_t x, u;
    stash_mark_t m;
    bit completed;
    bank = 3;
    set = 12;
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
    $display("tb: way %0d of set %0d in bank %0d retired by a double-bit tag error on dirty line 0x%0h",
             changed[0] / 32, set, bank, x);

    // Stash a miss in that set
    u = fresh_line(set, bank);
    io_ref.bad_write[u] = 1;
    stash_mark(m);
    io_push(stash_line_write(u, '1, target, 8'h3E));
    stash_quiet();
    wait_cycles(200);
    expect_no_hint({what, ", full-line miss in a set with a retired way"}, u, m.cycle);
    expect_mem({what, ", full-line miss in a set with a retired way"}, 1, u, m.cycle, 0);
    expect_mem({what, ", full-line miss in a set with a retired way"}, 0, u, m.cycle, 0);
    stash_expect_counts({what, ", retired way"}, m, 0, 0);

    // Clear the way, taking the memory copy of the lost line
    model.golden[x] = gw_tb_mem::read_line(x);
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(mnt_sw_cmd(MNT_INVAL, set, set, 0, WAYS - 1, 4'(1) << bank), completed);
    set_irq_enable(32'h0);
    model.discard_open.delete();
    io_ref.bad_write.delete(u);

    // Stash the same line again
    stash_mark(m);
    io_push(stash_line_write(u, '1, target, 8'h3E));
    stash_quiet();
    expect_hints({what, ", full-line miss after the way was cleared"}, target, u, m.cycle, 1);
    expect_mem({what, ", full-line miss after the way was cleared"}, 0, u, m.cycle, 0);
    stash_expect_counts({what, ", way cleared"}, m, 1, 0);
    io_push(io_line_read(u));
    io_push(io_line_read(x));
    wait_idle();
    rd(R_IRQ_STATUS, v);
    wr(R_IRQ_STATUS, v);
    $display("tb: full-line stash miss in a set with a retired way answered SLVERR with no hint, hinted after a set and way Invalidate");
  endtask

  // A 256-byte stash burst over four lines, two in the L2 and two not
  task test_stash_burst();
    string what;
    line_addr_t lines[4];
    stash_mark_t m;
    gw_tb_io_burst b;
    int target;
    what = "stash_burst";
    target = 6;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);
    lines[0] = fresh_line(13, 0);
    for (int i = 1; i < 4; i++) lines[i] = lines[0] + line_addr_t'(i);
    load_line(0, lines[1]);
    load_line(1, lines[3]);
    b = io.make(1, 8'h3B, pa_of(lines[0]), 15, 4, AXI_BURST_INCR);
    stash_tag(b, target);
    stash_mark(m);
    io_push(b);
    stash_quiet();
    foreach (lines[i]) begin
      expect_hints(what, target, lines[i], m.cycle, 1);
      void'(expect_grant(what, target, lines[i], m.cycle, RSPDN_DATA_E, RSPDN_DATA_E));
      expect_mem(what, 0, lines[i], m.cycle, 0);
    end
    stash_expect_counts(what, m, 4, 0);

    // Load every word from the target's L1
    foreach (lines[i])
      for (int w = 0; w < WORDS_PER_LINE; w++) expect_l1_hit(what, target, lines[i], w);
    io_push(io.make(0, 8'h3C, pa_of(lines[0]), 15, 4, AXI_BURST_INCR));
    wait_idle();
    $display("tb: 256-byte stash burst from line 0x%0h, four hints, every word read from core %0d's L1", lines[0],
             target);

    // Stash a WRAP burst that starts inside a line. It touches that line
    // twice, as two line operations that each offer a hint.
    begin
      int sent, dropped, arrived;
      lines[0] = fresh_line(14, 0);
      for (int i = 1; i < 4; i++) lines[i] = lines[0] + line_addr_t'(i);
      b = io.make(1, 8'h3D, pa_of(lines[0]) + 'h30, 15, 4, AXI_BURST_WRAP);
      stash_tag(b, target);
      stash_mark(m);
      io_push(b);
      stash_quiet();
      stash_deltas(m, sent, dropped);
      arrived = 0;
      foreach (lines[i]) begin
        arrived += hints_at(target, lines[i], m.cycle);
        expect_hints(what, target, lines[i], m.cycle, hints_at(target, lines[i], m.cycle));
        expect_mem({what, ", WRAP stash burst"}, 0, lines[i], m.cycle, i == 0 ? 1 : 0);
      end
      $display("tb: 256-byte WRAP stash burst from inside line 0x%0h: %0d hints, %0d for that line, STASH_SENT +%0d, STASH_DROPPED +%0d",
               lines[0], arrived, hints_at(target, lines[0], m.cycle), sent, dropped);
      if (sent + dropped != 5 || arrived != sent)
        model.fail($sformatf("%s: WRAP burst of five line operations: %0d hints, STASH_SENT +%0d, STASH_DROPPED +%0d",
                             what, arrived, sent, dropped));
      for (int i = 1; i < 4; i++)
        if (hints_at(target, lines[i], m.cycle) != 1)
          model.fail($sformatf("%s: %0d hints for line 0x%0h of the WRAP burst, expected one", what,
                               hints_at(target, lines[i], m.cycle), lines[i]));
      io_push(io.make(0, 8'h3C, pa_of(lines[0]), 15, 4, AXI_BURST_INCR));
      wait_idle();
    end

    // Stream 256-byte stash bursts over the four banks to one core
    begin
      pool_t streamed;
      int sent, dropped, arrived;
      io_timing(100, 100);
      hint_reads(target, 0);
      stash_mark(m);
      for (int i = 0; i < 16; i++) begin
        line_addr_t first;
        first = fresh_line(i % cfg.sets, 0);
        for (int k = 0; k < 4; k++) streamed.push_back(first + line_addr_t'(k));
        b = io.make(1, 8'(8'h60 + i % 4), pa_of(first), 15, 4, AXI_BURST_INCR);
        stash_tag(b, target);
        io_push(b);
      end
      stash_quiet();
      stash_deltas(m, sent, dropped);
      arrived = 0;
      foreach (streamed[i]) begin
        arrived += hints_at(target, streamed[i], m.cycle);
        expect_hints(what, target, streamed[i], m.cycle, hints_at(target, streamed[i], m.cycle));
        expect_mem({what, ", streamed full-line stash misses"}, 0, streamed[i], m.cycle, 0);
      end
      $display("tb: 16 streamed 256-byte stash bursts to core %0d: %0d hints arrived, STASH_SENT +%0d, STASH_DROPPED +%0d",
               target, arrived, sent, dropped);
      if (sent + dropped != streamed.size() || arrived != sent)
        model.fail($sformatf("%s: %0d hints arrived, STASH_SENT +%0d and STASH_DROPPED +%0d for %0d streamed stash line operations",
                             what, arrived, sent, dropped, streamed.size()));
      io_timing(80, 70);
    end
    io_case_end(what);
  endtask

  // Partial stash write over a dirty line that keeps an uncorrectable word
  task test_stash_poison();
    string what;
    line_addr_t a;
    stash_mark_t m;
    logic [APB_DATA_WIDTH-1:0] status, lo;
    tb_event_t found[$];
    int target, bad_word, other_word;
    bit ok;
    what = "stash_poison";
    target = 1;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);

    // Poison one word of a dirty line
    a = fresh_line(6, 2);
    op(3, OP_STORE, a);
    wait_idle();
    op(3, OP_EVICT, a);
    wait_idle();
    wait_cycles(20);
    bad_word = $urandom_range(WORDS_PER_LINE - 1);
    other_word = (bad_word + 3) % WORDS_PER_LINE;
    inject_double(a, bad_word / WORDS_PER_BEAT, bad_word % WORDS_PER_BEAT);
    io_ref.bad_read[a] = 1;

    // Stash into another word of the line
    stash_mark(m);
    io_push(stash_line_write(a, word_mask(other_word), target));
    stash_quiet();
    expect_hints(what, target, a, m.cycle, 1);
    grants_of(target, a, m.cycle, found);
    if (found.size() != 1)
      model.fail($sformatf("%s: core %0d got %0d grants for line 0x%0h after the hint, expected one", what, target,
                           found.size(), a));
    else if (!found[0].err || found[0].op != int'(RSPDN_DATA_E))
      model.fail($sformatf("%s: core %0d got %s%s for line 0x%0h, expected DataE with the error flag", what, target,
                           grant_name(found[0].op), found[0].err ? " (error)" : "", a));
    if (model.state_of(target, a) != L1_I)
      model.fail($sformatf("%s: core %0d holds line 0x%0h after an error grant", what, target, a));
    expect_mem(what, 0, a, m.cycle, 0);
    stash_expect_counts(what, m, 1, 0);
    reg_read(R_IRQ_STATUS, status);
    reg_read(R_DATA_UNCORR_LO, lo);
    if (!status[3] || lo !== 32'(pa_of(a)))
      model.fail($sformatf("%s: IRQ_STATUS 0x%08h and ERR_DATA_UNCORR_LO 0x%08h, expected DATA_UNCORR logged for line 0x%0h",
                           what, status, lo, a));
    io_check_status({what, ", hint read of a line with an uncorrectable word"});
    $display("tb: stash write into word %0d of dirty line 0x%0h beside the error in word %0d, hint read answered %s",
             other_word, a, bad_word, found.size() > 0 ? grant_name(found[0].op) : "nothing");

    // Replace the word and read the line clean
    io_ref.bad_read.delete(a);
    io_push(io_line_write(a, word_mask(bad_word) | word_mask(other_word)));
    wait_idle();
    op(4, OP_LOAD, a);
    wait_idle();
    io_push(io_line_read(a));
    wait_idle();
    reg_write_w1c(R_IRQ_STATUS, 32'h8, ok);
    io_case_end(what);
  endtask

  // Line data of a write burst's bytes over a base value
  function line_data_t burst_over(gw_tb_io_burst b, line_addr_t a, line_data_t base);
    for (int k = 0; k < GW_IO_LINE_BYTES; k++)
      if (b.bytes.exists({a, 6'(k)})) base[k*8+:8] = b.bytes[{a, 6'(k)}];
    return base;
  endfunction

  // Two stash writes of one id to one line
  task test_stash_same_id();
    string what;
    int target;
    what = "stash_same_id";
    target = 1;
    stash_case_start();
    stash_enable(8'hFF);
    hint_reads(target, 100);
    for (int round = 0; round < 4; round++) begin
      line_addr_t a;
      logic [GW_IO_LINE_BYTES-1:0] mask;
      gw_tb_io_burst first, second;
      line_data_t expected;
      stash_mark_t m;
      int sent, dropped, arrived;
      a = fresh_line(round + 1, round % NUM_BANKS);
      if (round % 2 == 0) load_line(0, a);
      mask = round < 2 ? '1 : sparse_mask();
      expected = gw_tb_mem::read_line(a);
      first = stash_line_write(a, mask, target, 8'h3D);
      second = stash_line_write(a, mask, target, 8'h3D);
      expected = burst_over(second, a, burst_over(first, a, expected));
      stash_mark(m);
      io_push(first);
      io_push(second);
      stash_quiet();
      stash_deltas(m, sent, dropped);
      arrived = hints_at(target, a, m.cycle);
      $display("tb: round %0d, two %s stash writes of one id to line 0x%0h (%s): %0d hints, STASH_SENT +%0d, STASH_DROPPED +%0d",
               round, mask == '1 ? "full-line" : "partial", a, round % 2 == 0 ? "hit" : "miss", arrived, sent,
               dropped);
      if (sent + dropped != 2 || arrived != sent)
        model.fail($sformatf("%s: round %0d, %0d hints arrived, STASH_SENT +%0d and STASH_DROPPED +%0d for two stash writes",
                             what, round, arrived, sent, dropped));
      expect_hints(what, target, a, m.cycle, arrived);
      if (model.value_of(a) !== expected)
        model.fail($sformatf("%s: round %0d, line 0x%0h does not hold the second write over the first", what, round,
                             a));
      io_push(io_line_read(a));
      wait_idle();
      op(7, OP_LOAD, a);
      wait_idle();
      op(7, OP_EVICT, a);
      op(target, OP_EVICT, a);
      wait_idle();
    end
    io_case_end(what);
  endtask

  // Cycles from the write response to DataE at a core whose first access
  // to the stashed line is an L1 hit
  task test_stash_measure();
    string what;
    int target, samples;
    longint sum, mn, mx, hint_sum;
    what = "stash_measure";
    target = 2;
    stash_case_start();
    io_timing(100, 100);
    stash_enable(8'hFF);
    hint_reads(target, 100);
    for (int kind = 0; kind < 2; kind++) begin
      samples = 0;
      sum = 0;
      hint_sum = 0;
      mn = 1 << 30;
      mx = -(1 << 30);
      for (int i = 0; i < 8; i++) begin
        line_addr_t a;
        gw_tb_io_burst b;
        stash_mark_t m;
        tb_event_t g;
        longint reqs, t_hint, gap, data_cycle;
        a = fresh_line($urandom_range(cfg.sets - 1), i % NUM_BANKS);
        if (kind == 0) load_line(0, a);
        b = stash_line_write(a, '1, target, 8'(8'h40 + i % 4));
        reqs = l1[target].n_reqs;
        stash_mark(m);
        io_push(b);
        stash_quiet();
        expect_hints(what, target, a, m.cycle, 1);
        g = expect_grant(what, target, a, m.cycle, RSPDN_DATA_E, RSPDN_DATA_E);
        expect_mem(what, 0, a, m.cycle, 0);
        if (l1[target].n_reqs - reqs != 1)
          model.fail($sformatf("%s: core %0d sent %0d requests for line 0x%0h, expected the hint-caused read alone",
                               what, target, l1[target].n_reqs - reqs, a));
        expect_l1_hit(what, target, a);
        if (!l1[target].hint_measure(a, data_cycle)) begin
          model.fail($sformatf("%s: core %0d's access to line 0x%0h is not an L1 hit after a hint-caused read alone",
                               what, target, a));
          continue;
        end
        if (data_cycle != g.cycle || !b.answered) continue;
        gap = data_cycle - b.answer_cycle;
        t_hint = first_hint(target, a, m.cycle);
        samples++;
        sum += gap;
        hint_sum += t_hint - b.answer_cycle;
        if (gap < mn) mn = gap;
        if (gap > mx) mx = gap;
        op(target, OP_EVICT, a);
        wait_idle();
      end
      if (samples == 0) model.fail($sformatf("%s: no sample", what));
      else
        $display("stash: full-line %s, B handshake to the first DataE beat at core %0d: %0.1f cycles mean, %0d to %0d, over %0d lines (hint %0.1f cycles after B on average)",
                 kind == 0 ? "hit" : "miss", target, real'(sum) / samples, mn, mx, samples,
                 real'(hint_sum) / samples);
    end
    io_case_end(what);
  endtask

  // Memory writes of a line since a cycle, in the order their data completed
  function int logged_writes(line_addr_t a, longint from, ref line_data_t seen[$]);
    seen.delete();
    foreach (mem[p])
      foreach (mem[p].w_log[i])
        if (mem[p].w_log[i].due >= from && mem[p].w_log[i].addr == a) seen.push_back(mem[p].w_log[i].data);
    return seen.size();
  endfunction

  function bit write_open(line_addr_t a);
    foreach (mem[p]) if (mem[p].writes_open.exists(a)) return 1;
    return 0;
  endfunction

  task automatic wait_logged_writes(string what, line_addr_t a, longint from, int n, int limit, output bit ok);
    line_data_t seen[$];
    int waited;
    waited = 0;
    while (logged_writes(a, from, seen) < n && waited < limit) begin
      next_cycle();
      waited++;
    end
    ok = waited < limit;
    if (!ok)
      model.fail($sformatf("%s: %0d memory writes of line 0x%0h within %0d cycles, expected %0d", what,
                           logged_writes(a, from, seen), a, limit, n));
  endtask

  // Two writebacks of one line buffered behind a held write response. A plain
  // full-line write miss of the line goes to memory, whose response is held.
  // A full-line stash write of the line then allocates it without a read, and
  // the line is evicted by a miss to its only way (even rounds) or flushed
  // (odd rounds). The second writeback must wait for the first response, so
  // memory sees the plain value and then the stashed value.
  task test_stash_wb_order();
    string what;
    int target, evictor, set, way;
    what = "stash_wb_order";
    target = 6;
    evictor = 1;
    set = 11;
    way = 2;
    stash_case_start();
    stash_enable(8'hFF);

    // Give the I/O partition and the evicting core one way of the set
    wr(R_IO_PART, 32'd1);
    set_partition(evictor, 2);
    set_way_mask(1, WAYS'(1) << way);
    set_way_mask(2, WAYS'(1) << way);
    for (int round = 0; round < 8; round++) stash_wb_round(what, round, target, evictor, set, round % 4 < 2 ? 3 : 0);

    // Restore the partitions
    set_way_mask(1, '1);
    set_way_mask(2, '1);
    set_partition(evictor, 0);
    wr(R_IO_PART, 32'd0);
    io_case_end(what);
  endtask

  task automatic stash_wb_round(string what, int round, int target, int evictor, int set, int bank);
    line_addr_t x, y;
    gw_tb_io_burst plain, stash;
    line_data_t plain_value, stash_value;
    line_data_t seen[$];
    longint t0, t_release, t_second, t_read, mnt_done;
    int held, waited;
    bit flush, ok, mnt_finished;
    flush = round % 2 == 1;
    held = 60 + 90 * round;
    x = fresh_line(set, bank);
    y = fresh_line(set, bank);

    // Send the plain write to memory and hold its response. In every third
    // round the stash write follows at once with the same id.
    gw_tb_mem::hold_b[x] = 1;
    t0 = model.cycle;
    plain = io_line_write(x, '1, 8'h4A);
    io_push(plain);
    stash = null;
    if (round % 3 == 2) begin
      stash = stash_line_write(x, '1, target, 8'h4A);
      io_push(stash);
    end
    wait_logged_writes(what, x, t0, 1, 2000, ok);
    if (!ok) begin
      gw_tb_mem::hold_b.delete(x);
      wait_idle();
      return;
    end
    plain_value = model.value_of(x);
    if (stash != null && stash.answered)
      model.fail($sformatf("%s: round %0d, stash write of line 0x%0h answered before the memory write of the plain write (testbench error)",
                           what, round, x));

    // Stash the line once the plain write is answered, with another id.
    // The master refuses a write of an open write's line under another id,
    // so the id stays if the plain write waits for its memory response.
    if (stash == null) begin
      waited = 0;
      while (!plain.answered && waited < 1000) begin
        next_cycle();
        waited++;
      end
      stash = stash_line_write(x, '1, target, plain.answered ? 8'h4B : 8'h4A);
      io_push(stash);
    end
    waited = 0;
    while (!stash.answered && waited < 2000) begin
      next_cycle();
      waited++;
    end
    if (!stash.answered) begin
      model.fail($sformatf("%s: round %0d, stash write of line 0x%0h not answered within 2000 cycles while the memory response of the plain write is held",
                           what, round, x));
      gw_tb_mem::hold_b.delete(x);
      wait_idle();
      return;
    end
    stash_value = model.value_of(x);
    if (stash_value === plain_value)
      model.fail($sformatf("%s: round %0d, stash and plain writes of line 0x%0h carry one value (testbench error)",
                           what, round, x));
    expect_mem($sformatf("%s: round %0d, stash miss", what, round), 0, x, t0, 0);

    // Evict the line by a miss to its way, or flush it
    mnt_finished = 0;
    mnt_done = -1;
    if (!flush) begin
      op(evictor, OP_LOAD, y);
      waited = 0;
      while (!l1[evictor].idle() && waited < 2000) begin
        next_cycle();
        waited++;
      end
      if (!l1[evictor].idle())
        model.fail($sformatf("%s: round %0d, load of line 0x%0h evicting line 0x%0h not done within 2000 cycles",
                             what, round, y, x));
    end else begin
      set_irq_enable(32'(1) << IRQ_MNT_DONE);
      fork
        begin
          bit completed;
          mnt_run(mnt_addr_cmd(MNT_FLUSH, x, x), completed);
          mnt_done = model.cycle;
          mnt_finished = 1;
        end
      join_none

      // Count the hold from the start of the command
      wait (mnt_start_cycle >= t0);
    end
    wait_cycles(held);

    // Check that the second writeback waits for the held response
    if (logged_writes(x, t0, seen) != 1)
      model.fail($sformatf("%s: round %0d, %0d memory writes of line 0x%0h while the first is unanswered, expected 1",
                           what, round, seen.size(), x));
    if (flush && mnt_finished)
      model.fail($sformatf("%s: round %0d, Flush of line 0x%0h done at cycle %0d while its first writeback is unanswered",
                           what, round, x, mnt_done));
    t_release = model.cycle;
    gw_tb_mem::hold_b.delete(x);
    wait_logged_writes(what, x, t0, 2, 2000, ok);
    t_second = model.cycle;
    waited = 0;
    while (write_open(x) && waited < 2000) begin
      next_cycle();
      waited++;
    end
    if (flush) wait (mnt_finished);
    if (flush) set_irq_enable(32'h0);
    wait_idle();

    // Check the two writes and their order
    void'(logged_writes(x, t0, seen));
    $display("tb: [%0d] round %0d, line 0x%0h %s, write ids 0x%0h and 0x%0h, response held %0d cycles, %0d memory writes, the second %0d cycles after the release",
             model.cycle, round, x, flush ? "flushed" : "evicted", plain.id, stash.id, t_release - t0, seen.size(),
             t_second - t_release);
    if (seen.size() != 2)
      model.fail($sformatf("%s: round %0d, %0d memory writes of line 0x%0h, expected 2", what, round,
                           seen.size(), x));
    else begin
      if (seen[0] !== plain_value)
        model.fail($sformatf("%s: round %0d, first memory write of line 0x%0h does not carry the plain write",
                             what, round, x));
      if (seen[1] !== stash_value)
        model.fail($sformatf("%s: round %0d, second memory write of line 0x%0h does not carry the stash write",
                             what, round, x));
    end
    if (gw_tb_mem::read_line(x) !== stash_value)
      model.fail($sformatf("%s: round %0d, memory ends with %s value of line 0x%0h, expected the stash write",
                           what, round, gw_tb_mem::read_line(x) === plain_value ? "the plain write's" : "another", x));
    if (!plain.answered)
      model.fail($sformatf("%s: round %0d, plain write of line 0x%0h not answered", what, round, x));
    expect_hints(what, target, x, t0, 1);

    // Read the line back from memory
    t_read = model.cycle;
    io_push(io_line_read(x, 8'h4C));
    wait_idle();
    expect_mem($sformatf("%s: round %0d, read after the writebacks", what, round), 0, x, t_read, 1);
    op(0, OP_LOAD, x);
    wait_idle();
    op(0, OP_EVICT, x);
    if (!flush) op(evictor, OP_EVICT, y);
    wait_idle();
  endtask
