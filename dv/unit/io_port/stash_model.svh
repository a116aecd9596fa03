// Stash stimulus and checks of the I/O port

typedef struct {
  line_addr_t line;
  bit full;
  bit stash;
  bit enabled;
  int core;
} io_stash_op_t;

class io_stash_model;
  virtual gw_tb_io_if io_vif;
  virtual io_stash_if vif;
  virtual io_bank_if bank_vif[NUM_BANKS];
  gw_tb_io_ref ref_model;
  gw_tb_io_master master;

  // Stimulus settings
  int stash_pct = 30;
  int core_pick = -1;
  int ctrl_flip_pct = 0;

  // Stash request of every accepted write, by serial
  logic [IO_USER_WIDTH-1:0] user_of[int];

  // Line assembly and the enables of the previous cycle
  gw_io_line_strb_t assembly;
  logic [NUM_CORES-1:0] ctrl_before;

  // Line operations queued per bank, and those granted per entry
  io_stash_op_t queued[NUM_BANKS][$];
  io_stash_op_t granted[NUM_BANKS][int];

  // Hints due in the cycle being sampled and in the next one
  bit hint_due[NUM_BANKS];
  io_stash_op_t hint_op[NUM_BANKS];
  bit next_due[NUM_BANKS];
  io_stash_op_t next_op[NUM_BANKS];

  // Counts
  longint stash_bursts;
  longint fixed_stash_bursts;
  longint plain_full_ops;
  longint plain_part_ops;
  longint stash_full_ops;
  longint stash_part_ops;
  longint disabled_ops;
  longint hints_seen;
  longint stash_err_dones;
  longint ctrl_changes;

  function new(virtual gw_tb_io_if io_vif, virtual io_stash_if vif, gw_tb_io_ref ref_model,
               gw_tb_io_master master);
    this.io_vif = io_vif;
    this.vif = vif;
    this.ref_model = ref_model;
    this.master = master;
  endfunction

  function void fail(string what);
    ref_model.fail($sformatf("stash: %s", what));
  endfunction

  function string describe(io_stash_op_t op);
    return $sformatf(
        "line 0x%0h (%s, stash %0b, core %0d, enabled %0b)",
        op.line,
        op.full ? "full" : "partial",
        op.stash,
        op.core,
        op.enabled
    );
  endfunction

  // Drop everything in flight, as the port does in reset
  function void reset();
    user_of.delete();
    assembly = '0;
    ctrl_before = '0;
    foreach (queued[b]) begin
      queued[b].delete();
      granted[b].delete();
      hint_due[b] = 0;
      next_due[b] = 0;
    end
    vif.awuser <= '0;
  endfunction

  function void set_ctrl(logic [NUM_CORES-1:0] value);
    vif.stash_ctrl <= value;
  endfunction

  function void expect_hint(int b, io_stash_op_t op);
    next_due[b] = 1;
    next_op[b]  = op;
  endfunction

  // The hints of the cycle that just ended, against the done reports before it
  function void check_hints();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (vif.hint_valid[b] === 1'b1) begin
        hints_seen++;
        if (!hint_due[b])
          fail($sformatf(
               "bank %0d hint for line 0x%0h with no stash done before it", b, vif.hint_addr[b]));
        else if (vif.hint_addr[b] !== hint_op[b].line || int'(vif.hint_core[b]) != hint_op[b].core)
          fail($sformatf(
               "bank %0d hint for line 0x%0h to core %0d, expected %s",
               b,
               vif.hint_addr[b],
               vif.hint_core[b],
               describe(
                   hint_op[b]
               )
               ));
      end else if (hint_due[b]) begin
        fail($sformatf("bank %0d no hint after the done of %s", b, describe(hint_op[b])));
      end
    end
  endfunction

  // A beat of write data; the beat that ends a line queues its operation
  function void write_beat(gw_tb_io_burst burst, int n, gw_io_strb_t strb);
    line_addr_t line;
    io_stash_op_t op;
    logic [IO_USER_WIDTH-1:0] user;
    if (burst.is_fixed()) return;
    line = gw_io_line_of(burst.beat_addr(n));
    for (longint unsigned a = burst.beat_addr(n); a <= burst.beat_end(n); a++)
    if (strb[a%GW_IO_BUS_BYTES]) assembly[a%GW_IO_LINE_BYTES] = 1'b1;
    if (n != burst.len && gw_io_line_of(burst.beat_addr(n + 1)) == line) return;
    if (!user_of.exists(burst.serial)) begin
      fail($sformatf("%s: data with no AWUSER recorded", burst.describe()));
      user = '0;
    end else user = user_of[burst.serial];
    op.line = line;
    op.full = assembly == '1;
    op.stash = user[IO_USER_WIDTH-1];
    op.core = int'(user[CORE_ID_WIDTH-1:0]);
    op.enabled = op.stash && ctrl_before[op.core];
    queued[int'(line[BANK_ID_WIDTH-1:0])].push_back(op);
    if (op.stash && !op.enabled) disabled_ops++;
    assembly = '0;
  endfunction

  // A write line operation granted by a bank, with the op it should carry
  function void write_granted(int b, trk_id_t entry, bank_op_e op, line_addr_t line);
    io_stash_op_t expected;
    bank_op_e expected_op;
    if (queued[b].size() == 0) begin
      fail($sformatf("bank %0d granted a write of line 0x%0h that no beat queued", b, line));
      return;
    end
    expected = queued[b].pop_front();
    if (line !== expected.line)
      fail($sformatf("bank %0d write of line 0x%0h, expected %s", b, line, describe(expected)));
    expected_op = !expected.full ? OP_IO_WRITE_PART :
        expected.enabled ? OP_IO_STASH_FULL : OP_IO_WRITE_FULL;
    if (op !== expected_op)
      fail($sformatf(
           "bank %0d %s offered as op %0d, expected %0d", b, describe(expected), op, expected_op));
    if (expected.enabled && expected.full) stash_full_ops++;
    else if (expected.enabled) stash_part_ops++;
    else if (expected.full) plain_full_ops++;
    else plain_part_ops++;
    granted[b][int'(entry)] = expected;
  endfunction

  // Sample the cycle that just ended, before the master takes its handshakes
  function void sample ();
    if (vif.rst_n !== 1'b1) begin
      reset();
      return;
    end

    foreach (hint_due[b]) begin
      hint_due[b] = next_due[b];
      hint_op[b]  = next_op[b];
      next_due[b] = 0;
    end
    check_hints();

    // Record AWUSER with the address
    if (io_vif.awvalid === 1'b1 && io_vif.awready === 1'b1) begin
      gw_tb_io_burst burst;
      burst = master.aw_q[0];
      user_of[burst.serial] = vif.awuser;
      if (vif.awuser[IO_USER_WIDTH-1]) begin
        stash_bursts++;
        if (burst.is_fixed()) fixed_stash_bursts++;
      end
    end

    if (io_vif.wvalid === 1'b1 && io_vif.wready === 1'b1)
      write_beat(master.w_q[0], master.w_beat, io_vif.wstrb);

    // Done reports before the grants, because an entry may be granted again in the cycle of its done
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_vif[b].done_valid === 1'b1 && granted[b].exists(int'(bank_vif[b].done_entry))) begin
        io_stash_op_t op;
        op = granted[b][int'(bank_vif[b].done_entry)];
        granted[b].delete(int'(bank_vif[b].done_entry));
        if (op.enabled && bank_vif[b].done_err !== 1'b1) expect_hint(b, op);
        if (op.enabled && bank_vif[b].done_err === 1'b1) stash_err_dones++;
      end
      if (bank_vif[b].adm_valid === 1'b1 && bank_vif[b].grant === 1'b1 &&
          bank_vif[b].adm.op != OP_IO_READ)
        write_granted(b, bank_vif[b].entry, bank_op_e'(bank_vif[b].adm.op), bank_vif[b].adm.addr);
    end

    ctrl_before = vif.stash_ctrl;
  endfunction

  // Drive the next cycle; AWUSER changes only when no address is held
  function void drive();
    if (vif.rst_n !== 1'b1) return;
    if (io_vif.awvalid !== 1'b1 || io_vif.awready === 1'b1) begin
      logic [IO_USER_WIDTH-1:0] user;
      user = '0;
      user[IO_USER_WIDTH-1] = $urandom_range(99) < stash_pct;
      user[CORE_ID_WIDTH-1:0] =
          CORE_ID_WIDTH'(core_pick >= 0 ? core_pick : $urandom_range(NUM_CORES - 1));
      vif.awuser <= user;
    end
    if (ctrl_flip_pct > 0 && $urandom_range(99) < ctrl_flip_pct) begin
      vif.stash_ctrl <= NUM_CORES'($urandom);
      ctrl_changes++;
    end
  endfunction

  // Nothing may be left queued or due once the port is idle
  function void check_idle(string name);
    foreach (queued[b])
    if (queued[b].size() > 0)
      fail($sformatf(
           "%s: bank %0d never granted %0d queued writes, first %s",
           name,
           b,
           queued[b].size(),
           describe(
               queued[b][0]
           )
           ));
  endfunction

  function void summary();
    $display(
        "io_port: %0d stash bursts (%0d FIXED), %0d stash full and %0d stash partial ops, %0d plain full and %0d plain partial, %0d with the target disabled",
        stash_bursts, fixed_stash_bursts, stash_full_ops, stash_part_ops, plain_full_ops,
        plain_part_ops, disabled_ops);
    $display(
        "io_port: %0d hints checked, %0d stash dones with error and no hint, %0d STASH_CTRL changes under traffic",
        hints_seen, stash_err_dones, ctrl_changes);
  endfunction
endclass
