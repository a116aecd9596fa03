// Prefetcher unit test

module tb;
  import gw_pkg::*;

  `include "pf_model.svh"

  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int MAX_ERRORS = 40;

  // Idle cycles after each directed event, so that the unit has taken it
  // before the next one arrives
  localparam int GAP = 12;

  // Cycles a check waits for what is still expected, then for anything
  // unexpected
  localparam int SETTLE_LIMIT = 500;
  localparam int QUIET = 30;

  // Cycles the random check allows between a change of the model's
  // distance in use and the unit's use of it
  localparam int CUR_LAG = 64;

  // Idle cycles of a core before it moves to new pages in random traffic
  localparam int EPISODE_GAP = 64;

  logic                                                   clk;
  logic                                                   rst_n;
  part_t     [NUM_CORES-1:0]                              core_part;
  pf_ctrl_t  [NUM_PARTS-1:0]                              ctrl;
  logic      [NUM_PARTS-1:0]                              ctrl_write;
  logic      [NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0]       cur_distance;
  logic      [NUM_BANKS-1:0]                              event_valid;
  pf_event_t [NUM_BANKS-1:0]                              events;
  logic      [NUM_BANKS-1:0]                              pf_valid;
  pf_req_t   [NUM_BANKS-1:0]                              pf;
  logic      [NUM_BANKS-1:0]                              pf_take;

  gw_prefetch dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_core_part   (core_part),
      .i_ctrl        (ctrl),
      .i_ctrl_write  (ctrl_write),
      .o_cur_distance(cur_distance),
      .i_event_valid (event_valid),
      .i_event       (events),
      .o_pf_valid    (pf_valid),
      .o_pf          (pf),
      .i_pf_take     (pf_take)
  );

  // Clock and watchdog
  longint cycle;
  int     errors;
  string  case_name;
  string  failed_cases[$];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "prefetch: TEST FAILED: watchdog expired at cycle %0d", cycle);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $error("prefetch: [%0d] %s: %s", cycle, case_name, msg);
    if (errors >= MAX_ERRORS) $fatal(1, "prefetch: TEST FAILED: too many errors");
  endfunction

  function automatic string show(line_addr_t addr);
    return $sformatf("%07h:%0d", addr[LINE_ADDR_WIDTH-1:6], addr[5:0]);
  endfunction

  pf_model model;

  // ---------------------------------------------------------------------
  // Bank side: takes, and the checks of each taken head

  typedef enum int {
    CHECK_EXACT,
    CHECK_CAPTURE,
    CHECK_LOOSE
  } check_e;

  typedef struct {
    longint  at;
    int      bank;
    pf_req_t req;
  } capture_t;

  check_e                         check_mode;
  bit                             any_order;
  capture_t                       captured     [$];
  int                             take_percent [NUM_BANKS];
  longint                         lines_taken;
  pf_req_t                        held         [NUM_BANKS];
  bit                             held_valid   [NUM_BANKS];
  logic     [PF_DISTANCE_WIDTH-1:0] seen_cur   [NUM_PARTS];
  bit                             in_reset;

  // Random check state: trained lines of each page, the partitions it was
  // trained under, its first event and every line asked for
  logic     [PAGE_LINES-1:0]      page_mask    [page_t];
  logic     [NUM_PARTS-1:0]       page_parts   [page_t];
  longint                         page_first   [page_t];
  bit                             line_seen    [line_addr_t];
  int                             hist_value   [NUM_PARTS] [$];
  longint                         hist_at      [NUM_PARTS] [$];

  always @(negedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      pf_take[b] = rst_n === 1'b1 && pf_valid[b] === 1'b1 && $urandom_range(99) < take_percent[b];
    end
  end

  // Match a taken head against the model's queue of its bank. A head found
  // further down reports the lines before it as lost.
  function automatic void compare_exact(int b, pf_req_t req);
    int k;
    expect_t e;
    k = -1;
    for (int i = 0; i < model.expected[b].size(); i++) begin
      if (k < 0 && model.expected[b][i].addr == req.addr &&
          (!any_order || model.expected[b][i].part == req.part)) begin
        k = i;
      end
    end
    for (int i = 0; i < model.expected[b].size(); i++) begin
      if (k < 0 && model.expected[b][i].addr == req.addr) k = i;
    end
    if (k < 0) begin
      fail($sformatf("bank %0d gave line %s tagged %0d, which no event asked for%s", b,
                     show(req.addr), req.part, model.expected[b].size() == 0 ? "" :
                     $sformatf(" (next expected %s)", show(model.expected[b][0].addr))));
      return;
    end
    for (int i = 0; i < k && !any_order; i++) begin
      e = model.expected[b].pop_front();
      fail($sformatf("bank %0d: line %s tagged %0d is missing before line %s", b, show(e.addr),
                     e.part, show(req.addr)));
    end
    e = model.expected[b][any_order ? k : 0];
    model.expected[b].delete(any_order ? k : 0);
    if (req.part != e.part && !(e.lenient && req.part == e.alt_part)) begin
      fail($sformatf("bank %0d: line %s tagged %0d, expected %0d", b, show(req.addr), req.part,
                     e.part));
    end
  endfunction

  function automatic void note_cur(int p);
    if (hist_value[p].size() == 0 || hist_value[p][$] != model.cur[p]) begin
      hist_value[p].push_back(model.cur[p]);
      hist_at[p].push_back(cycle);
    end
  endfunction

  // Largest distance in use of a partition from a cycle on
  function automatic int max_cur(int p, longint from);
    int value;
    value = 0;
    for (int i = 0; i < hist_value[p].size(); i++) begin
      if (hist_at[p][i] <= from) value = hist_value[p][i];
      else if (hist_value[p][i] > value) value = hist_value[p][i];
    end
    return value;
  endfunction

  function automatic void loose_reset();
    page_mask.delete();
    page_parts.delete();
    page_first.delete();
    line_seen.delete();
    for (int p = 0; p < NUM_PARTS; p++) begin
      hist_value[p].delete();
      hist_at[p].delete();
      note_cur(p);
    end
  endfunction

  // Record a training event for the random check
  function automatic void note_event(pf_event_t ev);
    page_t page;
    int p;
    if (ev.kind == PF_EV_FILL) return;
    p = int'(model.core_part[ev.core]);
    if (!model.ctrl[p].en) return;
    page = ev.addr[LINE_ADDR_WIDTH-1:6];
    if (!page_mask.exists(page)) begin
      page_mask[page]  = '0;
      page_parts[page] = '0;
      page_first[page] = cycle;
    end
    page_mask[page][ev.addr[5:0]] = 1'b1;
    page_parts[page][p] = 1'b1;
    page_parts[page][ev.part] = 1'b1;
  endfunction

  // A line that the random traffic may have asked for: a page with two
  // neighbouring trained lines, a tag that is the partition it was trained
  // under or one that its events named, within the distance of one of its
  // events, and asked for once
  function automatic void check_loose(int b, pf_req_t req);
    page_t page;
    logic [PAGE_LINES-1:0] mask;
    int line, distance;
    bit near;
    page = req.addr[LINE_ADDR_WIDTH-1:6];
    line = int'(req.addr[5:0]);
    if (bank_of(req.addr) != b) begin
      fail($sformatf("line %s came from the queue of bank %0d", show(req.addr), b));
    end
    if (line_seen.exists(req.addr)) begin
      fail($sformatf("bank %0d: line %s was asked for twice", b, show(req.addr)));
    end
    line_seen[req.addr] = 1;
    if (!page_mask.exists(page)) begin
      fail($sformatf("bank %0d: line %s tagged %0d, and no trained event named its page", b,
                     show(req.addr), req.part));
      return;
    end
    mask = page_mask[page];
    if ((mask & (mask >> 1)) == '0) begin
      fail($sformatf("bank %0d: line %s, and its page had no two neighbouring events", b,
                     show(req.addr)));
    end
    if (!page_parts[page][req.part]) begin
      fail($sformatf("bank %0d: line %s tagged %0d, and its page trained only under %b", b,
                     show(req.addr), req.part, page_parts[page]));
    end
    distance = max_cur(int'(req.part), page_first[page] - CUR_LAG);
    near = 0;
    for (int i = 0; i < PAGE_LINES; i++) begin
      if (mask[i] && i - line <= distance && line - i <= distance) near = 1;
    end
    if (!near) begin
      fail($sformatf("bank %0d: line %s is more than %0d lines from every event of its page", b,
                     show(req.addr), distance));
    end
  endfunction

  function automatic void take_line(int b, pf_req_t req);
    lines_taken++;
    case (check_mode)
      CHECK_EXACT:   compare_exact(b, req);
      CHECK_CAPTURE: captured.push_back('{at: cycle, bank: b, req: req});
      default:       check_loose(b, req);
    endcase
  endfunction

  // Heads, takes and CUR_DISTANCE, as they stand before each rising edge
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      in_reset = 1;
      for (int b = 0; b < NUM_BANKS; b++) held_valid[b] = 0;
    end else begin
      if (in_reset) begin
        in_reset = 0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (pf_valid[b] !== 1'b0) fail($sformatf("bank %0d queue not empty after reset", b));
        end
        for (int p = 0; p < NUM_PARTS; p++) begin
          if (cur_distance[p] !== '0) begin
            fail($sformatf("partition %0d: CUR_DISTANCE %0d after reset", p, cur_distance[p]));
          end
          seen_cur[p] = cur_distance[p];
        end
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        if ($isunknown(pf_valid[b]) || (pf_valid[b] && $isunknown(pf[b]))) begin
          fail($sformatf("bank %0d head unknown", b));
        end else begin
          if (held_valid[b] && (!pf_valid[b] || pf[b] != held[b])) begin
            fail($sformatf("bank %0d: head %s left without a take", b, show(held[b].addr)));
          end
          if (pf_valid[b] && pf_take[b]) take_line(b, pf[b]);
          held_valid[b] = pf_valid[b] && !pf_take[b];
          held[b] = pf[b];
        end
      end

      for (int p = 0; p < NUM_PARTS; p++) begin
        if ($isunknown(cur_distance[p])) begin
          fail($sformatf("partition %0d: CUR_DISTANCE unknown", p));
        end else if (cur_distance[p] != seen_cur[p]) begin
          if (model.cur_changes[p].size() == 0) begin
            fail($sformatf("partition %0d: CUR_DISTANCE went from %0d to %0d, expected %0d", p,
                           seen_cur[p], cur_distance[p], model.cur[p]));
          end else if (model.cur_changes[p][0] != int'(cur_distance[p])) begin
            fail($sformatf("partition %0d: CUR_DISTANCE went from %0d to %0d, expected %0d", p,
                           seen_cur[p], cur_distance[p], model.cur_changes[p][0]));
            void'(model.cur_changes[p].pop_front());
          end else begin
            void'(model.cur_changes[p].pop_front());
          end
          seen_cur[p] = cur_distance[p];
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus. Every task starts and ends just after a falling edge.

  task automatic idle(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic pf_event_t make_event(pf_event_e kind, int core, line_addr_t addr, int part);
    pf_event_t ev;
    ev.kind = kind;
    ev.addr = addr;
    ev.core = 3'(core);
    ev.part = part_t'(part);
    return ev;
  endfunction

  // Drive the events of one cycle, at most one per bank. The model counts
  // them all and, when asked to, trains on them in list order.
  task automatic drive_events(pf_event_t list[$], bit train_model);
    logic [NUM_BANKS-1:0] used;
    used = '0;
    for (int k = 0; k < list.size(); k++) begin
      int b;
      b = bank_of(list[k].addr);
      if (used[b]) $fatal(1, "prefetch: testbench drove two events into bank %0d", b);
      used[b] = 1'b1;
      event_valid[b] = 1'b1;
      events[b] = list[k];
    end
    for (int k = 0; k < list.size(); k++) begin
      note_event(list[k]);
      model.count(list[k]);
    end
    for (int p = 0; p < NUM_PARTS; p++) note_cur(p);
    if (train_model) begin
      for (int k = 0; k < list.size(); k++) model.train(list[k]);
    end
    @(negedge clk);
    event_valid = '0;
  endtask

  task automatic send(pf_event_t ev);
    pf_event_t list[$];
    list.push_back(ev);
    drive_events(list, 1);
    idle(GAP);
  endtask

function automatic bit same(int a[$], int b[$]);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

  // One training event, with the lines the case expects it to ask for
  task automatic train(int core, page_t page, int index, int lines[$],
                       pf_event_e kind = PF_EV_MISS, int part = -1);
    string got, want;
    send(make_event(kind, core, line_of(page, index), part < 0 ? int'(model.core_part[core]) :
                    part));
    if (!same(model.asked, lines)) begin
      got  = "";
      want = "";
      foreach (model.asked[i]) got = {got, $sformatf(" %0d", model.asked[i])};
      foreach (lines[i]) want = {want, $sformatf(" %0d", lines[i])};
      fail($sformatf("testbench model asked for {%s } at %07h:%0d, the case expects {%s }", got,
                     page, index, want));
    end
  endtask

  task automatic write_ctrl(int p, bit en, bit adapt, int degree, int distance);
    pf_ctrl_t value;
    value.en = en;
    value.adapt = adapt;
    value.degree = 3'(degree);
    value.distance = PF_DISTANCE_WIDTH'(distance);
    ctrl[p] = value;
    ctrl_write[p] = 1'b1;
    model.write_ctrl(p, value);
    note_cur(p);
    @(negedge clk);
    ctrl_write = '0;
    idle(4);
  endtask

  task automatic set_core_part(int core, int p);
    core_part[core] = part_t'(p);
    model.core_part[core] = part_t'(p);
    idle(4);
  endtask

  task automatic take_all(int percent);
    for (int b = 0; b < NUM_BANKS; b++) take_percent[b] = percent;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    event_valid = '0;
    ctrl = '0;
    ctrl_write = '0;
    core_part = '0;
    model.reset();
    loose_reset();
    idle(4);
    rst_n = 1'b1;
    idle(2);
  endtask

  // Wait for every expected line and distance, then check that nothing
  // more arrives and that each CUR_DISTANCE matches the model
  task automatic settle();
    int waited;
    waited = 0;
    while ((model.pending() != 0 || model.cur_pending() != 0) && waited < SETTLE_LIMIT) begin
      idle(1);
      waited++;
    end
    idle(QUIET);
    for (int b = 0; b < NUM_BANKS; b++) begin
      foreach (model.expected[b][i]) begin
        fail($sformatf("line %s tagged %0d never reached the queue of bank %0d",
                       show(model.expected[b][i].addr), model.expected[b][i].part, b));
      end
      model.expected[b].delete();
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      foreach (model.cur_changes[p][i]) begin
        fail($sformatf("partition %0d: CUR_DISTANCE never took the value %0d", p,
                       model.cur_changes[p][i]));
      end
      model.cur_changes[p].delete();
      if (int'(cur_distance[p]) != model.cur[p]) begin
        fail($sformatf("partition %0d: CUR_DISTANCE %0d, expected %0d", p, cur_distance[p],
                       model.cur[p]));
      end
    end
  endtask

  // Check the model's distance in use against the value the case expects
  task automatic expect_cur(int p, int value);
    if (model.cur[p] != value) begin
      fail($sformatf("testbench model has distance %0d for partition %0d, the case expects %0d",
                     model.cur[p], p, value));
    end
    settle();
  endtask

  int errors_at_start;

  task automatic begin_case(string name, string what);
    case_name = name;
    errors_at_start = errors;
    $display("prefetch: [%0d] %s: %s", cycle, name, what);
    check_mode = CHECK_EXACT;
    any_order = 0;
    model.no_drop = 0;
    model.lenient_tag = 0;
    take_all(100);
    apply_reset();
    for (int c = 0; c < NUM_CORES; c++) begin
      core_part[c] = part_t'(c);
      model.core_part[c] = part_t'(c);
    end
    idle(4);
  endtask

  task automatic end_case();
    settle();
    $display("prefetch: [%0d] %s: done with %0d errors, %0d lines taken so far", cycle,
             case_name, errors - errors_at_start, lines_taken);
    if (errors > errors_at_start) failed_cases.push_back(case_name);
  endtask

  function automatic page_t pg(int n);
    return {8'hA5, 20'(n)};
  endfunction

  `include "pf_cases.svh"

  // ---------------------------------------------------------------------
  // Case selection

  string test;

  function automatic bit selected(string name, string group);
    return test == name || test == group || (test == "all" && group != "readings");
  endfunction

  initial begin
    cycle = 0;
    errors = 0;
    lines_taken = 0;
    rst_n = 1'b0;
    event_valid = '0;
    events = '0;
    ctrl = '0;
    ctrl_write = '0;
    core_part = '0;
    pf_take = '0;
    take_all(100);
    model = new();
    if (!$value$plusargs("TEST=%s", test)) test = "all";
    $display("prefetch: running %s", test);
    idle(2);

    if (selected("confirm_up", "train")) test_confirm_up();
    if (selected("confirm_down", "train")) test_confirm_down();
    if (selected("behind", "train")) test_behind();
    if (selected("behind_asks", "train")) test_behind_asks();
    if (selected("page_end", "train")) test_page_end();
    if (selected("degree_distance", "train")) test_degree_distance();
    if (selected("next_jump", "train")) test_next_jump();
    if (selected("two_streams", "train")) test_two_streams();
    if (selected("other_core", "train")) test_other_core();
    if (selected("en_off", "control")) test_en_off();
    if (selected("core_part", "control")) test_core_part();
    if (selected("train_full", "queues")) test_train_full();
    if (selected("queue_full", "queues")) test_queue_full();
    if (selected("fills_beside_training", "queues")) test_fills_beside_training();
    if (selected("throttle_halve", "throttle")) test_throttle_halve();
    if (selected("throttle_floor_ceiling", "throttle")) test_throttle_floor_ceiling();
    if (selected("throttle_distance", "throttle")) test_throttle_distance();
    if (selected("throttle_write", "throttle")) test_throttle_write();
    if (selected("throttle_adapt_clear", "throttle")) test_throttle_adapt_clear();
    if (selected("throttle_four_banks", "throttle")) test_throttle_four_banks();
    if (selected("reset_traffic", "reset")) test_reset_traffic();
    if (selected("random", "random")) test_random();
    if (selected("ordered", "ordered")) test_ordered();
    if (selected("readings", "readings")) test_readings();

    if (case_name == "") $fatal(1, "prefetch: TEST FAILED: no case is named %s", test);
    if (errors != 0) begin
      foreach (failed_cases[i]) $display("prefetch: failed case %s", failed_cases[i]);
      $fatal(1, "prefetch: TEST FAILED with %0d errors", errors);
    end
    $display("prefetch: TEST PASSED");
    $finish;
  end

endmodule
