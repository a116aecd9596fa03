// I/O write budget case

  localparam longint unsigned IO_BUDGET_LIMITED = 40'h00_2000_0000;
  localparam longint unsigned IO_BUDGET_CONTROL = 40'h00_3000_0000;
  localparam int BUDGET_PART = 5;
  localparam int BUDGET_RATE = 16;
  localparam int BUDGET_BURST = 4;
  localparam int BUDGET_WINDOW = 1024;
  localparam int BUDGET_WINDOWS = 20;
  localparam int CONTROL_WINDOWS = 4;

  bit budget_feed_on;
  longint budget_lines_pushed;

  function longint mem_writes();
    longint n;
    n = 0;
    foreach (mem[p]) n += longint'(mem[p].aw_count);
    return n;
  endfunction

  // Stream whole-line INCR writes to fresh lines, keeping the port at its limit
  task automatic budget_feed(longint unsigned base);
    longint unsigned next;
    int burst;
    next = base;
    burst = 0;
    while (budget_feed_on) begin
      if (io.queued() < IO_MAX_WRITES + 2) begin
        io_push(io.make(1, 8'(8'h30 + burst % 4), next, 15, 4, AXI_BURST_INCR));
        next += 256;
        burst++;
        budget_lines_pushed += 4;
      end else next_cycle();
    end
  endtask

  // Count memory line writes in consecutive windows while the stream runs
  task automatic budget_windows(longint unsigned base, int windows, output int lines[$]);
    longint start;
    lines.delete();
    budget_lines_pushed = 0;
    budget_feed_on = 1;
    fork
      budget_feed(base);
    join_none
    for (int w = 0; w < windows; w++) begin
      start = mem_writes();
      wait_cycles(BUDGET_WINDOW);
      lines.push_back(int'(mem_writes() - start));
    end
    budget_feed_on = 0;
  endtask

  task test_io_write_budget();
    int lines[$];
    int window_bound, total, steady, cumulative;
    longint writes0, stream_lines;
    real mean, tolerance;
    wait_idle();
    check_first_access();
    io_timing(100, 100);

    // Configure the I/O partition and leave every other one unregulated
    wr(R_IO_PART, 32'(BUDGET_PART));
    for (int p = 0; p < NUM_PARTS; p++)
      if (p != BUDGET_PART) wr(R_BW_RATE + 12'(4 * p), 32'h8000_0000);
    wr(R_BW_BURST + 12'(4 * BUDGET_PART), 32'(BUDGET_BURST));
    wr(R_BW_RATE + 12'(4 * BUDGET_PART), 32'(BUDGET_RATE));

    // Let the bucket, the spare pool and the bank stocks fill
    wait_cycles(2 * BUDGET_WINDOW);

    // The stock after an idle spell is BURST + 20 lines. One gain is added
    // because the windows are not aligned with the regulator's gain instants.
    window_bound = BUDGET_RATE + BUDGET_BURST + 20 + 1;
    tolerance = 0.05;
    $display("tb: I/O port in partition %0d, RATE %0d lines per %0d cycles, BURST %0d, every other partition unlimited",
             BUDGET_PART, BUDGET_RATE, BUDGET_WINDOW, BUDGET_BURST);
    $display("tb: bound per window RATE + BURST + 20 + 1 = %0d lines, after k windows BURST + 20 + 1 + k * RATE",
             window_bound);

    // Measure the limited stream
    writes0 = mem_writes();
    budget_windows(IO_BUDGET_LIMITED, BUDGET_WINDOWS, lines);
    stream_lines = budget_lines_pushed;
    total = 0;
    steady = 0;
    foreach (lines[w]) begin
      int allowed;
      total += lines[w];
      if (w > 0) steady += lines[w];
      allowed = BUDGET_BURST + 20 + 1 + (w + 1) * BUDGET_RATE;
      $display("tb: limited window %0d: %0d lines written, RATE %0d, bound %0d, %0d in windows 0 to %0d (bound %0d)",
               w, lines[w], BUDGET_RATE, window_bound, total, w, allowed);
      if (lines[w] > window_bound)
        model.fail($sformatf("io_write_budget: window %0d wrote %0d lines, above the bound of %0d at RATE %0d BURST %0d",
                             w, lines[w], window_bound, BUDGET_RATE, BUDGET_BURST));
      if (total > allowed)
        model.fail($sformatf("io_write_budget: windows 0 to %0d wrote %0d lines, above the bound of %0d",
                             w, total, allowed));
    end

    // Compare the rate after the stock is spent
    mean = real'(steady) / real'(BUDGET_WINDOWS - 1);
    $display("tb: limited stream: %0d lines in %0d windows, %0.2f lines per window in windows 1 to %0d against RATE %0d (tolerance %0.0f%%)",
             total, BUDGET_WINDOWS, mean, BUDGET_WINDOWS - 1, BUDGET_RATE, tolerance * 100.0);
    if (mean < BUDGET_RATE * (1.0 - tolerance) || mean > BUDGET_RATE * (1.0 + tolerance))
      model.fail($sformatf("io_write_budget: %0.2f lines per window after the first, RATE is %0d", mean, BUDGET_RATE));

    // Drain and check that each line went to memory once
    wait_idle();
    $display("tb: limited stream drained at cycle %0d, %0d lines offered, %0d memory writes",
             model.cycle, stream_lines, mem_writes() - writes0);
    if (mem_writes() - writes0 != stream_lines)
      model.fail($sformatf("io_write_budget: %0d full-line write misses gave %0d memory writes", stream_lines,
                           mem_writes() - writes0));

    // Repeat the stream with the partition unregulated
    wr(R_BW_RATE + 12'(4 * BUDGET_PART), 32'h8000_0000);
    wait_cycles(50);
    budget_windows(IO_BUDGET_CONTROL, CONTROL_WINDOWS, lines);
    total = 0;
    foreach (lines[w]) begin
      total += lines[w];
      $display("tb: control window %0d: %0d lines written, unlimited (limited RATE %0d, bound %0d)", w, lines[w],
               BUDGET_RATE, window_bound);
      if (lines[w] <= 2 * window_bound)
        model.fail($sformatf("io_write_budget: unlimited window %0d wrote only %0d lines, not above twice the limited bound %0d",
                             w, lines[w], window_bound));
    end
    $display("tb: control stream: %0d lines in %0d windows, %0.2f per window", total, CONTROL_WINDOWS,
             real'(total) / real'(CONTROL_WINDOWS));
    wait_idle();

    // Read back the first lines of both streams
    $display("tb: reading back the first 64 lines of each stream");
    io_read_back(IO_BUDGET_LIMITED, 64);
    io_read_back(IO_BUDGET_CONTROL, 64);
    io_case_end("io_write_budget");
  endtask
