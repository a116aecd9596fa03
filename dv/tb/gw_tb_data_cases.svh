// Data errors and split L1 caches

  task automatic reg_read(logic [APB_ADDR_WIDTH-1:0] addr, output logic [APB_DATA_WIDTH-1:0] value);
    bit ready, slverr;
    apb.transfer(0, addr, '0, value, ready, slverr);
    if (!ready || slverr) begin
      model.fail($sformatf("APB read of 0x%03h failed", addr));
      value = '0;
    end
  endtask

  // Corrupt one word of a line that sits in the L2 with no L1 copy
  task inject_double(line_addr_t a, int beat, int word);
    line_data_t d;
    int rows_before;
    d = model.value_of(a);
    inject_beat = d[beat*BEAT_WIDTH+:BEAT_WIDTH];
    inject_word = word;
    rows_before = inject_rows;
    inject_request++;
    model.poisoned[a] = 1;
    wait_cycles(2);
    if (inject_rows - rows_before != 1)
      model.fail($sformatf("data error: %0d rows of the data array held beat %0d of line 0x%0h, expected one",
                           inject_rows - rows_before, beat, a));
  endtask

  // One read of a line with a double-bit error: an error grant of the
  // request's kind, no copy, and the line left in place
  task read_poisoned(string what, int core, tb_op_e kind, line_addr_t a);
    longint t0, first;
    tb_event_t found[$];
    t0 = model.cycle;
    op(core, kind, a);
    wait_idle();
    grants_of(core, a, t0, found);
    if (found.size() != 1)
      model.fail($sformatf("%s: core %0d got %0d grants for line 0x%0h, expected one", what, core,
                           found.size(), a));
    else begin
      rspdn_op_e expected;
      expected = kind == OP_STORE ? RSPDN_DATA_M : RSPDN_DATA_E;
      if (!found[0].err || found[0].op != int'(expected))
        model.fail($sformatf("%s: core %0d got %s%s for line 0x%0h, expected %s with the error flag",
                             what, core, grant_name(found[0].op), found[0].err ? " (error)" : "", a,
                             expected.name()));
    end
    if (model.state_of(core, a) != L1_I)
      model.fail($sformatf("%s: core %0d holds line 0x%0h after an error grant", what, core, a));
    if (mem_count(0, a, t0, first) != 0)
      model.fail($sformatf("%s: line 0x%0h read from memory, but a line with a data error stays in place",
                           what, a));
    $display("tb: core %0d %s of line 0x%0h answered %s%s", core, kind == OP_STORE ? "store" : "load",
             a, found.size() > 0 ? grant_name(found[0].op) : "nothing",
             found.size() > 0 && found[0].err ? " with the error flag" : "");
  endtask

  // The error log holds the first line and the overflow bit the rest
  task check_uncorr_log(string what, line_addr_t a, bit overflow);
    logic [APB_DATA_WIDTH-1:0] status, lo, hi, over;
    logic [PA_WIDTH-1:0] pa;
    bit ok;
    pa = {a, 6'b0};
    reg_read(12'h010, status);
    reg_read(12'h410, lo);
    reg_read(12'h414, hi);
    reg_read(12'h43C, over);
    $display("tb: IRQ_STATUS 0x%08h, ERR_DATA_UNCORR 0x%02h_%08h, ERR_OVERFLOW 0x%08h", status, hi, lo,
             over);
    if (!status[3]) model.fail($sformatf("%s: IRQ_STATUS.DATA_UNCORR not set", what));
    if (status[2]) model.fail($sformatf("%s: IRQ_STATUS.DATA_CORR set by a double-bit error", what));
    if (lo !== {pa[31:6], 6'b0} || hi !== {24'b0, pa[39:32]})
      model.fail($sformatf("%s: ERR_DATA_UNCORR holds 0x%02h_%08h, expected line 0x%0h (0x%02h_%08h)",
                           what, hi, lo, a, pa[39:32], {pa[31:6], 6'b0}));
    if (over[3] !== overflow)
      model.fail($sformatf("%s: ERR_OVERFLOW.DATA_UNCORR is %0b after the repeated reads, expected %0b",
                           what, over[3], overflow));

    // Clear the bit, which clears its overflow bit and arms the log
    reg_write_w1c(12'h010, 32'h8, ok);
    reg_read(12'h010, status);
    reg_read(12'h43C, over);
    if (status[3] || over[3])
      model.fail($sformatf("%s: DATA_UNCORR status %0b and overflow %0b after the clear", what, status[3],
                           over[3]));
  endtask

  task automatic reg_write_w1c(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] value,
                               output bit ok);
    logic [APB_DATA_WIDTH-1:0] rdata;
    bit ready, slverr;
    apb.transfer(1, addr, value, rdata, ready, slverr);
    ok = ready && !slverr;
    if (!ok) model.fail($sformatf("APB write of 0x%03h failed", addr));
  endtask

  // A dirty victim with a double-bit error goes to memory as it was read,
  // and memory then returns that data without an error
  task dirty_victim_error(string what);
    line_addr_t z, y;
    line_data_t bad;
    longint t0, first;
    int word, writes;
    tb_event_t g;
    word = $urandom_range(WORDS_PER_BEAT - 1);
    z = fresh_line(6, 3);
    y = fresh_line(6, 3);
    set_partition(3, 1);
    set_way_mask(1, WAYS'(1) << 9);

    // Make Z dirty in the L2 with no L1 copy, then corrupt its second beat
    op(3, OP_STORE, z);
    wait_idle();
    op(3, OP_EVICT, z);
    wait_idle();
    wait_cycles(20);
    inject_double(z, 1, word);
    bad = model.value_of(z);
    bad[BEAT_WIDTH+word*64+INJECT_BIT_A] ^= 1'b1;
    bad[BEAT_WIDTH+word*64+INJECT_BIT_B] ^= 1'b1;
    model.corrupt(z, bad);
    $display("tb: dirty line 0x%0h in the L2 with a double-bit error in word %0d of beat 1", z, word);

    // Evict Z with a miss in the one way of partition 1
    t0 = model.cycle;
    op(3, OP_LOAD, y);
    wait_idle();
    writes = mem_count(1, z, t0, first);
    if (writes != 1)
      model.fail($sformatf("%s: dirty victim 0x%0h written %0d times, expected once", what, z, writes));
    check_uncorr_log(what, z, 0);

    // Memory now holds the data as read
    t0 = model.cycle;
    op(4, OP_LOAD, z);
    wait_idle();
    g = expect_grant(what, 4, z, t0, RSPDN_DATA_E, RSPDN_DATA_E);
    if (mem_count(0, z, t0, first) != 1)
      model.fail($sformatf("%s: line 0x%0h not refilled after its eviction", what, z));
    $display("tb: dirty victim 0x%0h written as read, then refilled with that data and no error flag", z);
    op(4, OP_EVICT, z);
    op(3, OP_EVICT, y);
    wait_idle();
  endtask

  // A line with a double-bit data error read twice by one core, then by
  // another, then written by a third
  task test_data_error();
    string what;
    line_addr_t x, y;
    what = "data_error";
    case_start();
    for (int n = 0; n < 2; n++) begin
      line_addr_t a;
      int beat, word;
      a = fresh_line($urandom_range(cfg.sets - 1), n == 0 ? 1 : 2);
      beat = n;
      word = $urandom_range(WORDS_PER_BEAT - 1);
      op(0, OP_LOAD, a);
      wait_idle();
      op(0, OP_EVICT, a);
      wait_idle();
      wait_cycles(20);
      inject_double(a, beat, word);
      $display("tb: line 0x%0h in the L2 with a double-bit error in word %0d of beat %0d", a, word, beat);
      read_poisoned(what, 0, OP_LOAD, a);
      read_poisoned(what, 0, OP_LOAD, a);
      read_poisoned(what, 1, OP_LOAD, a);
      read_poisoned(what, 2, OP_STORE, a);
      check_uncorr_log(what, a, 1);
    end
    dirty_victim_error(what);
    case_end(what);
  endtask

  // Finding 2 of the second design review, with split L1 caches. The data
  // L1 drops a line that the instruction L1 keeps, so the L2 must still
  // snoop the core when another core writes the line. The instruction L1
  // then misses on a line the data L1 holds in M, which the core resolves
  // without a request.
  task split_round(string what, int round);
    line_addr_t a, b;
    longint t0, reqs;
    a = fresh_line($urandom_range(cfg.sets - 1), round % NUM_BANKS);
    b = fresh_line($urandom_range(cfg.sets - 1), (round + 1) % NUM_BANKS);

    // Fetch A, load it into the data L1, then drop it there
    op(0, OP_FETCH, a);
    wait_idle();
    reqs = l1[0].n_reqs;
    op(0, OP_LOAD, a);
    op(0, OP_EVICT, a);
    wait_idle();
    if (l1[0].n_reqs != reqs || model.evict_pending[0].exists(a) || model.putm_pending[0].exists(a))
      model.fail($sformatf("%s: round %0d, core 0 sent a request or an eviction for line 0x%0h while one L1 kept it",
                           what, round, a));
    if (model.state_of(0, a) == L1_I)
      model.fail($sformatf("%s: round %0d, core 0 holds line 0x%0h in neither L1", what, round, a));

    // Another core writes A and must invalidate the instruction copy
    t0 = model.cycle;
    op(1, OP_STORE, a);
    wait_idle();
    if (snoop_count(0, a, t0, FWD_SNP_INV) != 1)
      model.fail($sformatf("%s: round %0d, core 0 kept line 0x%0h in its instruction L1 and got %0d SnpInv when core 1 wrote it",
                           what, round, a, snoop_count(0, a, t0, FWD_SNP_INV)));
    op(0, OP_FETCH, a);
    wait_idle();

    // Write B, fetch it from the data L1 inside the core, then drop the data copy
    op(0, OP_STORE, b);
    wait_idle();
    reqs = l1[0].n_reqs;
    op(0, OP_FETCH, b);
    op(0, OP_EVICT, b);
    wait_idle();
    if (l1[0].n_reqs != reqs)
      model.fail($sformatf("%s: round %0d, core 0 sent a request for line 0x%0h that its data L1 held in M",
                           what, round, b));

    // The owner's instruction L1 answers for the core with the modified data
    t0 = model.cycle;
    op(2, OP_LOAD, b);
    wait_idle();
    if (snoop_count(0, b, t0, FWD_SNP_SHARED) != 1)
      model.fail($sformatf("%s: round %0d, core 0 owned line 0x%0h in its instruction L1 and got %0d SnpShared",
                           what, round, b, snoop_count(0, b, t0, FWD_SNP_SHARED)));
    op(0, OP_IEVICT, a);
    op(0, OP_IEVICT, b);
    op(2, OP_EVICT, b);
    op(1, OP_EVICT, a);
    wait_idle();
  endtask

  task test_split_l1();
    string what;
    evict_mix_t m;
    pool_t pool;
    bit ok;
    longint start;
    what = "split_l1";
    case_start();
    for (int round = 0; round < 8; round++) split_round(what, round);
    begin
      logic [APB_DATA_WIDTH-1:0] status;
      reg_read(12'h010, status);
      if (status[7] || status[6])
        model.fail($sformatf("%s: IRQ_STATUS 0x%08h after the directed rounds, a tracker timeout or protocol error",
                             what, status));
    end

    // Misses queue behind one-way partitions for longer than the directed
    // rounds allow, so the timeout only catches a starved entry from here on
    reg_write(12'h028, 32'd20000, ok);
    $display("tb: directed rounds done, random traffic with evictions follows, tracker timeout 20000 cycles");

    // Random fetches, loads and stores under the evict_mix partitions
    m = evict_mix("evict_mix");
    evict_configure(m, ok);
    for (int b = 0; b < NUM_BANKS; b++) begin
      int first;
      first = $urandom_range(cfg.sets - 1);
      for (int s = 0; s < m.sets_per_bank; s++)
        for (int i = 0; i < m.lines_per_set; i++)
          pool.push_back(fresh_line((first + 5 * s) % cfg.sets, b));
    end
    start = model.cycle;
    run_random(pool);
    begin
      longint fills, drops, fetches;
      fills = 0;
      drops = 0;
      fetches = 0;
      foreach (l1[c]) begin
        fills += l1[c].n_inner_fills;
        drops += l1[c].n_silent_drops;
        fetches += l1[c].n_fetches;
      end
      $display("tb: split L1 traffic over %0d cycles", model.cycle - start);
      check_min("fetches", fetches, 100);
      check_min("misses filled from the other L1", fills, 50);
      check_min("copies dropped while the other L1 kept the line", drops, 50);
      check_min("recalls (SnpInv caused by L2 eviction)", model.recall_count(), (model.cycle - start) / 500);
    end
    case_end(what);
  endtask
