// Errors on claimed ways and error floods

  task test_tag_claimed();
  endtask

  task test_io_poison_evict();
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

    // Flood the stuck entry's own bank, where the bound is not stated
    y = fresh_line(4, 0);
    $display("tb: %s: core 7 floods bank 0, its ReadUnique of line 0x%0h in bank 0 holds its CompAck", what, y);
    flood_on = 1;
    fork
      core7_flood(0);
    join_none
    wait_cycles(50);
    flood_start = model.cycle;
    core7_stuck(y, 2, sent, granted, id);
    deadline = granted + longint'(timeout) + 64 + 2;
    wait_timeout_irq(granted + longint'(timeout) + 3000, seen);
    flood_on = 0;
    wait_cycles(4);
    if (seen < 0) begin
      $display("tb: %s: no timeout report in 3000 cycles of flood, which the bank's other errors allow", what);
      wait_timeout_irq(model.cycle + 200, seen);
      $display("tb: %s: after the flood stopped, timeout interrupt at %0d", what, seen);
    end else
      $display("tb: %s: timeout interrupt at %0d during the flood of its own bank, %0d cycles past the unflooded limit",
               what, seen, seen - deadline);
    if (seen >= 0 && seen < sent + longint'(timeout))
      model.fail($sformatf("%s: timeout report at cycle %0d, before the entry's age could reach %0d", what, seen, timeout));
    core7_rspup(RSPUP_COMP_ACK, id);
    core7_rspup_credits--;
    wait_cycles(50);
    rd(R_IRQ_STATUS, status);
    wr(R_IRQ_STATUS, status);
    set_irq_enable(32'h0);
    wr(R_TRK_TIMEOUT, 32'h0);
    drain();
  endtask
