// Prefetching cases of mixed traffic and the spare pool

  localparam logic [APB_ADDR_WIDTH-1:0] RX_PF_CTRL = 12'h180;
  localparam logic [APB_ADDR_WIDTH-1:0] RX_PF_FILLS = 12'h360;
  localparam logic [APB_ADDR_WIDTH-1:0] RX_PF_USEFUL = 12'h380;

  // Token spends of prefetch passes, counted by the testbench top, and those
  // whose token the regulator had lent to the bank from the spare pool
  static int pf_spends;
  static int pf_lent_spends;
  static int pf_lent_gives;

  function bit pfx_test();
    return cfg.test.len() > 4 && cfg.test.substr(0, 3) == "pfx_";
  endfunction

  function void pfx_preset();
    if (!pfx_test()) return;
    cfg.max_cycles = 1500000;
    case (cfg.test)
      "pfx_mix": begin
        cfg.ops_per_core = 2500;
        cfg.store_pct = 30;
        cfg.evict_permille = 20;
        cfg.snp_keep_pct = 50;
      end
      "pfx_bound": begin
        cfg.ops_per_core = 1500;
        cfg.store_pct = 30;
        cfg.evict_permille = 20;
        cfg.snp_keep_pct = 50;
        cfg.proc_hold_pct = 0;
        cfg.credit_hold_pct = 0;
        cfg.credit_delay_max = 2;
        cfg.mem_jitter = 40;
        cfg.watchdog_cycles = 20000;
      end
      "pfx_spare": begin
        cfg.evict_permille = 0;
        cfg.store_pct = 0;
      end
      default: ;
    endcase
  endfunction

  task run_pfx(output bit known);
    known = 1;
    case (cfg.test)
      "pfx_mix", "pfx_bound": test_pfx_mix();
      "pfx_spare": test_pfx_spare();
      default: known = 0;
    endcase
  endtask

  function logic [APB_DATA_WIDTH-1:0] pfx_ctrl_value(bit en, bit adapt, int degree, int distance);
    return APB_DATA_WIDTH'(en) | (APB_DATA_WIDTH'(adapt) << 1) | (APB_DATA_WIDTH'(degree) << 4) |
        (APB_DATA_WIDTH'(distance) << 8);
  endfunction

  // Read the prefetch counters of a partition and check them against each other
  task automatic pfx_counts(int p, string what, output int fills, output int useful);
    logic [APB_DATA_WIDTH-1:0] v;
    rd(RX_PF_FILLS + 12'(4 * p), v);
    fills = int'(v);
    rd(RX_PF_USEFUL + 12'(4 * p), v);
    useful = int'(v);
    $display("tb: %s: partition %0d, PF_FILLS %0d, PF_USEFUL %0d", what, p, fills, useful);
    if (useful > fills)
      model.fail($sformatf("%s: partition %0d counts %0d first uses of %0d prefetched lines", what, p, useful,
                           fills));
  endtask

  // Queue sequential loads through one page for a core
  function void pfx_walk(int core, line_addr_t page_base, int first, int count, bit down);
    for (int i = 0; i < count; i++) begin
      int index;
      index = down ? first - i : first + i;
      if (index < 0 || index > 63) break;
      op(core, OP_LOAD, page_base + line_addr_t'(index));
    end
  endfunction

  // Prefetching for two partitions under random core traffic, I/O writes,
  // stash writes and reads on the same pages, while the cores now and then
  // walk them line by line. The model checks every value and every memory
  // transfer. pfx_bound runs the same traffic in the life bound's environment.
  task test_pfx_mix();
    pool_t pool;
    line_addr_t pages[16];
    logic [APB_DATA_WIDTH-1:0] v;
    int fills, useful, total_fills;
    int walks;
    wait_idle();
    check_first_access();

    // Cores 4 to 7 in partition 1 with half the ways, the rest in partition 0
    wr(R_CORE_PART, 32'h1111_0000);
    wr(R_WAY_MASK + 12'h4, 32'h0000_FF00);
    wr(R_WAY_MASK, 32'h0000_00FF);
    wr(RX_PF_CTRL, pfx_ctrl_value(1, 1, 4, 16));
    wr(RX_PF_CTRL + 12'h4, pfx_ctrl_value(1, 0, 2, 6));
    wait_cycles(4);
    rd(RX_PF_CTRL, v);
    if (v !== (pfx_ctrl_value(1, 1, 4, 16) | (32'd16 << 16)))
      model.fail($sformatf("PF_CTRL0 reads 0x%08h after its write", v));

    // Sixteen pages of 64 lines, twice what a partition's ways hold
    foreach (pages[i]) begin
      pages[i] = make_line(next_tag + 1, 0, 0);
      next_tag += 2;
      for (int k = 0; k < 64; k++) pool.push_back(pages[i] + line_addr_t'(k));
    end

    stash_random_setup(cfg.test, 40);
    io_timing($urandom_range(100, 50), $urandom_range(100, 50));
    $display("tb: prefetching on %0d lines with random core, I/O and stash traffic", pool.size());
    foreach (l1[c]) begin
      l1[c].pool = pool;
      l1[c].ops_done = 0;
      l1[c].random_on = cfg.active[c];
    end
    stash_feed_on = 1;
    fork
      stash_feed(pool, 30);
    join_none
    walks = 0;
    do begin
      wait_cycles(100);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (l1[c].directed.size() == 0 && $urandom_range(5) == 0) begin
          bit down;
          down = $urandom_range(1);
          pfx_walk(c, pages[$urandom_range(15)], $urandom_range(63), $urandom_range(6, 40), down);
          walks++;
        end
      end
      if (model.cycle % 10000 < 100) $display("tb: cycle %0d, %0d walks queued", model.cycle, walks);
    end while (!ops_reached(cfg.ops_per_core));
    stash_feed_on = 0;
    $display("tb: %0d walks and %0d I/O bursts offered", walks, stash_fed);
    drain();
    wait_idle_io();
    wait_cycles(200);

    total_fills = 0;
    for (int p = 0; p < 2; p++) begin
      pfx_counts(p, "end of traffic", fills, useful);
      total_fills += fills;
    end
    if (total_fills == 0) model.fail("corner not reached: no prefetch fill");
    rd(RX_PF_CTRL, v);
    if (v[21:16] < 1 || v[21:16] > 16) model.fail($sformatf("CUR_DISTANCE0 is %0d", v[21:16]));
    $display("tb: CUR_DISTANCE0 %0d at the end", v[21:16]);
  endtask

  // A miss of partition 1 waits for a token and is lent a spare one, but is
  // then refused for its set, because partition 1 has one way and the other
  // cores of the partition miss in the same sets. The lent token stays in the
  // bank. A prefetch of partition 1 must not spend it, because prefetches
  // never draw on the spare pool. The idle partition 2 fills the pool.
  task test_pfx_spare();
    line_addr_t pages[4];
    int fills, useful;
    wait_idle();
    check_first_access();
    wr(R_CORE_PART, 32'h0000_1111);
    wr(R_WAY_MASK + 12'h4, 32'h0000_0001);
    wr(R_WAY_MASK, 32'h0000_FFFE);
    wr(R_BW_BURST + 12'h4, 32'd1);
    wr(R_BW_RATE + 12'h4, 32'd8);
    wr(R_BW_BURST + 12'h8, 32'd1);
    wr(R_BW_RATE + 12'h8, 32'd256);
    wr(RX_PF_CTRL + 12'h4, pfx_ctrl_value(1, 0, 4, 8));
    wait_cycles(2000);
    pf_spends = 0;
    pf_lent_spends = 0;
    pf_lent_gives = 0;

    // Cores 0 to 3 walk pages whose lines fall in the same sets and banks
    foreach (pages[i]) begin
      pages[i] = make_line(next_tag + 1, 0, 0);
      next_tag += 2;
    end
    for (int round = 0; round < 4; round++) begin
      for (int c = 0; c < 4; c++) pfx_walk(c, pages[(c + round) % 4], 0, 64, 0);
      wait_idle();
      $display("tb: round %0d done at cycle %0d, %0d spare tokens lent, %0d prefetch token spends, %0d of them lent",
               round, model.cycle, pf_lent_gives, pf_spends, pf_lent_spends);
    end
    pfx_counts(1, "spare pool", fills, useful);
    if (pf_lent_gives == 0) model.fail("corner not reached: no spare token lent to partition 1");
    if (pf_spends == 0) model.fail("corner not reached: no prefetch of partition 1 spent a token");
    if (pf_lent_spends != 0)
      model.fail($sformatf("%0d prefetch token spends of partition 1 took a token lent from the spare pool",
                           pf_lent_spends));
  endtask
