// Error log cases

  // Requests served by the RAM access blocks of tb
  static event ram_ev;
  static int ram_op;
  static int ram_id;
  static int ram_bank;
  static int ram_row;
  static int ram_bit[2];
  static logic [639:0] ram_dump[2048];

  localparam int RAM_TAG = 0;
  localparam int RAM_DATA = 1;

  task automatic ram_read(int id, int bank);
    ram_op = 0;
    ram_id = id;
    ram_bank = bank;
    ->ram_ev;
    wait_cycles(1);
  endtask

  task automatic ram_flip(int id, int bank, int row, int bit0, int bit1 = -1);
    ram_op = 1;
    ram_id = id;
    ram_bank = bank;
    ram_row = row;
    ram_bit[0] = bit0;
    ram_bit[1] = bit1;
    ->ram_ev;
    wait_cycles(1);
  endtask

  // Row of the data array that holds the first beat of a line
  task automatic find_data_row(line_addr_t a, output int row);
    line_data_t d;
    d = model.value_of(a);
    ram_read(RAM_DATA, line_bank(a));
    row = -1;
    for (int r = 0; r < 2048; r++)
      if (ram_dump[r][BEAT_WIDTH-1:0] === d[BEAT_WIDTH-1:0]) begin
        if (row >= 0) model.fail($sformatf("two data rows hold the first beat of line 0x%0h", a));
        row = r;
      end
    if (row < 0) model.fail($sformatf("no data row holds the first beat of line 0x%0h", a));
  endtask

  // Load a line from a core with nothing else running, then drop the L1 copy
  task automatic load_line(int core, line_addr_t a);
    op(core, OP_LOAD, a);
    wait_idle();
    op(core, OP_EVICT, a);
    wait_idle();
    wait_cycles(10);
  endtask

  // Check the interrupt against IRQ_STATUS and IRQ_ENABLE
  task automatic check_irq(string what);
    logic [APB_DATA_WIDTH-1:0] status;
    rd(R_IRQ_STATUS, status);
    wait_cycles(2);
    if (apb_vif.irq !== |(status & irq_enable_shadow))
      model.fail($sformatf("%s: o_irq %b with IRQ_STATUS 0x%08h and IRQ_ENABLE 0x%08h", what, apb_vif.irq, status,
                           irq_enable_shadow));
  endtask

  // Status bit set, its overflow bit as expected, then cleared with the
  // interrupt checked enabled and disabled
  task automatic expect_event(int bit_index, bit overflow, string what);
    logic [APB_DATA_WIDTH-1:0] status, over;
    rd(R_IRQ_STATUS, status);
    rd(R_OVERFLOW, over);
    if (!status[bit_index]) model.fail($sformatf("%s: IRQ_STATUS 0x%08h, bit %0d clear", what, status, bit_index));
    if (over[bit_index] != overflow)
      model.fail($sformatf("%s: ERR_OVERFLOW 0x%08h, bit %0d expected %0d", what, over, bit_index, overflow));
    set_irq_enable(32'(1) << bit_index);
    check_irq(what);
    set_irq_enable(32'h0);
    check_irq(what);
  endtask

  task automatic clear_event(int bit_index, string what);
    logic [APB_DATA_WIDTH-1:0] status, over;
    set_irq_enable(32'(1) << bit_index);
    wr(R_IRQ_STATUS, 32'(1) << bit_index);
    rd(R_IRQ_STATUS, status);
    rd(R_OVERFLOW, over);
    if (status[bit_index]) model.fail($sformatf("%s: IRQ_STATUS bit %0d still set after a write of one", what, bit_index));
    if (over[bit_index]) model.fail($sformatf("%s: ERR_OVERFLOW bit %0d still set after the status was cleared", what, bit_index));
    check_irq(what);
    set_irq_enable(32'h0);
  endtask

  task automatic expect_addr_log(logic [APB_ADDR_WIDTH-1:0] lo_reg, line_addr_t a, string what);
    line_addr_t seen;
    rd_addr_log(lo_reg, seen);
    if (seen !== a) model.fail($sformatf("%s: address log 0x%03h holds line 0x%0h, expected 0x%0h", what, lo_reg, seen, a));
  endtask

  // Drive one message from core 7, which no agent runs
  task automatic core7_rspup(rspup_op_e kind, logic [L2_TXN_WIDTH-1:0] l2_txn);
    rspup_msg_t m;
    m.op = kind;
    m.l2_txn = l2_txn_t'(l2_txn);
    m.data = '0;
    core_vif[7].rspup <= m;
    core_vif[7].rspup_valid <= 1'b1;
    wait_cycles(1);
    core_vif[7].rspup_valid <= 1'b0;
  endtask

  task automatic core7_req(req_op_e kind, line_addr_t a, int txn);
    req_msg_t m;
    m.op = kind;
    m.addr = a;
    m.txn = core_txn_t'(txn);
    core_vif[7].req <= m;
    core_vif[7].req_valid <= 1'b1;
    wait_cycles(1);
    core_vif[7].req_valid <= 1'b0;
  endtask

  task automatic expect_protocol(int channel, int opcode, int cause, string what);
    logic [APB_DATA_WIDTH-1:0] info, expected;
    expected = (32'(cause) << 12) | (32'(opcode) << 8) | (32'(channel) << 4) | 32'd7;
    rd(R_PROTOCOL_INFO, info);
    if (info !== expected)
      model.fail($sformatf("%s: ERR_PROTOCOL_INFO 0x%08h, expected 0x%08h (core 7, channel %0d, opcode %0d, cause %0d)",
                           what, info, expected, channel, opcode, cause));
  endtask

  task test_ctrl_errors();
    line_addr_t x, y, z;
    logic [APB_DATA_WIDTH-1:0] v;
    int row, grants_before;

    // Send from core 7 during the sweep, before any credit
    $display("tb: protocol error, rsp up message from core 7 without a credit");
    core7_rspup(RSPUP_COMP_ACK, 7'h25);
    wait_idle();
    check_first_access();
    expect_event(IRQ_PROTOCOL, 0, "no credit");
    expect_protocol(2, 0, 0, "no credit");
    clear_event(IRQ_PROTOCOL, "no credit");

    // Send stray responses from core 7
    $display("tb: protocol errors, stray CompAck and SnpResp_I from core 7");
    core7_rspup(RSPUP_COMP_ACK, 7'h45);
    wait_cycles(20);
    expect_event(IRQ_PROTOCOL, 0, "stray CompAck");
    expect_protocol(2, 0, 1, "stray CompAck");
    core7_rspup(RSPUP_SNP_RESP_I, 7'h13);
    wait_cycles(20);
    expect_event(IRQ_PROTOCOL, 1, "stray SnpResp_I behind the CompAck");
    expect_protocol(2, 0, 1, "log held over a second event");
    clear_event(IRQ_PROTOCOL, "stray responses");
    core7_rspup(RSPUP_SNP_RESP_I, 7'h13);
    wait_cycles(20);
    expect_event(IRQ_PROTOCOL, 0, "stray SnpResp_I");
    expect_protocol(2, 1, 1, "stray SnpResp_I");
    clear_event(IRQ_PROTOCOL, "stray SnpResp_I");

    // Send ReadShared from the owner of the line
    $display("tb: protocol error, ReadShared from the core that owns the line");
    x = fresh_line(3, 2);
    core_vif[7].rspdn_credit <= 1'b1;
    core_vif[7].fwd_credit <= 1'b1;
    wait_cycles(2);
    core_vif[7].rspdn_credit <= 1'b0;
    core_vif[7].fwd_credit <= 1'b0;
    core7_req(REQ_READ_UNIQUE, x, 3);
    begin
      int waited;
      rspdn_hdr_t h;
      waited = 0;
      while (core_vif[7].rspdn_valid !== 1'b1 && waited < 500) begin
        wait_cycles(1);
        waited++;
      end
      h = core_vif[7].rspdn.hdr;
      if (waited >= 500 || h.op != RSPDN_DATA_M || h.txn != 3 || h.err)
        model.fail($sformatf("core 7 ReadUnique of line 0x%0h: got %s txn %0d err %0d after %0d cycles", x, h.op.name(),
                             h.txn, h.err, waited));
      wait_cycles(3);
      core7_rspup(RSPUP_COMP_ACK, h.l2_txn);
      core_vif[7].rspdn_credit <= 1'b1;
      wait_cycles(1);
      core_vif[7].rspdn_credit <= 1'b0;
    end
    wait_cycles(30);
    core7_req(REQ_READ_SHARED, x, 4);
    for (int i = 0; i < 300; i++) begin
      wait_cycles(1);
      if (core_vif[7].rspdn_valid === 1'b1)
        model.fail($sformatf("the owner's ReadShared of line 0x%0h was answered with %s", x, core_vif[7].rspdn.hdr.op.name()));
    end
    expect_event(IRQ_PROTOCOL, 0, "request from the owner");
    expect_protocol(0, 0, 2, "request from the owner");
    clear_event(IRQ_PROTOCOL, "request from the owner");

    // Log a memory read error, overflow, then log again
    $display("tb: memory read errors");
    x = fresh_line(5, 0);
    y = fresh_line(5, 3);
    z = fresh_line(6, 1);
    grants_before = model.error_grants;
    cfg.mem_rd_err_pct = 100;
    load_line(0, x);
    cfg.mem_rd_err_pct = 0;
    if (model.error_grants != grants_before + 1) model.fail("memory read error: no error grant");
    expect_event(IRQ_MEM_READ, 0, "memory read error");
    expect_addr_log(R_MEM_READ_LO, x, "memory read error");
    cfg.mem_rd_err_pct = 100;
    load_line(1, y);
    cfg.mem_rd_err_pct = 0;
    expect_event(IRQ_MEM_READ, 1, "second memory read error");
    expect_addr_log(R_MEM_READ_LO, x, "log held over a second memory read error");
    clear_event(IRQ_MEM_READ, "memory read errors");
    cfg.mem_rd_err_pct = 100;
    load_line(2, z);
    cfg.mem_rd_err_pct = 0;
    expect_event(IRQ_MEM_READ, 0, "memory read error after the clear");
    expect_addr_log(R_MEM_READ_LO, z, "memory read error after the clear");
    clear_event(IRQ_MEM_READ, "memory read error after the clear");
    load_line(3, x);

    // Fail the writeback of a Flush
    $display("tb: memory write error during a Flush");
    x = fresh_line(7, 2);
    op(4, OP_STORE, x);
    wait_idle();
    op(4, OP_EVICT, x);
    wait_idle();
    cfg.mem_wr_err_pct = 100;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    begin
      bit completed;
      mnt_run(mnt_addr_cmd(MNT_FLUSH, x, x), completed);
    end
    cfg.mem_wr_err_pct = 0;
    expect_event(IRQ_MEM_WRITE, 0, "memory write error");
    expect_addr_log(R_MEM_WRITE_LO, x, "memory write error");
    clear_event(IRQ_MEM_WRITE, "memory write error");

    // Set the timeout while a miss waits for memory
    $display("tb: tracker timeout written while a miss is in flight");
    x = fresh_line(9, 1);
    op(0, OP_LOAD, x);
    wait_cycles(6);
    wr(R_TRK_TIMEOUT, 32'd20);
    wait_cycles(70);
    rd(R_IRQ_STATUS, v);
    if (!v[IRQ_TIMEOUT]) model.fail("tracker timeout of 20 cycles not logged within 64 cycles of a miss reaching it");
    if (l1[0].outstanding == 0) model.fail("the miss ended before the timeout could be seen, so the case is not reached");
    wait_idle();
    expect_event(IRQ_TIMEOUT, 0, "tracker timeout");
    rd(R_TIMEOUT_INFO, v);
    if (v[9:8] != 2'(line_bank(x)) || v[31:10] != 0 || v[7:5] != 0)
      model.fail($sformatf("tracker timeout: ERR_TIMEOUT_INFO 0x%08h, expected bank %0d", v, line_bank(x)));
    expect_addr_log(R_TIMEOUT_LO, x, "tracker timeout");
    clear_event(IRQ_TIMEOUT, "tracker timeout");
    wait_cycles(200);
    rd(R_IRQ_STATUS, v);
    if (v[IRQ_TIMEOUT]) model.fail("a tracker entry was logged twice, or an idle bank reported a timeout");
    op(0, OP_EVICT, x);
    wr(R_TRK_TIMEOUT, 32'd0);
    load_line(1, fresh_line(9, 2));
    rd(R_IRQ_STATUS, v);
    if (v[IRQ_TIMEOUT]) model.fail("tracker timeout logged with TRK_TIMEOUT zero");

    ram_cases();
    rd(R_IRQ_STATUS, v);
    $display("tb: IRQ_STATUS 0x%08h at the end", v);
    drain();
  endtask

  // Tag and data errors deposited into the RAM models
  task automatic ram_cases();
    line_addr_t x, y, z;
    logic [APB_DATA_WIDTH-1:0] v;
    logic [639:0] before_row;
    int row, changed[$], grants_before, bank, set;
    if (cfg.sets != 16) begin
      model.fail("tag and data error cases need SETS 16");
      return;
    end

    // Flip one data bit
    $display("tb: single-bit data error");
    wr(R_DATA_CORR_COUNT, 32'h0);
    x = fresh_line(4, 1);
    load_line(0, x);
    find_data_row(x, row);
    if (row < 0) return;
    before_row = ram_dump[row];
    ram_flip(RAM_DATA, 1, row, 70);
    load_line(1, x);
    expect_event(2, 0, "single-bit data error");
    expect_addr_log(R_DATA_CORR_LO, x, "single-bit data error");
    rd(R_DATA_CORR_COUNT, v);
    if (v != 1) model.fail($sformatf("single-bit data error: ERR_DATA_CORR_COUNT %0d, expected 1", v));
    ram_read(RAM_DATA, 1);
    if (ram_dump[row] !== before_row) model.fail("single-bit data error: the row was not rewritten corrected");
    clear_event(2, "single-bit data error");
    wr(R_DATA_CORR_COUNT, 32'h0);
    rd(R_DATA_CORR_COUNT, v);
    if (v != 0) model.fail($sformatf("ERR_DATA_CORR_COUNT %0d after a write", v));

    // Flip two data bits of one word
    $display("tb: double-bit data error");
    x = fresh_line(4, 2);
    load_line(0, x);
    find_data_row(x, row);
    if (row < 0) return;
    ram_flip(RAM_DATA, 2, row, 130, 133);
    grants_before = model.error_grants;
    load_line(1, x);
    if (model.error_grants != grants_before + 1) model.fail("double-bit data error: no error grant");
    load_line(2, x);
    if (model.error_grants != grants_before + 2) model.fail("double-bit data error: the second read got no error grant");
    expect_event(3, 1, "double-bit data error read twice");
    expect_addr_log(R_DATA_UNCORR_LO, x, "double-bit data error");
    clear_event(3, "double-bit data error");
    ram_flip(RAM_DATA, 2, row, 130, 133);
    load_line(3, x);

    // Flip one tag bit
    $display("tb: single-bit tag error");
    wr(R_TAG_CORR_COUNT, 32'h0);
    bank = 3;
    set = 11;
    x = fresh_line(set, bank);
    ram_read(RAM_TAG, bank);
    before_row = ram_dump[set];
    load_line(0, x);
    // Let the fill's tag write land; the grant can reach the core first
    wait_idle();
    ram_read(RAM_TAG, bank);
    changed.delete();
    for (int i = 0; i < 640; i++) if (ram_dump[set][i] !== before_row[i]) changed.push_back(i);
    if (changed.size() == 0) begin
      model.fail("installing a line changed no bit of its tag row");
      return;
    end
    before_row = ram_dump[set];
    ram_flip(RAM_TAG, bank, set, changed[0]);
    t_load_hit(x, "single-bit tag error");
    expect_event(0, 0, "single-bit tag error");
    rd(R_TAG_CORR_COUNT, v);
    if (v != 1) model.fail($sformatf("single-bit tag error: ERR_TAG_CORR_COUNT %0d, expected 1", v));
    ram_read(RAM_TAG, bank);
    if (ram_dump[set] !== before_row) model.fail("single-bit tag error: the row was not rewritten corrected");
    clear_event(0, "single-bit tag error");

    // Flip two tag bits of a clean way with no L1 copy
    $display("tb: double-bit tag error on a clean way");
    ram_flip(RAM_TAG, bank, set, changed[0], changed[changed.size() - 1]);
    begin
      longint t, first;
      t = model.cycle;
      load_line(1, x);
      if (mem_count(0, x, t, first) != 1)
        model.fail("double-bit tag error on a clean way: the line was not read again from memory");
    end
    expect_event(1, 0, "double-bit tag error, clean way");
    rd(R_TAG_FATAL_LOC, v);
    if (v[29:28] != 2'(bank) || v[24:16] != 9'(set) || v[3:0] != 4'(changed[0] / 32))
      model.fail($sformatf("double-bit tag error: ERR_TAG_FATAL_LOC 0x%08h, expected bank %0d set %0d way %0d", v, bank,
                           set, changed[0] / 32));
    clear_event(1, "double-bit tag error, clean way");

    // Flip two tag bits of a dirty way, which retires it until a set and way
    // Invalidate
    $display("tb: double-bit tag error on a dirty way, then cleared by a set and way Invalidate");
    set = 12;
    x = fresh_line(set, bank);
    ram_read(RAM_TAG, bank);
    before_row = ram_dump[set];
    op(0, OP_STORE, x);
    wait_idle();
    op(0, OP_EVICT, x);
    wait_idle();
    ram_read(RAM_TAG, bank);
    changed.delete();
    for (int i = 0; i < 640; i++) if (ram_dump[set][i] !== before_row[i]) changed.push_back(i);
    if (changed.size() < 2) begin
      model.fail("installing a dirty line changed fewer than two bits of its tag row");
      return;
    end
    ram_flip(RAM_TAG, bank, set, changed[0], changed[1]);
    y = fresh_line(set, bank);
    z = fresh_line(set, bank);
    grants_before = model.error_grants;
    load_line(1, y);
    load_line(2, z);
    load_line(3, x);
    if (model.error_grants != grants_before + 3)
      model.fail($sformatf("retired way: %0d of 3 misses in its set got an error grant", model.error_grants - grants_before));
    expect_event(1, 0, "double-bit tag error, dirty way");
    rd(R_TAG_FATAL_LOC, v);
    if (v[29:28] != 2'(bank) || v[24:16] != 9'(set) || v[3:0] != 4'(changed[0] / 32))
      model.fail($sformatf("double-bit tag error: ERR_TAG_FATAL_LOC 0x%08h, expected bank %0d set %0d way %0d", v, bank,
                           set, changed[0] / 32));
    clear_event(1, "double-bit tag error, dirty way");

    // Take the memory copy, because the retired line's data is lost
    model.golden[x] = gw_tb_mem::read_line(x);
    model.discard_open.delete(x);
    begin
      bit completed;
      set_irq_enable(32'(1) << IRQ_MNT_DONE);
      mnt_run(mnt_sw_cmd(MNT_CLEAN, set, set, 0, WAYS - 1, 4'(1) << bank), completed);
      grants_before = model.error_grants;
      load_line(1, y);
      if (model.error_grants != grants_before + 1) model.fail("retired way: a set and way Clean cleared it");
      set_irq_enable(32'(1) << IRQ_MNT_DONE);
      mnt_run(mnt_sw_cmd(MNT_INVAL, set, set, 0, WAYS - 1, 4'(1) << bank), completed);
      grants_before = model.error_grants;
      load_line(1, y);
      load_line(2, x);
      if (model.error_grants != grants_before)
        model.fail("retired way: misses in its set still get error grants after a set and way Invalidate");
    end
    rd(R_IRQ_STATUS, v);
    wr(R_IRQ_STATUS, v);
  endtask

  task automatic t_load_hit(line_addr_t a, string what);
    longint t, first;
    t = model.cycle;
    load_line(2, a);
    if (mem_count(0, a, t, first) != 0) model.fail($sformatf("%s: line 0x%0h missed", what, a));
  endtask
