// Maintenance and control cases

  localparam logic [APB_ADDR_WIDTH-1:0] R_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] R_CONFIG = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] R_INIT_STATUS = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] R_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] R_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] R_CORE_PART = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] R_IO_PART = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] R_TRK_TIMEOUT = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] R_STASH_CTRL = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] R_WAY_LOCK = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] R_WAY_MASK = 12'h100;
  localparam logic [APB_ADDR_WIDTH-1:0] R_SLOT_QUOTA = 12'h120;
  localparam logic [APB_ADDR_WIDTH-1:0] R_BW_RATE = 12'h140;
  localparam logic [APB_ADDR_WIDTH-1:0] R_BW_BURST = 12'h160;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_CTRL = 12'h200;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_START_LO = 12'h204;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_START_HI = 12'h208;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_END_LO = 12'h20C;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_END_HI = 12'h210;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_SET_RANGE = 12'h214;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_WAY_RANGE = 12'h218;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_RATE = 12'h21C;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_STATUS = 12'h220;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MNT_COUNT = 12'h224;
  localparam logic [APB_ADDR_WIDTH-1:0] R_OCCUPANCY = 12'h300;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MISS_COUNT = 12'h320;
  localparam logic [APB_ADDR_WIDTH-1:0] R_STASH_SENT = 12'h340;
  localparam logic [APB_ADDR_WIDTH-1:0] R_STASH_DROPPED = 12'h344;
  localparam logic [APB_ADDR_WIDTH-1:0] R_LOCK_REPLACED = 12'h348;
  localparam logic [APB_ADDR_WIDTH-1:0] R_TAG_CORR_COUNT = 12'h400;
  localparam logic [APB_ADDR_WIDTH-1:0] R_DATA_CORR_COUNT = 12'h404;
  localparam logic [APB_ADDR_WIDTH-1:0] R_DATA_CORR_LO = 12'h408;
  localparam logic [APB_ADDR_WIDTH-1:0] R_DATA_UNCORR_LO = 12'h410;
  localparam logic [APB_ADDR_WIDTH-1:0] R_TAG_FATAL_LOC = 12'h418;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MEM_READ_LO = 12'h41C;
  localparam logic [APB_ADDR_WIDTH-1:0] R_MEM_WRITE_LO = 12'h424;
  localparam logic [APB_ADDR_WIDTH-1:0] R_PROTOCOL_INFO = 12'h42C;
  localparam logic [APB_ADDR_WIDTH-1:0] R_TIMEOUT_INFO = 12'h430;
  localparam logic [APB_ADDR_WIDTH-1:0] R_TIMEOUT_LO = 12'h434;
  localparam logic [APB_ADDR_WIDTH-1:0] R_OVERFLOW = 12'h43C;

  localparam logic [APB_DATA_WIDTH-1:0] ID_VALUE = 32'h4757_0005;

  localparam int MNT_CLEAN = 1;
  localparam int MNT_INVAL = 2;
  localparam int MNT_FLUSH = 3;
  localparam int MNT_LOAD = 4;
  localparam int MNT_STATUS_LOAD_SHORT = 2;
  localparam int RANGE_ADDR = 0;
  localparam int RANGE_SET_WAY = 1;
  localparam int RANGE_ALL = 2;

  localparam int IRQ_MEM_READ = 4;
  localparam int IRQ_MEM_WRITE = 5;
  localparam int IRQ_PROTOCOL = 6;
  localparam int IRQ_TIMEOUT = 7;
  localparam int IRQ_MNT_DONE = 8;

  typedef struct {
    int op;
    int range;
    line_addr_t first;
    line_addr_t last;
    int set_first;
    int set_last;
    int way_first;
    int way_last;
    logic [NUM_BANKS-1:0] banks;
    int interval;
    int part;
  } mnt_cmd_t;

  // Shadow of IRQ_ENABLE and the maintenance results
  logic [APB_DATA_WIDTH-1:0] irq_enable_shadow;
  longint mnt_commands;
  longint mnt_done_cycle;
  longint mnt_start_cycle;
  logic [APB_DATA_WIDTH-1:0] mnt_last_status;
  pool_t mnt_universe;

  function void ctrl_preset();
    case (cfg.test)
      "mnt_regs": begin
        cfg.log_events = 1;
        cfg.evict_permille = 0;
      end
      "mnt_directed", "mnt_flush_all": begin
        cfg.log_events = 1;
        cfg.l1_sets = 16;
        cfg.evict_permille = 0;
        cfg.snp_keep_pct = 50;
        cfg.ops_per_core = 300;
        cfg.max_cycles = 800000;
      end
      "mnt_traffic": begin
        cfg.ops_per_core = 1000;
        cfg.store_pct = 50;
        cfg.max_cycles = 1500000;
      end
      "mnt_bank_saturate": begin
        cfg.ops_per_core = 600;
        cfg.op_pct = 100;
        cfg.store_pct = 20;
        cfg.l1_sets = 16;
        cfg.evict_permille = 0;
        cfg.max_cycles = 1000000;
      end
      "ctrl_traffic": begin
        cfg.ops_per_core = 300;
        cfg.l1_sets = 16;
        cfg.store_pct = 40;
        cfg.max_cycles = 1500000;
        cfg.log_events = 1;
      end
      "ctrl_counters": begin
        cfg.log_events = 1;
        cfg.evict_permille = 0;
        cfg.l1_sets = 16;
        cfg.max_cycles = 800000;
      end
      "ctrl_readback": cfg.max_errors = 1000;
      "ctrl_errors": begin
        cfg.log_events = 1;
        cfg.evict_permille = 0;
        cfg.active = 8'h7F;
        cfg.max_cycles = 800000;
      end
      default: ;
    endcase
  endfunction

  task run_ctrl(output bit known);
    known = 1;
    case (cfg.test)
      "mnt_regs": test_mnt_regs();
      "mnt_directed": test_mnt_directed();
      "mnt_traffic": test_mnt_traffic();
      "mnt_flush_all": test_mnt_flush_all();
      "mnt_bank_saturate": test_mnt_bank_saturate();
      "ctrl_traffic": test_ctrl_traffic();
      "ctrl_counters": test_ctrl_counters();
      "ctrl_errors": test_ctrl_errors();
      "ctrl_readback": test_ctrl_readback();
      default: known = 0;
    endcase
  endtask

  // APB accesses that must be taken, refused, or read
  task automatic wr(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] value);
    logic [APB_DATA_WIDTH-1:0] rdata;
    bit ready, slverr;
    apb.transfer(1, addr, value, rdata, ready, slverr);
    if (!ready) model.fail($sformatf("APB write of 0x%03h: no PREADY", addr));
    else if (slverr) model.fail($sformatf("APB write of 0x%08h to 0x%03h refused with PSLVERR", value, addr));
  endtask

  task automatic rd(logic [APB_ADDR_WIDTH-1:0] addr, output logic [APB_DATA_WIDTH-1:0] value);
    bit ready, slverr;
    apb.transfer(0, addr, '0, value, ready, slverr);
    if (!ready) model.fail($sformatf("APB read of 0x%03h: no PREADY", addr));
    else if (slverr) model.fail($sformatf("APB read of 0x%03h answered PSLVERR", addr));
  endtask

  task automatic wr_refused(logic [APB_ADDR_WIDTH-1:0] addr, logic [APB_DATA_WIDTH-1:0] value,
                            string why);
    logic [APB_DATA_WIDTH-1:0] value_before, value_after, rdata;
    bit ready, slverr;
    rd(addr, value_before);
    apb.transfer(1, addr, value, rdata, ready, slverr);
    if (!ready) model.fail($sformatf("APB write of 0x%03h: no PREADY", addr));
    else if (!slverr)
      model.fail($sformatf("write of 0x%08h to 0x%03h taken, expected PSLVERR (%s)", value, addr, why));
    rd(addr, value_after);
    if (value_after !== value_before)
      model.fail($sformatf("refused write to 0x%03h changed it from 0x%08h to 0x%08h (%s)", addr, value_before,
                           value_after, why));
  endtask

  // A random PF_CTRLp value: taken with EN set and DISTANCE up to
  // max_distance, taken with EN clear, or refused for DEGREE or DISTANCE
  function logic [APB_DATA_WIDTH-1:0] pf_random_value(int max_distance, int refused_pct = 0, int off_pct = 0);
    logic [APB_DATA_WIDTH-1:0] v;
    int pick;
    v = '0;
    v[1] = 1'($urandom_range(1));
    v[6:4] = 3'($urandom_range(1, 4));
    v[13:8] = 6'($urandom_range(1, max_distance));
    v[0] = 1'b1;
    pick = $urandom_range(99);
    if (pick < refused_pct) begin
      if ($urandom_range(1)) v[6:4] = $urandom_range(1) ? 3'd0 : 3'($urandom_range(5, 7));
      else v[13:8] = $urandom_range(1) ? 6'd0 : 6'($urandom_range(33, 63));
    end else if (pick < refused_pct + off_pct) begin
      v[0] = 1'b0;
      v[6:4] = 3'($urandom);
      v[13:8] = 6'($urandom);
    end
    if ($urandom_range(3) == 0) v = v | (32'($urandom) & ~32'h0000_3F73);
    return v;
  endfunction

  task automatic set_irq_enable(logic [APB_DATA_WIDTH-1:0] value);
    irq_enable_shadow = value;
    wr(R_IRQ_ENABLE, value);
  endtask

  function logic [APB_DATA_WIDTH-1:0] addr_lo(line_addr_t a);
    return {a[25:0], 6'b0};
  endfunction

  function logic [APB_DATA_WIDTH-1:0] addr_hi(line_addr_t a);
    return 32'(a[LINE_ADDR_WIDTH-1:26]);
  endfunction

  // Read an address log pair back as a line address
  task automatic rd_addr_log(logic [APB_ADDR_WIDTH-1:0] lo_reg, output line_addr_t a);
    logic [APB_DATA_WIDTH-1:0] lo, hi;
    rd(lo_reg, lo);
    rd(lo_reg + 12'h4, hi);
    if (lo[5:0] != 0) model.fail($sformatf("address log 0x%03h reads 0x%08h, bits 5:0 must read zero", lo_reg, lo));
    if (hi[31:8] != 0) model.fail($sformatf("address log 0x%03h reads 0x%08h, bits 31:8 must read zero", lo_reg + 12'h4, hi));
    a = {hi[7:0], lo[31:6]};
  endtask

  // Set of a line in a cache of cfg.sets sets
  function int set_of(line_addr_t a);
    return line_set(a) % cfg.sets;
  endfunction

  function int mnt_expected_count(mnt_cmd_t m);
    case (m.range)
      RANGE_ADDR: return int'(m.last - m.first) + 1;
      RANGE_SET_WAY: return (m.set_last - m.set_first + 1) * (m.way_last - m.way_first + 1) * $countones(m.banks);
      default: return cfg.sets * WAYS * NUM_BANKS;
    endcase
  endfunction

  // A line the command reaches, in whichever way the line sits when the
  // way range covers all ways
  function bit mnt_covers(mnt_cmd_t m, line_addr_t a);
    case (m.range)
      RANGE_ADDR: return a >= m.first && a <= m.last;
      RANGE_SET_WAY:
        return m.banks[line_bank(a)] && set_of(a) >= m.set_first && set_of(a) <= m.set_last;
      default: return 1;
    endcase
  endfunction

  function bit mnt_exact(mnt_cmd_t m);
    return m.range != RANGE_SET_WAY || (m.way_first == 0 && m.way_last == WAYS - 1);
  endfunction

  function string mnt_name(mnt_cmd_t m);
    string op, range;
    op = m.op == MNT_CLEAN ? "Clean" : m.op == MNT_INVAL ? "Invalidate" : m.op == MNT_FLUSH ? "Flush"
      : $sformatf("Load into partition %0d", m.part);
    case (m.range)
      RANGE_ADDR: range = $sformatf("lines 0x%0h to 0x%0h", m.first, m.last);
      RANGE_SET_WAY: range = $sformatf("sets %0d to %0d, ways %0d to %0d, banks 0x%0h", m.set_first,
                                       m.set_last, m.way_first, m.way_last, m.banks);
      default: range = "whole cache";
    endcase
    return $sformatf("%s of %s, interval %0d", op, range, m.interval);
  endfunction

  // Program the range registers and start
  task automatic mnt_program(mnt_cmd_t m);
    wr(R_MNT_RATE, 32'(m.interval));
    case (m.range)
      RANGE_ADDR: begin
        wr(R_MNT_START_LO, addr_lo(m.first));
        wr(R_MNT_START_HI, addr_hi(m.first));
        wr(R_MNT_END_LO, addr_lo(m.last));
        wr(R_MNT_END_HI, addr_hi(m.last));
      end
      RANGE_SET_WAY: begin
        wr(R_MNT_SET_RANGE, {7'b0, 9'(m.set_last), 7'b0, 9'(m.set_first)});
        wr(R_MNT_WAY_RANGE, {12'b0, 4'(m.banks), 4'b0, 4'(m.way_last), 4'b0, 4'(m.way_first)});
      end
      default: ;
    endcase
  endtask

  function logic [APB_DATA_WIDTH-1:0] mnt_ctrl_word(int op, int range, bit start, int part = 0);
    return {start, 20'b0, 3'(part), 2'b0, 2'(range), 1'b0, 3'(op)};
  endfunction

  // Run one command to completion and check its status, count, interrupt and
  // completion order. The interrupt must be enabled for MNT_DONE only.
  task automatic mnt_run(mnt_cmd_t m, output bit completed);
    line_addr_t owed[$];
    logic [APB_DATA_WIDTH-1:0] status, count, irq_status;
    longint limit, t_start, t_done, last_b;
    int expected;

    expected = mnt_expected_count(m);

    // Note the lines whose dirty data the command must write
    if (m.op != MNT_INVAL && m.op != MNT_LOAD && mnt_exact(m))
      foreach (model.golden[a]) if (mnt_covers(m, a) && !model.discard_open.exists(a)) owed.push_back(a);

    // Open the discard window of every line an Invalidate can reach, those
    // first stored while it runs included
    if (m.op == MNT_INVAL) begin
      foreach (model.golden[a]) if (mnt_covers(m, a)) model.open_discard(a);
      foreach (mnt_universe[i]) if (mnt_covers(m, mnt_universe[i])) model.open_discard(mnt_universe[i]);
    end

    // Mark the lines a Clean can write while I/O writes change them
    if (m.op == MNT_CLEAN) begin
      foreach (model.golden[a]) if (mnt_covers(m, a)) model.clean_open[a] = model.cycle;
      foreach (mnt_universe[i]) if (mnt_covers(m, mnt_universe[i])) model.clean_open[mnt_universe[i]] = model.cycle;
    end

    mnt_program(m);
    t_start = model.cycle;
    mnt_start_cycle = t_start;
    wr(R_MNT_CTRL, mnt_ctrl_word(m.op, m.range, 1, m.part));
    mnt_commands++;
    $display("tb: [%0d] maintenance %0d started: %s, %0d line operations expected", model.cycle,
             mnt_commands, mnt_name(m), expected);

    // Wait for MNT_DONE on the interrupt
    limit = model.cycle + 30000 + longint'(expected) * longint'(m.interval > 0 ? m.interval : 1) * 4;
    completed = 0;
    while (model.cycle < limit) begin
      next_cycle();
      if (apb_vif.irq === 1'b1) begin
        completed = 1;
        break;
      end
    end
    t_done = model.cycle;
    mnt_done_cycle = t_done;
    if (m.op == MNT_INVAL) model.close_discards();
    if (m.op == MNT_CLEAN) model.clean_open.delete();
    if (!completed) begin
      model.fail($sformatf("maintenance %s: no MNT_DONE interrupt within %0d cycles", mnt_name(m),
                           limit - t_start));
      return;
    end

    // Check that every owed line is in memory with its write response in
    last_b = -1;
    foreach (owed[i]) begin
      line_addr_t a;
      a = owed[i];
      if (!model.last_store.exists(a) || model.last_store[a] >= t_start || model.loss_open.exists(a)
          || model.io_pending.exists(a))
        continue;
      foreach (mem[p]) if (mem[p].b_done.exists(a) && mem[p].b_done[a] > last_b) last_b = mem[p].b_done[a];
      foreach (mem[p])
        if (mem[p].writes_open.exists(a))
          model.fail($sformatf("maintenance %s: done at cycle %0d while the write of line 0x%0h waits for its response",
                               mnt_name(m), t_done, a));
      if (gw_tb_mem::read_line(a) !== model.value_of(a) && !mnt_older_value_allowed(a))
        model.fail($sformatf("maintenance %s: done at cycle %0d, memory lacks the dirty data of line 0x%0h (last store at cycle %0d)",
                             mnt_name(m), t_done, a, model.last_store[a]));
    end

    // Settle covered lines stored before the start, now equal to memory
    if (m.op != MNT_INVAL && m.op != MNT_LOAD && mnt_exact(m))
      foreach (model.discard_open[a])
        if (mnt_covers(m, a) && (!model.last_store.exists(a) || model.last_store[a] < t_start)
            && !model.loss_open.exists(a)) begin
          model.golden[a] = gw_tb_mem::read_line(a);
          model.close_copy(a);
        end

    // Check status, count and the interrupt
    rd(R_MNT_STATUS, status);
    rd(R_MNT_COUNT, count);
    rd(R_IRQ_STATUS, irq_status);
    mnt_last_status = status;
    if (status[1:0] != 2'b10)
      model.fail($sformatf("maintenance %s: MNT_STATUS 0x%08h after MNT_DONE, expected BUSY clear and DONE set",
                           mnt_name(m), status));
    if (count != 32'(expected))
      model.fail($sformatf("maintenance %s: MNT_COUNT %0d, expected %0d line operations", mnt_name(m),
                           count, expected));
    if (!irq_status[IRQ_MNT_DONE])
      model.fail($sformatf("maintenance %s: IRQ_STATUS 0x%08h without MNT_DONE", mnt_name(m), irq_status));
    if (t_done - t_start < longint'(expected - 1) * longint'(m.interval > 1 ? m.interval : 1))
      model.fail($sformatf("maintenance %s: %0d line operations took %0d cycles, below the interval of %0d",
                           mnt_name(m), expected, t_done - t_start, m.interval));
    wr(R_IRQ_STATUS, 32'(1) << IRQ_MNT_DONE);
    wait_cycles(3);
    if (apb_vif.irq !== 1'b0)
      model.fail($sformatf("maintenance %s: o_irq still high after MNT_DONE was cleared", mnt_name(m)));
    $display("tb: [%0d] maintenance %0d done after %0d cycles, %0d line operations, %0d owed lines checked%s",
             model.cycle, mnt_commands, t_done - t_start, count, owed.size(),
             last_b > t_start ? $sformatf(", the last of their write responses %0d cycles before MNT_DONE was seen",
                                          t_done - last_b) : "");
  endtask

  // Memory may hold a value that the scoreboard keeps beside the newest one,
  // such as the value without a partial I/O write answered SLVERR, which can
  // have failed on a refill error and so left the line absent and clean
  function bit mnt_older_value_allowed(line_addr_t a);
    if (!model.alt_values.exists(a)) return 0;
    foreach (model.alt_values[a][i]) if (model.alt_values[a][i] === gw_tb_mem::read_line(a)) return 1;
    return 0;
  endfunction

  // Every line ever stored is in memory; called after a whole-cache Flush
  // with no traffic, which also settles every open discard window
  function void check_memory_holds_all(string what);
    int n;
    n = 0;
    foreach (model.golden[a]) begin
      if (model.discard_open.exists(a)) begin
        model.golden[a] = gw_tb_mem::read_line(a);
        model.discard_open.delete(a);
        continue;
      end
      n++;
      if (gw_tb_mem::read_line(a) !== model.golden[a])
        model.fail($sformatf("%s: memory lacks the latest data of line 0x%0h after a whole-cache Flush",
                             what, a));
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      line_addr_t a;
      if (model.l1[c].first(a))
        do model.fail($sformatf("%s: core %0d still holds line 0x%0h after a whole-cache Flush", what, c, a));
        while (model.l1[c].next(a));
    end
    $display("tb: %0d written lines checked in memory after the whole-cache Flush", n);
  endfunction

  task automatic check_occupancy_zero(string what);
    logic [APB_DATA_WIDTH-1:0] v;
    for (int p = 0; p < NUM_PARTS; p++) begin
      rd(R_OCCUPANCY + 12'(4 * p), v);
      if (v != 0) model.fail($sformatf("%s: OCCUPANCY%0d reads %0d with the cache empty", what, p, v));
    end
  endtask

  // Load every line once from some core and let the scoreboard check it
  task automatic reload_all(pool_t lines);
    foreach (lines[i]) begin
      op(i % NUM_CORES, OP_LOAD, lines[i]);
      if (i % 32 == 31) wait_idle();
    end
    wait_idle();
    foreach (lines[i]) op(i % NUM_CORES, OP_EVICT, lines[i]);
    wait_idle();
  endtask

  function mnt_cmd_t mnt_addr_cmd(int op, line_addr_t first, line_addr_t last, int interval = 1);
    mnt_cmd_t m;
    m.op = op;
    m.range = RANGE_ADDR;
    m.first = first;
    m.last = last;
    m.set_first = 0;
    m.set_last = 0;
    m.way_first = 0;
    m.way_last = WAYS - 1;
    m.banks = '0;
    m.interval = interval;
    m.part = 0;
    return m;
  endfunction

  function mnt_cmd_t mnt_sw_cmd(int op, int set_first, int set_last, int way_first, int way_last,
                                logic [NUM_BANKS-1:0] banks, int interval = 1);
    mnt_cmd_t m;
    m = mnt_addr_cmd(op, '0, '0, interval);
    m.range = RANGE_SET_WAY;
    m.set_first = set_first;
    m.set_last = set_last;
    m.way_first = way_first;
    m.way_last = way_last;
    m.banks = banks;
    return m;
  endfunction

  function mnt_cmd_t mnt_all_cmd(int op, int interval = 1);
    mnt_cmd_t m;
    m = mnt_addr_cmd(op, '0, '0, interval);
    m.range = RANGE_ALL;
    return m;
  endfunction

  `include "gw_tb_ctrl_mnt.svh"
  `include "gw_tb_ctrl_part.svh"
  `include "gw_tb_ctrl_err.svh"
  `include "gw_tb_ctrl_readback.svh"
  `include "gw_tb_lock.svh"
