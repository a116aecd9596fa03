// Partition and counter cases

  // Memory reads since a cycle, per line
  function void reads_since(longint from, ref int count[line_addr_t], ref longint when[line_addr_t]);
    count.delete();
    when.delete();
    foreach (mem[p])
      foreach (mem[p].ar_log[i])
        if (mem[p].ar_log[i].cycle >= from) begin
          line_addr_t a;
          a = mem[p].ar_log[i].addr;
          if (!count.exists(a)) begin
            count[a] = 0;
            when[a] = mem[p].ar_log[i].cycle;
          end
          count[a]++;
        end
  endfunction

  function int stream_reads(line_addr_t base, longint from, longint till);
    int n;
    n = 0;
    foreach (mem[p])
      foreach (mem[p].ar_log[i])
        if (mem[p].ar_log[i].cycle >= from && mem[p].ar_log[i].cycle < till
            && mem[p].ar_log[i].addr >= base && mem[p].ar_log[i].addr < base + line_addr_t'(32'h20000))
          n++;
    return n;
  endfunction

  task automatic rd_counters(output logic [APB_DATA_WIDTH-1:0] occupancy[NUM_PARTS],
                             output logic [APB_DATA_WIDTH-1:0] misses[NUM_PARTS]);
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd(R_OCCUPANCY + 12'(4 * p), occupancy[p]);
      rd(R_MISS_COUNT + 12'(4 * p), misses[p]);
    end
  endtask

  task automatic clear_miss_counts();
    logic [APB_DATA_WIDTH-1:0] v;
    for (int p = 0; p < NUM_PARTS; p++) begin
      wr(R_MISS_COUNT + 12'(4 * p), 32'h1234);
      rd(R_MISS_COUNT + 12'(4 * p), v);
      if (v != 0) model.fail($sformatf("MISS_COUNT%0d reads %0d right after a write, expected zero", p, v));
    end
  endtask

  // Random writes to every partition register while the cores run, with
  // the refused values among them
  task automatic ctrl_random_write();
    int p, kind;
    p = $urandom_range(NUM_PARTS - 1);
    kind = $urandom_range(9);
    case (kind)
      0: begin
        logic [31:0] v;
        v = '0;
        for (int c = 0; c < NUM_CORES; c++) v[4*c+:3] = 3'($urandom_range(3));
        wr(R_CORE_PART, v);
      end
      1: wr(R_IO_PART, 32'($urandom_range(7)));
      2: begin
        logic [15:0] m;
        m = 16'($urandom);
        if ($urandom_range(1)) m = 16'(1) << $urandom_range(15);
        if (m == 0) m = 16'h8000;
        wr(R_WAY_MASK + 12'(4 * p), 32'(m));
      end
      3: wr(R_SLOT_QUOTA + 12'(4 * p), 32'($urandom_range(16)));
      4: wr(R_BW_RATE + 12'(4 * p), $urandom_range(2) == 0 ? 32'h8000_0000 : 32'($urandom_range(32, 400)));
      5: wr(R_BW_BURST + 12'(4 * p), 32'($urandom_range(1, 64)));
      6: wr(R_TRK_TIMEOUT, $urandom_range(1) ? 32'h0 : 32'($urandom_range(150, 3000)));
      7: wr_refused(R_WAY_MASK + 12'(4 * p), 32'h0, "way mask zero");
      8: wr_refused(R_SLOT_QUOTA + 12'(4 * p), 32'($urandom_range(17, 31)), "slot quota above 16");
      default: begin
        if ($urandom_range(1)) wr_refused(R_BW_RATE + 12'(4 * p), 32'h0, "rate zero without UNLIMITED");
        else wr_refused(R_BW_BURST + 12'(4 * p), 32'h0, "burst zero");
      end
    endcase
  endtask

  task automatic ctrl_defaults();
    wr(R_CORE_PART, 32'h0);
    wr(R_IO_PART, 32'h0);
    wr(R_TRK_TIMEOUT, 32'h0);
    for (int p = 0; p < NUM_PARTS; p++) begin
      wr(R_WAY_MASK + 12'(4 * p), 32'h0000_FFFF);
      wr(R_SLOT_QUOTA + 12'(4 * p), 32'd16);
      wr(R_BW_RATE + 12'(4 * p), 32'h8000_0000);
      wr(R_BW_BURST + 12'(4 * p), 32'h40);
    end
  endtask

  // Peak of reads in flight for lines of one region on one port
  longint inflight_peak;
  bit inflight_on;
  line_addr_t inflight_base;

  task automatic inflight_monitor();
    forever begin
      next_cycle();
      if (inflight_on) begin
        int n;
        n = 0;
        foreach (mem[0].reads[i])
          if (mem[0].reads[i].addr >= inflight_base && mem[0].reads[i].addr < inflight_base + line_addr_t'(32'h100000)) n++;
        if (mem[0].r_busy && mem[0].r_cur.addr >= inflight_base
            && mem[0].r_cur.addr < inflight_base + line_addr_t'(32'h100000)) n++;
        if (n > inflight_peak) inflight_peak = n;
      end
    end
  endtask

  // Rounds of eight misses from core 0 to bank 0
  task automatic quota_rounds(line_addr_t base, int rounds, output longint peak);
    inflight_base = base;
    inflight_peak = 0;
    inflight_on = 1;
    for (int r = 0; r < rounds; r++) begin
      pool_t lines;
      for (int i = 0; i < 8; i++) lines.push_back(base + line_addr_t'(NUM_BANKS * (r * 8 + i)));
      foreach (lines[i]) op(0, OP_LOAD, lines[i]);
      wait_idle();
      foreach (lines[i]) op(0, OP_EVICT, lines[i]);
      wait_idle();
    end
    inflight_on = 0;
    peak = inflight_peak;
  endtask

  // Stream misses from core 0 and count its reads in a window
  task automatic rate_window(line_addr_t base, int settle, int window, output int reads);
    longint t0;
    wait_cycles(settle);
    t0 = model.cycle;
    wait_cycles(window);
    reads = stream_reads(base, t0, model.cycle);
  endtask

  task test_ctrl_traffic();
    pool_t pool;
    bit traffic_over;
    int writes, reads, bound, jitter;
    longint peak;
    line_addr_t base;
    logic [APB_DATA_WIDTH-1:0] v;
    wait_idle();
    check_first_access();

    // Write control registers at random under traffic
    pool = mnt_pool(line_addr_t'(34'h0_0500_0000), 32, 2);
    $display("tb: random traffic on %0d lines with partition registers written alongside", pool.size());
    traffic_over = 0;
    writes = 0;
    fork
      begin
        run_random(pool);
        traffic_over = 1;
      end
      while (!traffic_over) begin
        ctrl_random_write();
        writes++;
        wait_cycles($urandom_range(20, 200));
      end
    join
    $display("tb: %0d control writes under traffic", writes);
    ctrl_defaults();
    rd(R_IRQ_STATUS, v);
    $display("tb: IRQ_STATUS 0x%08h after the random phase", v);
    if (v[IRQ_PROTOCOL]) model.fail("a protocol error was logged during the random phase");
    wr(R_IRQ_STATUS, 32'h1FF);

    // Check that a partition with one way holds one line of a set
    $display("tb: way mask of one way, then moved to another way");
    wr(R_CORE_PART, 32'h0000_0020);
    wr(R_WAY_MASK + 12'h8, 32'h0000_0010);
    begin
      line_addr_t a, b, c;
      longint t, first;
      a = fresh_line(9, 3);
      b = fresh_line(9, 3);
      c = fresh_line(9, 3);
      op(1, OP_LOAD, a);
      wait_idle();
      op(1, OP_EVICT, a);
      op(1, OP_LOAD, b);
      wait_idle();
      op(1, OP_EVICT, b);
      wait_idle();
      t = model.cycle;
      op(1, OP_LOAD, a);
      wait_idle();
      op(1, OP_EVICT, a);
      wait_idle();
      if (mem_count(0, a, t, first) != 1)
        model.fail($sformatf("partition 2 with way mask 0x0010 kept two lines of one set (line 0x%0h hit after 0x%0h)", a, b));
      wr(R_WAY_MASK + 12'h8, 32'h0000_0100);
      t = model.cycle;
      op(1, OP_LOAD, c);
      wait_idle();
      op(1, OP_EVICT, c);
      op(1, OP_LOAD, a);
      wait_idle();
      op(1, OP_EVICT, a);
      wait_idle();
      if (mem_count(0, a, t, first) != 0)
        model.fail($sformatf("line 0x%0h outside the new way mask was evicted by a miss of its partition", a));
      if (mem_count(0, c, t, first) != 1) model.fail($sformatf("line 0x%0h not read once", c));
    end

    // Count misses in flight of one core in one bank against its quota
    $display("tb: slot quota 0, 1 and 16 for the partition of core 0");
    wr(R_CORE_PART, 32'h0000_0003);
    base = line_addr_t'(34'h0_0600_0000);
    foreach (l1[c]) if (c != 0) l1[c].random_on = 0;
    fork
      inflight_monitor();
    join_none
    for (int q = 0; q < 3; q++) begin
      int quota;
      quota = q == 0 ? 0 : q == 1 ? 1 : 16;
      wr(R_SLOT_QUOTA + 12'hC, 32'(quota));
      quota_rounds(base + line_addr_t'(q * 32'h10000), 6, peak);
      $display("tb: quota %0d, at most %0d reads of core 0 in flight in bank 0", quota, peak);
      if (peak > 2 + quota)
        model.fail($sformatf("slot quota %0d: core 0 had %0d misses in flight in bank 0, above its 2 own entries and the quota",
                             quota, peak));
      if (quota == 16 && peak < 4)
        model.fail($sformatf("slot quota 16: core 0 never had more than %0d misses in flight in bank 0", peak));
    end

    // Lower the quota while eight misses are in flight, which must all end
    $display("tb: slot quota lowered from 16 to 0 with misses in flight");
    begin
      pool_t lines;
      base = line_addr_t'(34'h0_0700_0000);
      for (int i = 0; i < 8; i++) lines.push_back(base + line_addr_t'(NUM_BANKS * i));
      wr(R_SLOT_QUOTA + 12'hC, 32'd16);
      foreach (lines[i]) op(0, OP_LOAD, lines[i]);
      wait_cycles(12);
      wr(R_SLOT_QUOTA + 12'hC, 32'd0);
      wait_idle();
      foreach (lines[i]) op(0, OP_EVICT, lines[i]);
      wait_idle();
      quota_rounds(base + line_addr_t'(32'h10000), 4, peak);
      $display("tb: quota lowered to 0, then at most %0d reads of core 0 in flight in bank 0", peak);
      if (peak > 2)
        model.fail($sformatf("slot quota lowered to 0: core 0 later had %0d misses in flight in bank 0", peak));
    end
    wr(R_SLOT_QUOTA + 12'hC, 32'd16);

    // Change the rate while core 0 streams misses
    $display("tb: bandwidth of partition 3 at 32 then 64 lines per 1024 cycles, burst 8");
    wr(R_BW_BURST + 12'hC, 32'd8);
    wr(R_BW_RATE + 12'hC, 32'd32);
    base = line_addr_t'(34'h0_0800_0000);
    l1[0].stream_base = base;
    l1[0].stream_count = 0;
    l1[0].stream_on = 1;
    l1[0].random_on = 1;
    rate_window(base, 500, 4096, reads);
    bound = 8 + 20 + 32 * 4 + 1;
    $display("tb: rate 32: %0d reads in 4096 cycles, at most %0d allowed", reads, bound);
    if (reads > bound) model.fail($sformatf("partition 3 at rate 32 read %0d lines in 4096 cycles, above %0d", reads, bound));
    if (reads < 96) model.fail($sformatf("partition 3 at rate 32 read only %0d lines in 4096 cycles", reads));
    wr(R_BW_RATE + 12'hC, 32'd64);
    rate_window(base, 500, 4096, reads);
    bound = 8 + 20 + 64 * 4 + 1;
    $display("tb: rate 64: %0d reads in 4096 cycles, at most %0d allowed", reads, bound);
    if (reads > bound) model.fail($sformatf("partition 3 at rate 64 read %0d lines in 4096 cycles, above %0d", reads, bound));
    if (reads < 192) model.fail($sformatf("partition 3 at rate 64 read only %0d lines in 4096 cycles", reads));
    // Compare against a fixed memory latency, because at the mean latency of
    // the jittered model a single core cannot exceed the lifted rate
    wr(R_BW_RATE + 12'hC, 32'h8000_0000);
    jitter = cfg.mem_jitter;
    cfg.mem_jitter = 0;
    rate_window(base, 500, 2048, reads);
    cfg.mem_jitter = jitter;
    $display("tb: unlimited: %0d reads in 2048 cycles", reads);
    if (reads <= 64 * 2 + 28) model.fail($sformatf("partition 3 still limited after UNLIMITED was set (%0d reads in 2048 cycles)", reads));

    // Cut a full bucket to a lowered burst
    $display("tb: bucket filled to a burst of 64 at rate 32, burst then lowered to 4");
    wr(R_BW_BURST + 12'hC, 32'd64);
    wr(R_BW_RATE + 12'hC, 32'd32);
    l1[0].stream_on = 0;
    wait_idle();
    wait_cycles(3000);
    wr(R_BW_BURST + 12'hC, 32'd4);
    l1[0].stream_on = 1;
    rate_window(base, 0, 1024, reads);
    bound = 4 + 20 + 32 + 1;
    $display("tb: first 1024 cycles after the cut: %0d reads, at most %0d allowed", reads, bound);
    if (reads > bound)
      model.fail($sformatf("partition 3 read %0d lines in 1024 cycles after its burst was cut to 4, above %0d", reads, bound));
    drain();
    ctrl_defaults();
  endtask

  // Occupancy and miss counters against the testbench's count. Each core
  // has its own lines, at most nine lines share a set, so nothing is evicted
  task test_ctrl_counters();
    pool_t pools[NUM_CORES];
    int owner[line_addr_t];
    logic [APB_DATA_WIDTH-1:0] occupancy[NUM_PARTS], misses[NUM_PARTS];
    longint t_base, t_change;
    int part_old[NUM_CORES], part_new[NUM_CORES];
    wait_idle();
    check_first_access();

    // Read the baseline of the eight first loads
    rd_counters(occupancy, misses);
    if (occupancy[0] != NUM_CORES || misses[0] != NUM_CORES)
      model.fail($sformatf("after the first loads OCCUPANCY0 %0d and MISS_COUNT0 %0d, expected %0d each", occupancy[0],
                           misses[0], NUM_CORES));
    for (int p = 1; p < NUM_PARTS; p++)
      if (occupancy[p] != 0 || misses[p] != 0)
        model.fail($sformatf("after the first loads OCCUPANCY%0d %0d and MISS_COUNT%0d %0d, expected zero", p,
                             occupancy[p], p, misses[p]));
    clear_miss_counts();

    // Put core c in partition c
    wr(R_CORE_PART, 32'h7654_3210);
    foreach (part_old[c]) begin
      part_old[c] = c;
      part_new[c] = (c + 5) % NUM_PARTS;
    end
    for (int c = 0; c < NUM_CORES; c++)
      for (int b = 0; b < NUM_BANKS; b++)
        for (int s = 0; s < cfg.sets; s++) begin
          line_addr_t a;
          a = make_line(longint'(32'h3000 + c), s, b);
          pools[c].push_back(a);
          owner[a] = c;
        end
    for (int c = 0; c < NUM_CORES; c++) owner[make_line(7, c, c % NUM_BANKS)] = -1;
    fork
      request_monitor();
    join_none
    t_base = model.cycle;

    // Run each core on the first half of its lines
    $display("tb: phase 1, core c in partition c on its own lines");
    foreach (l1[c]) begin
      pool_t half;
      for (int i = 0; i < pools[c].size() / 2; i++) half.push_back(pools[c][i]);
      l1[c].pool = half;
      l1[c].ops_done = 0;
      l1[c].random_on = 1;
    end
    counters_phase(150);
    counters_check("phase 1", t_base, 0, part_old, part_old, owner);

    // Rotate the partition map while the cores run
    $display("tb: phase 2, CORE_PART rotated under traffic");
    foreach (l1[c]) begin
      l1[c].pool = pools[c];
      l1[c].ops_done = 0;
      l1[c].random_on = 1;
    end
    wait_cycles(300);
    wr(R_CORE_PART, 32'h4321_0765);
    t_change = model.cycle;
    counters_phase(300);
    counters_check("phase 2", t_base, t_change, part_old, part_new, owner);

    // Invalidate bank 1, which removes its lines from the counts
    $display("tb: Invalidate of bank 1 by set and way");
    begin
      bit completed;
      set_irq_enable(32'(1) << IRQ_MNT_DONE);
      mnt_run(mnt_sw_cmd(MNT_INVAL, 0, cfg.sets - 1, 0, WAYS - 1, 4'b0010), completed);
      foreach (owner[a]) if (line_bank(a) == 1) owner.delete(a);
      counters_check("after the Invalidate", t_base, t_change, part_old, part_new, owner);
    end
    wr(R_CORE_PART, 32'h0);
    drain();
  endtask

  task automatic counters_phase(int ops);
    bit done;
    cfg.ops_per_core = ops;
    do begin
      wait_cycles(100);
      done = 1;
      foreach (l1[c]) if (l1[c].ops_done < ops) done = 0;
    end while (!done);
    foreach (l1[c]) l1[c].random_on = 0;
    wait_idle();
    wait_cycles(50);
  endtask

  // Cycles in which a core sent a read or Upgrade, per line
  longint req_cycles[line_addr_t][$];

  task automatic request_monitor();
    forever begin
      next_cycle();
      foreach (core_vif[c])
        if (core_vif[c].req_valid === 1'b1 && core_vif[c].req.op != REQ_EVICT)
          req_cycles[core_vif[c].req.addr].push_back(model.cycle);
    end
  endtask

  // Cycle of the last request for a line sent at or before a cycle
  function longint request_before(line_addr_t a, longint at);
    longint r;
    r = -1;
    if (req_cycles.exists(a))
      for (int i = 0; i < req_cycles[a].size(); i++) if (req_cycles[a][i] <= at) r = req_cycles[a][i];
    return r;
  endfunction

  // Core whose own lines hold a line address, -1 for the first loads and
  // -2 for anything else
  function int counter_owner(line_addr_t a);
    longint tag;
    tag = longint'(a[LINE_ADDR_WIDTH-1:BANK_ID_WIDTH+MAX_SET_BITS]);
    if (tag == 7) return -1;
    if (tag >= 32'h3000 && tag < 32'h3000 + NUM_CORES) return int'(tag - 32'h3000);
    return -2;
  endfunction

  // Compare the counters with the lines read since the baseline. A line whose
  // request was sent before the map changed and read after it may count for
  // either partition, because its admission time is not seen.
  task automatic counters_check(string what, longint t_base, longint t_change, int part_old[NUM_CORES],
                                int part_new[NUM_CORES], int held[line_addr_t]);
    logic [APB_DATA_WIDTH-1:0] occupancy[NUM_PARTS], misses[NUM_PARTS];
    int count[line_addr_t];
    longint when[line_addr_t];
    int occ_low[NUM_PARTS], occ_high[NUM_PARTS], miss_low[NUM_PARTS], miss_high[NUM_PARTS];
    int total;
    reads_since(t_base, count, when);
    foreach (occ_low[p]) begin
      occ_low[p] = 0;
      occ_high[p] = 0;
      miss_low[p] = 0;
      miss_high[p] = 0;
    end
    total = 0;
    foreach (count[a]) begin
      int c, p_sure, p_other;
      c = counter_owner(a);
      if (count[a] > 1)
        model.fail($sformatf("%s: line 0x%0h read %0d times, so a line was evicted and the counts are not exact", what,
                             a, count[a]));
      if (c < 0) begin
        model.fail($sformatf("%s: line 0x%0h read from memory, which no core asked for", what, a));
        continue;
      end
      if (t_change == 0 || when[a] < t_change) p_sure = part_old[c];
      else if (request_before(a, when[a]) > t_change) p_sure = part_new[c];
      else p_sure = -1;
      p_other = part_new[c];
      if (p_sure >= 0) begin
        miss_low[p_sure] += count[a];
        miss_high[p_sure] += count[a];
      end else begin
        miss_high[part_old[c]] += count[a];
        miss_high[part_new[c]] += count[a];
      end
      if (held.exists(a)) begin
        total++;
        if (p_sure >= 0) begin
          occ_low[p_sure]++;
          occ_high[p_sure]++;
        end else begin
          occ_high[part_old[c]]++;
          occ_high[part_new[c]]++;
        end
      end
    end

    // Count the first loads in partition 0
    foreach (held[a])
      if (held[a] < 0) begin
        occ_low[0]++;
        occ_high[0]++;
      end
    rd_counters(occupancy, misses);
    for (int p = 0; p < NUM_PARTS; p++) begin
      $display("tb: %s, partition %0d: OCCUPANCY %0d (expected %0d to %0d), MISS_COUNT %0d (expected %0d to %0d)",
               what, p, occupancy[p], occ_low[p], occ_high[p], misses[p], miss_low[p], miss_high[p]);
      if (int'(occupancy[p]) < occ_low[p] || int'(occupancy[p]) > occ_high[p])
        model.fail($sformatf("%s: OCCUPANCY%0d reads %0d, expected %0d to %0d", what, p, occupancy[p], occ_low[p],
                             occ_high[p]));
      if (int'(misses[p]) < miss_low[p] || int'(misses[p]) > miss_high[p])
        model.fail($sformatf("%s: MISS_COUNT%0d reads %0d, expected %0d to %0d", what, p, misses[p], miss_low[p],
                             miss_high[p]));
    end
    $display("tb: %s, %0d lines of the cores' pools held", what, total);
  endtask
