// Random traffic under constant L2 eviction

  // Partition map, way masks and pool shape of a mix
  typedef struct {
    logic [APB_DATA_WIDTH-1:0] core_part;
    logic [WAYS-1:0] masks[4];
    int sets_per_bank;
    int lines_per_set;
  } evict_mix_t;

  int min_failures;

  function evict_mix_t evict_mix(string name);
    evict_mix_t m;
    case (name)
      // Four partitions of one or two ways, cores in pairs
      "evict_mix": begin
        m.core_part = 32'h3322_1100;
        m.masks = '{16'h0001, 16'h0006, 16'h0008, 16'h0030};
        m.sets_per_bank = 2;
        m.lines_per_set = 8;
      end
      // One way per partition and mostly stores, so most victims are dirty
      "evict_dirty": begin
        m.core_part = 32'h3322_1100;
        m.masks = '{16'h0001, 16'h0002, 16'h0004, 16'h0008};
        m.sets_per_bank = 1;
        m.lines_per_set = 6;
      end
      // Two partitions of two ways and mostly loads, so victims have many sharers
      "evict_shared": begin
        m.core_part = 32'h1111_0000;
        m.masks = '{16'h0003, 16'h000C, 16'h0003, 16'h000C};
        m.sets_per_bank = 3;
        m.lines_per_set = 6;
      end
      // One way for everyone and three lines per set, so a line is fetched
      // again right after its writeback
      default: begin
        m.core_part = 32'h0000_0000;
        m.masks = '{16'h0001, 16'h0001, 16'h0001, 16'h0001};
        m.sets_per_bank = 1;
        m.lines_per_set = 3;
      end
    endcase
    return m;
  endfunction

  // Write the partition map and way masks of a mix
  task evict_configure(evict_mix_t m, output bit ok);
    bit one;
    ok = 1;
    reg_write(12'h020, m.core_part, one);
    ok &= one;
    for (int p = 0; p < 4; p++) begin
      reg_write(12'h100 + 12'(4 * p), 32'(m.masks[p]), one);
      ok &= one;
    end
    $display("tb: CORE_PART 0x%08h, way masks 0x%04h 0x%04h 0x%04h 0x%04h", m.core_part, m.masks[0],
             m.masks[1], m.masks[2], m.masks[3]);
  endtask

  // A minimum count of an event the mix is meant to hit
  function void check_min(string what, longint seen, longint minimum);
    bit ok;
    ok = seen >= minimum;
    $display("tb: %s %0d, minimum %0d, %s", what, seen, minimum, ok ? "met" : "MISSED");
    if (!ok) begin
      min_failures++;
      model.fail($sformatf("corner not reached: %s %0d, below the minimum of %0d", what, seen, minimum));
    end
  endfunction

  function longint mem_sum(string what);
    longint s;
    s = 0;
    foreach (mem[p])
      case (what)
        "hazard_reads": s += mem[p].hazard_reads;
        "hazard_writes": s += mem[p].hazard_writes;
        "reads": s += mem[p].reads_done;
        "reads_reordered": s += mem[p].reads_reordered;
        "writes_reordered": s += mem[p].writes_reordered;
        default: ;
      endcase
    return s;
  endfunction

  // Counts of the eviction flows, checked against the mix's minimums. The
  // rates follow from one recall and one dirty victim every 500 cycles.
  task evict_report(string name, longint cycles);
    longint per500;
    per500 = cycles / 500;
    $display("tb: %s over %0d cycles of traffic", name, cycles);
    check_min("recalls (SnpInv caused by L2 eviction)", model.recall_count(), per500);
    check_min("dirty victims", model.dirty_victims, per500);
    check_min("memory writes", model.mem_writes, per500);
    check_min("same-line memory hazards", mem_sum("hazard_reads") + mem_sum("hazard_writes"),
              name == "evict_hazard" ? per500 : 5);
    check_min("read data returned out of order", mem_sum("reads_reordered"), 1);
    check_min("write responses returned out of order", mem_sum("writes_reordered"), 1);
    case (name)
      "evict_mix": begin
        check_min("recalls of lines held in S", model.recalls[RECALL_S], 5);
        check_min("recalls of lines held in E", model.recalls[RECALL_E], 5);
        check_min("recalls of lines held in M", model.recalls[RECALL_M], 5);
        check_min("recalls finding a PutM pending", model.recalls[RECALL_PUTM], 5);
        check_min("requests replayed behind their line's eviction", model.victim_replays, 5);
      end
      "evict_dirty": begin
        check_min("recalls of lines held in M", model.recalls[RECALL_M], per500);
        check_min("recalls finding a PutM pending", model.recalls[RECALL_PUTM], 5);
        check_min("PutM data evicted without a recall", model.putm_victims, 5);
      end
      "evict_shared": begin
        check_min("recalls of lines held in S", model.recalls[RECALL_S], per500);
        check_min("evictions recalling more than one core", model.shared_recall_txns, per500);
      end
      default: begin
        check_min("requests replayed behind their line's eviction", model.victim_replays, 5);
        check_min("recalls finding an Upgrade pending", model.recalls[RECALL_UPGRADE], 1);
      end
    endcase
  endtask

  task test_evict(string name);
    evict_mix_t m;
    pool_t pool;
    bit ok;
    longint start;
    m = evict_mix(name);
    evict_configure(m, ok);
    if (!ok) begin
      model.fail($sformatf("%s: the control block did not take the partition configuration", name));
      return;
    end
    wait_idle();
    check_first_access();

    // Pick the sets, then overfill them
    for (int b = 0; b < NUM_BANKS; b++) begin
      int first;
      first = $urandom_range(cfg.sets - 1);
      for (int s = 0; s < m.sets_per_bank; s++)
        for (int i = 0; i < m.lines_per_set; i++)
          pool.push_back(fresh_line((first + 5 * s) % cfg.sets, b));
    end
    $display("tb: %s, %0d lines in %0d sets per bank", name, pool.size(), m.sets_per_bank);
    start = model.cycle;
    run_random(pool);
    evict_report(name, model.cycle - start);
  endtask

  // One round of a recall racing an Upgrade. Core 0 holds V in S and is its
  // only sharer. V sits in the single way of partition 1, so the miss of
  // core 2 on A (partition 1) must evict V. Core 0 sends its Upgrade gap
  // cycles after that miss, and with hold set it handles no snoop before the
  // Upgrade has left, so the recall finds the Upgrade pending.
  task recall_upgrade_round(string what, int round, int gap, bit hold, bit dirty, int way,
                            output bit corner);
    line_addr_t a, v;
    longint t0, first_read, first_write, t_sent;
    tb_event_t g;
    int reads, writes, waited;
    longint snoops_before;
    a = fresh_line(case_set, case_bank);
    v = fresh_line(case_set, case_bank);
    corner = 0;

    // Put V in the way of partition 1, shared by core 0 alone
    set_way_mask(1, WAYS'(1) << way);
    op(2, dirty ? OP_STORE : OP_LOAD, v);
    wait_idle();
    op(0, OP_LOAD, v);
    wait_idle();
    op(2, OP_EVICT, v);
    wait_idle();
    if (model.state_of(0, v) != L1_S || model.state_of(2, v) != L1_I)
      model.fail($sformatf("%s: round %0d, setup left line 0x%0h in %s at core 0 and %s at core 2", what,
                           round, v, model.state_of(0, v).name(), model.state_of(2, v).name()));
    wait_cycles(10);

    // Miss on A, then the Upgrade of V
    snoops_before = l1[0].n_snp_upgrade;
    l1[0].hold_fwd = hold;
    t0 = model.cycle;
    fork
      op(2, OP_LOAD, a);
      begin
        wait_cycles(gap);
        op(0, OP_STORE, v);
      end
    join
    waited = 0;
    while (!(l1[0].upgrade_sent.exists(v) && l1[0].upgrade_sent[v] >= t0) && waited < 500) begin
      wait_cycles(1);
      waited++;
    end
    t_sent = l1[0].upgrade_sent.exists(v) ? l1[0].upgrade_sent[v] : -1;
    if (waited >= 500) model.fail($sformatf("%s: round %0d, core 0 never sent its Upgrade", what, round));
    l1[0].hold_fwd = 0;
    wait_idle();
    corner = l1[0].n_snp_upgrade > snoops_before;

    // Outcome: the miss gets DataE, the Upgrade DataM after a refill when it
    // met the recall (rule 13), GrantM otherwise
    g = expect_grant(what, 2, a, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    if (snoop_count(0, v, t0, FWD_SNP_INV) != 1)
      model.fail($sformatf("%s: round %0d, core 0 got %0d SnpInv for line 0x%0h, expected the recall alone",
                           what, round, snoop_count(0, v, t0, FWD_SNP_INV), v));
    reads = mem_count(0, v, t0, first_read);
    writes = mem_count(1, v, t0, first_write);
    if (corner) begin
      g = expect_grant(what, 0, v, t0, RSPDN_DATA_M, RSPDN_DATA_M);
      if (reads != 1)
        model.fail($sformatf("%s: round %0d, line 0x%0h read %0d times after the recall, expected one refill",
                             what, round, v, reads));
      else if (g.cycle >= 0 && g.cycle < first_read)
        model.fail($sformatf("%s: round %0d, DataM for line 0x%0h at cycle %0d before its refill at %0d",
                             what, round, v, g.cycle, first_read));
      if (dirty && writes != 1)
        model.fail($sformatf("%s: round %0d, dirty line 0x%0h written %0d times by its eviction, expected once",
                             what, round, v, writes));
      else if (dirty && reads == 1 && first_read < first_write)
        model.fail($sformatf("%s: round %0d, line 0x%0h refilled at cycle %0d before its writeback at %0d",
                             what, round, v, first_read, first_write));
    end else begin
      g = expect_grant(what, 0, v, t0, RSPDN_GRANT_M, RSPDN_DATA_M);
      if (reads != 0)
        model.fail($sformatf("%s: round %0d, line 0x%0h refilled although the Upgrade was granted first",
                             what, round, v));
    end
    $display("tb: round %0d, gap %0d, snoops %s, V %s, way %0d, Upgrade sent %0d cycles after the miss: %s",
             round, gap, hold ? "held" : "free", dirty ? "dirty" : "clean", way, t_sent - t0,
             corner ? "recall found the Upgrade pending, DataM after refill" : "Upgrade granted first, then recalled");

    // Leave neither line in an L1
    op(0, OP_EVICT, v);
    op(2, OP_EVICT, a);
    wait_idle();
  endtask

  task test_recall_upgrade();
    string what;
    int round, corners, held, held_corners;
    bit corner;
    what = "recall_upgrade";
    case_start();
    set_partition(2, 1);
    round = 0;
    corners = 0;
    held = 0;
    held_corners = 0;
    for (int pass = 0; pass < 2; pass++)
      for (int gap = 0; gap < 8; gap++) begin
        bit hold;
        hold = (pass == 0) || (gap % 2 == 1);
        recall_upgrade_round(what, round, gap, hold, (round % 2) == 1, (5 * round + 3) % WAYS, corner);
        corners += corner;
        if (hold) begin
          held++;
          held_corners += corner;
        end
        round++;
      end
    $display("tb: recalls that found the Upgrade pending: %0d of %0d rounds, %0d of %0d with snoops held",
             corners, round, held_corners, held);
    if (held_corners * 2 < held)
      model.fail($sformatf("corner not reached: the recall found the Upgrade pending in %0d of %0d rounds with snoops held, expected at least half",
                           held_corners, held));
    case_end(what);
  endtask
