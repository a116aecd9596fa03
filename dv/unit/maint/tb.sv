// Maintenance engine unit test

module tb;
  import gw_pkg::*;

  localparam int SETS = 16;
  localparam int SET_BITS = $clog2(SETS);
  localparam int MNT_INTERVAL_WIDTH = 16;
  localparam int BANK_ENTRIES = TRK_POOL_SIZE;
  localparam longint WATCHDOG_CYCLES = 400_000;
  // Cycles the engine may take to report completion once it is due
  localparam int DONE_SLACK = 6;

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
  } cmd_t;

  typedef struct {
    int bank;
    bank_op_e op;
    line_addr_t addr;
    logic by_way;
    int way;
  } line_op_t;

  logic                                                   clk;
  logic                                                   rst_n;
  logic                                                   start;
  logic       [      MNT_OP_WIDTH-1:0]                    op;
  logic       [                   1:0]                    range;
  line_addr_t                                             addr_start;
  line_addr_t                                             addr_end;
  logic       [      MAX_SET_BITS-1:0]                    set_first;
  logic       [      MAX_SET_BITS-1:0]                    set_last;
  logic       [      WAY_ID_WIDTH-1:0]                    way_first;
  logic       [      WAY_ID_WIDTH-1:0]                    way_last;
  logic       [         NUM_BANKS-1:0]                    banks;
  logic       [MNT_INTERVAL_WIDTH-1:0]                    interval;
  logic                                                   issue;
  logic                                                   done;
  logic                                                   short_out;
  logic       [         NUM_BANKS-1:0]                    adm_valid;
  adm_msg_t                                               adm;
  logic       [         NUM_BANKS-1:0]                    adm_grant;
  logic       [         NUM_BANKS-1:0]                    line_done;
  logic       [         NUM_BANKS-1:0]                    line_short;
  logic       [         NUM_BANKS-1:0]                    wb_slot_alloc;
  logic       [         NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] wb_slot_id;
  logic       [         NUM_BANKS-1:0]                    wb_commit_valid;
  logic       [         NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] wb_commit_slot;
  logic       [         NUM_BANKS-1:0]                    wb_commit_drop;
  logic       [         NUM_BANKS-1:0]                    wb_resp_valid;
  logic       [         NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] wb_resp_slot;

  gw_maint #(
      .SETS              (SETS),
      .MNT_INTERVAL_WIDTH(MNT_INTERVAL_WIDTH)
  ) dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_op             (op),
      .i_range          (range),
      .i_addr_start     (addr_start),
      .i_addr_end       (addr_end),
      .i_set_first      (set_first),
      .i_set_last       (set_last),
      .i_way_first      (way_first),
      .i_way_last       (way_last),
      .i_banks          (banks),
      .i_interval       (interval),
      .o_issue          (issue),
      .o_done           (done),
      .o_short          (short_out),
      .o_adm_valid      (adm_valid),
      .o_adm            (adm),
      .i_adm_grant      (adm_grant),
      .i_line_done      (line_done),
      .i_line_short     (line_short),
      .i_wb_slot_alloc  (wb_slot_alloc),
      .i_wb_slot_id     (wb_slot_id),
      .i_wb_commit_valid(wb_commit_valid),
      .i_wb_commit_slot (wb_commit_slot),
      .i_wb_commit_drop (wb_commit_drop),
      .i_wb_resp_valid  (wb_resp_valid),
      .i_wb_resp_slot   (wb_resp_slot)
  );

  // Clock and watchdog
  longint cycle;
  int     errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "maint: TEST FAILED: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("maint: [%0d] %s", cycle, msg);
    if (errors > 20) $fatal(1, "maint: TEST FAILED: too many errors");
  endfunction

  // ---------------------------------------------------------------------
  // Bank and writeback buffer models

  // Behaviour knobs of the current command
  int grant_percent;
  int wb_percent;
  int traffic_percent;
  int resp_delay_max;
  int short_percent;

  // Line operations of the command, in the order the engine must send them
  line_op_t expected[$];
  int       granted;
  longint   last_grant;
  int       cur_interval;

  // Per bank: operations in the tracker, and open writeback slots with the
  // cycle their response or drop is due
  longint   op_end[NUM_BANKS][$];
  bit       slot_open[NUM_BANKS][WB_BUF_LINES];
  longint   slot_due[NUM_BANKS][WB_BUF_LINES];
  bit       slot_drop[NUM_BANKS][WB_BUF_LINES];
  bit       slot_owed[NUM_BANKS][WB_BUF_LINES];
  // Slots the engine may also wait for: those allocated in the few cycles
  // before the engine sees the last line operation end
  bit       slot_may[NUM_BANKS][WB_BUF_LINES];
  longint   last_end;
  int       ops_in_flight;
  longint   due_cycle;
  bit       cmd_writes;
  bit       cmd_load;
  int       shorts_sent;
  int       lines_short;
  int       shorts_seen;
  bit       cmd_running;
  longint   done_seen;

  function automatic int free_slot(int b);
    int list[$];
    for (int s = 0; s < WB_BUF_LINES; s++) if (!slot_open[b][s]) list.push_back(s);
    if (list.size() == 0) return -1;
    return list[$urandom_range(list.size() - 1)];
  endfunction

  function automatic bit owed_any();
    for (int b = 0; b < NUM_BANKS; b++)
      for (int s = 0; s < WB_BUF_LINES; s++) if (slot_owed[b][s]) return 1;
    return 0;
  endfunction

  function automatic bit may_any();
    for (int b = 0; b < NUM_BANKS; b++)
      for (int s = 0; s < WB_BUF_LINES; s++) if (slot_may[b][s]) return 1;
    return 0;
  endfunction

  // Drive the bank side for one cycle, from the state before the edge
  always @(posedge clk) begin
    if (!rst_n) begin
      adm_grant       <= '0;
      line_done       <= '0;
      line_short      <= '0;
      wb_slot_alloc   <= '0;
      wb_commit_valid <= '0;
      wb_commit_drop  <= '0;
      wb_resp_valid   <= '0;

      // Drop the command and the bank's work on the edge that resets the
      // engine. Clearing them from the test sequence instead races with the
      // checkers and this block on the edge that asserts reset.
      cmd_running = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        op_end[b].delete();
        for (int s = 0; s < WB_BUF_LINES; s++) begin
          slot_open[b][s] = 0;
          slot_owed[b][s] = 0;
          slot_may[b][s]  = 0;
        end
      end
      ops_in_flight = 0;
    end else begin
      logic [NUM_BANKS-1:0] grant_nxt;
      logic [NUM_BANKS-1:0] done_nxt;
      logic [NUM_BANKS-1:0] short_nxt;
      logic [NUM_BANKS-1:0] alloc_nxt;
      logic [NUM_BANKS-1:0] commit_nxt;
      logic [NUM_BANKS-1:0] drop_nxt;
      logic [NUM_BANKS-1:0] resp_nxt;
      logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] alloc_id;
      logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] commit_id;
      logic [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] resp_id;
      grant_nxt  = '0;
      done_nxt   = '0;
      short_nxt  = '0;
      alloc_nxt  = '0;
      commit_nxt = '0;
      drop_nxt   = '0;
      resp_nxt   = '0;
      alloc_id   = '0;
      commit_id  = '0;
      resp_id    = '0;

      // Take the grant the engine saw in this cycle
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (adm_grant[b]) begin
          int s;
          check_grant(b);
          op_end[b].push_back(cycle + $urandom_range(40, 3));
          ops_in_flight++;
          if (cmd_writes && $urandom_range(99) < wb_percent) begin
            s = free_slot(b);
            if (s >= 0) begin
              alloc_nxt[b] = 1'b1;
              alloc_id[b]  = WB_SLOT_WIDTH'(s);
            end
          end
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        // End one operation whose time has come
        if (op_end[b].size() > 0 && op_end[b][0] <= cycle) begin
          void'(op_end[b].pop_front());
          done_nxt[b] = 1'b1;
          if (cmd_load && $urandom_range(99) < short_percent) begin
            short_nxt[b] = 1'b1;
            lines_short++;
          end
          ops_in_flight--;
          if (ops_in_flight == 0 && granted == expected.size() && cmd_running) begin
            // Slots still open are owed
            for (int bb = 0; bb < NUM_BANKS; bb++)
              for (int s = 0; s < WB_BUF_LINES; s++) begin
                slot_owed[bb][s] = cmd_writes && slot_open[bb][s] && slot_due[bb][s] > cycle;
                slot_may[bb][s]  = slot_owed[bb][s];
              end
            due_cycle = cycle + 1;
            last_end  = cycle;
          end
        end

        // Background writebacks of other traffic
        if (!alloc_nxt[b] && $urandom_range(99) < traffic_percent) begin
          int s;
          s = free_slot(b);
          if (s >= 0) begin
            alloc_nxt[b] = 1'b1;
            alloc_id[b]  = WB_SLOT_WIDTH'(s);
          end
        end

        // Answer or drop one due slot
        for (int s = 0; s < WB_BUF_LINES; s++) begin
          if (!resp_nxt[b] && !commit_nxt[b] && slot_open[b][s] && slot_due[b][s] <= cycle) begin
            if (slot_drop[b][s]) begin
              commit_nxt[b] = 1'b1;
              drop_nxt[b]   = 1'b1;
              commit_id[b]  = WB_SLOT_WIDTH'(s);
            end else begin
              resp_nxt[b] = 1'b1;
              resp_id[b]  = WB_SLOT_WIDTH'(s);
            end
            slot_open[b][s] = 1'b0;
            slot_owed[b][s] = 1'b0;
            slot_may[b][s]  = 1'b0;
          end
        end
      end

      // Record the allocations of this cycle
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (alloc_nxt[b]) begin
          slot_open[b][alloc_id[b]] = 1'b1;
          slot_due[b][alloc_id[b]]  = cycle + 2 + $urandom_range(resp_delay_max);
          slot_drop[b][alloc_id[b]] = $urandom_range(9) == 0;
          if (cmd_writes && due_cycle >= 0 && cycle - last_end <= 3) begin
            slot_may[b][alloc_id[b]] = 1'b1;
          end
        end
      end

      // Grant next cycle's requests at random, up to the pool size
      for (int b = 0; b < NUM_BANKS; b++) begin
        grant_nxt[b] = adm_valid[b] && !adm_grant[b] && op_end[b].size() < BANK_ENTRIES &&
            $urandom_range(99) < grant_percent;
      end

      adm_grant       <= grant_nxt;
      line_done       <= done_nxt;
      line_short      <= short_nxt;
      if (short_nxt != '0) shorts_sent++;
      wb_slot_alloc   <= alloc_nxt;
      wb_slot_id      <= alloc_id;
      wb_commit_valid <= commit_nxt;
      wb_commit_slot  <= commit_id;
      wb_commit_drop  <= drop_nxt;
      wb_resp_valid   <= resp_nxt;
      wb_resp_slot    <= resp_id;
    end
  end

  // The grant is driven from a registered decision, so it holds only if the
  // engine still asks; the engine must keep asking until granted
  always @(posedge clk) begin
    if (rst_n && (adm_grant & ~adm_valid) != '0) begin
      fail($sformatf("request withdrawn before its grant, valid %b grant %b", adm_valid, adm_grant));
    end
  end

  function automatic void check_grant(int b);
    line_op_t e;
    if (granted >= expected.size()) begin
      fail($sformatf("grant in bank %0d beyond the %0d expected line operations", b, expected.size()));
      return;
    end
    e = expected[granted];
    if (e.bank != b || e.op != adm.op || e.addr != adm.addr || e.by_way != adm.by_way ||
        (e.by_way && e.way != int'(adm.way))) begin
      fail($sformatf(
           "line operation %0d: got bank %0d %s addr 0x%0h by_way %0d way %0d, expected bank %0d %s addr 0x%0h by_way %0d way %0d",
           granted, b, adm.op.name(), adm.addr, adm.by_way, adm.way, e.bank, e.op.name(), e.addr,
           e.by_way, e.way));
    end
    if (granted > 0 && cycle - last_grant < longint'(cur_interval)) begin
      fail($sformatf("line operations %0d cycles apart, interval %0d", cycle - last_grant,
                     cur_interval));
    end
    granted++;
    last_grant = cycle;
  endfunction

  // Check completion against the completion rule, and that the short reports
  // of each cycle were passed on as one, before completion
  always @(posedge clk) begin
    if (rst_n && short_out) begin
      if (!cmd_running) fail("short report with no command running");
      shorts_seen++;
    end
    if (rst_n && done) begin
      if (shorts_seen != shorts_sent) begin
        fail($sformatf("done after %0d short reports, the banks sent %0d", shorts_seen,
                       shorts_sent));
      end
      if (!cmd_running) fail("MNT done without a command");
      else if (due_cycle < 0) fail("done before the last line operation ended");
      else if (owed_any()) fail("done while a writeback open at the last line end awaits its response");
      done_seen = cycle;
      cmd_running = 0;
    end
    if (rst_n && cmd_running && due_cycle >= 0 && !may_any()) begin
      if (cycle - due_cycle > DONE_SLACK && done_seen < 0) begin
        fail($sformatf("completion due at cycle %0d not reported", due_cycle));
        cmd_running = 0;
      end
    end else if (rst_n && cmd_running && due_cycle >= 0 && may_any()) begin
      due_cycle = cycle;
    end
  end

  // ---------------------------------------------------------------------
  // Commands

  function automatic bank_op_e op_of(int code);
    case (code)
      1: return OP_MNT_CLEAN;
      2: return OP_MNT_INVAL;
      3: return OP_MNT_FLUSH;
      default: return OP_MNT_LOAD;
    endcase
  endfunction

  function automatic line_addr_t way_addr(int set, int bank);
    line_addr_t a;
    a = '0;
    for (int b = 0; b < SET_BITS; b++) a[BANK_ID_WIDTH+b] = 1'((set >> b) & 1);
    a[BANK_ID_WIDTH-1:0] = BANK_ID_WIDTH'((bank + 1) % NUM_BANKS);
    return a;
  endfunction

  function automatic void build_expected(cmd_t c);
    line_op_t e;
    expected.delete();
    if (c.range == 0) begin
      line_addr_t a;
      a = c.first;
      forever begin
        e.bank = int'(a[BANK_ID_WIDTH-1:0]);
        e.op = op_of(c.op);
        e.addr = a;
        e.by_way = 1'b0;
        e.way = 0;
        expected.push_back(e);
        if (a == c.last) break;
        a++;
      end
    end else begin
      int sf, sl, wf, wl;
      logic [NUM_BANKS-1:0] bm;
      sf = c.range == 2 ? 0 : c.set_first;
      sl = c.range == 2 ? SETS - 1 : c.set_last;
      wf = c.range == 2 ? 0 : c.way_first;
      wl = c.range == 2 ? WAYS - 1 : c.way_last;
      bm = c.range == 2 ? '1 : c.banks;
      for (int s = sf; s <= sl; s++)
        for (int w = wf; w <= wl; w++)
          for (int b = 0; b < NUM_BANKS; b++)
            if (bm[b]) begin
              e.bank = b;
              e.op = op_of(c.op);
              e.addr = way_addr(s, b);
              e.by_way = 1'b1;
              e.way = w;
              expected.push_back(e);
            end
    end
  endfunction

  // Count issue pulses
  int issues;

  always @(posedge clk) begin
    if (rst_n && issue) issues <= issues + 1;
  end

  // Check that every issue pulse belongs to a running command
  always @(posedge clk) begin
    if (rst_n && issue && !cmd_running) fail("issue pulse with no command running");
  end

  task automatic run_cmd(cmd_t c, string what);
    longint t0;
    build_expected(c);
    granted = 0;
    ops_in_flight = 0;
    due_cycle = -1;
    done_seen = -1;
    cmd_writes = c.op != 2;
    cmd_load = c.op == 4;
    shorts_sent = 0;
    shorts_seen = 0;
    lines_short = 0;
    cur_interval = c.interval == 0 ? 1 : c.interval;
    for (int b = 0; b < NUM_BANKS; b++)
      for (int s = 0; s < WB_BUF_LINES; s++) begin
        slot_owed[b][s] = 0;
        slot_may[b][s]  = 0;
      end
    op = MNT_OP_WIDTH'(c.op);
    range = 2'(c.range);
    addr_start = c.first;
    addr_end = c.last;
    set_first = MAX_SET_BITS'(c.set_first);
    set_last = MAX_SET_BITS'(c.set_last);
    way_first = WAY_ID_WIDTH'(c.way_first);
    way_last = WAY_ID_WIDTH'(c.way_last);
    banks = c.banks;
    interval = MNT_INTERVAL_WIDTH'(c.interval);
    @(posedge clk);
    issues <= 0;
    start <= 1'b1;
    cmd_running = 1;
    @(posedge clk);
    start <= 1'b0;
    t0 = cycle;
    while (cmd_running) @(posedge clk);
    repeat (2) @(posedge clk);
    if (granted != expected.size())
      fail($sformatf("%s: %0d line operations granted, expected %0d", what, granted, expected.size()));
    if (issues != expected.size())
      fail($sformatf("%s: %0d issue pulses, expected %0d", what, issues, expected.size()));
    if (shorts_seen != shorts_sent)
      fail($sformatf("%s: %0d short reports passed on, expected %0d", what, shorts_seen,
                     shorts_sent));
    $display("maint: [%0d] %s: %0d line operations, %0d short, done after %0d cycles", cycle,
             what, expected.size(), lines_short, done_seen - t0);
  endtask

  function automatic cmd_t addr_cmd(int code, line_addr_t first, int lines, int gap);
    cmd_t c;
    c.op = code;
    c.range = 0;
    c.first = first;
    c.last = first + line_addr_t'(lines - 1);
    c.set_first = 0;
    c.set_last = 0;
    c.way_first = 0;
    c.way_last = 0;
    c.banks = '0;
    c.interval = gap;
    return c;
  endfunction

  function automatic cmd_t way_cmd(int code, int sf, int sl, int wf, int wl,
                                   logic [NUM_BANKS-1:0] bm, int gap);
    cmd_t c;
    c = addr_cmd(code, '0, 1, gap);
    c.range = 1;
    c.set_first = sf;
    c.set_last = sl;
    c.way_first = wf;
    c.way_last = wl;
    c.banks = bm;
    return c;
  endfunction

  initial begin
    cmd_t c;
    rst_n = 1'b0;
    start = 1'b0;
    cycle = 0;
    errors = 0;
    cmd_running = 0;
    grant_percent = 100;
    wb_percent = 50;
    traffic_percent = 0;
    resp_delay_max = 20;
    short_percent = 0;
    op = '0;
    range = '0;
    addr_start = '0;
    addr_end = '0;
    set_first = '0;
    set_last = '0;
    way_first = '0;
    way_last = '0;
    banks = '0;
    interval = '0;
    for (int b = 0; b < NUM_BANKS; b++)
      for (int s = 0; s < WB_BUF_LINES; s++) begin
        slot_open[b][s] = 0;
        slot_owed[b][s] = 0;
        slot_may[b][s]  = 0;
      end
    last_end = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    $display("maint: address ranges, quiet banks");
    run_cmd(addr_cmd(1, 34'h0_0000_0100, 1, 0), "Clean of one line");
    run_cmd(addr_cmd(3, 34'h0_0000_0203, 37, 0), "Flush of 37 lines, interval 0");
    run_cmd(addr_cmd(2, 34'h3_FFFF_FFF0, 16, 1), "Invalidate of the top 16 lines");
    run_cmd(addr_cmd(1, 34'h0_0001_0000, 20, 7), "Clean of 20 lines, interval 7");

    $display("maint: set and way ranges and the whole cache");
    run_cmd(way_cmd(3, 2, 4, 5, 9, 4'b1010, 1), "Flush of sets 2-4, ways 5-9, banks 1 and 3");
    run_cmd(way_cmd(2, 0, 0, 15, 15, 4'b0100, 3), "Invalidate of set 0 way 15, bank 2");
    run_cmd(way_cmd(1, 7, 9, 0, 15, 4'b1111, 0), "Clean of sets 7-9, every way and bank");
    c = addr_cmd(3, '0, 1, 1);
    c.range = 2;
    run_cmd(c, "Flush of the whole cache");

    $display("maint: Load over address ranges");
    short_percent = 30;
    run_cmd(addr_cmd(4, 34'h0_0000_0300, 1, 0), "Load of one line");
    run_cmd(addr_cmd(4, 34'h0_0000_0401, 45, 0), "Load of 45 lines, interval 0");
    run_cmd(addr_cmd(4, 34'h3_FFFF_FFF8, 8, 3), "Load of the top 8 lines, interval 3");
    short_percent = 100;
    run_cmd(addr_cmd(4, 34'h0_0000_0500, 12, 1), "Load of 12 lines, each short");

    $display("maint: slow grants, long write responses and other traffic");
    grant_percent = 20;
    traffic_percent = 15;
    resp_delay_max = 300;
    wb_percent = 80;
    run_cmd(addr_cmd(3, 34'h0_0000_1000, 60, 1), "Flush of 60 lines under traffic");
    run_cmd(addr_cmd(2, 34'h0_0000_1000, 60, 2), "Invalidate of 60 lines under traffic");
    run_cmd(way_cmd(1, 0, 15, 3, 4, 4'b0011, 0), "Clean of every set, ways 3-4, banks 0-1");
    c = addr_cmd(2, '0, 1, 0);
    c.range = 2;
    run_cmd(c, "Invalidate of the whole cache under traffic");
    short_percent = 25;
    run_cmd(addr_cmd(4, 34'h0_0000_2000, 60, 1), "Load of 60 lines under traffic");

    $display("maint: random commands");
    for (int i = 0; i < 30; i++) begin
      grant_percent = $urandom_range(100, 10);
      traffic_percent = $urandom_range(30);
      resp_delay_max = $urandom_range(400, 1);
      wb_percent = $urandom_range(100);
      short_percent = $urandom_range(50);
      if ($urandom_range(1)) begin
        c = addr_cmd($urandom_range(4, 1), line_addr_t'({$urandom, $urandom}) >> 1,
                     $urandom_range(50, 1), $urandom_range(4));
      end else begin
        int sf, wf;
        logic [NUM_BANKS-1:0] bm;
        sf = $urandom_range(SETS - 1);
        wf = $urandom_range(WAYS - 1);
        bm = NUM_BANKS'($urandom_range(15, 1));
        c = way_cmd($urandom_range(3, 1), sf, $urandom_range(SETS - 1, sf), wf,
                    $urandom_range(WAYS - 1, wf), bm, $urandom_range(3));
      end
      run_cmd(c, $sformatf("random command %0d", i));
    end

    $display("maint: reset in the middle of a command");
    grant_percent = 50;
    fork
      run_cmd(addr_cmd(3, 34'h0_0000_4000, 40, 1), "Flush cut by reset");
      begin
        repeat (30) @(posedge clk);
        rst_n <= 1'b0;
      end
    join_any
    disable fork;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    if (adm_valid != '0 || done) fail("engine active after reset");
    run_cmd(addr_cmd(1, 34'h0_0000_0040, 8, 0), "Clean after reset");
    run_cmd(addr_cmd(4, 34'h0_0000_0080, 8, 0), "Load after reset");

    if (errors == 0) $display("maint: TEST PASSED");
    else $fatal(1, "maint: TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
