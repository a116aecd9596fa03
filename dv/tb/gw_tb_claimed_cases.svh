// Errors on held ways and error floods

  localparam int HELD_WAY = 5;
  localparam int HELD_BANK = 3;

  // Tag row bits that an install into one way changed. The width of a way's
  // field in the row depends on SETS, so the bits are taken from the change
  // and checked to lie within one field.
  task automatic way_bits_changed(int bank, int set, int way, logic [639:0] prior, output int bits[$]);
    wait_cycles(20);
    ram_read(RAM_TAG, bank);
    bits.delete();
    for (int i = 0; i < 640; i++) if (ram_dump[set][i] !== prior[i]) bits.push_back(i);
    if (bits.size() < 2 || bits[bits.size()-1] - bits[0] >= 40)
      model.fail($sformatf("install into way %0d of set %0d, bank %0d changed %0d tag row bits, %0d to %0d", way, set,
                           bank, bits.size(), bits.size() > 0 ? bits[0] : -1, bits.size() > 0 ? bits[bits.size()-1] : -1));
  endtask

  task automatic tag_row(int bank, int set, output logic [639:0] row);
    ram_read(RAM_TAG, bank);
    row = ram_dump[set];
  endtask

  // Flip two tag bits of a way, taken from an install of it
  task automatic flip_way(int bank, int set, int way, int bits[$]);
    if (bits.size() < 2) return;
    ram_flip(RAM_TAG, bank, set, bits[0], bits[bits.size()-1]);
    $display("tb: [%0d] double-bit error put into the tag of way %0d, set %0d, bank %0d", model.cycle, way, set, bank);
  endtask

  task automatic expect_tag_fatal(string what, int bank, int set, int way);
    logic [APB_DATA_WIDTH-1:0] status, loc;
    rd(R_IRQ_STATUS, status);
    rd(R_TAG_FATAL_LOC, loc);
    if (!status[1])
      model.fail($sformatf("%s: IRQ_STATUS 0x%08h without TAG_FATAL", what, status));
    else if (loc[29:28] != 2'(bank) || loc[24:16] != 9'(set) || loc[3:0] != 4'(way))
      model.fail($sformatf("%s: ERR_TAG_FATAL_LOC 0x%08h, expected bank %0d set %0d way %0d", what, loc, bank, set, way));
  endtask

  task automatic expect_no_tag_fatal(string what);
    logic [APB_DATA_WIDTH-1:0] status;
    rd(R_IRQ_STATUS, status);
    if (status[1]) model.fail($sformatf("%s: TAG_FATAL logged (IRQ_STATUS 0x%08h)", what, status));
  endtask

  // One load and the grant it got
  task automatic load_grant(int core, line_addr_t a, output tb_event_t g);
    tb_event_t found[$];
    longint t0;
    t0 = model.cycle;
    op(core, OP_LOAD, a);
    wait_idle();
    grants_of(core, a, t0, found);
    g.op = -1;
    g.err = 0;
    g.cycle = -1;
    if (found.size() != 1)
      model.fail($sformatf("core %0d load of line 0x%0h: %0d grants, expected one", core, a, found.size()));
    else g = found[0];
  endtask

  // Clear a set of one bank with a set and way Invalidate
  task automatic clear_set(int bank, int set);
    bit completed;
    logic [APB_DATA_WIDTH-1:0] status;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(mnt_sw_cmd(MNT_INVAL, set, set, 0, WAYS - 1, 4'(1) << bank), completed);
    set_irq_enable(32'h0);
    rd(R_IRQ_STATUS, status);
    wr(R_IRQ_STATUS, status);
  endtask

  // Core 7 answers every snoop with SnpResp_I and returns every credit, and
  // sends the CompAcks that a case queues
  rspup_msg_t core7_up_q[$];
  bit core7_second_beat;
  tb_event_t g_found[$];

  task core7_driver();
    int credits, fwd_owed, dn_owed;
    credits = RSPUP_CREDITS;
    fwd_owed = 0;
    dn_owed = 0;
    forever begin
      next_cycle();
      if (core_vif[7].rspup_credit === 1'b1) credits++;
      if (core_vif[7].fwd_valid === 1'b1) begin
        rspup_msg_t m;
        m.op = RSPUP_SNP_RESP_I;
        m.l2_txn = core_vif[7].fwd.l2_txn;
        m.data = '0;
        core7_up_q.push_back(m);
        fwd_owed++;
        $display("tb: [%0d] core 7 answers %s of line 0x%0h with SnpResp_I", model.cycle, core_vif[7].fwd.op.name(),
                 core_vif[7].fwd.addr);
      end
      if (core_vif[7].rspdn_valid === 1'b1) begin
        if (core7_second_beat) core7_second_beat = 0;
        else begin
          dn_owed++;
          core7_second_beat = is_data_rspdn(core_vif[7].rspdn.hdr.op);
        end
      end
      if (core7_up_q.size() > 0 && credits > 0) begin
        core_vif[7].rspup <= core7_up_q.pop_front();
        core_vif[7].rspup_valid <= 1'b1;
        credits--;
      end else core_vif[7].rspup_valid <= 1'b0;
      core_vif[7].fwd_credit <= fwd_owed > 0;
      if (fwd_owed > 0) fwd_owed--;
      core_vif[7].rspdn_credit <= dn_owed > 0;
      if (dn_owed > 0) dn_owed--;
    end
  endtask

  // Victim way of a miss while its recall is held back
  task automatic held_victim(string what);
    line_addr_t v, n, z;
    logic [639:0] row;
    int bits[$], set;
    tb_event_t g, found[$];
    longint t0, first;
    set = 9;
    v = fresh_line(set, HELD_BANK);
    n = fresh_line(set, HELD_BANK);
    z = fresh_line(set, HELD_BANK);
    tag_row(HELD_BANK, set, row);
    op(0, OP_STORE, v);
    wait_idle();
    way_bits_changed(HELD_BANK, set, HELD_WAY, row, bits);

    // Miss of core 1 into the single way, whose recall of core 0 waits
    l1[0].hold_fwd = 1;
    t0 = model.cycle;
    op(1, OP_LOAD, n);
    while (snoop_count(0, v, t0, FWD_SNP_INV) == 0 && model.cycle - t0 < 2000) wait_cycles(1);
    if (snoop_count(0, v, t0, FWD_SNP_INV) == 0) model.fail($sformatf("%s: no recall of line 0x%0h", what, v));
    flip_way(HELD_BANK, set, HELD_WAY, bits);
    op(2, OP_LOAD, z);
    wait_cycles(100);
    l1[0].hold_fwd = 0;
    wait_idle();
    wait_cycles(20);

    // The fill writes a fresh tag, so nothing is logged and the line hits
    grants_of(1, n, t0, found);
    if (found.size() != 1 || found[0].err)
      model.fail($sformatf("%s: the miss of line 0x%0h got %0d grants, error flag %0d", what, n, found.size(),
                           found.size() > 0 ? found[0].err : 0));
    grants_of(2, z, t0, found);
    if (found.size() != 1 || found[0].err)
      model.fail($sformatf("%s: the miss of line 0x%0h beside the held way got %0d grants, error flag %0d", what, z,
                           found.size(), found.size() > 0 ? found[0].err : 0));
    if (mem_count(1, v, t0, first) != 1)
      model.fail($sformatf("%s: the dirty victim 0x%0h was written %0d times, expected once", what, v,
                           mem_count(1, v, t0, first)));
    expect_no_tag_fatal($sformatf("%s, after the fill", what));
    t0 = model.cycle;
    load_grant(3, n, g);
    if (g.err || mem_count(0, n, t0, first) != 0)
      model.fail($sformatf("%s: line 0x%0h after its fill: error flag %0d, %0d memory reads", what, n, g.err,
                           mem_count(0, n, t0, first)));
    expect_no_tag_fatal($sformatf("%s, after a hit on the filled way", what));
    $display("tb: %s: victim way with a double-bit tag error while its recall waited, fill and hit checked", what);
    clear_set(HELD_BANK, set);
  endtask

  // Way of a fill whose CompAck core 7 holds back
  task automatic held_fill(string what);
    line_addr_t n, z, y;
    logic [639:0] row;
    int bits[$], set, waited;
    tb_event_t g;
    rspdn_hdr_t h;
    longint t0, first;
    set = 10;
    n = fresh_line(set, HELD_BANK);
    z = fresh_line(set, HELD_BANK);
    y = fresh_line(set, HELD_BANK);
    tag_row(HELD_BANK, set, row);

    // ReadShared from core 7, granted DataE, CompAck held
    core7_req(REQ_READ_SHARED, n, 5);
    waited = 0;
    while (core_vif[7].rspdn_valid !== 1'b1 && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    h = core_vif[7].rspdn.hdr;
    if (waited >= 2000 || h.op != RSPDN_DATA_E || h.err)
      model.fail($sformatf("%s: core 7 ReadShared of line 0x%0h got %s error %0d", what, n, h.op.name(), h.err));
    wait_cycles(10);
    way_bits_changed(HELD_BANK, set, HELD_WAY, row, bits);
    flip_way(HELD_BANK, set, HELD_WAY, bits);

    // Another miss in the set neither hits nor logs the held way
    load_grant(2, z, g);
    if (g.err) model.fail($sformatf("%s: miss of line 0x%0h beside the held way got an error grant", what, z));
    expect_no_tag_fatal($sformatf("%s, while the fill waits for its CompAck", what));

    // CompAck, then a miss 20 cycles later finds the way retired
    begin
      rspup_msg_t m;
      m.op = RSPUP_COMP_ACK;
      m.l2_txn = h.l2_txn;
      m.data = '0;
      core7_up_q.push_back(m);
    end
    while (core7_up_q.size() > 0) wait_cycles(1);
    wait_cycles(20);
    load_grant(3, y, g);
    if (!g.err) model.fail($sformatf("%s: miss of line 0x%0h after the release got %s without the error flag", what, y,
                                     grant_name(g.op)));
    expect_tag_fatal($sformatf("%s, after the CompAck", what), HELD_BANK, set, HELD_WAY);
    t0 = model.cycle;
    load_grant(4, n, g);
    if (!g.err) model.fail($sformatf("%s: the retired line 0x%0h hit or was refilled", what, n));
    if (mem_count(0, n, t0, first) != 0) model.fail($sformatf("%s: line 0x%0h read from memory in a set with a retired way", what, n));
    $display("tb: %s: fill way with a double-bit tag error before its CompAck, retired after it", what);
    clear_set(HELD_BANK, set);
    load_grant(3, fresh_line(set, HELD_BANK), g);
    if (g.err) model.fail($sformatf("%s: a miss still gets an error grant after the set and way Invalidate", what));
  endtask

  // Way of a PutM, with the error put in at several delays after it is sent.
  // A miss in the set follows the error at once. When that miss finds the
  // way held, it gets a clean grant and nothing is logged until a later
  // lookup; otherwise it retires the way itself.
  task automatic held_putm(string what, output int held, output int early, output int erased);
    logic [APB_DATA_WIDTH-1:0] status, status_z;
    held = 0;
    early = 0;
    erased = 0;
    for (int d = 0; d < 16; d++) begin
      line_addr_t x, z, y;
      logic [639:0] row;
      int bits[$], set, bank;
      tb_event_t g, gz;
      longint t0, first, last;
      bank = d % 3;
      set = 11 + d % 5;
      x = fresh_line(set, bank);
      z = fresh_line(set, bank);
      y = fresh_line(set, bank);
      tag_row(bank, set, row);
      op(0, OP_STORE, x);
      wait_idle();
      way_bits_changed(bank, set, HELD_WAY, row, bits);
      wr(R_IRQ_STATUS, 32'h1FF);

      // PutM, then the error and a miss in the set after d cycles
      t0 = model.cycle;
      op(0, OP_EVICT, x);
      while (core_vif[0].wb_valid !== 1'b1 && model.cycle - t0 < 200) wait_cycles(1);
      wait_cycles(d);
      flip_way(bank, set, HELD_WAY, bits);
      op(2, OP_LOAD, z);
      wait_idle();
      grants_of(2, z, t0, g_found);
      gz = g_found.size() > 0 ? g_found[0] : g;
      rd(R_IRQ_STATUS, status_z);
      if (wback_count(0, x, t0, last) != 1)
        model.fail($sformatf("%s, delay %0d: PutM of line 0x%0h got %0d WbAck", what, d, x, wback_count(0, x, t0, last)));

      // A lookup that read the row before the error went in writes the whole
      // row back after it, so the error can be gone with nothing lost. The
      // line then keeps the PutM's data.
      wait_cycles(20);
      load_grant(3, y, g);
      rd(R_IRQ_STATUS, status);
      if (!gz.err && !g.err && !status_z[1] && !status[1]) begin
        erased++;
        if (mem_count(1, x, t0, first) != 0)
          model.fail($sformatf("%s, delay %0d: line 0x%0h written to memory after its error was overwritten", what, d, x));
        load_grant(3, x, g);
        if (g.err) model.fail($sformatf("%s, delay %0d: line 0x%0h got an error grant after its error was overwritten",
                                        what, d, x));
        $display("tb: %s: error %0d cycles after the PutM's first beat: overwritten by a row write in flight, the line kept its data",
                 what, d);
        clear_set(bank, set);
        continue;
      end

      // Otherwise the line is lost, so memory's copy is the line's value
      model.corrupt(x, gw_tb_mem::read_line(x));
      if (!g.err) model.fail($sformatf("%s, delay %0d: miss of line 0x%0h after the PutM got %s without the error flag",
                                       what, d, y, grant_name(g.op)));
      expect_tag_fatal($sformatf("%s, delay %0d", what, d), bank, set, HELD_WAY);
      if (mem_count(1, x, t0, first) != 0)
        model.fail($sformatf("%s, delay %0d: line 0x%0h written to memory from a retired way", what, d, x));
      if (status[3]) expect_addr_log(R_DATA_UNCORR_LO, x, $sformatf("%s, delay %0d: PutM dropped", what, d));

      // Sort the case by the grant of the miss beside the PutM. Its own fill
      // can be the first lookup after the release, so TAG_FATAL can follow
      // a clean grant.
      if (!gz.err) begin
        held++;
        if (status[3]) model.fail($sformatf("%s, delay %0d: the PutM held its way but DATA_UNCORR was logged", what, d));
        $display("tb: %s: error %0d cycles after the PutM's first beat: the PutM held the way, the miss beside it was clean%s",
                 what, d, status_z[1] ? " and its fill logged TAG_FATAL" : "");
      end else begin
        early++;
        if (!status_z[1])
          model.fail($sformatf("%s, delay %0d: the miss beside the PutM got an error grant, but IRQ_STATUS reads 0x%08h",
                               what, d, status_z));
        $display("tb: %s: error %0d cycles after the PutM's first beat: the miss beside it retired the way%s", what, d,
                 status[3] ? ", and the PutM's data was dropped" : "");
      end
      clear_set(bank, set);
    end
  endtask

  // Double-bit tag errors on ways that transactions hold
  task test_tag_held();
    string what;
    bit ok;
    int held, early, erased;
    what = "tag_held";
    if (cfg.sets != 16) begin
      model.fail("tag error cases need SETS 16");
      return;
    end
    wait_idle();
    check_first_access();

    // Cores 0, 1 and 7 in partition 1, which places lines in one way only
    wr(R_CORE_PART, 32'h1000_0011);
    wr(R_WAY_MASK + 12'h4, 32'(1) << HELD_WAY);
    core_vif[7].rspdn_credit <= 1'b1;
    core_vif[7].fwd_credit <= 1'b1;
    wait_cycles(2);
    core_vif[7].rspdn_credit <= 1'b0;
    core_vif[7].fwd_credit <= 1'b0;
    fork
      core7_driver();
    join_none
    $display("tb: %s: partition 1 (cores 0, 1 and 7) places lines in way %0d only", what, HELD_WAY);

    $display("tb: %s: victim way of a miss", what);
    held_victim(what);
    $display("tb: %s: fill waiting for its CompAck", what);
    held_fill(what);
    $display("tb: %s: way of a PutM", what);
    held_putm(what, held, early, erased);
    $display("tb: %s: PutM cases, %0d with the way held, %0d with the way retired by the miss beside it, %0d overwritten",
             what, held, early, erased);
    if (held == 0) model.fail($sformatf("%s: no delay put the error into the way while the PutM held it", what));
    drain();
  endtask

  // Compare a line with its expected value byte by byte
  function int compare_bytes(string what, line_data_t seen, line_data_t expected);
    int bad;
    bad = 0;
    for (int k = 0; k < GW_IO_LINE_BYTES; k++)
      if (seen[k*8+:8] !== expected[k*8+:8]) begin
        if (bad < 8)
          model.fail($sformatf("%s: byte %0d (word %0d) is 0x%02h, expected 0x%02h", what, k, k / 8, seen[k*8+:8],
                               expected[k*8+:8]));
        bad++;
      end
    return bad;
  endfunction

  // Write all of one word and the low four bytes of the poisoned word
  function logic [GW_IO_LINE_BYTES-1:0] poison_mask(int bad_word, int other_word);
    logic [GW_IO_LINE_BYTES-1:0] mask;
    mask = word_mask(other_word);
    for (int k = 0; k < 4; k++) mask[bad_word*8+k] = 1'b1;
    return mask;
  endfunction

  // The line as the L2 holds it: the poisoned word as read, under the bytes
  // that a write replaced
  function line_data_t as_read(line_data_t d, int bad_word, logic [GW_IO_LINE_BYTES-1:0] mask);
    for (int i = 0; i < 2; i++) begin
      int b;
      b = bad_word * 64 + (i == 0 ? INJECT_BIT_A : INJECT_BIT_B);
      if (!mask[b/8]) d[b] = ~d[b];
    end
    return d;
  endfunction

  task automatic expect_uncorr(string what, line_addr_t a);
    logic [APB_DATA_WIDTH-1:0] status;
    rd(R_IRQ_STATUS, status);
    if (!status[3]) model.fail($sformatf("%s: no DATA_UNCORR logged (IRQ_STATUS 0x%08h)", what, status));
    else expect_addr_log(R_DATA_UNCORR_LO, a, what);
    wr(R_IRQ_STATUS, 32'(1) << 3);
  endtask

  // Flush a line and compare memory with its expected value byte by byte
  task automatic flush_and_compare(string what, line_addr_t a, line_data_t expected, int writes);
    bit completed;
    longint t0, first;
    t0 = model.cycle;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(mnt_addr_cmd(MNT_FLUSH, a, a), completed);
    set_irq_enable(32'h0);
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    expect_count($sformatf("%s: memory writes of line 0x%0h for the Flush", what, a), mem_count(1, a, t0, first), writes);
    if (compare_bytes($sformatf("%s: memory copy of line 0x%0h after the Flush", what, a), gw_tb_mem::read_line(a),
                      expected) == 0)
      $display("tb: %s: memory holds line 0x%0h as specified, all 64 bytes compared", what, a);
  endtask

  // Read a line back from memory through the I/O port and a core, with no error
  task automatic read_back(string what, line_addr_t a);
    tb_event_t g;
    longint t0, first;
    io_push(io_line_read(a));
    wait_idle();
    t0 = model.cycle;
    load_grant(2, a, g);
    if (g.err) model.fail($sformatf("%s: core 2 load of line 0x%0h from memory got the error flag", what, a));
    expect_count($sformatf("%s: memory reads of line 0x%0h for the core's load", what, a), mem_count(0, a, t0, first), 1);
    op(2, OP_EVICT, a);
    wait_idle();
    $display("tb: %s: line 0x%0h read back from memory by the I/O port and core 2", what, a);
  endtask

  // Partial I/O writes that keep a word read with a double-bit error, into a
  // clean line and into a dirty one, then the line flushed and read back
  task test_io_poison_evict();
    string what;
    line_addr_t a;
    line_data_t original, expected;
    logic [GW_IO_LINE_BYTES-1:0] mask;
    gw_tb_io_burst w;
    int bad_word, other_word;
    longint t0, first;
    what = "io_poison_evict";
    io_case_start();
    io_timing(100, 100);
    for (int n = 0; n < 2; n++) begin
      a = fresh_line(5 + n, n + 1);
      bad_word = n == 0 ? 1 : 6;
      other_word = n == 0 ? 2 : 3;
      mask = poison_mask(bad_word, other_word);

      // Clean line: the write is refused and the L2 drops the line
      io_poisoned_line(a, bad_word / WORDS_PER_BEAT, bad_word % WORDS_PER_BEAT);
      original = model.value_of(a);
      wr(R_IRQ_STATUS, 32'hFFFF);
      io_ref.bad_write[a] = 1;
      w = io_line_write(a, mask);
      t0 = model.cycle;
      io_push(w);
      wait_idle();
      if (!w.answered) model.fail($sformatf("%s: write of line 0x%0h not answered", what, a));
      io_ref.bad_write.delete(a);
      io_ref.bad_read.delete(a);
      expect_count($sformatf("%s: memory reads of line 0x%0h for the partial write", what, a), mem_count(0, a, t0, first), 0);
      expect_count($sformatf("%s: memory writes of line 0x%0h for the partial write", what, a), mem_count(1, a, t0, first), 0);
      expect_uncorr($sformatf("%s: partial write into clean line 0x%0h", what, a), a);
      $display("tb: %s: clean line 0x%0h, word %0d and bytes 0 to 3 of word %0d written, answered SLVERR as specified",
               what, a, other_word, bad_word);
      flush_and_compare($sformatf("%s, clean line", what), a, original, 0);
      read_back($sformatf("%s, clean line", what), a);

      // Dirty line: the write is performed and the eviction writes the word as read
      a = fresh_line(7 + n, n + 1);
      op(0, OP_STORE, a, other_word);
      wait_idle();
      op(0, OP_EVICT, a);
      wait_idle();
      wait_cycles(20);
      inject_double(a, bad_word / WORDS_PER_BEAT, bad_word % WORDS_PER_BEAT);
      io_ref.bad_read[a] = 1;
      wr(R_IRQ_STATUS, 32'hFFFF);
      w = io_line_write(a, mask);
      io_push(w);
      wait_idle();
      expect_uncorr($sformatf("%s: partial write into dirty line 0x%0h", what, a), a);
      io_push(io_line_read(a));
      wait_idle();
      wr(R_IRQ_STATUS, 32'(1) << 3);
      expected = as_read(model.value_of(a), bad_word, mask);
      model.corrupt(a, expected);
      io_ref.bad_read.delete(a);
      flush_and_compare($sformatf("%s, dirty line", what), a, expected, 1);
      expect_uncorr($sformatf("%s: Flush of dirty line 0x%0h", what, a), a);
      read_back($sformatf("%s, dirty line", what), a);
    end
    io_case_end(what);
  endtask

  // Core 7, which no agent runs, floods one bank with stray CompAcks. They
  // name entries 0 to 3, which the idle cores 0 and 1 would use, so that no
  // stray CompAck can end the stuck transaction of core 7.
  int core7_rspup_credits;
  bit flood_on;
  longint flood_sent;

  task core7_flood(int bank);
    rspup_msg_t m;
    flood_sent = 0;
    while (flood_on) begin
      if (core7_rspup_credits > 0) begin
        m.op = RSPUP_COMP_ACK;
        m.l2_txn.bank = 2'(bank);
        m.l2_txn.entry = 5'(flood_sent % 4);
        m.data = '0;
        core_vif[7].rspup <= m;
        core_vif[7].rspup_valid <= 1'b1;
        core7_rspup_credits--;
        flood_sent++;
      end else core_vif[7].rspup_valid <= 1'b0;
      wait_cycles(1);
    end
    core_vif[7].rspup_valid <= 1'b0;
  endtask

  task core7_credit_count();
    forever begin
      next_cycle();
      if (core_vif[7].rspup_credit === 1'b1) core7_rspup_credits++;
    end
  endtask

  // A ReadUnique from core 7 whose CompAck is held back, so its entry stays
  task automatic core7_stuck(line_addr_t a, int txn, output longint sent, output longint granted,
                             output l2_txn_t id);
    int waited;
    rspdn_hdr_t h;
    sent = model.cycle;
    core7_req(REQ_READ_UNIQUE, a, txn);
    waited = 0;
    while (core_vif[7].rspdn_valid !== 1'b1 && waited < 2000) begin
      wait_cycles(1);
      waited++;
    end
    granted = model.cycle;
    h = core_vif[7].rspdn.hdr;
    id = h.l2_txn;
    if (waited >= 2000 || h.op != RSPDN_DATA_M || h.err || int'(h.l2_txn.bank) != line_bank(a))
      model.fail($sformatf("core 7 ReadUnique of line 0x%0h: got %s bank %0d err %0d after %0d cycles", a,
                           h.op.name(), h.l2_txn.bank, h.err, waited));
    wait_cycles(2);
    core_vif[7].rspdn_credit <= 1'b1;
    wait_cycles(1);
    core_vif[7].rspdn_credit <= 1'b0;
  endtask

  // Wait for the timeout interrupt up to a cycle, and return when it came
  task automatic wait_timeout_irq(longint last, output longint seen);
    seen = -1;
    while (model.cycle <= last) begin
      next_cycle();
      if (apb_vif.irq === 1'b1) begin
        seen = model.cycle;
        return;
      end
    end
  endtask

  // Timeout reports of a stuck entry while core 7 floods a bank with
  // protocol errors, first another bank and then the entry's own
  task test_timeout_flood();
    string what;
    logic [APB_DATA_WIDTH-1:0] status, over, info;
    line_addr_t x, y, logged;
    longint sent, granted, seen, deadline;
    l2_txn_t id;
    int timeout;
    what = "timeout_flood";
    timeout = 200;
    wait_idle();
    check_first_access();
    core7_rspup_credits = RSPUP_CREDITS;
    fork
      core7_credit_count();
    join_none

    // Give the L2 core 7's rsp down and fwd credits
    core_vif[7].rspdn_credit <= 1'b1;
    core_vif[7].fwd_credit <= 1'b1;
    wait_cycles(4);
    core_vif[7].rspdn_credit <= 1'b0;
    core_vif[7].fwd_credit <= 1'b0;
    wr(R_TRK_TIMEOUT, 32'(timeout));
    set_irq_enable(32'(1) << IRQ_TIMEOUT);

    // Flood bank 0 while an entry of bank 2 times out
    x = fresh_line(3, 2);
    $display("tb: %s: core 7 floods bank 0 with stray CompAcks, its ReadUnique of line 0x%0h in bank 2 holds its CompAck, TRK_TIMEOUT %0d",
             what, x, timeout);
    flood_on = 1;
    fork
      core7_flood(0);
    join_none
    wait_cycles(50);
    core7_stuck(x, 1, sent, granted, id);
    deadline = granted + longint'(timeout) + 64 + 2;
    wait_timeout_irq(deadline + 2000, seen);
    flood_on = 0;
    wait_cycles(4);
    $display("tb: %s: %0d stray CompAcks sent, request at %0d, grant at %0d, timeout interrupt at %0d, latest allowed %0d",
             what, flood_sent, sent, granted, seen, deadline);
    if (seen < 0) model.fail($sformatf("%s: no timeout report for bank 2 while bank 0 reported protocol errors", what));
    else if (seen > deadline)
      model.fail($sformatf("%s: timeout report of bank 2 at cycle %0d, past %0d (64 cycles after the entry's age reached %0d, plus two for the interrupt), while only bank 0 reported errors",
                           what, seen, deadline, timeout));
    else if (seen < sent + longint'(timeout))
      model.fail($sformatf("%s: timeout report at cycle %0d, before the entry's age could reach %0d", what, seen, timeout));
    rd(R_IRQ_STATUS, status);
    rd(R_OVERFLOW, over);
    if (!status[IRQ_PROTOCOL] || !over[IRQ_PROTOCOL])
      model.fail($sformatf("%s: IRQ_STATUS 0x%08h and ERR_OVERFLOW 0x%08h after the flood, expected PROTOCOL set and overflowed",
                           what, status, over));
    if (seen >= 0) begin
      rd(R_TIMEOUT_INFO, info);
      rd_addr_log(R_TIMEOUT_LO, logged);
      if (info[9:8] != 2'(id.bank) || info[4:0] != id.entry || logged !== x)
        model.fail($sformatf("%s: ERR_TIMEOUT_INFO 0x%08h line 0x%0h, expected bank %0d entry %0d line 0x%0h", what, info,
                             logged, id.bank, id.entry, x));
    end
    core7_rspup(RSPUP_COMP_ACK, id);
    core7_rspup_credits--;
    wait_cycles(50);
    wr(R_IRQ_STATUS, (32'(1) << IRQ_TIMEOUT) | (32'(1) << IRQ_PROTOCOL));

    // Flood the stuck entry's own bank, where the limit is 256 cycles
    y = fresh_line(4, 0);
    $display("tb: %s: core 7 floods bank 0, its ReadUnique of line 0x%0h in bank 0 holds its CompAck", what, y);
    flood_on = 1;
    fork
      core7_flood(0);
    join_none
    wait_cycles(50);
    core7_stuck(y, 2, sent, granted, id);
    deadline = granted + longint'(timeout) + 256 + 2;
    wait_timeout_irq(granted + longint'(timeout) + 3000, seen);
    flood_on = 0;
    wait_cycles(4);
    $display("tb: %s: %0d stray CompAcks sent, request at %0d, grant at %0d, timeout interrupt at %0d, latest allowed %0d",
             what, flood_sent, sent, granted, seen, deadline);
    if (seen < 0) begin
      model.fail($sformatf("%s: no timeout report within 3000 cycles of the entry's age reaching %0d while its own bank reported protocol errors (limit 256 cycles)",
                           what, timeout));
      wait_timeout_irq(model.cycle + 300, seen);
      $display("tb: %s: after the flood stopped, timeout interrupt at %0d", what, seen);
    end else if (seen > deadline)
      model.fail($sformatf("%s: timeout report of bank 0 at cycle %0d, past %0d (256 cycles after the entry's age reached %0d, plus two for the interrupt)",
                           what, seen, deadline, timeout));
    if (seen >= 0 && seen < sent + longint'(timeout))
      model.fail($sformatf("%s: timeout report at cycle %0d, before the entry's age could reach %0d", what, seen, timeout));
    if (seen >= 0) begin
      rd(R_TIMEOUT_INFO, info);
      rd_addr_log(R_TIMEOUT_LO, logged);
      if (info[9:8] != 2'(id.bank) || info[4:0] != id.entry || logged !== y)
        model.fail($sformatf("%s: ERR_TIMEOUT_INFO 0x%08h line 0x%0h, expected bank %0d entry %0d line 0x%0h", what, info,
                             logged, id.bank, id.entry, y));
    end
    core7_rspup(RSPUP_COMP_ACK, id);
    core7_rspup_credits--;
    wait_cycles(50);
    rd(R_IRQ_STATUS, status);
    wr(R_IRQ_STATUS, status);
    set_irq_enable(32'h0);
    wr(R_TRK_TIMEOUT, 32'h0);
    drain();
  endtask
