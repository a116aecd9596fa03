// Prefetcher smoke test

module tb;
  import gw_pkg::*;

  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int RANDOM_CYCLES = 100_000;
  localparam int PAGES = 6;

  typedef logic [CORE_ID_WIDTH-1:0] core_id_t;
  typedef logic [PF_DISTANCE_WIDTH-1:0] distance_t;

  logic                                             clk;
  logic                                             rst_n;
  part_t     [NUM_CORES-1:0]                        core_part;
  pf_ctrl_t  [NUM_PARTS-1:0]                        ctrl;
  logic      [NUM_PARTS-1:0]                        ctrl_write;
  logic      [NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0] cur_distance;
  logic      [NUM_BANKS-1:0]                        event_valid;
  pf_event_t [NUM_BANKS-1:0]                        pf_event;
  logic      [NUM_BANKS-1:0]                        pf_valid;
  pf_req_t   [NUM_BANKS-1:0]                        pf;
  logic      [NUM_BANKS-1:0]                        pf_take;

  gw_prefetch dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_core_part   (core_part),
      .i_ctrl        (ctrl),
      .i_ctrl_write  (ctrl_write),
      .o_cur_distance(cur_distance),
      .i_event_valid (event_valid),
      .i_event       (pf_event),
      .o_pf_valid    (pf_valid),
      .o_pf          (pf),
      .i_pf_take     (pf_take)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  longint cycle;
  int     errors;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "prefetch_smoke: FAIL, watchdog expired at cycle %0d", cycle);
    end
  end

  // ---------------------------------------------------------------------
  // Cycle model

  typedef struct {
    bit        valid;
    bit [27:0] page;
    int        last;
    bit        down;
    bit        confirmed;
    int        next;
  } stream_m;

  typedef struct {
    line_addr_t addr;
    core_id_t   core;
  } train_m;

  stream_m   streams  [NUM_CORES] [2];
  int        older    [NUM_CORES];
  train_m    train_q  [NUM_BANKS] [$];
  pf_req_t   pf_q     [NUM_BANKS] [$];
  pf_req_t   push_now [NUM_BANKS] [$];
  int        take_ptr;
  int        fills    [NUM_PARTS];
  int        uses     [NUM_PARTS];
  distance_t distance [NUM_PARTS];
  bit        checking;
  longint    asked;
  longint    taken;
  longint    windows;
  longint    halved;
  longint    doubled;

  function automatic void model_reset();
    for (int c = 0; c < NUM_CORES; c++) begin
      older[c] = 0;
      for (int s = 0; s < 2; s++) streams[c][s] = '{default: 0};
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      train_q[b].delete();
      pf_q[b].delete();
      push_now[b].delete();
    end
    take_ptr = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      fills[p] = 0;
      uses[p] = 0;
      distance[p] = '0;
    end
  endfunction

  // Train a stream and return the lines it asks for, one line at a time
  function automatic void model_train(train_m e, part_t part, int degree, int reach,
                                      ref pf_req_t out[NUM_BANKS][$]);
    bit [27:0] page;
    int index, s;
    page  = e.addr[33:6];
    index = int'(e.addr[5:0]);
    s     = -1;
    for (int k = 0; k < 2; k++) begin
      if (streams[e.core][k].valid && streams[e.core][k].page == page) s = k;
    end
    if (s < 0) begin
      s = !streams[e.core][0].valid ? 0 : !streams[e.core][1].valid ? 1 : older[e.core];
      streams[e.core][s] = '{
          valid: 1,
          page: page,
          last: index,
          down: 0,
          confirmed: 0,
          next: 0
      };
      older[e.core] = 1 - s;
      return;
    end
    older[e.core] = 1 - s;
    if (!streams[e.core][s].confirmed) begin
      if (index == streams[e.core][s].last + 1) begin
        streams[e.core][s].confirmed = 1;
        streams[e.core][s].down = 0;
        streams[e.core][s].next = index + 1;
      end else if (index == streams[e.core][s].last - 1) begin
        streams[e.core][s].confirmed = 1;
        streams[e.core][s].down = 1;
        streams[e.core][s].next = index - 1;
      end
      streams[e.core][s].last = index;
    end else if (streams[e.core][s].down ? index <= streams[e.core][s].last
                                         : index >= streams[e.core][s].last) begin
      streams[e.core][s].last = index;
    end
    if (!streams[e.core][s].confirmed) return;

    if (!streams[e.core][s].down && streams[e.core][s].next <= streams[e.core][s].last) begin
      streams[e.core][s].next = streams[e.core][s].last + 1;
    end
    if (streams[e.core][s].down && streams[e.core][s].next >= streams[e.core][s].last) begin
      streams[e.core][s].next = streams[e.core][s].last - 1;
    end
    for (int k = 0; k < degree; k++) begin
      int line;
      line = streams[e.core][s].next;
      if (line < 0 || line > 63) break;
      if (!streams[e.core][s].down && line > streams[e.core][s].last + reach) break;
      if (streams[e.core][s].down && line < streams[e.core][s].last - reach) break;
      out[line%4].push_back('{addr: {page, 6'(line)}, part: part});
      asked++;
      streams[e.core][s].next = streams[e.core][s].down ? line - 1 : line + 1;
    end
  endfunction

  always @(posedge clk) begin
    pf_req_t push_next   [NUM_BANKS] [$];
    int      size_before [NUM_BANKS];
    int      train_before[NUM_BANKS];

    if (!rst_n) begin
      model_reset();
    end else begin
      // Compare the outputs of this cycle
      if (checking) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (pf_valid[b] != (pf_q[b].size() != 0) || (pf_valid[b] && pf[b] != pf_q[b][0])) begin
            $error("prefetch_smoke: bank %0d head %0b %h, model %0d entries, head %h", b,
                   pf_valid[b], pf[b], pf_q[b].size(), pf_q[b].size() ? pf_q[b][0] : '0);
            errors++;
          end
        end
        for (int p = 0; p < NUM_PARTS; p++) begin
          if (cur_distance[p] != distance[p]) begin
            $error("prefetch_smoke: partition %0d distance %0d, model %0d", p, cur_distance[p],
                   distance[p]);
            errors++;
          end
        end
      end

      // Take one training event
      for (int b = 0; b < NUM_BANKS; b++) push_next[b].delete();
      for (int b = 0; b < NUM_BANKS; b++) train_before[b] = train_q[b].size();
      for (int step = 0; step < NUM_BANKS; step++) begin
        int b;
        b = (take_ptr + step) % NUM_BANKS;
        if (train_q[b].size() != 0) begin
          train_m e;
          part_t  part;
          e = train_q[b].pop_front();
          part = core_part[e.core];
          take_ptr = (b + 1) % NUM_BANKS;
          taken++;
          if (ctrl[part].en) begin
            model_train(e, part, int'(ctrl[part].degree), int'(distance[part]), push_next);
          end
          break;
        end
      end

      // Pop, then push the lines of the event taken last cycle
      for (int b = 0; b < NUM_BANKS; b++) begin
        size_before[b] = pf_q[b].size();
        if (pf_take[b] && size_before[b] != 0) void'(pf_q[b].pop_front());
        foreach (push_now[b][i]) begin
          if (size_before[b] < PF_QUEUE_DEPTH) pf_q[b].push_back(push_now[b][i]);
        end
        push_now[b] = push_next[b];
      end

      // Queue the training events
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (event_valid[b] && pf_event[b].kind inside {PF_EV_MISS, PF_EV_USE} &&
            train_before[b] < PF_TRAIN_DEPTH) begin
          train_q[b].push_back('{addr: pf_event[b].addr, core: pf_event[b].core});
        end
      end

      // Count fills and first uses in bank order
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (ctrl_write[p]) begin
          fills[p] = 0;
          uses[p] = 0;
          distance[p] = ctrl[p].distance;
        end
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (event_valid[b] && pf_event[b].part == part_t'(p)) begin
            if (pf_event[b].kind == PF_EV_FILL) begin
              fills[p]++;
              if (fills[p] == PF_WINDOW_FILLS) begin
                windows++;
                if (ctrl[p].adapt && !ctrl_write[p]) begin
                  if (uses[p] < PF_WINDOW_LOW) begin
                    if (distance[p] > 1) halved++;
                    distance[p] = distance[p] > 1 ? distance[p] / 2 : 1;
                  end else if (uses[p] >= PF_WINDOW_HIGH) begin
                    if (distance[p] < ctrl[p].distance) doubled++;
                    distance[p] = 2 * distance[p] < ctrl[p].distance ? 2 * distance[p]
                                                                     : ctrl[p].distance;
                  end
                end
                fills[p] = 0;
                uses[p]  = 0;
              end
            end else if (pf_event[b].kind == PF_EV_USE) begin
              uses[p]++;
            end
          end
        end
        if (!ctrl[p].adapt) begin
          fills[p] = 0;
          uses[p]  = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus

  bit [27:0] pages        [    PAGES];
  int        walk_page    [NUM_CORES];
  int        walk_index   [NUM_CORES];
  int        walk_down    [NUM_CORES];
  int        take_percent;
  int        fill_percent;
  int        use_percent;

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      event_valid <= '0;
      ctrl_write  <= '0;
    end
  endtask

  task automatic reset_all();
    rst_n       <= 1'b0;
    event_valid <= '0;
    ctrl_write  <= '0;
    ctrl        <= '0;
    core_part   <= '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic write_ctrl(int part, bit en, bit adapt, int degree, int reach);
    @(posedge clk);
    event_valid      <= '0;
    ctrl[part]       <= '{distance: distance_t'(reach), degree: 3'(degree), adapt: adapt, en: en};
    ctrl_write       <= '0;
    ctrl_write[part] <= 1'b1;
    @(posedge clk);
    ctrl_write <= '0;
  endtask

  task automatic send(int bank, pf_event_e kind, line_addr_t addr, int core, int part);
    @(posedge clk);
    ctrl_write        <= '0;
    event_valid       <= '0;
    event_valid[bank] <= 1'b1;
    pf_event[bank]    <= '{kind: kind, addr: addr, core: core_id_t'(core), part: part_t'(part)};
  endtask

  // Take every head, or a share of them
  logic [NUM_BANKS-1:0] take_gate;

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      take_gate[b] <= $urandom_range(99) < take_percent;
    end
  end

  assign pf_take = pf_valid & take_gate;

  // Note the cycle of the confirming event and of the first head after it
  bit     timing;
  longint timed_event;
  longint timed_head;

  always @(posedge clk) begin
    if (timing && event_valid[1]) timed_event <= cycle;
    if (timing && pf_valid[2] && timed_head == 0) timed_head <= cycle;
  end

  // Check the latency from a confirming event to the head of its queue
  task automatic latency_case();
    line_addr_t base;
    base = {28'h123_4567, 6'd8};
    take_percent = 0;
    write_ctrl(0, 1, 0, 1, 4);
    timing = 1'b1;
    timed_head = 0;
    send(0, PF_EV_MISS, base, 2, 0);
    send(1, PF_EV_MISS, base + 1, 2, 0);
    idle(8);
    timing = 1'b0;
    $display("prefetch_smoke: event to queue head in %0d cycles", timed_head - timed_event);
    if (timed_head - timed_event != 3 || pf[2].addr != base + 2) begin
      $error("prefetch_smoke: latency %0d cycles, line %h", timed_head - timed_event, pf[2].addr);
      errors++;
    end
    take_percent = 100;
    idle(4);
  endtask

  // Walk a stream down to the bottom of its page
  task automatic page_end_case();
    line_addr_t base;
    base = {28'h00a_bcde, 6'd5};
    write_ctrl(1, 1, 0, 4, 8);
    core_part[3] <= 3'd1;
    idle(2);
    for (int i = 0; i < 6; i++) begin
      send(int'(base[1:0]) - i & 3, PF_EV_MISS, base - i, 3, 1);
      idle(1);
    end
    idle(6);
  endtask

  // Run the throttle through a halving and a doubling window
  task automatic throttle_case();
    write_ctrl(4, 1, 1, 2, 16);
    for (int i = 0; i < PF_WINDOW_FILLS; i++) begin
      send(i % 4, PF_EV_FILL, line_addr_t'(i), 0, 4);
    end
    idle(2);
    if (cur_distance[4] != 8) begin
      $error("prefetch_smoke: distance %0d after a window of no uses", cur_distance[4]);
      errors++;
    end
    for (int i = 0; i < 200; i++) send(i % 4, PF_EV_USE, line_addr_t'(i), 0, 4);
    for (int i = 0; i < PF_WINDOW_FILLS; i++) send(i % 4, PF_EV_FILL, line_addr_t'(i), 0, 4);
    idle(2);
    if (cur_distance[4] != 16) begin
      $error("prefetch_smoke: distance %0d after a window of many uses", cur_distance[4]);
      errors++;
    end

    // Try each bound of the uses, then a window that ends inside a cycle
    window(64, 16);
    window(63, 8);
    window(191, 8);
    window(192, 16);
    for (int i = 0; i < 62; i++) send(i % 4, PF_EV_USE, line_addr_t'(i), 0, 4);
    for (int i = 0; i < PF_WINDOW_FILLS - 2; i++) send(i % 4, PF_EV_FILL, line_addr_t'(i), 0, 4);
    @(posedge clk);
    event_valid <= '1;
    pf_event[0] <= '{kind: PF_EV_FILL, addr: '0, core: '0, part: 3'd4};
    pf_event[1] <= '{kind: PF_EV_USE, addr: '0, core: '0, part: 3'd4};
    pf_event[2] <= '{kind: PF_EV_FILL, addr: '0, core: '0, part: 3'd4};
    pf_event[3] <= '{kind: PF_EV_FILL, addr: '0, core: '0, part: 3'd4};
    idle(2);
    if (cur_distance[4] != 8) begin
      $error("prefetch_smoke: distance %0d after a window ending inside a cycle", cur_distance[4]);
      errors++;
    end
  endtask

  task automatic window(int uses_sent, int expected);
    for (int i = 0; i < uses_sent; i++) send(i % 4, PF_EV_USE, line_addr_t'(i), 0, 4);
    for (int i = 0; i < PF_WINDOW_FILLS - 1; i++) send(i % 4, PF_EV_FILL, line_addr_t'(i), 0, 4);
    idle(2);
    send(0, PF_EV_FILL, '0, 0, 4);
    idle(2);
    if (cur_distance[4] != expected) begin
      $error("prefetch_smoke: distance %0d after a window of %0d uses, expected %0d",
             cur_distance[4], uses_sent, expected);
      errors++;
    end
  endtask

  // Fill every queue while no bank takes
  task automatic drop_case();
    take_percent = 0;
    write_ctrl(0, 1, 0, 4, 32);
    core_part <= '0;
    for (int i = 0; i < 24; i++) begin
      @(posedge clk);
      for (int b = 0; b < NUM_BANKS; b++) begin
        event_valid[b] <= 1'b1;
        pf_event[b] <= '{
            kind: PF_EV_MISS,
            addr: {28'h777_0000 + 28'(b), 6'(i)},
            core: core_id_t'(b),
            part: '0
        };
      end
    end
    idle(8);
    take_percent = 100;
    idle(8);
  endtask

  // Random walks of the cores over a few pages, with random control writes
  task automatic random_case();
    for (int i = 0; i < PAGES; i++) pages[i] = 28'($urandom());
    for (int c = 0; c < NUM_CORES; c++) begin
      walk_page[c]  = $urandom_range(PAGES - 1);
      walk_index[c] = $urandom_range(63);
      walk_down[c]  = $urandom_range(1);
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      write_ctrl(p, $urandom_range(3) != 0, $urandom_range(1), $urandom_range(1, 4), $urandom_range(
                 1, 32));
    end
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      @(posedge clk);
      event_valid <= '0;
      ctrl_write  <= '0;
      if ($urandom_range(7999) == 0) begin
        int p;
        p = $urandom_range(NUM_PARTS - 1);
        ctrl[p] <= '{
            distance: distance_t'($urandom_range(1, 32)),
            degree: 3'($urandom_range(1, 4)),
            adapt: 1'($urandom_range(1)),
            en: $urandom_range(3) != 0
        };
        ctrl_write[p] <= 1'b1;
      end
      if ($urandom_range(999) == 0) begin
        core_part[$urandom_range(NUM_CORES-1)] <= part_t'($urandom_range(NUM_PARTS - 1));
      end
      if (n % 5000 == 0) begin
        take_percent = $urandom_range(3) == 0 ? 30 : 100;
        fill_percent = $urandom_range(2, 12);
        use_percent  = $urandom_range(0, 6);
      end
      for (int b = 0; b < NUM_BANKS; b++) begin
        int c;
        int r;
        c = $urandom_range(NUM_CORES - 1);
        r = $urandom_range(99);
        if (r < fill_percent) begin
          event_valid[b] <= 1'b1;
          pf_event[b] <= '{
              kind: PF_EV_FILL,
              addr: line_addr_t'($urandom()),
              core: '0,
              part: part_t'($urandom_range(NUM_PARTS - 1))
          };
        end else if (r < fill_percent + use_percent) begin
          event_valid[b] <= 1'b1;
          pf_event[b] <= '{
              kind: PF_EV_USE,
              addr: line_addr_t'($urandom()),
              core: core_id_t'(c),
              part: part_t'($urandom_range(NUM_PARTS - 1))
          };
        end else if (r < fill_percent + use_percent + 20) begin
          int move;
          move = $urandom_range(99);
          if (move < 70) begin
            walk_index[c] += (walk_down[c] ? -1 : 1) * ($urandom_range(3) == 0 ? 2 : 1);
          end else if (move < 80) begin
            walk_down[c] = 1 - walk_down[c];
          end else if (move < 90) begin
            walk_index[c] = $urandom_range(63);
          end else begin
            walk_page[c] = $urandom_range(PAGES - 1);
          end
          if (walk_index[c] < 0 || walk_index[c] > 63) begin
            walk_index[c] = walk_down[c] ? 63 : 0;
            walk_page[c]  = $urandom_range(PAGES - 1);
          end
          event_valid[b] <= 1'b1;
          pf_event[b] <= '{
              kind: $urandom_range(99) < use_percent * 8 ? PF_EV_USE : PF_EV_MISS,
              addr: {pages[walk_page[c]], 6'(walk_index[c])},
              core: core_id_t'(c),
              part: part_t'($urandom_range(NUM_PARTS - 1))
          };
        end
      end
      if (n % 10000 == 0) begin
        $display("prefetch_smoke: random cycle %0d, %0d taken, %0d lines asked, %0d errors", n,
                 taken, asked, errors);
      end
    end
    take_percent = 100;
    idle(20);
  endtask

  initial begin
    errors       = 0;
    cycle        = 0;
    checking     = 1'b1;
    take_percent = 100;
    pf_event     = '0;
    $display("prefetch_smoke: start");
    reset_all();
    latency_case();
    $display("prefetch_smoke: page end");
    page_end_case();
    $display("prefetch_smoke: throttle");
    throttle_case();
    $display("prefetch_smoke: full queues");
    drop_case();
    reset_all();
    $display("prefetch_smoke: random");
    random_case();
    $display(
        "prefetch_smoke: %0d events taken, %0d lines asked, %0d windows, %0d halvings, %0d doublings",
        taken, asked, windows, halved, doubled);
    if (errors == 0) begin
      $display("prefetch_smoke: TEST PASSED");
    end else begin
      $error("prefetch_smoke: FAIL, %0d errors", errors);
    end
    $finish;
  end

endmodule
