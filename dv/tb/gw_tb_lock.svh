// Way locking registers and Loads

  localparam logic [15:0] LOCK_FIELD = 16'hFFFF;

  longint lock_writes_refused;
  longint mask_writes_refused;

  // Read WAY_LOCK and every WAY_MASK
  task automatic lock_regs_read(output logic [15:0] lock, output logic [15:0] masks[NUM_PARTS]);
    logic [APB_DATA_WIDTH-1:0] v;
    rd(R_WAY_LOCK, v);
    if (v[31:16] != 0) model.fail($sformatf("WAY_LOCK reads 0x%08h, bits 31:16 must read zero", v));
    lock = v[15:0];
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd(R_WAY_MASK + 12'(4 * p), v);
      masks[p] = v[15:0];
    end
  endtask

  // A WAY_LOCK write is refused when it leaves any partition, used or not,
  // without an unlocked way in its mask
  function bit lock_value_ok(logic [APB_DATA_WIDTH-1:0] value, logic [15:0] masks[NUM_PARTS]);
    for (int p = 0; p < NUM_PARTS; p++) if ((masks[p] & ~value[15:0]) == '0) return 0;
    return 1;
  endfunction

  function bit mask_value_ok(logic [APB_DATA_WIDTH-1:0] value, logic [15:0] lock);
    return value[15:0] != '0 && (value[15:0] & ~lock) != '0;
  endfunction

  // Write WAY_LOCK, with PSLVERR and the value read back checked against
  // the registers as they stood before the write
  task automatic lock_write(logic [APB_DATA_WIDTH-1:0] value, output bit taken, input string why = "");
    logic [15:0] lock, masks[NUM_PARTS];
    logic [APB_DATA_WIDTH-1:0] rdata, after;
    bit ready, slverr, expect_ok;
    lock_regs_read(lock, masks);
    expect_ok = lock_value_ok(value, masks);
    apb.transfer(1, R_WAY_LOCK, value, rdata, ready, slverr);
    taken = ready && !slverr;
    if (!ready) model.fail("APB write of WAY_LOCK: no PREADY");
    else if (slverr == expect_ok)
      model.fail($sformatf("WAY_LOCK write of 0x%08h %s, expected %s (lock 0x%04h, masks %p)%s", value,
                           slverr ? "refused" : "taken", expect_ok ? "taken" : "PSLVERR", lock, masks,
                           why == "" ? "" : {", ", why}));
    if (slverr) lock_writes_refused++;
    rd(R_WAY_LOCK, after);
    if (after !== (slverr ? 32'(lock) : 32'(value[15:0])))
      model.fail($sformatf("WAY_LOCK reads 0x%08h after a %s write of 0x%08h over 0x%04h", after,
                           slverr ? "refused" : "taken", value, lock));
  endtask

  // Write WAY_MASKp under the same checks
  task automatic way_mask_write(int part, logic [APB_DATA_WIDTH-1:0] value, output bit taken, input string why = "");
    logic [15:0] lock, masks[NUM_PARTS];
    logic [APB_DATA_WIDTH-1:0] rdata, after;
    bit ready, slverr, expect_ok;
    lock_regs_read(lock, masks);
    expect_ok = mask_value_ok(value, lock);
    apb.transfer(1, R_WAY_MASK + 12'(4 * part), value, rdata, ready, slverr);
    taken = ready && !slverr;
    if (!ready) model.fail($sformatf("APB write of WAY_MASK%0d: no PREADY", part));
    else if (slverr == expect_ok)
      model.fail($sformatf("WAY_MASK%0d write of 0x%08h %s, expected %s (lock 0x%04h)%s", part, value,
                           slverr ? "refused" : "taken", expect_ok ? "taken" : "PSLVERR", lock,
                           why == "" ? "" : {", ", why}));
    if (slverr) mask_writes_refused++;
    rd(R_WAY_MASK + 12'(4 * part), after);
    if (after[15:0] !== (slverr ? masks[part] : value[15:0]))
      model.fail($sformatf("WAY_MASK%0d reads 0x%08h after a %s write of 0x%08h over 0x%04h", part, after,
                           slverr ? "refused" : "taken", value, masks[part]));
  endtask

  // Write that must be taken
  task automatic lock_set(logic [15:0] value);
    bit taken;
    lock_write(32'(value), taken);
    if (!taken) model.fail($sformatf("WAY_LOCK 0x%04h was needed by the case and refused", value));
  endtask

  task automatic way_mask_set(int part, logic [15:0] value);
    bit taken;
    way_mask_write(part, 32'(value), taken);
    if (!taken) model.fail($sformatf("WAY_MASK%0d 0x%04h was needed by the case and refused", part, value));
  endtask

  // START refusals that depend on OP and RANGE alone
  function bit mnt_op_ok(int op, int range);
    if (op == 0 || op > MNT_LOAD) return 0;
    if (range == 3) return 0;
    if (op == MNT_LOAD && range != RANGE_ADDR) return 0;
    return 1;
  endfunction

  task automatic lock_replaced_read(output longint count);
    logic [APB_DATA_WIDTH-1:0] v;
    rd(R_LOCK_REPLACED, v);
    count = longint'(v);
  endtask

  task automatic lock_replaced_clear();
    wr(R_LOCK_REPLACED, 32'h0);
    model.lock.replaced = 0;
  endtask

  // Compare LOCK_REPLACED with the model
  task automatic lock_replaced_check(string what);
    longint seen;
    lock_replaced_read(seen);
    if (seen != model.lock.replaced)
      model.fail($sformatf("%s: LOCK_REPLACED reads %0d, expected %0d", what, seen, model.lock.replaced));
    if (seen > 0) lock_cover_events[LOCK_COVER_DISPLACE]++;
  endtask

  // Compare OCCUPANCY0..7 with the model
  task automatic lock_occupancy_check(string what);
    logic [APB_DATA_WIDTH-1:0] v;
    string s;
    s = "";
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd(R_OCCUPANCY + 12'(4 * p), v);
      s = {s, $sformatf(" %0d", v)};
      if (int'(v) != model.lock.occupancy(p))
        model.fail($sformatf("%s: OCCUPANCY%0d reads %0d, expected %0d", what, p, v, model.lock.occupancy(p)));
    end
    $display("tb: %s: OCCUPANCY0..7%s", what, s);
  endtask

  // Take the OCCUPANCY values as the baseline of lines the map does not name
  task automatic lock_occupancy_base();
    logic [APB_DATA_WIDTH-1:0] v;
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd(R_OCCUPANCY + 12'(4 * p), v);
      model.lock.base[p] = 0;
      model.lock.base[p] = int'(v) - model.lock.occupancy(p);
    end
  endtask

  // Run a Load of the lines first to last into partition part and wait for
  // it. Short is MNT_STATUS.LOAD_SHORT at completion.
  task automatic lock_load(line_addr_t first, line_addr_t last, int part, output bit completed,
                           output bit short_seen, input int interval = 1);
    mnt_cmd_t m;
    logic [APB_DATA_WIDTH-1:0] enable_before;
    m = mnt_addr_cmd(MNT_LOAD, first, last, interval);
    m.part = part;
    enable_before = irq_enable_shadow;
    if (enable_before !== 32'(1) << IRQ_MNT_DONE) set_irq_enable(32'(1) << IRQ_MNT_DONE);
    model.lock.load_short = 0;
    mnt_run(m, completed);
    if (enable_before !== 32'(1) << IRQ_MNT_DONE) set_irq_enable(enable_before);
    short_seen = mnt_last_status[MNT_STATUS_LOAD_SHORT];
    if (short_seen) lock_cover_events[LOCK_COVER_SHORT]++;
  endtask

  // Start a Load without waiting, for cases that run traffic beside it
  task automatic lock_load_start(line_addr_t first, line_addr_t last, int part, int interval = 1);
    mnt_cmd_t m;
    m = mnt_addr_cmd(MNT_LOAD, first, last, interval);
    m.part = part;
    mnt_program(m);
    wr(R_MNT_CTRL, mnt_ctrl_word(MNT_LOAD, RANGE_ADDR, 1, part));
    mnt_commands++;
    $display("tb: [%0d] maintenance %0d started: %s", model.cycle, mnt_commands, mnt_name(m));
  endtask

  // Poll MNT_STATUS until BUSY clears
  task automatic lock_wait_done(int limit, output logic [APB_DATA_WIDTH-1:0] status);
    longint t0;
    t0 = model.cycle;
    do begin
      wait_cycles(20);
      rd(R_MNT_STATUS, status);
    end while (status[0] && model.cycle - t0 < longint'(limit));
    if (status[0]) model.fail($sformatf("maintenance command still BUSY after %0d cycles", limit));
    if (status[MNT_STATUS_LOAD_SHORT]) lock_cover_events[LOCK_COVER_SHORT]++;
  endtask
