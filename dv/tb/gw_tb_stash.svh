// Stash hint checks

class gw_tb_stash;
  gw_tb_model model;

  // A STASH_CTRL write applies to line operations queued from the third
  // cycle after its access phase. The APB and W handshakes are stamped by
  // the same sample of the ports, so their distance in cycles is exact.
  localparam int CTRL_DELAY = 3;

  typedef struct {
    longint cycle;
    logic [NUM_CORES-1:0] value;
  } ctrl_write_t;

  // Stash line operations by target and line
  typedef struct {
    gw_tb_io_burst burst;
    int piece;
  } stash_op_t;

  bit used;
  ctrl_write_t ctrl_log[$];
  stash_op_t ops[int][line_addr_t][$];

  // Counts since reset or the last rebase
  longint hints_seen;
  longint hints_core[NUM_CORES];
  longint ops_sure;
  longint ops_maybe;
  bit sent_cleared;
  bit dropped_cleared;

  // Counts over the whole test
  longint stash_bursts;
  longint stash_pieces;
  longint ctrl_writes;
  longint hints_total;
  longint hints_late;

  function new(gw_tb_model model);
    this.model = model;
    reset(0);
  endfunction

  // Forget everything at reset
  function void reset(longint cycle);
    ctrl_write_t w;
    ctrl_log.delete();
    w.cycle = cycle;
    w.value = '0;
    ctrl_log.push_back(w);
    ops.delete();
    rebase();
  endfunction

  // Restart the counts
  function void rebase();
    hints_seen = 0;
    foreach (hints_core[c]) hints_core[c] = 0;
    ops_sure = 0;
    ops_maybe = 0;
    sent_cleared = 0;
    dropped_cleared = 0;
  endfunction

  // Find STASH_CTRL at a cycle
  function logic [NUM_CORES-1:0] value_at(longint t);
    logic [NUM_CORES-1:0] v;
    v = ctrl_log[0].value;
    foreach (ctrl_log[i]) if (ctrl_log[i].cycle <= t) v = ctrl_log[i].value;
    return v;
  endfunction

  // Check a target in every value a line operation can take. It is queued no
  // earlier than the last W beat of its line (from) and before the event that
  // shows it was performed (to).
  function void window(int target, longint from, longint to, output bit any, output bit all);
    logic [NUM_CORES-1:0] v;
    v = value_at(from - CTRL_DELAY);
    any = v[target];
    all = v[target];
    foreach (ctrl_log[i])
      if (ctrl_log[i].cycle > from - CTRL_DELAY && ctrl_log[i].cycle < to - CTRL_DELAY) begin
        any |= ctrl_log[i].value[target];
        all &= ctrl_log[i].value[target];
      end
  endfunction

  // Watch STASH_CTRL writes and counter clears
  function void apb_sample(virtual gw_tb_apb_if vif, longint cycle);
    if (vif.psel !== 1'b1 || vif.penable !== 1'b1 || vif.pready !== 1'b1 || vif.pwrite !== 1'b1) return;
    if (vif.pslverr === 1'b1 || vif.pstrb !== 4'hF) return;
    case (vif.paddr)
      12'h02C: begin
        ctrl_write_t w;
        w.cycle = cycle;
        w.value = vif.pwdata[NUM_CORES-1:0];
        ctrl_log.push_back(w);
        ctrl_writes++;
        used = 1;
        `GW_TB_NOTE(model, $sformatf("stash: STASH_CTRL written 0x%02h", w.value));
      end
      12'h340: sent_cleared = 1;
      12'h344: dropped_cleared = 1;
      default: ;
    endcase
  endfunction

  function bit is_stash(gw_tb_io_burst b);
    return b.write && b.user[IO_USER_WIDTH-1] && !b.is_fixed();
  endfunction

  function int target_of(gw_tb_io_burst b);
    return int'(b.user[IO_USER_WIDTH-2:0]);
  endfunction

  // Find the last W beat of a piece
  function longint piece_done(gw_tb_io_burst b, line_addr_t a, int piece);
    if (!b.piece_end.exists(a) || b.piece_end[a].size() <= piece) return -1;
    return b.piece_end[a][piece];
  endfunction

  // Queue the line operations of a stash burst
  function void write_accepted(gw_tb_io_burst b);
    if (!b.write || !b.user[IO_USER_WIDTH-1]) return;
    used = 1;
    if (b.is_fixed()) return;
    stash_bursts++;
    foreach (b.lines[i])
      for (int k = 0; k < b.pieces[b.lines[i]]; k++) begin
        stash_op_t o;
        o.burst = b;
        o.piece = k;
        ops[target_of(b)][b.lines[i]].push_back(o);
        stash_pieces++;
      end
  endfunction

  // Count the hints the line operations owe. Under SLVERR any of them may
  // have failed, so none is sure.
  function void write_answered(gw_tb_io_burst b, logic [1:0] resp);
    if (!is_stash(b)) return;
    foreach (b.lines[i])
      for (int k = 0; k < b.pieces[b.lines[i]]; k++) begin
        longint from;
        bit any, all;
        from = piece_done(b, b.lines[i], k);
        if (from < 0) from = b.accept_cycle;
        window(target_of(b), from, model.cycle, any, all);
        if (resp === AXI_RESP_OKAY && all) ops_sure++;
        else if (any) ops_maybe++;
      end
  endfunction

  // Match a hint to the oldest line operation it can belong to. Hints of one
  // line to one core leave one queue in order, so older ones are passed.
  function void hint_seen(int core, line_addr_t a);
    int match;
    bit data_in, enabled_once;
    hints_seen++;
    hints_total++;
    hints_core[core]++;
    match = -1;
    data_in = 0;
    enabled_once = 0;
    if (ops.exists(core) && ops[core].exists(a))
      for (int j = 0; j < ops[core][a].size() && match < 0; j++) begin
        longint done;
        bit any, all;
        done = piece_done(ops[core][a][j].burst, a, ops[core][a][j].piece);
        if (done < 0 || done >= model.cycle) continue;
        data_in = 1;
        window(core, done, model.cycle, any, all);
        if (any) match = j;
      end
    if (match >= 0) begin
      for (int j = 0; j <= match; j++) void'(ops[core][a].pop_front());
      if (ops[core][a].size() == 0) ops[core].delete(a);
      return;
    end
    if (!ops.exists(core) || !ops[core].exists(a))
      model.fail($sformatf("stash hint to core %0d for line 0x%0h, which no stash write to that core covers", core, a));
    else if (!data_in) begin
      hints_late++;
      model.fail($sformatf("stash hint to core %0d for line 0x%0h before the last W beat of the line's data was taken",
                           core, a));
    end else
      model.fail($sformatf("stash hint to core %0d for line 0x%0h, whose bit in STASH_CTRL was clear from the last W beat of each stash write of the line to the hint",
                           core, a));
  endfunction

  // Compare the counters with the hints
  function void check_counters(string what, logic [31:0] sent, logic [31:0] dropped);
    longint total;
    total = longint'(sent) + longint'(dropped);
    $display("stash: %s: STASH_SENT %0d, STASH_DROPPED %0d, hints received %0d, line operations that had to offer one %0d, that may have %0d more",
             what, sent, dropped, hints_seen, ops_sure, ops_maybe);
    if (!sent_cleared && longint'(sent) != hints_seen)
      model.fail($sformatf("%s: STASH_SENT reads %0d, but the cores received %0d stash hints", what, sent, hints_seen));
    if (!sent_cleared && !dropped_cleared && (total < ops_sure || total > ops_sure + ops_maybe))
      model.fail($sformatf("%s: STASH_SENT + STASH_DROPPED is %0d, expected %0d to %0d from the stash line operations performed",
                           what, total, ops_sure, ops_sure + ops_maybe));
    if (!sent_cleared && !dropped_cleared && total < hints_seen)
      model.fail($sformatf("%s: STASH_SENT + STASH_DROPPED is %0d, below the %0d hints received", what, total,
                           hints_seen));
    if (sent_cleared || dropped_cleared)
      $display("stash: %s: a counter was cleared under traffic, so only the checks of the other are made", what);
  endfunction

  function void summary();
    string s;
    if (!used) return;
    s = "";
    foreach (hints_core[c]) s = {s, $sformatf(" %0d", hints_core[c])};
    $display("stash: %0d stash bursts with %0d line operations, %0d STASH_CTRL writes, %0d hints received (per core since the last reset:%s)",
             stash_bursts, stash_pieces, ctrl_writes, hints_total, s);
  endfunction
endclass
