// I/O port unit testbench

`include "gw_tb_io_if.svh"

module tb;
  import gw_pkg::*;
  import io_tb_pkg::*;

  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int SWEEP_CYCLES = 40;
  localparam int STALL_CYCLES = 4000;
  localparam int RANDOM_BURSTS = 4000;
  localparam int THROUGHPUT_BURSTS = 64;
  localparam int BANK_LATENCY = 14;
  localparam longint unsigned DIRECTED_BASE = 40'h00_3400_0000;
  localparam longint unsigned ERROR_BASE = 40'h00_5600_0000;
  localparam longint unsigned STASH_BASE = 40'h00_7800_0000;

  logic clk;
  logic rst_n;
  logic init_done;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  gw_tb_io_if io_if (.clk(clk));
  io_bank_if bank_if[NUM_BANKS] (.clk(clk));
  io_stash_if stash_if (.clk(clk));

  // Flattened bank side
  logic       [NUM_BANKS-1:0] adm_io_valid;
  adm_msg_t   [NUM_BANKS-1:0] adm_io;
  logic       [NUM_BANKS-1:0] adm_io_grant;
  trk_id_t    [NUM_BANKS-1:0] adm_entry;
  logic       [NUM_BANKS-1:0] io_rd_valid;
  trk_id_t    [NUM_BANKS-1:0] io_rd_entry;
  logic       [NUM_BANKS-1:0] io_rd_beat;
  beat_t      [NUM_BANKS-1:0] io_rd_data;
  logic       [NUM_BANKS-1:0] io_rd_err;
  logic       [NUM_BANKS-1:0] io_wd_req_valid;
  trk_id_t    [NUM_BANKS-1:0] io_wd_req_entry;
  logic       [NUM_BANKS-1:0] io_wd_req_beat;
  beat_t      [NUM_BANKS-1:0] io_wd_data;
  beat_strb_t [NUM_BANKS-1:0] io_wd_strb;
  logic       [NUM_BANKS-1:0] io_done_valid;
  trk_id_t    [NUM_BANKS-1:0] io_done_entry;
  logic       [NUM_BANKS-1:0] io_done_err;

  assign io_if.rst_n = rst_n;
  assign io_if.sweep_done = init_done;
  assign stash_if.rst_n = rst_n;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    assign bank_if[b].rst_n = rst_n;
    assign bank_if[b].adm_valid = adm_io_valid[b];
    assign bank_if[b].adm = adm_io[b];
    assign adm_io_grant[b] = bank_if[b].grant;
    assign adm_entry[b] = bank_if[b].entry;
    assign io_rd_valid[b] = bank_if[b].rd_valid;
    assign io_rd_entry[b] = bank_if[b].rd_entry;
    assign io_rd_beat[b] = bank_if[b].rd_beat;
    assign io_rd_data[b] = bank_if[b].rd_data;
    assign io_rd_err[b] = bank_if[b].rd_err;
    assign io_wd_req_valid[b] = bank_if[b].wd_req_valid;
    assign io_wd_req_entry[b] = bank_if[b].wd_req_entry;
    assign io_wd_req_beat[b] = bank_if[b].wd_req_beat;
    assign bank_if[b].wd_data = io_wd_data[b];
    assign bank_if[b].wd_strb = io_wd_strb[b];
    assign io_done_valid[b] = bank_if[b].done_valid;
    assign io_done_entry[b] = bank_if[b].done_entry;
    assign io_done_err[b] = bank_if[b].done_err;
  end

  gw_io_port dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_init_done      (init_done),
      .i_io_awvalid     (io_if.awvalid),
      .o_io_awready     (io_if.awready),
      .i_io_awid        (io_if.awid),
      .i_io_awaddr      (io_if.awaddr),
      .i_io_awlen       (io_if.awlen),
      .i_io_awsize      (io_if.awsize),
      .i_io_awburst     (io_if.awburst),
      .i_io_awlock      (io_if.awlock),
      .i_io_awcache     (io_if.awcache),
      .i_io_awprot      (io_if.awprot),
      .i_io_awuser      (stash_if.awuser),
      .i_io_wvalid      (io_if.wvalid),
      .o_io_wready      (io_if.wready),
      .i_io_wdata       (io_if.wdata),
      .i_io_wstrb       (io_if.wstrb),
      .i_io_wlast       (io_if.wlast),
      .o_io_bvalid      (io_if.bvalid),
      .i_io_bready      (io_if.bready),
      .o_io_bid         (io_if.bid),
      .o_io_bresp       (io_if.bresp),
      .i_io_arvalid     (io_if.arvalid),
      .o_io_arready     (io_if.arready),
      .i_io_arid        (io_if.arid),
      .i_io_araddr      (io_if.araddr),
      .i_io_arlen       (io_if.arlen),
      .i_io_arsize      (io_if.arsize),
      .i_io_arburst     (io_if.arburst),
      .i_io_arlock      (io_if.arlock),
      .i_io_arcache     (io_if.arcache),
      .i_io_arprot      (io_if.arprot),
      .o_io_rvalid      (io_if.rvalid),
      .i_io_rready      (io_if.rready),
      .o_io_rid         (io_if.rid),
      .o_io_rdata       (io_if.rdata),
      .o_io_rresp       (io_if.rresp),
      .o_io_rlast       (io_if.rlast),
      .o_adm_io_valid   (adm_io_valid),
      .o_adm_io         (adm_io),
      .i_adm_io_grant   (adm_io_grant),
      .i_adm_entry      (adm_entry),
      .i_io_rd_valid    (io_rd_valid),
      .i_io_rd_entry    (io_rd_entry),
      .i_io_rd_beat     (io_rd_beat),
      .i_io_rd_data     (io_rd_data),
      .i_io_rd_err      (io_rd_err),
      .i_io_wd_req_valid(io_wd_req_valid),
      .i_io_wd_req_entry(io_wd_req_entry),
      .i_io_wd_req_beat (io_wd_req_beat),
      .o_io_wd_data     (io_wd_data),
      .o_io_wd_strb     (io_wd_strb),
      .i_io_done_valid  (io_done_valid),
      .i_io_done_entry  (io_done_entry),
      .i_io_done_err    (io_done_err),
      .i_stash_ctrl     (stash_if.stash_ctrl),
      .o_hint_valid     (stash_if.hint_valid),
      .o_hint_core      (stash_if.hint_core),
      .o_hint_addr      (stash_if.hint_addr)
  );

  gw_tb_io_ref ref_model;
  gw_tb_io_master master;
  io_bank_model banks[NUM_BANKS];
  io_stash_model stash;

  // Step state
  longint cycle;
  bit started;
  int reset_left;
  int sweep_left;
  bit release_at_sweep;
  bit first_access_seen;
  bit sweep_ended;

  // Bank concurrency
  int max_busy_banks;
  longint cycles_multi_bank;

  // Drop the reference's bursts in flight and take the banks' lines as they stand
  function automatic void resync();
    ref_model.restart();
    foreach (banks[b])
      foreach (banks[b].mem[l])
        for (int i = 0; i < GW_IO_LINE_BYTES; i++)
          ref_model.mem[{l, 6'(i)}] = banks[b].mem[l][i*8+:8];
  endfunction

  // One testbench step per clock edge
  always @(posedge clk) begin
    cycle++;
    if (ref_model != null) ref_model.cycle = cycle;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "[%0d] watchdog: the test did not finish", cycle);
    if (started) begin
      if (reset_left > 0) begin
        reset_left--;
        rst_n <= 1'b0;
        init_done <= 1'b0;
        master.reset();
        foreach (banks[b]) banks[b].reset();
        stash.reset();
        resync();
        if (reset_left == 0) begin
          rst_n <= 1'b1;
          sweep_left = SWEEP_CYCLES;
        end
      end else if (rst_n) begin
        int busy_banks;
        if (sweep_ended) begin
          first_access_seen = io_if.arvalid === 1'b1 && io_if.awvalid === 1'b1 &&
              init_done === 1'b1;
          sweep_ended = 0;
        end
        if (sweep_left > 0) begin
          sweep_left--;
          if (sweep_left == 0) begin
            init_done <= 1'b1;
            sweep_ended = 1;
            if (release_at_sweep) begin
              master.hold_ar = 0;
              master.hold_aw = 0;
              master.hold_w = 0;
              release_at_sweep = 0;
            end
          end
        end
        stash.sample();
        master.sample();
        foreach (banks[b]) banks[b].sample();
        master.drive();
        foreach (banks[b]) banks[b].drive();
        stash.drive();
        busy_banks = 0;
        foreach (banks[b]) if (banks[b].busy()) busy_banks++;
        if (busy_banks > max_busy_banks) max_busy_banks = busy_banks;
        if (busy_banks > 1) cycles_multi_bank++;
      end
    end
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic bit all_idle();
    if (!master.idle()) return 0;
    foreach (banks[b]) if (banks[b].busy()) return 0;
    return 1;
  endfunction

  function automatic bit stalled(longint start);
    return cycle - start > STALL_CYCLES && cycle - master.last_progress > STALL_CYCLES;
  endfunction

  // Wait until nothing is in flight; a port that stops moving is reset so later cases run
  task automatic wait_idle(string name);
    longint start;
    start = cycle;
    forever begin
      @(negedge clk);
      if (all_idle()) begin
        stash.check_idle(name);
        break;
      end
      if (stalled(start)) begin
        ref_model.fail($sformatf(
                       "%s: no progress for %0d cycles (%0d reads and %0d writes outstanding, %0d queued)",
                       name,
                       STALL_CYCLES,
                       master.rd_outstanding,
                       master.wr_outstanding,
                       master.ar_q.size() + master.aw_q.size()
                       ));
        recover();
        break;
      end
    end
  endtask

  task automatic begin_case(string name);
    $display("[%0d] io_port: case %s", cycle, name);
  endtask

  task automatic end_case(string name, longint start, int errors_before);
    $display("[%0d] io_port: case %s done in %0d cycles, %0d errors", cycle, name, cycle - start,
             ref_model.errors - errors_before);
  endtask

  function automatic void set_timing(int valid_pct, int ready_pct, int grant_pct, int perform_max,
                                     int out_pct);
    master.valid_pct  = valid_pct;
    master.rready_pct = ready_pct;
    master.bready_pct = ready_pct;
    foreach (banks[b]) begin
      banks[b].grant_pct = grant_pct;
      banks[b].perform_min = perform_max <= 3 ? 0 : 1;
      banks[b].perform_max = perform_max;
      banks[b].out_pct = out_pct;
    end
  endfunction

  // Reset the port and its agents; the master is held until the sweep ends when asked
  task automatic start_reset(bit hold_first);
    @(negedge clk);
    if (hold_first) begin
      master.hold_ar = 1;
      master.hold_aw = 1;
      master.hold_w  = 1;
    end
    release_at_sweep = hold_first;
    reset_left = 4;
    wait (reset_left == 0);
    @(negedge clk);
  endtask

  // Wait for the sweep to end
  task automatic finish_reset();
    wait (init_done === 1'b1);
    @(negedge clk);
  endtask

  task automatic recover();
    $display("[%0d] io_port: reset to recover", cycle);
    start_reset(0);
    finish_reset();
  endtask

  function automatic void push(gw_tb_io_burst b);
    if (!master.push(b))
      ref_model.fail($sformatf("directed %s refused by the master", b.describe()));
  endfunction

  // Access in the first cycle after the sweep
  task automatic case_first_access();
    longint start;
    int errors_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("first_access");
    set_timing(100, 100, 60, 8, 70);
    first_access_seen = 0;
    start_reset(1);
    push(master.make(1, 8'h11, DIRECTED_BASE + 'h40, 3, 4, AXI_BURST_INCR));
    push(master.make(0, 8'h12, DIRECTED_BASE + 'h40, 3, 4, AXI_BURST_INCR));
    finish_reset();
    wait_idle("first_access");
    if (!first_access_seen)
      ref_model.fail("first_access: AR and AW not both valid in the first cycle after the sweep");
    end_case("first_access", start, errors_before);
  endtask

  // Bursts offered all through the sweep
  task automatic case_sweep_valid();
    longint start;
    int errors_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("sweep_valid");
    set_timing(100, 100, 60, 8, 70);
    start_reset(0);
    push(master.make(1, 8'h15, DIRECTED_BASE + 'h80, 7, 4, AXI_BURST_INCR));
    push(master.make(0, 8'h16, DIRECTED_BASE + 'h80, 7, 4, AXI_BURST_INCR));
    push(master.make(1, 8'h17, DIRECTED_BASE + 'h100, 1, 4, AXI_BURST_INCR));
    finish_reset();
    wait_idle("sweep_valid");
    end_case("sweep_valid", start, errors_before);
  endtask

  // 16 reads and 16 writes outstanding, the 17th held
  task automatic case_outstanding();
    longint start;
    int errors_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("outstanding");
    set_timing(100, 100, 60, 8, 70);
    foreach (banks[b]) banks[b].stall = 1;
    for (int i = 0; i <= IO_MAX_READS; i++)
      push(master.make(0, 8'(i % 5), DIRECTED_BASE + 'h1000 + i * 'h40, 0, 4, AXI_BURST_INCR));
    for (int i = 0; i <= IO_MAX_WRITES; i++)
      push(master.make(1, 8'(i % 5), DIRECTED_BASE + 'h2000 + i * 'h40, 0, 4, AXI_BURST_INCR));
    wait_cycles(300);
    if (master.rd_outstanding != IO_MAX_READS || master.ar_q.size() != 1)
      ref_model.fail($sformatf(
                     "outstanding: %0d reads accepted with the banks stalled, expected %0d",
                     master.rd_outstanding,
                     IO_MAX_READS
                     ));
    if (master.wr_outstanding != IO_MAX_WRITES || master.aw_q.size() != 1)
      ref_model.fail($sformatf(
                     "outstanding: %0d writes accepted with the banks stalled, expected %0d",
                     master.wr_outstanding,
                     IO_MAX_WRITES
                     ));
    if (master.ar_held_full == 0 || master.aw_held_full == 0)
      ref_model.fail("outstanding: the 17th read or write was never offered while 16 were open");
    $display("[%0d] io_port: %0d reads and %0d writes open with the banks stalled", cycle,
             master.rd_outstanding, master.wr_outstanding);
    foreach (banks[b]) banks[b].stall = 0;
    wait_idle("outstanding");
    end_case("outstanding", start, errors_before);
  endtask

  // Same-id writes to one line, with reads behind them
  task automatic case_same_id();
    longint start;
    int errors_before;
    longint unsigned line_addr;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("same_id");
    set_timing(80, 70, 50, 40, 60);
    line_addr = DIRECTED_BASE + 'h3000;
    for (int round = 0; round < 4; round++) begin
      push(master.make(1, 8'h21, line_addr, 3, 4, AXI_BURST_INCR));
      push(master.make(1, 8'h21, line_addr + 8, 1, 3, AXI_BURST_INCR, 1));
      push(master.make(0, 8'h22, line_addr, 3, 4, AXI_BURST_INCR));
      push(master.make(1, 8'h21, line_addr + 'h13, 5, 2, AXI_BURST_INCR, 1));
      push(master.make(1, 8'h21, line_addr + 'h20, 1, 4, AXI_BURST_INCR));
      push(master.make(0, 8'h21, line_addr, 3, 4, AXI_BURST_INCR));
      push(master.make(1, 8'h21, line_addr + 'h30, 15, 0, AXI_BURST_INCR, 2));
      push(master.make(1, 8'h21, line_addr - 'h20, 3, 4, AXI_BURST_INCR));
    end
    wait_idle("same_id");

    // Reads after every write is answered see the last values
    for (int id = 0; id < 4; id++)
      push(master.make(0, 8'(id * 64 + 1), line_addr, 3, 4, AXI_BURST_INCR));
    push(master.make(0, 8'h40, line_addr - 'h20, 5, 4, AXI_BURST_INCR));
    wait_idle("same_id reads");
    end_case("same_id", start, errors_before);
  endtask

  // Full-line writes built from narrow, wrapping and partial beats
  task automatic case_full_line();
    longint start;
    int errors_before;
    longint unsigned base;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("full_line");
    set_timing(80, 70, 60, 12, 70);
    base = DIRECTED_BASE + 'hb000;
    push(master.make(1, 8'ha1, base, 7, 3, AXI_BURST_INCR));
    push(master.make(1, 8'ha1, base + 'h60, 3, 4, AXI_BURST_WRAP));
    push(master.make(1, 8'ha1, base + 'h80, 63, 0, AXI_BURST_INCR));
    push(master.make(1, 8'ha1, base + 'hc0, 15, 2, AXI_BURST_WRAP));
    push(master.make(1, 8'ha2, base + 'h108, 4, 4, AXI_BURST_INCR));
    push(master.make(1, 8'ha3, base + 'h180, 3, 4, AXI_BURST_INCR, 1));
    push(master.make(1, 8'ha3, base + 'h1c0, 31, 1, AXI_BURST_INCR));
    wait_idle("full_line");
    push(master.make(0, 8'ha4, base, 31, 4, AXI_BURST_INCR));
    wait_idle("full_line readback");
    end_case("full_line", start, errors_before);
  endtask

  // FIXED read and write
  task automatic case_fixed();
    longint start;
    int errors_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("fixed");
    set_timing(80, 70, 60, 8, 70);
    push(master.make(0, 8'h31, DIRECTED_BASE + 'h4000, 3, 4, AXI_BURST_FIXED));
    push(master.make(1, 8'h32, DIRECTED_BASE + 'h4040, 3, 4, AXI_BURST_FIXED));
    push(master.make(1, 8'h33, DIRECTED_BASE + 'h4082, 7, 1, AXI_BURST_FIXED));
    push(master.make(0, 8'h34, DIRECTED_BASE + 'h4101, 0, 0, AXI_BURST_FIXED));
    wait_idle("fixed");
    push(master.make(0, 8'h31, DIRECTED_BASE + 'h4040, 7, 4, AXI_BURST_INCR));
    wait_idle("fixed readback");
    end_case("fixed", start, errors_before);
  endtask

  // WRAP of each length and size, and a wrap over four lines starting mid-line
  task automatic case_wrap();
    longint start;
    int errors_before;
    longint unsigned base;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("wrap");
    set_timing(80, 70, 60, 12, 70);
    base = DIRECTED_BASE + 'h5000;
    for (int size = 0; size <= 4; size++)
      for (int k = 0; k < 4; k++) begin
        int len;
        int total;
        longint unsigned a;
        len = (2 << k) - 1;
        total = (len + 1) << size;
        a = base + 'h10 + ((7 * (size + 1) + k) << size) % (total > 64 ? 64 : total);
        a &= ~longint'((1 << size) - 1);
        if (total > 64) a &= ~longint'(63);
        push(master.make(1, 8'h41, a, len, size, AXI_BURST_WRAP, k % 2));
        push(master.make(0, 8'h41, a, len, size, AXI_BURST_WRAP));
        base += 'h100;
      end
    wait_idle("wrap");

    // Start mid-line, so the first line is met again at the end
    push(master.make(1, 8'h42, base + 'h30, 15, 4, AXI_BURST_WRAP));
    wait_idle("wrap mid-line write");
    push(master.make(0, 8'h42, base + 'h30, 15, 4, AXI_BURST_WRAP));
    push(master.make(0, 8'h43, base + 'h00, 15, 4, AXI_BURST_INCR));
    wait_idle("wrap mid-line read");
    end_case("wrap", start, errors_before);
  endtask

  // Narrow unaligned bursts over line boundaries
  task automatic case_narrow();
    longint start;
    int errors_before;
    longint unsigned base;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("narrow");
    set_timing(80, 70, 60, 12, 70);
    base = DIRECTED_BASE + 'h7000;
    for (int size = 0; size < 4; size++) begin
      longint unsigned a;
      a = base + 'h3b + size * 'h105;
      push(master.make(1, 8'h51, a, 20, size, AXI_BURST_INCR, size % 3));
      push(master.make(0, 8'h52, a - 3, 24, size, AXI_BURST_INCR));
      push(master.make(1, 8'h51, a + 'h80, 9, size, AXI_BURST_INCR));
      push(master.make(0, 8'h53, a + 'h7f, 12, size, AXI_BURST_INCR));
    end
    push(master.make(1, 8'h51, base + 'h3f7, 3, 4, AXI_BURST_INCR));
    push(master.make(0, 8'h54, base + 'h3f1, 3, 4, AXI_BURST_INCR));
    wait_idle("narrow");
    for (int size = 0; size < 4; size++)
      push(master.make(0, 8'h55, base + 'h3b + size * 'h105 - 8, 40, size, AXI_BURST_INCR));
    wait_idle("narrow readback");
    end_case("narrow", start, errors_before);
  endtask

  // Strobes outside a narrow beat's lanes are ignored
  task automatic case_stray_strobes();
    longint start;
    int errors_before;
    longint unsigned base;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("stray_strobes");
    set_timing(80, 70, 60, 12, 70);
    base = DIRECTED_BASE + 'hd000;
    for (int size = 0; size < 4; size++)
      push(master.make(1, 8'hb1, base + 'h21 + size * 'h80, 11, size, AXI_BURST_INCR, 3));
    push(master.make(1, 8'hb1, base + 'h240, 3, 2, AXI_BURST_WRAP, 3));
    wait_idle("stray_strobes");
    push(master.make(0, 8'hb2, base, 39, 4, AXI_BURST_INCR));
    wait_idle("stray_strobes readback");
    end_case("stray_strobes", start, errors_before);
  endtask

  // Bursts that end on the 4 KiB boundary
  task automatic case_page();
    longint start;
    int errors_before;
    longint unsigned page;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("page");
    set_timing(90, 80, 70, 8, 80);
    page = DIRECTED_BASE + 'h8000;
    push(master.make(1, 8'h61, page, 255, 4, AXI_BURST_INCR));
    wait_idle("page write");
    push(master.make(0, 8'h62, page, 255, 4, AXI_BURST_INCR));
    push(master.make(1, 8'h63, page + 'hfd9, 9, 2, AXI_BURST_INCR, 1));
    push(master.make(1, 8'h63, page + 'h1f00, 15, 4, AXI_BURST_INCR));
    wait_idle("page");
    push(master.make(0, 8'h64, page + 'hfd0, 11, 2, AXI_BURST_INCR));
    push(master.make(0, 8'h64, page + 'h1f08, 30, 3, AXI_BURST_INCR));
    wait_idle("page readback");
    end_case("page", start, errors_before);
  endtask

  // Exclusive accesses, answered OKAY
  task automatic case_exclusive();
    longint start;
    int errors_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("exclusive");
    set_timing(80, 70, 60, 8, 70);
    push(master.make(0, 8'h71, DIRECTED_BASE + 'h9000, 0, 3, AXI_BURST_INCR, 0, 1));
    push(master.make(1, 8'h71, DIRECTED_BASE + 'h9000, 0, 3, AXI_BURST_INCR, 0, 1));
    push(master.make(0, 8'h72, DIRECTED_BASE + 'h9040, 3, 4, AXI_BURST_INCR, 0, 1));
    push(master.make(1, 8'h72, DIRECTED_BASE + 'h9040, 3, 4, AXI_BURST_INCR, 0, 1));
    wait_idle("exclusive");
    push(master.make(0, 8'h73, DIRECTED_BASE + 'h9000, 7, 4, AXI_BURST_INCR));
    wait_idle("exclusive readback");
    end_case("exclusive", start, errors_before);
  endtask

  // SLVERR from the banks on reads and writes
  task automatic case_errors();
    longint start;
    int errors_before;
    line_addr_t bad;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("errors");
    set_timing(80, 70, 60, 12, 70);
    bad = gw_io_line_of(ERROR_BASE + 'h80);
    ref_model.bad_read[bad] = 1;
    ref_model.bad_read[bad+5] = 1;
    ref_model.bad_write[bad+1] = 1;
    ref_model.bad_write[bad+6] = 1;
    push(master.make(0, 8'h81, ERROR_BASE + 'h40, 11, 4, AXI_BURST_INCR));
    push(master.make(1, 8'h82, ERROR_BASE + 'h90, 9, 4, AXI_BURST_INCR));
    push(master.make(1, 8'h83, ERROR_BASE + 'h180, 3, 4, AXI_BURST_INCR));
    push(master.make(1, 8'h83, ERROR_BASE + 'h1c0, 7, 4, AXI_BURST_INCR));
    push(master.make(0, 8'h84, ERROR_BASE + 'h150, 15, 3, AXI_BURST_INCR));
    push(master.make(0, 8'h85, ERROR_BASE + 'h1a0, 1, 4, AXI_BURST_INCR));
    wait_idle("errors");
    push(master.make(0, 8'h86, ERROR_BASE + 'h1c0, 3, 4, AXI_BURST_INCR));
    push(master.make(0, 8'h86, ERROR_BASE + 'hc0, 3, 4, AXI_BURST_INCR));
    wait_idle("errors readback");
    end_case("errors", start, errors_before);
  endtask

  // Stash writes: full and partial lines, targets enabled and not, done with error, FIXED
  task automatic case_stash();
    longint start;
    int errors_before;
    longint unsigned base;
    longint full_before;
    longint part_before;
    longint hints_before;
    longint err_before;
    longint disabled_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("stash");
    set_timing(80, 70, 60, 12, 70);
    base = STASH_BASE;
    ref_model.bad_write[gw_io_line_of(base+'h140)] = 1;
    ref_model.bad_write[gw_io_line_of(base+'h300)] = 1;
    full_before = stash.stash_full_ops;
    part_before = stash.stash_part_ops;
    hints_before = stash.hints_seen;
    err_before = stash.stash_err_dones;
    disabled_before = stash.disabled_ops;

    // Every write stashes, to the cores of half the targets enabled
    stash.stash_pct = 100;
    stash.set_ctrl(8'b1010_0101);
    for (int core = 0; core < NUM_CORES; core++) begin
      stash.core_pick = core;
      push(master.make(1, 8'(8'he0 + core), base + core * 'h40, 3, 4, AXI_BURST_INCR));
      wait_idle("stash full line");
    end
    stash.core_pick = -1;
    push(master.make(1, 8'he8, base + 'h200, 15, 4, AXI_BURST_INCR));
    push(master.make(1, 8'he9, base + 'h100, 11, 4, AXI_BURST_INCR, 1));
    push(master.make(1, 8'he9, base + 'h5c8, 9, 3, AXI_BURST_INCR));
    push(master.make(1, 8'hea, base + 'h3a0, 15, 2, AXI_BURST_WRAP));
    push(master.make(1, 8'heb, base + 'h300, 3, 4, AXI_BURST_INCR));
    push(master.make(1, 8'hec, base + 'h400, 3, 4, AXI_BURST_FIXED));
    wait_idle("stash mixed");

    // Stash requested with every target disabled, and no stash with every target enabled
    stash.set_ctrl('0);
    push(master.make(1, 8'hed, base + 'h440, 7, 4, AXI_BURST_INCR));
    wait_idle("stash disabled");
    stash.set_ctrl('1);
    stash.stash_pct = 0;
    push(master.make(1, 8'hee, base + 'h4c0, 7, 4, AXI_BURST_INCR));
    wait_idle("stash not asked");

    // Random writes with the enables changing under traffic
    stash.stash_pct = 60;
    stash.ctrl_flip_pct = 3;
    master.region_base = base + 'h1000;
    master.region_pages = 1;
    master.id_count = 4;
    for (int i = 0; i < 200; i++) void'(master.push_random(1));
    wait_idle("stash random");
    master.region_base = 40'h00_0012_0000;
    stash.ctrl_flip_pct = 0;
    stash.stash_pct = 30;
    stash.set_ctrl(8'b0110_1001);
    ref_model.bad_write.delete();

    push(master.make(0, 8'hef, base, 31, 4, AXI_BURST_INCR));
    wait_idle("stash readback");
    if (stash.stash_full_ops == full_before || stash.stash_part_ops == part_before ||
        stash.hints_seen == hints_before || stash.stash_err_dones == err_before ||
        stash.disabled_ops == disabled_before)
      ref_model.fail($sformatf(
                     "stash: a kind of stash operation was not reached (%0d full, %0d partial, %0d hints, %0d with error, %0d disabled)",
                     stash.stash_full_ops - full_before,
                     stash.stash_part_ops - part_before,
                     stash.hints_seen - hints_before,
                     stash.stash_err_dones - err_before,
                     stash.disabled_ops - disabled_before
                     ));
    end_case("stash", start, errors_before);
  endtask

  // Random bursts with random timing on every channel
  task automatic case_random(string name, int bursts, bit with_errors, int pages, int ids);
    longint start;
    int errors_before;
    int sent;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case(name);
    master.region_pages = pages;
    master.id_count = ids;
    if (with_errors) begin
      line_addr_t first;
      first = gw_io_line_of(master.region_base);
      for (int i = 0; i < 3; i++) begin
        ref_model.bad_read[first+$urandom_range(127)]  = 1;
        ref_model.bad_write[first+$urandom_range(127)] = 1;
      end
    end
    sent = 0;
    while (sent < bursts) begin
      @(negedge clk);
      if (stalled(start)) break;
      if (sent % 200 == 0) begin
        int pick;
        pick = $urandom_range(3);
        case (pick)
          0: set_timing(100, 100, 100, 3, 100);
          1: set_timing(70, 70, 60, 16, 70);
          2: set_timing(40, 30, 30, 40, 50);
          default: set_timing(90, 20, 80, 8, 90);
        endcase
      end
      if (master.queued() < 40 && $urandom_range(3) != 0) begin
        if (master.push_random($urandom_range(1))) sent++;
      end
    end
    wait_idle(name);
    ref_model.bad_read.delete();
    ref_model.bad_write.delete();
    end_case(name, start, errors_before);
  endtask

  // Responses refused and one bank stalled for a long time, then released
  task automatic case_backpressure();
    longint start;
    int errors_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("backpressure");
    set_timing(100, 0, 80, 6, 90);
    banks[2].stall = 1;
    master.region_pages = 2;
    master.id_count = 4;
    for (int i = 0; i < 60; i++) void'(master.push_random($urandom_range(1)));
    wait_cycles(STALL_CYCLES / 2);
    $display("[%0d] io_port: %0d reads and %0d writes open with responses refused", cycle,
             master.rd_outstanding, master.wr_outstanding);
    master.rready_pct = 100;
    master.bready_pct = 100;
    wait_cycles(STALL_CYCLES / 4);
    banks[2].stall = 0;
    wait_idle("backpressure");
    end_case("backpressure", start, errors_before);
  endtask

  // Reads of other ids and banks behind a read whose bank is stalled
  task automatic case_blocked_bank();
    longint start;
    int errors_before;
    longint done_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("blocked_bank");
    set_timing(100, 100, 100, 4, 100);
    banks[2].stall = 1;
    push(master.make(0, 8'hc1, DIRECTED_BASE + 'he080, 0, 4, AXI_BURST_INCR));
    wait_cycles(4);
    done_before = master.reads_done;
    for (int i = 0; i < 8; i++)
      push(master.make(0, 8'(8'hc2 + i), DIRECTED_BASE + 'he100 + i * 'h100, 0, 4,
                       AXI_BURST_INCR));
    wait_cycles(400);
    $display("[%0d] io_port: %0d of 8 reads to free banks answered while an older read waits on a stalled bank",
             cycle, master.reads_done - done_before);
    banks[2].stall = 0;
    wait_idle("blocked_bank");
    end_case("blocked_bank", start, errors_before);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after the sweep
  task automatic case_reset_mid();
    longint start;
    int errors_before;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("reset_mid");
    set_timing(70, 70, 60, 16, 70);
    for (int i = 0; i < 30; i++) void'(master.push_random($urandom_range(1)));
    wait_cycles(120);
    $display("[%0d] io_port: reset with %0d reads and %0d writes outstanding", cycle,
             master.rd_outstanding, master.wr_outstanding);
    first_access_seen = 0;
    master.valid_pct  = 100;
    start_reset(1);
    push(master.make(1, 8'h91, DIRECTED_BASE + 'ha000, 3, 4, AXI_BURST_INCR));
    push(master.make(0, 8'h92, DIRECTED_BASE + 'ha000, 3, 4, AXI_BURST_INCR));
    finish_reset();
    wait_idle("reset_mid");
    if (!first_access_seen)
      ref_model.fail("reset_mid: AR and AW not both valid in the first cycle after the sweep");
    master.valid_pct = 70;
    for (int i = 0; i < 60; i++) void'(master.push_random($urandom_range(1)));
    wait_idle("reset_mid traffic");
    end_case("reset_mid", start, errors_before);
  endtask

  // Read and write throughput with every channel ready
  task automatic case_throughput();
    longint start;
    int errors_before;
    real rate;
    start = cycle;
    errors_before = ref_model.errors;
    begin_case("throughput");
    set_timing(100, 100, 100, 1, 100);
    master.clear_counts();
    for (int i = 0; i < THROUGHPUT_BURSTS; i++)
      push(master.make(0, 8'(i % 8), DIRECTED_BASE + 'hc000 + i * 'h100, 15, 4, AXI_BURST_INCR));
    wait_idle("throughput reads");
    rate = real'(master.rd_bytes) / real'(master.last_cycle - master.first_cycle + 1);
    $display(
        "[%0d] io_port: read throughput %0.2f bytes per cycle (%0d bytes in %0d cycles, bus %0d)",
        cycle, rate, master.rd_bytes, master.last_cycle - master.first_cycle + 1, GW_IO_BUS_BYTES);
    master.clear_counts();
    for (int i = 0; i < THROUGHPUT_BURSTS; i++)
      push(master.make(1, 8'(i % 8), DIRECTED_BASE + 'h10000 + i * 'h100, 15, 4, AXI_BURST_INCR));
    wait_idle("throughput writes");
    rate = real'(master.wr_bytes) / real'(master.last_cycle - master.first_cycle + 1);
    $display(
        "[%0d] io_port: write throughput %0.2f bytes per cycle (%0d bytes in %0d cycles, bus %0d)",
        cycle, rate, master.wr_bytes, master.last_cycle - master.first_cycle + 1, GW_IO_BUS_BYTES);

    // Again with every line operation taking 14 cycles in the bank
    foreach (banks[b]) begin
      banks[b].perform_min = BANK_LATENCY;
      banks[b].perform_max = BANK_LATENCY;
    end
    master.clear_counts();
    for (int i = 0; i < THROUGHPUT_BURSTS; i++)
      push(master.make(0, 8'(i % 8), DIRECTED_BASE + 'hc000 + i * 'h100, 15, 4, AXI_BURST_INCR));
    wait_idle("throughput reads, slow banks");
    rate = real'(master.rd_bytes) / real'(master.last_cycle - master.first_cycle + 1);
    $display("[%0d] io_port: read throughput %0.2f bytes per cycle with %0d-cycle banks", cycle,
             rate, BANK_LATENCY);
    master.clear_counts();
    for (int i = 0; i < THROUGHPUT_BURSTS; i++)
      push(master.make(1, 8'(i % 8), DIRECTED_BASE + 'h10000 + i * 'h100, 15, 4, AXI_BURST_INCR));
    wait_idle("throughput writes, slow banks");
    rate = real'(master.wr_bytes) / real'(master.last_cycle - master.first_cycle + 1);
    $display("[%0d] io_port: write throughput %0.2f bytes per cycle with %0d-cycle banks", cycle,
             rate, BANK_LATENCY);
    end_case("throughput", start, errors_before);
  endtask

  // Every line a bank holds matches the reference
  task automatic check_memory();
    int lines;
    lines = 0;
    foreach (banks[b])
      foreach (banks[b].mem[l]) begin
        lines++;
        if (banks[b].mem[l] !== ref_model.line_of(l))
          ref_model.fail($sformatf("bank %0d line 0x%0h differs from the reference at the end", b, l
                         ));
      end
    $display("[%0d] io_port: %0d lines compared with the reference", cycle, lines);
  endtask

  initial begin
    int assertion_failures;
    rst_n = 1'b0;
    init_done = 1'b0;
    ref_model = new();
    master = new(io_if, ref_model);
    banks[0] = new(0, bank_if[0], ref_model);
    banks[1] = new(1, bank_if[1], ref_model);
    banks[2] = new(2, bank_if[2], ref_model);
    banks[3] = new(3, bank_if[3], ref_model);
    stash = new(io_if, stash_if, ref_model, master);
    stash.bank_vif[0] = bank_if[0];
    stash.bank_vif[1] = bank_if[1];
    stash.bank_vif[2] = bank_if[2];
    stash.bank_vif[3] = bank_if[3];
    stash_if.stash_ctrl = 8'b0110_1001;
    stash_if.awuser = '0;
    master.region_base = 40'h00_0012_0000;
    master.reset();
    foreach (banks[b]) banks[b].reset();
    stash.reset();
    @(negedge clk);
    started = 1;

    case_first_access();
    case_sweep_valid();
    case_outstanding();
    case_same_id();
    case_full_line();
    case_fixed();
    case_wrap();
    case_narrow();
    case_stray_strobes();
    case_page();
    case_exclusive();
    case_errors();
    case_stash();
    case_random("random", RANDOM_BURSTS, 1, 2, 6);
    case_random("random_dense", RANDOM_BURSTS / 2, 0, 1, 2);
    case_random("random_ids", RANDOM_BURSTS / 2, 1, 4, 40);
    if (max_busy_banks < 2)
      ref_model.fail($sformatf(
                     "line operations never ran in two banks at once (at most %0d)", max_busy_banks
                     ));
    case_backpressure();
    case_blocked_bank();
    case_reset_mid();
    case_throughput();
    check_memory();

    master.summary();
    foreach (banks[b])
    $display(
        "io_port: bank %0d granted %0d, %0d reads and %0d writes performed, %0d errors sent, at most %0d in flight",
        b,
        banks[b].granted,
        banks[b].reads_done,
        banks[b].writes_done,
        banks[b].errors_sent,
        banks[b].max_in_flight
    );
    $display(
        "io_port: %0d read beats checked, %0d racing bytes, %0d read ops, %0d full and %0d partial write ops (%0d merged pieces), %0d read and %0d write SLVERR",
        ref_model.beats_checked, ref_model.race_bytes, ref_model.read_ops,
        ref_model.write_ops_full, ref_model.write_ops_part, ref_model.write_ops_merged,
        ref_model.rd_slverr, ref_model.wr_slverr);
    $display("io_port: at most %0d banks busy at once, %0d cycles with two or more",
             max_busy_banks, cycles_multi_bank);
    stash.summary();
    assertion_failures = io_if.failures + bank_if[0].failures + bank_if[1].failures +
        bank_if[2].failures + bank_if[3].failures + stash_if.failures;
    if (assertion_failures > 0)
      ref_model.fail($sformatf("%0d interface assertions failed", assertion_failures));
    if (ref_model.errors == 0) $display("io_port: TEST PASSED");
    else $display("io_port: TEST FAILED with %0d errors", ref_model.errors);
    $finish;
  end
endmodule
