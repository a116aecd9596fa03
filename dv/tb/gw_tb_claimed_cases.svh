// Errors on claimed ways and error floods

  task test_tag_claimed();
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

  // A partial I/O write into a clean line whose word has a double-bit error,
  // then the line flushed to memory and read back by the I/O port and a core
  task test_io_poison_evict();
    string what;
    line_addr_t a;
    line_data_t expected, seen;
    logic [GW_IO_LINE_BYTES-1:0] mask;
    logic [APB_DATA_WIDTH-1:0] status;
    gw_tb_io_burst w;
    int bad_word, other_word;
    bit completed;
    longint t0, first;
    what = "io_poison_evict";
    io_case_start();
    io_timing(100, 100);
    for (int n = 0; n < 2; n++) begin
      a = fresh_line(5 + n, n + 1);
      bad_word = n == 0 ? 1 : 6;
      other_word = n == 0 ? 2 : 3;
      io_poisoned_line(a, bad_word / WORDS_PER_BEAT, bad_word % WORDS_PER_BEAT);
      wr(R_IRQ_STATUS, 32'hFFFF);

      // Write all of one word and the low four bytes of the bad word
      mask = word_mask(other_word);
      for (int k = 0; k < 4; k++) mask[bad_word*8+k] = 1'b1;
      w = io_line_write(a, mask);
      t0 = model.cycle;
      io_push(w);
      wait_idle();
      if (!w.answered) model.fail($sformatf("%s: write of line 0x%0h not answered", what, a));
      expect_count($sformatf("%s: memory reads of line 0x%0h for the partial write", what, a), mem_count(0, a, t0, first), 0);

      // Expect the bad word as read, with the written bytes over it
      expected = model.value_of(a);
      for (int i = 0; i < 2; i++) begin
        int b;
        b = bad_word * 64 + (i == 0 ? INJECT_BIT_A : INJECT_BIT_B);
        if (!mask[b/8]) expected[b] = ~expected[b];
      end
      $display("tb: %s: line 0x%0h, word %0d written, bytes 0 to 3 of word %0d written over its double-bit error", what,
               a, other_word, bad_word);

      // Flush the line and compare memory byte by byte
      model.corrupt(a, expected);
      io_ref.bad_read.delete(a);
      set_irq_enable(32'(1) << IRQ_MNT_DONE);
      wr(R_IRQ_STATUS, 32'(1) << 3);
      mnt_run(mnt_addr_cmd(MNT_FLUSH, a, a), completed);
      set_irq_enable(32'h0);
      wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
      seen = gw_tb_mem::read_line(a);
      if (compare_bytes($sformatf("%s: memory copy of line 0x%0h after the Flush", what, a), seen, expected) == 0)
        $display("tb: %s: memory holds line 0x%0h as specified, word %0d as read with the written bytes over it", what,
                 a, bad_word);
      rd(R_IRQ_STATUS, status);
      if (!status[3]) model.fail($sformatf("%s: the Flush wrote line 0x%0h with a double-bit error and logged no DATA_UNCORR (IRQ_STATUS 0x%08h)",
                                           what, a, status));
      else expect_addr_log(R_DATA_UNCORR_LO, a, $sformatf("%s: Flush of line 0x%0h", what, a));
      wr(R_IRQ_STATUS, 32'(1) << 3);

      // Read it back from memory through the I/O port and a core
      io_push(io_line_read(a));
      wait_idle();
      t0 = model.cycle;
      op(2, OP_LOAD, a);
      wait_idle();
      begin
        tb_event_t found[$];
        grants_of(2, a, t0, found);
        if (found.size() != 1 || found[0].err)
          model.fail($sformatf("%s: core 2 load of line 0x%0h from memory: %0d grants, error flag %0d", what, a,
                               found.size(), found.size() > 0 ? found[0].err : 0));
      end
      expect_count($sformatf("%s: memory reads of line 0x%0h after the Flush", what, a), mem_count(0, a, t0, first), 1);
      op(2, OP_EVICT, a);
      wait_idle();
      $display("tb: %s: line 0x%0h read back from memory by the I/O port and core 2", what, a);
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
      @(cycle_done);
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
      @(cycle_done);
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
    longint sent, granted, seen, deadline, flood_start;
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
    flood_start = model.cycle;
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
