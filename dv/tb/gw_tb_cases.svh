// Directed cases from the protocol models

  int case_bank = 2;
  int case_set = 12;
  int window_hits;
  logic [APB_DATA_WIDTH-1:0] core_part_shadow;

  function string grant_name(int kind);
    rspdn_op_e e;
    e = rspdn_op_e'(kind);
    return kind < 0 ? "nothing" : e.name();
  endfunction

  // Grants of one core for a line since a cycle, WbAck left out
  function void grants_of(int core, line_addr_t a, longint from, ref tb_event_t found[$]);
    found.delete();
    foreach (l1[core].dn_log[i])
      if (l1[core].dn_log[i].cycle >= from && l1[core].dn_log[i].addr == a
          && l1[core].dn_log[i].op != int'(RSPDN_WB_ACK))
        found.push_back(l1[core].dn_log[i]);
  endfunction

  function int wback_count(int core, line_addr_t a, longint from, ref longint last);
    int n;
    n = 0;
    last = -1;
    foreach (l1[core].dn_log[i])
      if (l1[core].dn_log[i].cycle >= from && l1[core].dn_log[i].addr == a
          && l1[core].dn_log[i].op == int'(RSPDN_WB_ACK)) begin
        n++;
        last = l1[core].dn_log[i].cycle;
      end
    return n;
  endfunction

  function int snoop_count(int core, line_addr_t a, longint from, fwd_op_e kind);
    int n;
    n = 0;
    foreach (l1[core].fwd_log[i])
      if (l1[core].fwd_log[i].cycle >= from && l1[core].fwd_log[i].addr == a
          && l1[core].fwd_log[i].op == int'(kind))
        n++;
    return n;
  endfunction

  // Memory reads (write 0) or writes (write 1) of a line since a cycle
  function int mem_count(bit write, line_addr_t a, longint from, ref longint first);
    int n;
    n = 0;
    first = -1;
    foreach (mem[p]) begin
      if (write) begin
        foreach (mem[p].aw_log[i])
          if (mem[p].aw_log[i].cycle >= from && mem[p].aw_log[i].addr == a) begin
            n++;
            if (first < 0 || mem[p].aw_log[i].cycle < first) first = mem[p].aw_log[i].cycle;
          end
      end else begin
        foreach (mem[p].ar_log[i])
          if (mem[p].ar_log[i].cycle >= from && mem[p].ar_log[i].addr == a) begin
            n++;
            if (first < 0 || mem[p].ar_log[i].cycle < first) first = mem[p].ar_log[i].cycle;
          end
      end
    end
    return n;
  endfunction

  // Exactly one grant for the line since a cycle, of one of two kinds
  function tb_event_t expect_grant(string what, int core, line_addr_t a, longint from,
                                   rspdn_op_e kind, rspdn_op_e other);
    tb_event_t found[$];
    tb_event_t none;
    none.cycle = -1;
    none.op = -1;
    none.addr = a;
    none.err = 0;
    grants_of(core, a, from, found);
    if (found.size() != 1) begin
      model.fail($sformatf("%s: core %0d got %0d grants for line 0x%0h, expected exactly one", what,
                           core, found.size(), a));
      return found.size() > 0 ? found[0] : none;
    end
    if (found[0].op != int'(kind) && found[0].op != int'(other))
      model.fail($sformatf("%s: core %0d got %s for line 0x%0h, expected %s", what, core,
                           grant_name(found[0].op), a,
                           kind == other ? kind.name() : {kind.name(), " or ", other.name()}));
    if (found[0].err) model.fail($sformatf("%s: core %0d got an error grant for line 0x%0h", what, core, a));
    return found[0];
  endfunction

  // Set up the control block and wait for the first loads
  task case_start();
    bit ok;
    window_hits = 0;
    core_part_shadow = '0;
    wait_idle();
    check_first_access();
    reg_write(12'h028, 32'd1000, ok);
    $display("tb: case set %0d of bank %0d, tracker timeout 1000 cycles", case_set, case_bank);
  endtask

  task set_partition(int core, int part);
    bit ok;
    core_part_shadow[4*core+:3] = 3'(part);
    reg_write(12'h020, core_part_shadow, ok);
  endtask

  task set_way_mask(int part, logic [WAYS-1:0] mask);
    bit ok;
    logic [APB_ADDR_WIDTH-1:0] addr;
    addr = 12'h100 + 12'(4 * part);
    reg_write(addr, 32'(mask), ok);
  endtask

  // Fill every way of the case set with lines that no L1 holds
  task fill_set();
    pool_t lines;
    for (int i = 0; i < WAYS; i++) begin
      lines.push_back(fresh_line(case_set, case_bank));
      op(7, OP_LOAD, lines[i]);
    end
    wait_idle();
    foreach (lines[i]) op(7, OP_EVICT, lines[i]);
    wait_idle();
    $display("tb: set filled with %0d lines, no L1 copy", WAYS);
  endtask

  // Place a line in the single way of partition 1 with no L1 copy
  task place_line(line_addr_t v, int way);
    set_way_mask(1, WAYS'(1) << way);
    op(0, OP_LOAD, v);
    wait_idle();
    op(0, OP_EVICT, v);
    wait_idle();
  endtask

  // A store must reach every other holder of the line with SnpInv
  task store_and_check(string what, int core, line_addr_t a);
    bit held[NUM_CORES];
    longint t;
    tb_event_t g;
    foreach (held[c]) held[c] = c != core && model.state_of(c, a) != L1_I;
    t = model.cycle;
    op(core, OP_STORE, a);
    wait_idle();
    g = expect_grant(what, core, a, t, RSPDN_DATA_M, RSPDN_DATA_M);
    foreach (held[c])
      if (held[c] && snoop_count(c, a, t, FWD_SNP_INV) != 1)
        model.fail($sformatf("%s: core %0d held line 0x%0h but got %0d SnpInv when core %0d wrote it",
                             what, c, a, snoop_count(c, a, t, FWD_SNP_INV), core));
    op(core, OP_EVICT, a);
    wait_idle();
  endtask

  // Read back the event status
  task case_end(string what);
    logic [APB_DATA_WIDTH-1:0] status;
    bit ready, slverr;
    drain();
    apb.transfer(0, 12'h010, '0, status, ready, slverr);
    if (!ready || slverr) model.fail($sformatf("%s: IRQ_STATUS read failed", what));
    else begin
      $display("tb: IRQ_STATUS 0x%08h", status);
      if (status[7]) model.fail($sformatf("%s: a tracker entry timed out", what));
      if (status[6]) model.fail($sformatf("%s: a protocol error was logged", what));
    end
  endtask

  // Two misses to the full set, the second gap cycles after the first
  task two_miss_round(string what, int round, int gap, bit b_first);
    line_addr_t a, b;
    longint t0, t1, first;
    tb_event_t g;
    a = fresh_line(case_set, case_bank);
    b = fresh_line(case_set, case_bank);
    t0 = model.cycle;
    fork
      begin
        wait_cycles(b_first ? gap : 0);
        op(0, OP_LOAD, a);
      end
      begin
        wait_cycles(b_first ? 0 : gap);
        op(1, OP_LOAD, b);
      end
    join
    wait_idle();
    g = expect_grant(what, 0, a, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    g = expect_grant(what, 1, b, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    if (mem_count(0, a, t0, first) != 1 || mem_count(0, b, t0, first) != 1)
      model.fail($sformatf("%s: round %0d, refills of the two misses %0d and %0d, expected one each",
                           what, round, mem_count(0, a, t0, first), mem_count(0, b, t0, first)));
    op(0, OP_EVICT, a);
    op(1, OP_EVICT, b);
    wait_idle();

    // Check that both lines are still present
    t1 = model.cycle;
    op(2, OP_LOAD, a);
    op(2, OP_LOAD, b);
    wait_idle();
    if (mem_count(0, a, t1, first) + mem_count(0, b, t1, first) != 0)
      model.fail($sformatf("%s: round %0d, line 0x%0h or 0x%0h missed right after both were filled, so the two misses shared a way",
                           what, round, a, b));
    op(2, OP_EVICT, a);
    op(2, OP_EVICT, b);
    wait_idle();
    $display("tb: round %0d, gap %0d, %s first, lines 0x%0h and 0x%0h", round, gap,
             b_first ? "B" : "A", a, b);
  endtask

  task test_model_two_misses_adjacent();
    string what;
    what = "model_two_misses_adjacent";
    case_start();
    fill_set();
    for (int round = 0; round < 24; round++)
      two_miss_round(what, round, (round % 3 == 2) ? 1 : 0, round % 2 == 1);
    case_end(what);
  endtask

  // Miss on A restricted to the way of V, then a read of V gap cycles later
  task victim_hit_round(string what, int round, int gap, int way);
    line_addr_t a, v;
    longint t0, first;
    tb_event_t g;
    int reads;
    a = fresh_line(case_set, case_bank);
    v = fresh_line(case_set, case_bank);
    place_line(v, way);
    t0 = model.cycle;
    fork
      op(0, OP_LOAD, a);
      begin
        wait_cycles(gap);
        op(1, OP_LOAD, v);
      end
    join
    wait_idle();
    g = expect_grant(what, 0, a, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    g = expect_grant(what, 1, v, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    reads = mem_count(0, v, t0, first);
    if (reads > 1) model.fail($sformatf("%s: round %0d, line 0x%0h refilled %0d times", what, round, v, reads));
    else if (reads == 1) begin
      window_hits++;
      if (g.cycle >= 0 && g.cycle < first)
        model.fail($sformatf("%s: round %0d, DataE for line 0x%0h at cycle %0d before its refill at %0d",
                             what, round, v, g.cycle, first));
    end else if (snoop_count(1, v, t0, FWD_SNP_INV) != 1)
      model.fail($sformatf("%s: round %0d, core 1 hit line 0x%0h in the way that the miss on 0x%0h fills and was not recalled",
                           what, round, v, a));
    store_and_check(what, 2, v);
    op(0, OP_EVICT, a);
    wait_idle();
    $display("tb: round %0d, gap %0d, way %0d, line V %s", round, gap, way,
             reads == 1 ? "evicted first, request replayed and refilled" : "hit first, recalled later");
  endtask

  task test_model_two_misses_two_apart();
    string what;
    what = "model_two_misses_two_apart";
    case_start();
    fill_set();
    $display("tb: two misses, the second 0 to 3 cycles behind");
    for (int round = 0; round < 16; round++) two_miss_round(what, round, round % 4, 0);
    $display("tb: miss restricted to the way of V, then a read of V 0 to 3 cycles behind");
    set_partition(0, 1);
    for (int round = 0; round < 16; round++) victim_hit_round(what, round, round % 4, (5 * round) % WAYS);
    $display("tb: reads of V replayed behind the eviction: %0d of 16", window_hits);
    if (window_hits == 0) model.fail("corner not reached: no read of V was replayed behind the eviction of its way");
    case_end(what);
  endtask

  // Read of V held in S by core 1 against a miss on A restricted to the way of V
  task victim_undecided_round(string what, int round, int gap, bit a_first, int way, int settle);
    line_addr_t a, v;
    longint t0, first;
    tb_event_t g;
    int reads;
    l1_state_e held;
    a = fresh_line(case_set, case_bank);
    v = fresh_line(case_set, case_bank);
    place_line(v, way);
    op(1, OP_LOAD, v);
    wait_idle();
    op(3, OP_LOAD, v);
    wait_idle();
    op(3, OP_EVICT, v);
    wait_idle();
    held = model.state_of(1, v);
    if (held != L1_S)
      model.fail($sformatf("%s: round %0d, setup left core 1 with line 0x%0h in %s, expected S", what,
                           round, v, held.name()));

    // Let the Evict of core 3 finish first, or let the reads race it
    wait_cycles(settle);
    t0 = model.cycle;
    fork
      begin
        wait_cycles(a_first ? gap : 0);
        op(2, OP_LOAD, v);
      end
      begin
        wait_cycles(a_first ? 0 : gap);
        op(0, OP_LOAD, a);
      end
    join
    wait_idle();
    g = expect_grant(what, 0, a, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    if (snoop_count(1, v, t0, FWD_SNP_INV) != 1)
      model.fail($sformatf("%s: round %0d, core 1 got %0d SnpInv for line 0x%0h, expected one from the eviction",
                           what, round, snoop_count(1, v, t0, FWD_SNP_INV), v));
    g = expect_grant(what, 2, v, t0, RSPDN_DATA_S, RSPDN_DATA_E);
    reads = mem_count(0, v, t0, first);
    if (reads > 1) model.fail($sformatf("%s: round %0d, line 0x%0h refilled %0d times", what, round, v, reads));
    else if (reads == 1) begin
      window_hits++;
      if (g.cycle >= 0 && g.cycle < first)
        model.fail($sformatf("%s: round %0d, grant for line 0x%0h at cycle %0d before its refill at %0d",
                             what, round, v, g.cycle, first));
    end else if (snoop_count(2, v, t0, FWD_SNP_INV) != 1)
      model.fail($sformatf("%s: round %0d, core 2 got line 0x%0h from the way that the miss on 0x%0h fills and was not recalled",
                           what, round, v, a));
    store_and_check(what, 3, v);
    op(0, OP_EVICT, a);
    wait_idle();
    $display("tb: round %0d, %s first by %0d, way %0d, settle %0d, line V %s", round,
             a_first ? "A" : "V", gap, way, settle,
             reads == 1 ? "evicted first, request replayed and refilled" : "hit first, recalled later");
  endtask

  task test_model_victim_undecided();
    string what;
    int round;
    what = "model_victim_undecided";
    case_start();
    fill_set();
    set_partition(0, 1);
    round = 0;
    for (int pass = 0; pass < 2; pass++) begin
      for (int gap = 0; gap <= 6; gap++) begin
        victim_undecided_round(what, round, gap, 0, (3 * round + 1) % WAYS, 30 * pass);
        round++;
      end
      for (int gap = 0; gap <= 3; gap++) begin
        victim_undecided_round(what, round, gap, 1, (3 * round + 1) % WAYS, 30 * pass);
        round++;
      end
    end
    $display("tb: reads of V replayed behind the eviction: %0d of %0d", window_hits, round);
    if (window_hits == 0) model.fail("corner not reached: no read of V was replayed behind the eviction of its way");
    case_end(what);
  endtask

  // Miss on A restricted to the way of V, then two reads of V a cycle apart
  task claimed_way_round(string what, int round, int gap, int way);
    line_addr_t a, v;
    longint t0, first;
    tb_event_t g1, g2, g;
    int reads;
    a = fresh_line(case_set, case_bank);
    v = fresh_line(case_set, case_bank);
    place_line(v, way);
    t0 = model.cycle;
    fork
      op(0, OP_LOAD, a);
      begin
        wait_cycles(gap);
        op(1, OP_LOAD, v);
        wait_cycles(1);
        op(2, OP_LOAD, v);
      end
    join
    wait_idle();
    g = expect_grant(what, 0, a, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    g1 = expect_grant(what, 1, v, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    g2 = expect_grant(what, 2, v, t0, RSPDN_DATA_S, RSPDN_DATA_E);
    if (g1.cycle >= 0 && g2.cycle >= 0) begin
      if (g2.cycle < g1.cycle)
        model.fail($sformatf("%s: round %0d, core 2 was granted line 0x%0h before core 1", what, round, v));
      if (g2.op == int'(RSPDN_DATA_S) && snoop_count(1, v, t0, FWD_SNP_SHARED) != 1)
        model.fail($sformatf("%s: round %0d, DataS to core 2 without a SnpShared to core 1", what, round));
      if (g2.op == int'(RSPDN_DATA_E) && snoop_count(1, v, t0, FWD_SNP_INV) != 1)
        model.fail($sformatf("%s: round %0d, DataE to core 2 while core 1 was never invalidated", what,
                             round));
    end
    reads = mem_count(0, v, t0, first);
    if (reads > 1) model.fail($sformatf("%s: round %0d, line 0x%0h refilled %0d times", what, round, v, reads));
    else if (reads == 1) begin
      window_hits++;
      if (g1.cycle >= 0 && g1.cycle < first)
        model.fail($sformatf("%s: round %0d, DataE for line 0x%0h at cycle %0d before its refill at %0d",
                             what, round, v, g1.cycle, first));
    end
    store_and_check(what, 3, v);
    op(0, OP_EVICT, a);
    wait_idle();
    $display("tb: round %0d, gap %0d, way %0d, line V %s, core 2 got %s", round, gap, way,
             reads == 1 ? "evicted first and refilled" : "hit first, recalled later",
             grant_name(g2.op));
  endtask

  task test_model_claimed_way_chain();
    string what;
    what = "model_claimed_way_chain";
    case_start();
    fill_set();
    set_partition(0, 1);
    for (int round = 0; round < 21; round++) claimed_way_round(what, round, round % 7, (7 * round + 2) % WAYS);
    $display("tb: rounds in which V was evicted before its reads: %0d of 21", window_hits);
    if (window_hits == 0) model.fail("corner not reached: V was never evicted ahead of its reads");
    case_end(what);
  endtask

  // PutM of A while core 0 returns no rsp down credit, and a miss on B
  task putm_round(string what, int round, int gap, bit restrict_b, int way);
    line_addr_t a, b;
    longint t1, t_rel, t2, first, last;
    tb_event_t g;
    int waited, acks;
    a = fresh_line(case_set, case_bank);
    b = fresh_line(case_set, case_bank);
    set_way_mask(1, WAYS'(1) << way);
    set_way_mask(2, restrict_b ? WAYS'(1) << way : ~(WAYS'(1) << way));
    op(0, OP_STORE, a);
    wait_idle();
    wait_cycles(20);

    // Use up both rsp down credits of core 0 with grants for other lines
    l1[0].hold_rspdn = 1;
    op(0, OP_LOAD, fresh_line(round % 16, 0));
    op(0, OP_LOAD, fresh_line(round % 16, 0));
    wait_idle();
    wait_cycles(4);
    if (l1[0].rspdn_given != 0)
      model.fail($sformatf("%s: round %0d, the L2 still holds %0d rsp down credits of core 0", what,
                           round, l1[0].rspdn_given));

    t1 = model.cycle;
    fork
      op(0, OP_EVICT, a);
      begin
        wait_cycles(gap);
        op(1, OP_LOAD, b);
      end
    join
    waited = 0;
    while (l1[1].outstanding > 0 || l1[1].directed.size() > 0) begin
      wait_cycles(1);
      waited++;
      if (waited > 1500) break;
    end
    if (waited > 1500)
      model.fail($sformatf("%s: round %0d, no grant for line 0x%0h within 1500 cycles while core 0 held its credits",
                           what, round, b));
    wait_cycles(100);
    if (restrict_b && mem_count(1, a, t1, first) != 1)
      model.fail($sformatf("%s: round %0d, line 0x%0h written to memory %0d times before the credits were returned, expected once",
                           what, round, a, mem_count(1, a, t1, first)));
    t_rel = model.cycle;
    l1[0].hold_rspdn = 0;
    wait_idle();
    g = expect_grant(what, 1, b, t1, RSPDN_DATA_E, RSPDN_DATA_E);
    acks = wback_count(0, a, t1, last);
    if (acks != 1)
      model.fail($sformatf("%s: round %0d, core 0 got %0d WbAck for line 0x%0h, expected one", what,
                           round, acks, a));
    else if (last < t_rel)
      model.fail($sformatf("%s: round %0d, WbAck at cycle %0d before the credits were returned at %0d",
                           what, round, last, t_rel));
    if (restrict_b && snoop_count(0, a, t1, FWD_SNP_INV) == 0) window_hits++;

    // Check that the line stayed with the PutM data and no owner
    if (!restrict_b) begin
      t2 = model.cycle;
      op(2, OP_LOAD, a);
      wait_idle();
      g = expect_grant(what, 2, a, t2, RSPDN_DATA_E, RSPDN_DATA_E);
      if (snoop_count(0, a, t2, FWD_SNP_SHARED) + snoop_count(0, a, t2, FWD_SNP_INV) != 0)
        model.fail($sformatf("%s: round %0d, core 0 snooped for line 0x%0h after its PutM", what, round, a));
      if (mem_count(0, a, t2, first) != 0)
        model.fail($sformatf("%s: round %0d, line 0x%0h refilled after its PutM", what, round, a));
      op(2, OP_EVICT, a);
    end
    op(1, OP_EVICT, b);
    wait_idle();
    $display("tb: round %0d, gap %0d, way %0d, miss on B %s, %s", round, gap, way,
             restrict_b ? "evicts A" : "keeps off A",
             snoop_count(0, a, t1, FWD_SNP_INV) == 0 ? "PutM taken first" : "A recalled first");
  endtask

  task test_model_putm_wback_credit();
    string what;
    what = "model_putm_wback_credit";
    case_start();
    fill_set();
    set_partition(0, 1);
    set_partition(1, 2);
    for (int round = 0; round < 20; round++)
      putm_round(what, round, (round % 2 == 0) ? 3 * (round / 2) : (round / 2) % 4, round % 2 == 0,
                 (3 * round + 4) % WAYS);
    $display("tb: rounds in which the miss on B evicted A after its PutM was taken: %0d of 10",
             window_hits);
    if (window_hits == 0)
      model.fail("corner not reached: the miss on B never evicted A after its PutM was taken");
    case_end(what);
  endtask

  // Page streams with prefetching

  localparam int PAGE_LINES = 64;
  localparam longint unsigned PAGE_REGION = 64'h0200_0000;

  int page_next;
  logic [APB_DATA_WIDTH-1:0] stream_core_part;
  bit [NUM_CORES-1:0] stream_cores;
  bit pf_writes_on;

  function line_addr_t fresh_page();
    page_next++;
    return line_addr_t'(PAGE_REGION + longint'(page_next) * PAGE_LINES);
  endfunction

  // Start page streams on n random cores of those allowed, each through
  // three pages of its own and the shared pages given, at or below line
  // index top
  function void page_streams(string what, int n, bit [NUM_CORES-1:0] allowed, line_addr_t shared[$], int top,
                             int pct_min, int pct_max);
    int order[$];
    stream_cores = '0;
    foreach (l1[c]) if (cfg.active[c] && allowed[c]) order.push_back(c);
    order.shuffle();
    for (int i = 0; i < n && i < order.size(); i++) begin
      line_addr_t pages[$];
      int c;
      c = order[i];
      pages = shared;
      for (int k = 0; k < 3; k++) pages.push_back(fresh_page());
      l1[c].page_start(pages, $urandom_range(pct_min, pct_max), $urandom_range(1, 4), top);
      stream_cores[c] = 1'b1;
      $display("tb: %s: core %0d streams through %0d pages, %0d%% of its operations, %0d reads outstanding at most",
               what, c, pages.size(), l1[c].page_pct, l1[c].page_depth);
    end
  endfunction

  function void page_streams_stop();
    foreach (l1[c]) l1[c].page_on = 0;
  endfunction

  function longint page_reads();
    longint n;
    n = 0;
    foreach (l1[c]) n += l1[c].n_page_reads;
    return n;
  endfunction

  // Turn prefetching on, with random fields, for every partition of a
  // streaming core. DISTANCE stays at or below max_distance.
  task automatic stream_pf_setup(string what, int max_distance, int off_pct);
    bit [NUM_PARTS-1:0] parts;
    parts = '0;
    foreach (l1[c]) if (stream_cores[c]) parts[stream_core_part[4*c+:3]] = 1'b1;
    for (int p = 0; p < NUM_PARTS; p++)
      if (parts[p]) begin
        logic [APB_DATA_WIDTH-1:0] v;
        bit taken;
        v = pf_random_value(max_distance, 0, off_pct);
        pf_ctrl_write(p, v, taken);
        $display("tb: %s: PF_CTRL%0d 0x%08h (EN %0d, ADAPT %0d, DEGREE %0d, DISTANCE %0d)", what, p, v, v[0], v[1],
                 v[6:4], v[13:8]);
      end
  endtask

  // Random traffic with stash writes, and page streams from some cores in
  // partitions of their own with prefetching on
  // Random traffic with atomics on a few lines that every core shares, where
  // the atomics of several cores meet, and on one set of one bank that the
  // L2 and the L1s keep evicting
  task test_at_random();
    pool_t pool, crowded;
    longint held, behind_evict, snooped, errors;
    wait_idle();
    check_first_access();
    pool = shared_pool(6);
    crowded = set_pool(20, 2, 3);
    foreach (crowded[i]) pool.push_back(crowded[i]);
    $display("tb: at_random: random traffic with atomics on %0d lines", pool.size());
    run_random(pool);
    held = 0;
    behind_evict = 0;
    snooped = 0;
    errors = 0;
    foreach (l1[c]) begin
      held += l1[c].n_at_held;
      behind_evict += l1[c].n_at_after_evict;
      snooped += l1[c].n_at_snooped;
      errors += l1[c].n_at_errors;
    end
    $display("tb: at_random: atomics %0d, sent with the line held %0d, behind an Evict %0d, own copy snooped %0d, error %0d",
             model.at_log.size(), held, behind_evict, snooped, errors);
    for (int op = 0; op < AT_OPS; op++)
      for (int wide = 0; wide < 2; wide++)
        if (model.at_ops[op][wide] == 0)
          model.fail($sformatf("corner not reached: no %s atomic of %0d bytes answered", atomic_op_e'(op),
                               wide ? 8 : 4));
    if (held == 0) model.fail("corner not reached: no atomic sent while its core held the line");
    if (behind_evict == 0) model.fail("corner not reached: no atomic sent right behind an Evict of its line");
    if (snooped == 0) model.fail("corner not reached: no SnpInv took the requester's own copy");
  endtask

  task test_random_mix();
    pool_t pool;
    pool = shared_pool(12);
    page_streams("random_mix", $urandom_range(2, 5), '1, '{fresh_page()}, PAGE_LINES - 1, 40, 90);
    stream_core_part = '0;
    foreach (l1[c]) stream_core_part[4*c+:3] = stream_cores[c] ? 3'($urandom_range(1, 3)) : 3'($urandom_range(3));
    wr(R_CORE_PART, stream_core_part);
    $display("tb: random_mix: CORE_PART 0x%08h", stream_core_part);
    stream_pf_setup("random_mix", 32, 15);
    test_random_stash(pool);
    $display("tb: random_mix: %0d page stream reads", page_reads());
    pf_counters_check("random_mix");
  endtask

  // Random PF_CTRL writes while the flag is up, taken and refused
  task automatic pf_write_thread(string what, int gap_min, int gap_max, int max_distance);
    int taken_count, refused_count;
    taken_count = 0;
    refused_count = 0;
    while (pf_writes_on) begin
      bit taken;
      wait_cycles($urandom_range(gap_min, gap_max));
      if (!pf_writes_on) break;
      pf_ctrl_write($urandom_range(NUM_PARTS - 1), pf_random_value(max_distance, 25, 15), taken, what);
      if (taken) taken_count++;
      else refused_count++;
    end
    $display("tb: %s: PF_CTRL writes under traffic, %0d taken and %0d refused", what, taken_count, refused_count);
  endtask
