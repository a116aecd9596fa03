// Register reads right after writes

  // One transfer of a back-to-back chain with its expected outcome. A read
  // checks the bits of care against expected, or only that the value is at
  // most expected when at_most is set.
  typedef struct {
    gw_tb_apb::xfer_t x;
    bit refused;
    logic [APB_DATA_WIDTH-1:0] expected;
    logic [APB_DATA_WIDTH-1:0] care;
    bit at_most;
    string what;
  } rb_step_t;

  // Values the registers must read, kept from the writes taken
  logic [APB_DATA_WIDTH-1:0] rb_shadow[logic [APB_ADDR_WIDTH-1:0]];
  int rb_checks[string];
  int rb_failed[string];

  // Fields of every RW register, and its reset value
  typedef struct {
    logic [APB_ADDR_WIDTH-1:0] addr;
    logic [APB_DATA_WIDTH-1:0] mask;
    logic [APB_DATA_WIDTH-1:0] reset;
  } rb_field_t;

  rb_field_t rb_table[$];

  function void rb_shadow_reset();
    rb_shadow.delete();
    foreach (rb_table[i]) rb_shadow[rb_table[i].addr] = rb_table[i].reset;
  endfunction

  function void rb_table_add(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] mask,
                             logic [APB_DATA_WIDTH-1:0] reset);
    rb_field_t f;
    f.addr = addr;
    f.mask = mask;
    f.reset = reset;
    rb_table.push_back(f);
  endfunction

  function void rb_table_build();
    rb_table.delete();
    rb_table_add(R_IRQ_ENABLE, 32'h0000_01FF, 32'h0);
    rb_table_add(R_CORE_PART, 32'h7777_7777, 32'h0);
    rb_table_add(R_IO_PART, 32'h0000_0007, 32'h0);
    rb_table_add(R_TRK_TIMEOUT, 32'hFFFF_FFFF, 32'h0);
    rb_table_add(R_STASH_CTRL, 32'h0000_00FF, 32'h0);
    rb_table_add(R_WAY_LOCK, 32'h0000_FFFF, 32'h0);
    for (int p = 0; p < NUM_PARTS; p++) begin
      rb_table_add(R_WAY_MASK + 12'(4 * p), 32'h0000_FFFF, 32'h0000_FFFF);
      rb_table_add(R_SLOT_QUOTA + 12'(4 * p), 32'h0000_001F, 32'h0000_0010);
      rb_table_add(R_BW_RATE + 12'(4 * p), 32'h8000_FFFF, 32'h8000_0000);
      rb_table_add(R_BW_BURST + 12'(4 * p), 32'h0000_FFFF, 32'h0000_0040);
      rb_table_add(R_PF_CTRL + 12'(4 * p), 32'h0000_3F73, 32'h0);
    end
    rb_table_add(R_MNT_CTRL, 32'h0000_0737, 32'h0);
    rb_table_add(R_MNT_START_LO, 32'hFFFF_FFC0, 32'h0);
    rb_table_add(R_MNT_START_HI, 32'h0000_00FF, 32'h0);
    rb_table_add(R_MNT_END_LO, 32'hFFFF_FFC0, 32'h0);
    rb_table_add(R_MNT_END_HI, 32'h0000_00FF, 32'h0);
    rb_table_add(R_MNT_SET_RANGE, 32'h01FF_01FF, 32'h0);
    rb_table_add(R_MNT_WAY_RANGE, 32'h000F_0F0F, 32'h0);
    rb_table_add(R_MNT_RATE, 32'h0000_FFFF, 32'h0000_0001);
  endfunction

  function logic [APB_DATA_WIDTH-1:0] rb_mask_of(logic [APB_ADDR_WIDTH-1:0] addr);
    foreach (rb_table[i]) if (rb_table[i].addr == addr) return rb_table[i].mask;
    return '0;
  endfunction

  function bit rb_is_pf_ctrl(logic [APB_ADDR_WIDTH-1:0] addr);
    return addr >= R_PF_CTRL && addr < R_PF_CTRL + 12'(4 * NUM_PARTS);
  endfunction

  function string rb_name(logic [APB_ADDR_WIDTH-1:0] addr);
    int p;
    p = int'(addr[4:2]);
    if (addr >= R_WAY_MASK && addr < R_WAY_MASK + 12'h20) return $sformatf("WAY_MASK%0d", p);
    if (addr >= R_SLOT_QUOTA && addr < R_SLOT_QUOTA + 12'h20) return $sformatf("SLOT_QUOTA%0d", p);
    if (addr >= R_BW_RATE && addr < R_BW_RATE + 12'h20) return $sformatf("BW_RATE%0d", p);
    if (addr >= R_BW_BURST && addr < R_BW_BURST + 12'h20) return $sformatf("BW_BURST%0d", p);
    if (rb_is_pf_ctrl(addr)) return $sformatf("PF_CTRL%0d", p);
    if (addr >= R_OCCUPANCY && addr < R_OCCUPANCY + 12'h20) return $sformatf("OCCUPANCY%0d", p);
    if (addr >= R_MISS_COUNT && addr < R_MISS_COUNT + 12'h20) return $sformatf("MISS_COUNT%0d", p);
    if (addr >= R_PF_FILLS && addr < R_PF_FILLS + 12'h20) return $sformatf("PF_FILLS%0d", p);
    if (addr >= R_PF_USEFUL && addr < R_PF_USEFUL + 12'h20) return $sformatf("PF_USEFUL%0d", p);
    case (addr)
      R_ID: return "ID";
      R_CONFIG: return "CONFIG";
      R_INIT_STATUS: return "INIT_STATUS";
      R_IRQ_STATUS: return "IRQ_STATUS";
      R_IRQ_ENABLE: return "IRQ_ENABLE";
      R_CORE_PART: return "CORE_PART";
      R_IO_PART: return "IO_PART";
      R_TRK_TIMEOUT: return "TRK_TIMEOUT";
      R_STASH_CTRL: return "STASH_CTRL";
      R_WAY_LOCK: return "WAY_LOCK";
      R_MNT_CTRL: return "MNT_CTRL";
      R_MNT_START_LO: return "MNT_ADDR_START_LO";
      R_MNT_START_HI: return "MNT_ADDR_START_HI";
      R_MNT_END_LO: return "MNT_ADDR_END_LO";
      R_MNT_END_HI: return "MNT_ADDR_END_HI";
      R_MNT_SET_RANGE: return "MNT_SET_RANGE";
      R_MNT_WAY_RANGE: return "MNT_WAY_RANGE";
      R_MNT_RATE: return "MNT_RATE";
      R_MNT_STATUS: return "MNT_STATUS";
      R_MNT_COUNT: return "MNT_COUNT";
      R_STASH_SENT: return "STASH_SENT";
      R_STASH_DROPPED: return "STASH_DROPPED";
      R_LOCK_REPLACED: return "LOCK_REPLACED";
      R_TAG_CORR_COUNT: return "ERR_TAG_CORR_COUNT";
      R_DATA_CORR_COUNT: return "ERR_DATA_CORR_COUNT";
      R_DATA_CORR_LO: return "ERR_DATA_CORR_LO";
      R_TAG_FATAL_LOC: return "ERR_TAG_FATAL_LOC";
      R_OVERFLOW: return "ERR_OVERFLOW";
      default: return $sformatf("0x%03h", addr);
    endcase
  endfunction

  // Refusal rules of the RW registers, from the shadow as it stands
  function bit rb_refused(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] value);
    if (addr == R_WAY_LOCK) begin
      for (int p = 0; p < NUM_PARTS; p++)
        if ((rb_shadow[R_WAY_MASK + 12'(4 * p)][15:0] & ~value[15:0]) == '0) return 1;
      return 0;
    end
    if (addr >= R_WAY_MASK && addr < R_WAY_MASK + 12'h20)
      return value[15:0] == '0 || (value[15:0] & ~rb_shadow[R_WAY_LOCK][15:0]) == '0;
    if (addr >= R_SLOT_QUOTA && addr < R_SLOT_QUOTA + 12'h20) return value > 32'd16;
    if (addr >= R_BW_RATE && addr < R_BW_RATE + 12'h20) return !value[31] && value[15:0] == '0;
    if (addr >= R_BW_BURST && addr < R_BW_BURST + 12'h20) return value[15:0] == '0;
    if (rb_is_pf_ctrl(addr)) return !pf_ctrl_ok(value);
    return 0;
  endfunction

  // Value a taken write leaves to be read. CUR_DISTANCE of PF_CTRLp reads
  // DISTANCE from the first cycle after the write.
  function logic [APB_DATA_WIDTH-1:0] rb_taken_value(logic [APB_ADDR_WIDTH-1:0] addr,
                                                     logic [APB_DATA_WIDTH-1:0] value);
    logic [APB_DATA_WIDTH-1:0] v;
    v = value & rb_mask_of(addr);
    if (rb_is_pf_ctrl(addr)) v[21:16] = value[13:8];
    return v;
  endfunction

  function void rb_write(ref rb_step_t steps[$], input logic [APB_ADDR_WIDTH-1:0] addr,
                         input logic [APB_DATA_WIDTH-1:0] value);
    rb_step_t s;
    s.x = gw_tb_apb::write_of(addr, value);
    s.refused = rb_refused(addr, value);
    s.expected = '0;
    s.care = '0;
    s.at_most = 0;
    s.what = $sformatf("write of 0x%08h to %s", value, rb_name(addr));
    if (!s.refused) rb_shadow[addr] = rb_taken_value(addr, value);
    steps.push_back(s);
  endfunction

  // A write with its refusal given by the case, for registers outside the shadow
  function void rb_write_as(ref rb_step_t steps[$], input logic [APB_ADDR_WIDTH-1:0] addr,
                            input logic [APB_DATA_WIDTH-1:0] value, input bit refused);
    rb_step_t s;
    s.x = gw_tb_apb::write_of(addr, value);
    s.refused = refused;
    s.expected = '0;
    s.care = '0;
    s.at_most = 0;
    s.what = $sformatf("write of 0x%08h to %s", value, rb_name(addr));
    steps.push_back(s);
  endfunction

  function void rb_read_as(ref rb_step_t steps[$], input logic [APB_ADDR_WIDTH-1:0] addr,
                           input logic [APB_DATA_WIDTH-1:0] expected,
                           input logic [APB_DATA_WIDTH-1:0] care = '1, input bit at_most = 0);
    rb_step_t s;
    s.x = gw_tb_apb::read_of(addr);
    s.refused = 0;
    s.expected = expected;
    s.care = care;
    s.at_most = at_most;
    s.what = $sformatf("read of %s", rb_name(addr));
    steps.push_back(s);
  endfunction

  function void rb_read(ref rb_step_t steps[$], input logic [APB_ADDR_WIDTH-1:0] addr);
    rb_read_as(steps, addr, rb_shadow[addr]);
  endfunction

  // Write and read back in the next transfer
  function void rb_pair(ref rb_step_t steps[$], input logic [APB_ADDR_WIDTH-1:0] addr,
                        input logic [APB_DATA_WIDTH-1:0] value);
    rb_write(steps, addr, value);
    rb_read(steps, addr);
  endfunction

  function void rb_tally(string name, bit pass, string msg);
    if (!rb_checks.exists(name)) begin
      rb_checks[name] = 0;
      rb_failed[name] = 0;
    end
    rb_checks[name]++;
    if (!pass) begin
      rb_failed[name]++;
      model.fail(msg);
    end
  endfunction

  // Check every transfer of a chain that has run
  function void rb_check(ref rb_step_t steps[$]);
    foreach (steps[i]) begin
      gw_tb_apb::xfer_t x;
      string name, after;
      x = steps[i].x;
      name = rb_name(x.addr);
      after = i > 0 ? {" right after the ", steps[i-1].what} : "";
      if (!x.ok) begin
        rb_tally(name, 0, $sformatf("readback: %s%s: no PREADY", steps[i].what, after));
        break;
      end
      if (x.write) begin
        rb_tally(name, x.slverr == steps[i].refused,
                 $sformatf("readback: %s%s %s, expected %s", steps[i].what, after, x.slverr ? "refused" : "taken",
                           steps[i].refused ? "PSLVERR" : "taken"));
      end else if (x.slverr) begin
        rb_tally(name, 0, $sformatf("readback: %s%s answered PSLVERR", steps[i].what, after));
      end else if (steps[i].at_most) begin
        rb_tally(name, x.rdata <= steps[i].expected,
                 $sformatf("readback: %s%s returned %0d, expected at most %0d", steps[i].what, after, x.rdata,
                           steps[i].expected));
      end else begin
        rb_tally(name, (x.rdata & steps[i].care) === (steps[i].expected & steps[i].care),
                 $sformatf("readback: %s%s returned 0x%08h, expected 0x%08h%s", steps[i].what, after, x.rdata,
                           steps[i].expected,
                           steps[i].care === '1 ? "" : $sformatf(" in bits 0x%08h", steps[i].care)));
      end
    end
  endfunction

  task automatic rb_run(ref rb_step_t steps[$]);
    gw_tb_apb::xfer_t xfers[$];
    foreach (steps[i]) xfers.push_back(steps[i].x);
    apb.chain(xfers);
    foreach (steps[i]) steps[i].x = xfers[i];
    rb_check(steps);
    steps.delete();
  endtask

  // Poll MNT_STATUS until BUSY clears
  task automatic rb_mnt_wait(output logic [APB_DATA_WIDTH-1:0] status);
    longint t0;
    t0 = model.cycle;
    do begin
      wait_cycles(20);
      rd(R_MNT_STATUS, status);
    end while (status[0] && model.cycle - t0 < 20000);
    if (status[0]) model.fail("readback: maintenance command still BUSY after 20,000 cycles");
  endtask

  // The reported sequence: PF_CTRL1 at DISTANCE 15, five idle cycles, then
  // DISTANCE 14 read back in the next transfer
  task automatic rb_reported_case();
    rb_step_t steps[$];
    $display("tb: [%0d] PF_CTRL1 0x00000F21, five idle cycles, then 0x00000E21 and a read in the next transfer",
             model.cycle);
    rb_write(steps, R_PF_CTRL + 12'h4, 32'h0000_0F21);
    rb_run(steps);
    wait_cycles(5);
    rb_pair(steps, R_PF_CTRL + 12'h4, 32'h0000_0E21);
    rb_run(steps);
  endtask

  // Misses and prefetches to count, then every write-to-clear counter
  // cleared and read back in the next transfer
  task automatic rb_counter_case();
    rb_step_t steps[$];
    line_addr_t page;
    logic [APB_ADDR_WIDTH-1:0] counters[$];
    int shown;

    $display("tb: [%0d] core c in partition c, prefetching in partition 0, three misses per core", model.cycle);
    rb_pair(steps, R_CORE_PART, 32'h7654_3210);
    rb_pair(steps, R_PF_CTRL, pf_ctrl_word(1, 0, 2, 4));
    rb_run(steps);

    // Miss three fresh lines on each other core
    for (int c = 1; c < NUM_CORES; c++)
      for (int i = 0; i < 3; i++) op(c, OP_LOAD, fresh_line($urandom_range(cfg.sets - 1), (c + i) % NUM_BANKS));

    // Read lines 0 to 2 of a page in order on core 0, so that the stream is
    // confirmed and line 2 is a first use
    page = line_addr_t'(34'h0_0123_4000);
    for (int i = 0; i < 3; i++) begin
      op(0, OP_LOAD, page + line_addr_t'(i));
      wait_idle();
      wait_cycles(400);
    end
    wait_idle();
    wait_cycles(400);

    // Clear every counter and read it in the next transfer
    for (int p = 0; p < NUM_PARTS; p++) begin
      counters.push_back(R_MISS_COUNT + 12'(4 * p));
      counters.push_back(R_PF_FILLS + 12'(4 * p));
      counters.push_back(R_PF_USEFUL + 12'(4 * p));
    end
    counters.push_back(R_STASH_SENT);
    counters.push_back(R_STASH_DROPPED);
    counters.push_back(R_LOCK_REPLACED);
    counters.push_back(R_TAG_CORR_COUNT);
    counters.push_back(R_DATA_CORR_COUNT);

    shown = 0;
    foreach (counters[i]) begin
      logic [APB_DATA_WIDTH-1:0] prior;
      rd(counters[i], prior);
      if (prior != 0) shown++;
      else $display("tb: note, %s reads zero before its write, so this case does not show its clear",
                    rb_name(counters[i]));
      rb_write_as(steps, counters[i], 32'hFFFF_FFFF, 0);
      rb_read_as(steps, counters[i], 32'h0);
      rb_run(steps);
    end
    $display("tb: %0d of %0d write-to-clear counters were non-zero before their write", shown, counters.size());

    // Restore the partition map and prefetching
    rb_pair(steps, R_PF_CTRL, 32'h0);
    rb_pair(steps, R_CORE_PART, 32'h0);
    rb_run(steps);
  endtask

  // PF_CTRLp over every partition with EN set and clear, ADAPT, reserved
  // and CUR_DISTANCE bits written, and refused writes
  task automatic rb_pf_case();
    rb_step_t steps[$];
    int distances[8] = '{15, 14, 1, 32, 7, 16, 31, 2};
    $display("tb: [%0d] PF_CTRLp written and read back in the next transfer, every partition", model.cycle);

    // Write each partition eight times, two of them refused
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic [APB_ADDR_WIDTH-1:0] addr;
      addr = R_PF_CTRL + 12'(4 * p);
      rb_pair(steps, addr, pf_ctrl_word(1, p % 2, 1 + p % 4, distances[p % 8]));
      rb_pair(steps, addr, pf_ctrl_word(1, (p + 1) % 2, 1 + (p + 1) % 4, distances[(p + 1) % 8]));
      rb_pair(steps, addr, pf_ctrl_word(0, 1, (p + 2) % 8, distances[(p + 2) % 8]) | 32'hFFFF_C08C);
      rb_pair(steps, addr, pf_ctrl_word(1, 0, 4, distances[(p + 3) % 8]) | 32'h0015_0000);
      rb_pair(steps, addr, pf_ctrl_word(1, 0, p % 2 == 0 ? 0 : 5, distances[(p + 4) % 8]));
      rb_pair(steps, addr, pf_ctrl_word(1, 1, 2, p % 2 == 0 ? 0 : 33));
      rb_pair(steps, addr, pf_ctrl_word(0, 0, 3, p % 2 == 0 ? 0 : 40 + p));
      rb_pair(steps, addr, pf_ctrl_word(1, 1, 4, distances[(p + 5) % 8]));
      rb_run(steps);
    end

    // Write every partition in one chain
    for (int p = 0; p < NUM_PARTS; p++)
      rb_pair(steps, R_PF_CTRL + 12'(4 * p), pf_ctrl_word(1, 0, 2, distances[(p + 6) % 8]));
    rb_run(steps);

    // Clear every partition
    for (int p = 0; p < NUM_PARTS; p++) rb_pair(steps, R_PF_CTRL + 12'(4 * p), 32'h0);
    rb_run(steps);
  endtask

  // Every other RW register, with its refusal rules where it has them
  task automatic rb_rw_case();
    rb_step_t steps[$];
    $display("tb: [%0d] RW registers written and read back in the next transfer", model.cycle);

    // Write the interrupt enables, partitions, timeout and stash enables
    rb_pair(steps, R_IRQ_ENABLE, 32'h0000_01FF);
    rb_pair(steps, R_IRQ_ENABLE, 32'hFFFF_FFFF);
    rb_pair(steps, R_IRQ_ENABLE, 32'h0000_00A5);
    rb_pair(steps, R_IRQ_ENABLE, 32'h0);
    rb_pair(steps, R_CORE_PART, 32'h7654_3210);
    rb_pair(steps, R_CORE_PART, 32'hFFFF_FFFF);
    rb_pair(steps, R_CORE_PART, 32'h0);
    rb_pair(steps, R_IO_PART, 32'h0000_0005);
    rb_pair(steps, R_IO_PART, 32'hFFFF_FFFA);
    rb_pair(steps, R_IO_PART, 32'h0);
    rb_pair(steps, R_TRK_TIMEOUT, 32'hFFFF_FFFF);
    rb_pair(steps, R_TRK_TIMEOUT, 32'h0000_0100);
    rb_pair(steps, R_TRK_TIMEOUT, 32'h0);
    rb_pair(steps, R_STASH_CTRL, 32'h0000_00A5);
    rb_pair(steps, R_STASH_CTRL, 32'hFFFF_FFFF);
    rb_pair(steps, R_STASH_CTRL, 32'h0);
    rb_run(steps);
    irq_enable_shadow = 32'h0;

    // Lock ways and set masks, each refusal decided by the register written
    // in the transfer before
    rb_pair(steps, R_WAY_LOCK, 32'h0000_FFFF);
    rb_pair(steps, R_WAY_LOCK, 32'hABCD_00FF);
    rb_pair(steps, R_WAY_MASK + 12'hC, 32'h0000_00F0);
    rb_pair(steps, R_WAY_MASK + 12'hC, 32'h0);
    rb_pair(steps, R_WAY_MASK + 12'hC, 32'h1234_0F0F);
    rb_run(steps);
    rb_write(steps, R_WAY_MASK + 12'h14, 32'h0000_0300);
    rb_write(steps, R_WAY_LOCK, 32'h0000_03FF);
    rb_read(steps, R_WAY_LOCK);
    rb_run(steps);
    rb_write(steps, R_WAY_MASK + 12'h14, 32'h0000_FFFF);
    rb_write(steps, R_WAY_LOCK, 32'h0000_03FF);
    rb_read(steps, R_WAY_LOCK);
    rb_run(steps);
    rb_write(steps, R_WAY_LOCK, 32'h0000_0001);
    rb_write(steps, R_WAY_MASK + 12'h18, 32'h0000_0002);
    rb_read(steps, R_WAY_MASK + 12'h18);
    rb_write(steps, R_WAY_LOCK, 32'h0000_0003);
    rb_read(steps, R_WAY_LOCK);
    rb_run(steps);
    for (int p = 0; p < NUM_PARTS; p++) rb_pair(steps, R_WAY_MASK + 12'(4 * p), 32'h0000_FFFF);
    rb_pair(steps, R_WAY_LOCK, 32'h0);
    rb_run(steps);

    // Set quotas and token buckets
    for (int p = 0; p < NUM_PARTS; p++) begin
      rb_pair(steps, R_SLOT_QUOTA + 12'(4 * p), 32'(p * 2));
      rb_pair(steps, R_SLOT_QUOTA + 12'(4 * p), 32'd17 + 32'(p));
      rb_pair(steps, R_SLOT_QUOTA + 12'(4 * p), 32'd16);
      rb_pair(steps, R_BW_RATE + 12'(4 * p), 32'h0000_0040 + 32'(p));
      rb_pair(steps, R_BW_RATE + 12'(4 * p), 32'h0);
      rb_pair(steps, R_BW_RATE + 12'(4 * p), 32'h7FFF_1234);
      rb_pair(steps, R_BW_RATE + 12'(4 * p), 32'h8000_0000);
      rb_pair(steps, R_BW_BURST + 12'(4 * p), 32'h0000_0001 + 32'(p));
      rb_pair(steps, R_BW_BURST + 12'(4 * p), 32'h0);
      rb_pair(steps, R_BW_BURST + 12'(4 * p), 32'h0000_FFFF);
      rb_pair(steps, R_BW_BURST + 12'(4 * p), 32'h0000_0040);
      rb_run(steps);
    end

    // Write the maintenance registers while no command runs. A write with
    // START clear takes any OP and RANGE.
    rb_pair(steps, R_MNT_START_LO, 32'hFFFF_FFFF);
    rb_pair(steps, R_MNT_START_HI, 32'hFFFF_FF5A);
    rb_pair(steps, R_MNT_END_LO, 32'h1234_5678);
    rb_pair(steps, R_MNT_END_HI, 32'h0000_00A5);
    rb_pair(steps, R_MNT_SET_RANGE, 32'hFFFF_FFFF);
    rb_pair(steps, R_MNT_SET_RANGE, 32'h0123_0045);
    rb_pair(steps, R_MNT_WAY_RANGE, 32'hFFFF_FFFF);
    rb_pair(steps, R_MNT_WAY_RANGE, 32'h0005_0C03);
    rb_pair(steps, R_MNT_RATE, 32'hFFFF_FFFF);
    rb_pair(steps, R_MNT_RATE, 32'h0000_0000);
    rb_pair(steps, R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_SET_WAY, 0, 5));
    rb_pair(steps, R_MNT_CTRL, mnt_ctrl_word(6, 3, 0, 7) | 32'h7FFF_F8C8);
    rb_pair(steps, R_MNT_CTRL, mnt_ctrl_word(0, 0, 0, 0));
    rb_run(steps);
  endtask

  // Read-only registers: a write is refused and the next read is unchanged
  task automatic rb_ro_case();
    rb_step_t steps[$];
    logic [APB_ADDR_WIDTH-1:0] regs[$];
    $display("tb: [%0d] read-only registers written and read back in the next transfer", model.cycle);
    regs = '{R_ID, R_CONFIG, R_INIT_STATUS, R_MNT_STATUS, R_MNT_COUNT, R_OCCUPANCY, R_OCCUPANCY + 12'h4,
             R_DATA_CORR_LO, R_TAG_FATAL_LOC, R_OVERFLOW};
    foreach (regs[i]) begin
      logic [APB_DATA_WIDTH-1:0] prior;
      rd(regs[i], prior);
      if (regs[i] == R_ID && prior !== ID_VALUE)
        model.fail($sformatf("readback: ID reads 0x%08h, expected 0x%08h", prior, ID_VALUE));
      rb_write_as(steps, regs[i], ~prior, 1);
      rb_read_as(steps, regs[i], prior);
      rb_run(steps);
    end
  endtask

  // A Load that ends short, IRQ_STATUS cleared by a write of one, and a
  // START whose status and refusals are read in the transfers after it
  task automatic rb_mnt_case();
    rb_step_t steps[$];
    logic [APB_DATA_WIDTH-1:0] status, count, irq_status;
    line_addr_t first;

    $display("tb: [%0d] Load of two absent lines with no locked way, which ends with LOAD_SHORT", model.cycle);
    first = line_addr_t'(34'h0_0456_0000);
    rb_pair(steps, R_MNT_RATE, 32'h1);
    rb_pair(steps, R_MNT_START_LO, addr_lo(first));
    rb_pair(steps, R_MNT_START_HI, addr_hi(first));
    rb_pair(steps, R_MNT_END_LO, addr_lo(first + 1));
    rb_pair(steps, R_MNT_END_HI, addr_hi(first + 1));
    rb_write(steps, R_MNT_CTRL, mnt_ctrl_word(MNT_LOAD, RANGE_ADDR, 1, 0));
    rb_run(steps);
    rb_mnt_wait(status);
    rd(R_MNT_COUNT, count);
    rd(R_IRQ_STATUS, irq_status);
    $display("tb: after the Load MNT_STATUS 0x%08h, MNT_COUNT %0d, IRQ_STATUS 0x%08h", status, count, irq_status);
    if (status !== 32'h6)
      model.fail($sformatf("readback: MNT_STATUS 0x%08h after a Load with no locked way, expected DONE and LOAD_SHORT",
                           status));
    if (count !== 32'd2) model.fail($sformatf("readback: MNT_COUNT %0d after a Load of two lines", count));
    if (!irq_status[IRQ_MNT_DONE]) model.fail("readback: IRQ_STATUS.MNT_DONE clear after the Load");

    $display("tb: [%0d] IRQ_STATUS written with zero and with MNT_DONE, each read in the next transfer", model.cycle);
    rb_write_as(steps, R_IRQ_STATUS, 32'h0, 0);
    rb_read_as(steps, R_IRQ_STATUS, irq_status);
    rb_write_as(steps, R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE, 0);
    rb_read_as(steps, R_IRQ_STATUS, irq_status & ~(32'(1) << IRQ_MNT_DONE));
    rb_run(steps);

    // Leave the range ending before it starts, so that the START below is
    // taken only if it sees the end written in the transfer before it
    $display("tb: [%0d] START right after the range write, then status, count, MNT_CTRL and refusals", model.cycle);
    first = line_addr_t'(34'h0_0789_0000);
    rb_pair(steps, R_MNT_RATE, 32'd150);
    rb_pair(steps, R_MNT_START_LO, addr_lo(first));
    rb_pair(steps, R_MNT_START_HI, addr_hi(first));
    rb_pair(steps, R_MNT_END_HI, addr_hi(first));
    rb_pair(steps, R_MNT_END_LO, addr_lo(first - 1));
    rb_run(steps);
    rb_write(steps, R_MNT_END_LO, addr_lo(first + 7));
    rb_write(steps, R_MNT_CTRL, mnt_ctrl_word(MNT_CLEAN, RANGE_ADDR, 1, 3));
    rb_read_as(steps, R_MNT_STATUS, 32'h1);
    rb_read_as(steps, R_MNT_COUNT, 32'h1, '1, 1);
    rb_read(steps, R_MNT_CTRL);
    rb_write_as(steps, R_MNT_START_LO, 32'h0000_0040, 1);
    rb_read(steps, R_MNT_START_LO);
    rb_write_as(steps, R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_ALL, 1), 1);
    rb_read(steps, R_MNT_CTRL);
    rb_write_as(steps, R_MNT_CTRL, mnt_ctrl_word(MNT_FLUSH, RANGE_ALL, 0), 1);
    rb_read(steps, R_MNT_CTRL);
    rb_pair(steps, R_MNT_RATE, 32'd100);
    rb_run(steps);
    rb_mnt_wait(status);
    rd(R_MNT_COUNT, count);
    $display("tb: after the Clean MNT_STATUS 0x%08h, MNT_COUNT %0d", status, count);
    if (status !== 32'h2 || count !== 32'd8)
      model.fail($sformatf("readback: MNT_STATUS 0x%08h and MNT_COUNT %0d after a Clean of 8 lines", status, count));
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    wr(R_MNT_RATE, 32'h1);
  endtask

  function void rb_summary();
    int total, failed;
    total = 0;
    failed = 0;
    foreach (rb_checks[name]) begin
      total += rb_checks[name];
      failed += rb_failed[name];
      $display("tb: readback %s: %0d checks, %0d failed", name, rb_checks[name], rb_failed[name]);
    end
    $display("tb: readback total %0d checks, %0d failed", total, failed);
  endfunction

  task test_ctrl_readback();
    wait_idle();
    check_first_access();
    rb_table_build();
    rb_shadow_reset();
    rb_reported_case();
    rb_counter_case();
    rb_pf_case();
    rb_rw_case();
    rb_ro_case();
    rb_mnt_case();
    rb_summary();
    drain();
  endtask
