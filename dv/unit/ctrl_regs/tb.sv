// Control register unit test

module tb;
  import gw_pkg::*;

  `include "ctrl_model.svh"

  localparam int DUTS = 2;
  localparam int SMALL_SETS = 64;
  localparam int SOURCES = NUM_BANKS + 2;
  localparam int RANDOM_TRANSFERS = 6000;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int IRQ_SETTLE = 5;

  logic                                                                 clk;
  logic                                                                 rst_n;

  // APB bus shared by both instances
  logic                                                                 psel;
  logic                                                                 penable;
  logic                                                                 pwrite;
  logic       [APB_ADDR_WIDTH-1:0]                                      paddr;
  logic       [APB_DATA_WIDTH-1:0]                                      pwdata;
  logic       [               3:0]                                      pstrb;
  logic       [               2:0]                                      pprot;

  // Event inputs shared by both instances
  logic       [     NUM_BANKS-1:0]                                      init_done;
  logic       [          DUTS-1:0]                                      mnt_issue;
  logic       [          DUTS-1:0]                                      mnt_done;
  logic       [          DUTS-1:0]                                      mnt_short;
  logic       [     NUM_BANKS-1:0]                                      bank_err_valid;
  err_evt_t   [     NUM_BANKS-1:0]                                      bank_err;
  logic                                                                 mem_err_valid;
  err_evt_t                                                             mem_err;
  logic                                                                 ingress_err_valid;
  err_evt_t                                                             ingress_err;
  logic       [     NUM_BANKS-1:0]                                      occ_inc;
  part_t      [     NUM_BANKS-1:0]                                      occ_inc_part;
  logic       [     NUM_BANKS-1:0]                                      occ_dec;
  part_t      [     NUM_BANKS-1:0]                                      occ_dec_part;
  logic       [     NUM_BANKS-1:0]                                      miss;
  part_t      [     NUM_BANKS-1:0]                                      miss_part;
  logic       [     NUM_BANKS-1:0]                                      stash_sent;
  logic       [     NUM_BANKS-1:0]                                      stash_dropped;
  logic       [     NUM_BANKS-1:0]                                      lock_replaced;
  logic       [     NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0]                  pf_cur_distance;
  logic       [     NUM_BANKS-1:0]                                      pf_event_valid;
  pf_event_t  [     NUM_BANKS-1:0]                                      pf_event;

  // Outputs of each instance
  logic       [          DUTS-1:0][APB_DATA_WIDTH-1:0]                  prdata;
  logic       [          DUTS-1:0]                                      pready;
  logic       [          DUTS-1:0]                                      pslverr;
  part_t      [          DUTS-1:0][     NUM_CORES-1:0]                  core_part;
  part_t      [          DUTS-1:0]                                      io_part;
  way_mask_t  [          DUTS-1:0][     NUM_PARTS-1:0]                  way_mask;
  logic       [          DUTS-1:0][     NUM_PARTS-1:0][QUOTA_WIDTH-1:0] slot_quota;
  logic       [          DUTS-1:0][     NUM_PARTS-1:0]                  bw_unlimited;
  logic       [          DUTS-1:0][     NUM_PARTS-1:0][           15:0] bw_rate;
  logic       [          DUTS-1:0][     NUM_PARTS-1:0][           15:0] bw_burst;
  logic       [          DUTS-1:0][              31:0]                  trk_timeout;
  way_mask_t  [          DUTS-1:0]                                      way_lock;
  logic       [          DUTS-1:0]                                      mnt_start;
  logic       [          DUTS-1:0][               2:0]                  mnt_op;
  logic       [          DUTS-1:0][               1:0]                  mnt_range;
  part_t      [          DUTS-1:0]                                      mnt_part;
  line_addr_t [          DUTS-1:0]                                      mnt_addr_start;
  line_addr_t [          DUTS-1:0]                                      mnt_addr_end;
  logic       [          DUTS-1:0][  MAX_SET_BITS-1:0]                  mnt_set_first;
  logic       [          DUTS-1:0][  MAX_SET_BITS-1:0]                  mnt_set_last;
  logic       [          DUTS-1:0][  WAY_ID_WIDTH-1:0]                  mnt_way_first;
  logic       [          DUTS-1:0][  WAY_ID_WIDTH-1:0]                  mnt_way_last;
  logic       [          DUTS-1:0][     NUM_BANKS-1:0]                  mnt_banks;
  logic       [          DUTS-1:0][              15:0]                  mnt_interval;
  logic       [          DUTS-1:0][     NUM_CORES-1:0]                  stash_ctrl;
  logic       [          DUTS-1:0]                                      irq;
  pf_ctrl_t   [          DUTS-1:0][     NUM_PARTS-1:0]                  pf_ctrl;
  logic       [          DUTS-1:0][     NUM_PARTS-1:0]                  pf_ctrl_write;

  // One instance at the full size and one small, for the set range check
  for (genvar d = 0; d < DUTS; d++) begin : g_dut
    gw_ctrl_regs #(
        .SETS(d == 0 ? DEFAULT_SETS : SMALL_SETS)
    ) dut (
        .i_clk              (clk),
        .i_rst_n            (rst_n),
        .i_apb_psel         (psel),
        .i_apb_penable      (penable),
        .i_apb_pwrite       (pwrite),
        .i_apb_paddr        (paddr),
        .i_apb_pwdata       (pwdata),
        .i_apb_pstrb        (pstrb),
        .i_apb_pprot        (pprot),
        .o_apb_prdata       (prdata[d]),
        .o_apb_pready       (pready[d]),
        .o_apb_pslverr      (pslverr[d]),
        .i_init_done        (init_done),
        .o_core_part        (core_part[d]),
        .o_io_part          (io_part[d]),
        .o_way_mask         (way_mask[d]),
        .o_slot_quota       (slot_quota[d]),
        .o_bw_unlimited     (bw_unlimited[d]),
        .o_bw_rate          (bw_rate[d]),
        .o_bw_burst         (bw_burst[d]),
        .o_trk_timeout      (trk_timeout[d]),
        .o_way_lock         (way_lock[d]),
        .o_mnt_start        (mnt_start[d]),
        .o_mnt_op           (mnt_op[d]),
        .o_mnt_range        (mnt_range[d]),
        .o_mnt_part         (mnt_part[d]),
        .o_mnt_addr_start   (mnt_addr_start[d]),
        .o_mnt_addr_end     (mnt_addr_end[d]),
        .o_mnt_set_first    (mnt_set_first[d]),
        .o_mnt_set_last     (mnt_set_last[d]),
        .o_mnt_way_first    (mnt_way_first[d]),
        .o_mnt_way_last     (mnt_way_last[d]),
        .o_mnt_banks        (mnt_banks[d]),
        .o_mnt_interval     (mnt_interval[d]),
        .i_mnt_issue        (mnt_issue[d]),
        .i_mnt_done         (mnt_done[d]),
        .i_mnt_short        (mnt_short[d]),
        .i_bank_err_valid   (bank_err_valid),
        .i_bank_err         (bank_err),
        .i_mem_err_valid    (mem_err_valid),
        .i_mem_err          (mem_err),
        .i_ingress_err_valid(ingress_err_valid),
        .i_ingress_err      (ingress_err),
        .i_occ_inc          (occ_inc),
        .i_occ_inc_part     (occ_inc_part),
        .i_occ_dec          (occ_dec),
        .i_occ_dec_part     (occ_dec_part),
        .i_miss             (miss),
        .i_miss_part        (miss_part),
        .o_stash_ctrl       (stash_ctrl[d]),
        .i_stash_sent       (stash_sent),
        .i_stash_dropped    (stash_dropped),
        .i_lock_replaced    (lock_replaced),
        .o_pf_ctrl          (pf_ctrl[d]),
        .o_pf_ctrl_write    (pf_ctrl_write[d]),
        .i_pf_cur_distance  (pf_cur_distance),
        .i_pf_event_valid   (pf_event_valid),
        .i_pf_event         (pf_event),
        .o_irq              (irq[d])
    );
  end

  ctrl_model model       [DUTS];
  int        errors;
  int        cycle;
  int        irq_hold;
  int        start_pulses[DUTS];
  int        pf_pulses   [DUTS] [NUM_PARTS];
  logic      rst_sampled;

  // Clock, watchdog and per-cycle checks
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    rst_sampled <= rst_n;
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "ctrl_regs: watchdog expired at cycle %0d", cycle);
  end

  // Check the interrupt once the model has been still for a few cycles
  always @(negedge clk) begin
    if (rst_n && rst_sampled) begin
      if (irq_hold > 0) irq_hold--;
      for (int d = 0; d < DUTS; d++) begin
        if (irq_hold == 0 && irq[d] !== model[d].irq()) begin
          errors++;
          $error("ctrl_regs: dut %0d o_irq %b, expected %b (model status %h enable %h)", d, irq[d],
                 model[d].irq(), model[d].irq_status, model[d].irq_enable);
        end
        if (mnt_start[d] === 1'b1) start_pulses[d]++;

        // A PF_CTRL write pulse comes with the new value
        for (int p = 0; p < NUM_PARTS; p++) begin
          if (pf_ctrl_write[d][p] === 1'b1) begin
            pf_pulses[d][p]++;
            if (pf_ctrl[d][p] !== model_pf_ctrl(d, p)) begin
              errors++;
              $error("ctrl_regs: dut %0d PF_CTRL%0d write pulse with value %h, expected %h", d, p,
                     pf_ctrl[d][p], model_pf_ctrl(d, p));
            end
          end
        end
      end
    end else if (!rst_sampled) begin
      for (int d = 0; d < DUTS; d++) begin
        if (pready[d] !== 1'b0 || irq[d] !== 1'b0 || mnt_start[d] !== 1'b0 ||
            pf_ctrl_write[d] !== '0) begin
          errors++;
          $error("ctrl_regs: dut %0d PREADY, o_irq, start or a PF_CTRL write pulse high in reset",
                 d);
        end
      end
    end
  end

  // Load the distance in use as the prefetcher does, at the end of the
  // cycle in which a PF_CTRLp write pulse reaches it
  always @(posedge clk) begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (pf_ctrl_write[0][p] === 1'b1) pf_cur_distance[p] <= pf_ctrl[0][p].distance;
    end
  end

  function automatic void model_changed();
    irq_hold = IRQ_SETTLE;
  endfunction

  // PF_CTRLp of the model in the form of the control output
  function automatic pf_ctrl_t model_pf_ctrl(int d, int p);
    return '{
        distance: model[d].pf_distance[p],
        degree: model[d].pf_degree[p],
        adapt: model[d].pf_adapt[p],
        en: model[d].pf_en[p]
    };
  endfunction

  // ---------------------------------------------------------------------
  // APB master

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     output logic [31:0] rdata[DUTS], output logic err[DUTS]);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    pstrb   = strb;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pready[d] !== 1'b1) begin
        errors++;
        $error("ctrl_regs: dut %0d inserted a wait state", d);
      end
      rdata[d] = prdata[d];
      err[d]   = pslverr[d];
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata  [DUTS];
    logic        err    [DUTS];
    bit          exp_err[DUTS];
    for (int d = 0; d < DUTS; d++) exp_err[d] = model[d].write(addr, data, strb);
    model_changed();
    apb(1'b1, addr, data, strb, rdata, err);
    model_changed();
    for (int d = 0; d < DUTS; d++) begin
      if (err[d] !== exp_err[d]) begin
        errors++;
        $error("ctrl_regs: dut %0d write %h to %h strobes %h: PSLVERR %b, expected %b", d, data,
               addr, strb, err[d], exp_err[d]);
      end
    end
    check_outputs();
  endtask

  task automatic reg_read(logic [11:0] addr);
    logic  [31:0] rdata  [DUTS];
    logic         err    [DUTS];
    string        result;
    apb(1'b0, addr, $urandom, 4'($urandom), rdata, err);
    for (int d = 0; d < DUTS; d++) begin
      result = model[d].read(addr, rdata[d], err[d]);
      if (result != "") begin
        errors++;
        $error("ctrl_regs: dut %0d read of %h: %s", d, addr, result);
      end
    end
  endtask

  // Compare the configuration outputs with the model
  task automatic check_outputs();
    @(negedge clk);
    for (int d = 0; d < DUTS; d++) begin
      bit ok;
      ok = io_part[d] == model[d].io_part && trk_timeout[d] == model[d].trk_timeout &&
          mnt_op[d] == model[d].mnt_op && mnt_range[d] == model[d].mnt_range &&
          mnt_part[d] == model[d].mnt_part && way_lock[d] == model[d].way_lock &&
          mnt_addr_start[d] == model[d].mnt_start_addr &&
          mnt_addr_end[d] == model[d].mnt_end_addr &&
          mnt_set_first[d] == model[d].set_first && mnt_set_last[d] == model[d].set_last &&
          mnt_way_first[d] == model[d].way_first && mnt_way_last[d] == model[d].way_last &&
          mnt_banks[d] == model[d].banks && mnt_interval[d] == model[d].interval &&
          stash_ctrl[d] == model[d].stash_ctrl;
      for (int c = 0; c < NUM_CORES; c++) ok &= core_part[d][c] == model[d].core_part[c];
      for (int p = 0; p < NUM_PARTS; p++) begin
        ok &= pf_ctrl[d][p] == model_pf_ctrl(d, p);
        ok &= way_mask[d][p] == model[d].way_mask[p];
        ok &= slot_quota[d][p] == model[d].slot_quota[p];
        ok &= bw_unlimited[d][p] == model[d].bw_unlimited[p];
        ok &= bw_rate[d][p] == model[d].bw_rate[p];
        ok &= bw_burst[d][p] == model[d].bw_burst[p];
      end
      if (!ok) begin
        errors++;
        $error("ctrl_regs: dut %0d configuration outputs differ from the model", d);
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Event sources

  task automatic idle_inputs();
    bank_err_valid    = '0;
    mem_err_valid     = 1'b0;
    ingress_err_valid = 1'b0;
    occ_inc           = '0;
    occ_dec           = '0;
    miss              = '0;
    stash_sent        = '0;
    stash_dropped     = '0;
    lock_replaced     = '0;
    pf_event_valid    = '0;
    mnt_issue         = '0;
    mnt_done          = '0;
    mnt_short         = '0;
  endtask

  function automatic event_t random_event();
    event_t evt;
    evt.kind = err_kind_e'($urandom_range(0, 7));
    evt.addr = {2'($urandom), $urandom};
    evt.info = 16'($urandom);
    return evt;
  endfunction

  // Drive one cycle of events from a random set of sources
  task automatic error_cycle(int max_sources, int kind_limit = 7);
    event_t evts[$];
    event_t evt;
    @(negedge clk);
    for (int s = 0; s < SOURCES; s++) begin
      if (evts.size() < max_sources && $urandom_range(0, 1) == 1) begin
        evt = random_event();
        evt.kind = err_kind_e'($urandom_range(0, kind_limit));
        evts.push_back(evt);
        if (s < NUM_BANKS) begin
          bank_err_valid[s] = 1'b1;
          bank_err[s]       = '{kind: evt.kind, addr: evt.addr, info: evt.info};
        end else if (s == NUM_BANKS) begin
          mem_err_valid = 1'b1;
          mem_err       = '{kind: evt.kind, addr: evt.addr, info: evt.info};
        end else begin
          ingress_err_valid = 1'b1;
          ingress_err       = '{kind: evt.kind, addr: evt.addr, info: evt.info};
        end
      end else if (s < NUM_BANKS) begin
        bank_err[s] = random_err();
      end
    end
    for (int d = 0; d < DUTS; d++) model[d].events(evts);
    model_changed();
    @(negedge clk);
    idle_inputs();
  endtask

  function automatic err_evt_t random_err();
    event_t evt;
    evt = random_event();
    return '{kind: evt.kind, addr: evt.addr, info: evt.info};
  endfunction

  // Drive a burst of occupancy and miss events
  task automatic counter_burst(int cycles);
    longint pending[NUM_PARTS];
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      for (int p = 0; p < NUM_PARTS; p++) pending[p] = model[0].occupancy[p];
      for (int b = 0; b < NUM_BANKS; b++) begin
        occ_inc[b]      = 1'($urandom_range(0, 1));
        occ_inc_part[b] = 3'($urandom_range(0, 3));
        miss[b]         = 1'($urandom_range(0, 1));
        miss_part[b]    = 3'($urandom);
        occ_dec_part[b] = 3'($urandom_range(0, 3));
        occ_dec[b]      = $urandom_range(0, 2) == 0 && pending[occ_dec_part[b]] > 0;
        if (occ_dec[b]) pending[occ_dec_part[b]]--;
        for (int d = 0; d < DUTS; d++) begin
          if (occ_inc[b]) model[d].occupancy[occ_inc_part[b]]++;
          if (occ_dec[b]) model[d].occupancy[occ_dec_part[b]]--;
          if (miss[b]) model[d].miss[miss_part[b]]++;
        end
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // Addresses and data

  logic [11:0] mapped_addrs[$];

  function automatic void build_map();
    for (int a = 0; a < 4096; a += 4) begin
      if (model[0].mapped(12'(a))) mapped_addrs.push_back(12'(a));
    end
  endfunction

  function automatic logic [31:0] random_data();
    case ($urandom_range(
        0, 7
    ))
      0: return '0;
      1: return '1;
      2: return 32'($urandom_range(0, 20));
      3: return 32'h8000_0000 | 32'($urandom_range(0, 3));
      4: return {$urandom_range(0, 1) == 1, 15'b0, 16'($urandom_range(0, 3))};
      5: return {18'b0, 6'($urandom_range(0, 33)), 1'b0, 3'($urandom_range(0, 5)), 3'b0, 1'($urandom)};
      default: return $urandom;
    endcase
  endfunction

  task automatic read_all();
    foreach (mapped_addrs[i]) reg_read(mapped_addrs[i]);
  endtask

  // ---------------------------------------------------------------------
  // Tests

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    init_done = '0;
    for (int d = 0; d < DUTS; d++) model[d].reset();
    foreach (pf_pulses[d, p]) pf_pulses[d][p] = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_changed();
  endtask

  // Read every offset, mapped or not, and a few unaligned ones
  task automatic test_reset_values();
    $display("ctrl_regs: reset values and the whole map");
    for (int a = 0; a < 4096; a += 4) reg_read(12'(a));
    for (int i = 0; i < 64; i++) reg_read(12'($urandom) | 12'd1 + 12'($urandom_range(0, 2)));
  endtask

  // Writes to read-only registers, with partial strobes and unaligned
  task automatic test_write_rules();
    $display("ctrl_regs: access types and refused writes");
    foreach (mapped_addrs[i]) begin
      reg_write(mapped_addrs[i], $urandom, 4'($urandom_range(0, 14)));
      reg_read(mapped_addrs[i]);
    end
    for (int i = 0; i < 64; i++) begin
      reg_write((12'($urandom) & 12'hFFC) | 12'($urandom_range(1, 3)), $urandom);
    end
    for (int a = 0; a < 4096; a += 4) begin
      if (!model[0].mapped(12'(a)) && $urandom_range(0, 7) == 0) reg_write(12'(a), $urandom);
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      reg_write(12'h100 + 12'(4 * p), 32'hFFFF_0000);
      reg_write(12'h100 + 12'(4 * p), 32'h0000_0001 << p);
      reg_write(12'h120 + 12'(4 * p), 32'd17);
      reg_write(12'h120 + 12'(4 * p), 32'h20 | 32'(p));
      reg_write(12'h140 + 12'(4 * p), 32'h7FFF_0000);
      reg_write(12'h140 + 12'(4 * p), 32'h8000_0000);
      reg_write(12'h140 + 12'(4 * p), 32'(p + 1));
      reg_write(12'h160 + 12'(4 * p), 32'hFFFF_0000);
      reg_write(12'h160 + 12'(4 * p), 32'(p + 3));
    end
    read_all();
  endtask

  // Random writes and reads over the map
  task automatic test_random_traffic();
    logic [11:0] addr;
    $display("ctrl_regs: %0d random transfers", RANDOM_TRANSFERS);
    for (int i = 0; i < RANDOM_TRANSFERS; i++) begin
      case ($urandom_range(
          0, 19
      ))
        0: addr = 12'($urandom);
        1: addr = 12'($urandom) & 12'hFFC;
        default: addr = mapped_addrs[$urandom_range(0, mapped_addrs.size()-1)];
      endcase
      if ($urandom_range(0, 1) == 1) begin
        reg_write(addr, random_data(), $urandom_range(0, 9) == 0 ? 4'($urandom) : 4'hF);
        maybe_finish();
      end else begin
        reg_read(addr);
      end
      if (i % 1000 == 999) $display("ctrl_regs:   %0d transfers", i + 1);
    end
    read_all();
  endtask

  // Run the maintenance engine of each instance whose command started
  task automatic finish_command();
    bit active [DUTS];
    int issued;
    for (int d = 0; d < DUTS; d++) begin
      active[d] = model[d].started;
      model[d].started = 1'b0;
    end
    repeat (2) @(negedge clk);
    check_start_pulses(active);
    issued = $urandom_range(0, 12);
    for (int i = 0; i < issued; i++) begin
      bit short_line;
      short_line = $urandom_range(0, 5) == 0;
      @(negedge clk);
      for (int d = 0; d < DUTS; d++) begin
        if (active[d]) begin
          mnt_issue[d] = 1'b1;
          mnt_short[d] = short_line;
          model[d].count++;
          if (short_line) model[d].load_short = 1'b1;
        end
      end
      @(negedge clk);
      mnt_issue = '0;
      mnt_short = '0;
    end

    // Writes while busy
    reg_read(12'h220);
    reg_read(12'h224);
    reg_write(12'h214, $urandom);
    reg_write(12'h200, 32'h8000_0011);
    reg_write(12'h21C, $urandom);

    // Complete the command
    @(negedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (active[d]) begin
        mnt_done[d] = 1'b1;
        model[d].mnt_done();
      end
    end
    model_changed();
    @(negedge clk);
    mnt_done = '0;
    repeat (2) @(negedge clk);
    reg_read(12'h220);
    reg_read(12'h224);
  endtask

  task automatic check_start_pulses(bit active[DUTS]);
    for (int d = 0; d < DUTS; d++) begin
      if (start_pulses[d] != int'(active[d])) begin
        errors++;
        $error("ctrl_regs: dut %0d gave %0d start pulses, expected %0d", d, start_pulses[d],
               active[d]);
      end
      start_pulses[d] = 0;
    end
  endtask

  task automatic maybe_finish();
    if (model[0].started || model[1].started) finish_command();
  endtask

  // Start refusals and the command fields
  task automatic test_maintenance();
    $display("ctrl_regs: maintenance commands");
    reg_write(12'h21C, 32'd7);
    reg_write(12'h200, 32'h8000_0000);
    reg_write(12'h200, 32'h8000_0031);
    reg_write(12'h200, 32'h0000_0033);
    reg_read(12'h200);

    // Address range that ends before it starts, then a good one
    reg_write(12'h204, 32'h0000_1040);
    reg_write(12'h208, 32'h0000_0002);
    reg_write(12'h20C, 32'hFFFF_FFC0);
    reg_write(12'h210, 32'h0000_0001);
    reg_write(12'h200, 32'h8000_0001);
    reg_write(12'h210, 32'h0000_0002);
    reg_write(12'h20C, 32'h0000_1000);
    reg_write(12'h200, 32'h8000_0003);
    reg_write(12'h20C, 32'h0000_1040);
    reg_write(12'h200, 32'h8000_0003);
    maybe_finish();

    // Set and way ranges, including sets beyond the small instance
    reg_write(12'h214, {7'b0, 9'd10, 7'b0, 9'd20});
    reg_write(12'h218, {12'b0, 4'b0101, 4'b0, 4'd15, 4'b0, 4'd0});
    reg_write(12'h200, 32'h8000_0012);
    reg_write(12'h214, {7'b0, 9'd100, 7'b0, 9'd20});
    reg_write(12'h218, {12'b0, 4'b0000, 4'b0, 4'd15, 4'b0, 4'd0});
    reg_write(12'h200, 32'h8000_0012);
    reg_write(12'h218, {12'b0, 4'b1000, 4'b0, 4'd3, 4'b0, 4'd9});
    reg_write(12'h200, 32'h8000_0012);
    reg_write(12'h218, {12'b0, 4'b1000, 4'b0, 4'd9, 4'b0, 4'd3});
    reg_write(12'h200, 32'h8000_0012);
    maybe_finish();
    reg_write(12'h214, {7'b0, 9'd63, 7'b0, 9'd0});
    reg_write(12'h200, 32'h8000_0012);
    maybe_finish();
    reg_write(12'h214, {7'b0, 9'd64, 7'b0, 9'd0});
    reg_write(12'h200, 32'h8000_0012);
    maybe_finish();
    reg_write(12'h214, {7'b0, 9'd511, 7'b0, 9'd64});
    reg_write(12'h200, 32'h8000_0012);
    maybe_finish();

    // Whole cache
    reg_write(12'h200, 32'h8000_0023);
    maybe_finish();

    // Load by address only, and the operations beyond it
    reg_write(12'h200, 32'h8000_0714);
    reg_write(12'h200, 32'h8000_0324);
    reg_write(12'h200, 32'h8000_0034);
    for (int op = 5; op < 8; op++) reg_write(12'h200, 32'h8000_0000 | 32'(op));
    reg_write(12'h200, 32'h0000_0517);
    reg_read(12'h200);
    reg_write(12'h200, 32'h0000_0014);
    reg_read(12'h200);
    reg_write(12'h200, 32'h8000_0604);
    reg_read(12'h200);
    maybe_finish();
    reg_read(12'h200);
    reg_write(12'h010, 32'h100);
    read_all();
  endtask

  // Error logs, overflow, counters and the interrupt
  task automatic test_errors();
    $display("ctrl_regs: error logs, overflow and interrupt");
    reg_write(12'h014, 32'h1FF);

    // One event of each kind, then a second that overflows
    for (int k = 0; k < 8; k++) begin
      @(negedge clk);
      bank_err_valid[k%NUM_BANKS] = 1'b1;
      bank_err[k%NUM_BANKS] = random_err();
      bank_err[k%NUM_BANKS].kind = err_kind_e'(k);
      for (int d = 0; d < DUTS; d++) begin
        model[d].events('{
                        '{
                            kind: bank_err[k%NUM_BANKS].kind,
                            addr: bank_err[k%NUM_BANKS].addr,
                            info: bank_err[k%NUM_BANKS].info
                        }
                        });
      end
      model_changed();
      @(negedge clk);
      idle_inputs();
    end
    repeat (3) @(negedge clk);
    read_all();
    for (int k = 0; k < 8; k++) error_cycle(1, 7);
    repeat (3) @(negedge clk);
    read_all();

    // Clear and re-arm each bit in turn
    for (int k = 0; k < 9; k++) begin
      reg_write(12'h010, 32'(1) << k);
      repeat (3) @(negedge clk);
      reg_read(12'h010);
      reg_read(12'h43C);
    end

    // Bursts with several sources and kinds in one cycle
    for (int i = 0; i < 400; i++) begin
      error_cycle(SOURCES, $urandom_range(0, 1) == 1 ? 7 : 2);
      if ($urandom_range(0, 3) == 0) begin
        repeat (2) @(negedge clk);
        reg_read(12'h010);
        reg_read(12'h43C);
        reg_read(12'h400 + 12'(4 * $urandom_range(0, 15)));
        reg_write(12'h010, $urandom & 32'h1FF);
        reg_write(12'h014, $urandom);
      end
      if ($urandom_range(0, 15) == 0) begin
        repeat (2) @(negedge clk);
        reg_write(12'h400 + 12'(4 * $urandom_range(0, 1)), $urandom);
      end
      if (i % 100 == 99) begin
        repeat (2) @(negedge clk);
        read_all();
        $display("ctrl_regs:   %0d event cycles", i + 1);
      end
    end

    // Saturate the correctable counters from just below the top. Verilator
    // takes a forced register as driven twice, so this step runs in the
    // event-driven simulator only.
`ifndef VERILATOR
    $display("ctrl_regs: counter saturation");
    for (int d = 0; d < DUTS; d++) begin
      model[d].tag_corr_count  = 32'hFFFF_FFF0;
      model[d].data_corr_count = 32'hFFFF_FFF0;
    end
    @(negedge clk);
    force g_dut[0].dut.u_errors.tag_corr_count_r = 32'hFFFF_FFF0;
    force g_dut[0].dut.u_errors.data_corr_count_r = 32'hFFFF_FFF0;
    force g_dut[1].dut.u_errors.tag_corr_count_r = 32'hFFFF_FFF0;
    force g_dut[1].dut.u_errors.data_corr_count_r = 32'hFFFF_FFF0;
    @(negedge clk);
    release g_dut[0].dut.u_errors.tag_corr_count_r;
    release g_dut[0].dut.u_errors.data_corr_count_r;
    release g_dut[1].dut.u_errors.tag_corr_count_r;
    release g_dut[1].dut.u_errors.data_corr_count_r;
    for (int i = 0; i < 60; i++) error_cycle(SOURCES, 2);
    repeat (3) @(negedge clk);
    reg_read(12'h400);
    reg_read(12'h404);
    reg_write(12'h400, 32'h0);
    reg_read(12'h400);
    reg_read(12'h404);
`else
    $display("ctrl_regs: counter saturation skipped under Verilator");
`endif
  endtask

  // A status clear in the same cycle as an event of its kind
  task automatic test_clear_race();
    logic     [31:0] rdata[DUTS];
    logic            err  [DUTS];
    err_evt_t        evt;
    $display("ctrl_regs: status clear meeting an event");
    evt      = random_err();
    evt.kind = ERR_MEM_READ;
    reg_write(12'h014, 32'h1FF);
    reg_write(12'h010, 32'h1FF);
    for (int d = 0; d < DUTS; d++) begin
      model[d].events('{'{kind: ERR_MEM_READ, addr: '0, info: '0}});
      model[d].events('{'{kind: ERR_MEM_WRITE, addr: '0, info: '0}});
    end
    model_changed();
    @(negedge clk);
    mem_err_valid = 1'b1;
    mem_err       = '{kind: ERR_MEM_READ, addr: '0, info: '0};
    @(negedge clk);
    mem_err = '{kind: ERR_MEM_WRITE, addr: '0, info: '0};
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);

    // Clear MEM_READ in the access cycle while a new one arrives
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h010;
    pwdata  = 32'h10;
    pstrb   = 4'hF;
    @(negedge clk);
    penable       = 1'b1;
    mem_err_valid = 1'b1;
    mem_err       = evt;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    apb(1'b0, 12'h010, '0, '0, rdata, err);

    // Either order is allowed: the bit cleared, or set with the new event
    for (int d = 0; d < DUTS; d++) begin
      model[d].irq_status[4] = 1'b0;
      model[d].overflow[4]   = 1'b0;
      if (rdata[d][4]) begin
        model[d].events('{'{kind: evt.kind, addr: evt.addr, info: evt.info}});
      end
    end
    model_changed();
    read_all();
  endtask

  // Occupancy and miss counters
  task automatic test_counters();
    $display("ctrl_regs: occupancy and miss counters");
    for (int i = 0; i < 20; i++) begin
      counter_burst($urandom_range(1, 200));
      for (int p = 0; p < NUM_PARTS; p++) begin
        reg_read(12'h300 + 12'(4 * p));
        reg_read(12'h320 + 12'(4 * p));
      end
      if (i % 4 == 3) begin
        reg_write(12'h320 + 12'(4 * $urandom_range(0, 7)), $urandom);
        reg_write(12'h300 + 12'(4 * $urandom_range(0, 7)), $urandom);
      end
    end
  endtask

  // Drive stash outcomes for some cycles, each bank sent, dropped or idle
  task automatic stash_burst(int cycles);
    for (int i = 0; i < cycles; i++) begin
      int sent;
      int dropped;
      @(negedge clk);
      sent = 0;
      dropped = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        int outcome;
        outcome = $urandom_range(0, 3);
        stash_sent[b] = outcome == 1 || outcome == 3;
        stash_dropped[b] = outcome == 2;
        sent += stash_sent[b];
        dropped += stash_dropped[b];
      end
      for (int d = 0; d < DUTS; d++) model[d].stash_events(sent, dropped);
    end
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
  endtask

  task automatic read_stash();
    reg_read(12'h02C);
    reg_read(12'h340);
    reg_read(12'h344);
  endtask

  // Clear a stash counter by a write whose access cycle carries events of
  // both kinds; those events are counted after the clear
  task automatic stash_clear_race(logic [11:0] addr);
    int sent;
    int dropped;
    for (int d = 0; d < DUTS; d++) void'(model[d].write(addr, $urandom, 4'hF));
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = $urandom;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    sent = 0;
    dropped = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      stash_sent[b] = $urandom_range(0, 3) != 0;
      stash_dropped[b] = !stash_sent[b];
      sent += stash_sent[b];
      dropped += stash_dropped[b];
    end
    for (int d = 0; d < DUTS; d++) model[d].stash_events(sent, dropped);
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pslverr[d] !== 1'b0) begin
        errors++;
        $error("ctrl_regs: dut %0d refused the write to %h", d, addr);
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    read_stash();
  endtask

  // STASH_CTRL and its output, the two stash counters with up to four events
  // a cycle, their clears and saturation
  task automatic test_stash();
    logic [7:0] ctrl_prior[DUTS];
    $display("ctrl_regs: stash control and counters");
    read_stash();

    // Take STASH_CTRL at the edge that ends the access phase
    for (int i = 0; i < 20; i++) begin
      logic [31:0] value;
      value = (i == 0) ? 32'hFFFF_FF00 : (i == 1) ? 32'hFFFF_FFFF : $urandom;
      for (int d = 0; d < DUTS; d++) begin
        ctrl_prior[d] = model[d].stash_ctrl;
        void'(model[d].write(12'h02C, value, 4'hF));
      end
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = 12'h02C;
      pwdata  = value;
      pstrb   = 4'hF;
      @(negedge clk);
      penable = 1'b1;
      #4;
      for (int d = 0; d < DUTS; d++) begin
        if (stash_ctrl[d] !== ctrl_prior[d]) begin
          errors++;
          $error("ctrl_regs: dut %0d STASH_CTRL output changed before the access edge", d);
        end
      end
      @(posedge clk);
      #1;
      for (int d = 0; d < DUTS; d++) begin
        if (stash_ctrl[d] !== model[d].stash_ctrl) begin
          errors++;
          $error("ctrl_regs: dut %0d STASH_CTRL output %h after the access edge, expected %h", d,
                 stash_ctrl[d], model[d].stash_ctrl);
        end
      end
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      pwrite  = 1'b0;
      check_outputs();
      reg_read(12'h02C);
    end
    reg_write(12'h02C, 32'h0000_00A5, 4'h1);
    reg_read(12'h02C);

    // Four events in one cycle, then random bursts with clears
    @(negedge clk);
    stash_sent = '1;
    for (int d = 0; d < DUTS; d++) model[d].stash_events(NUM_BANKS, 0);
    @(negedge clk);
    stash_sent = '0;
    stash_dropped = '1;
    for (int d = 0; d < DUTS; d++) model[d].stash_events(0, NUM_BANKS);
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    read_stash();
    for (int i = 0; i < 20; i++) begin
      stash_burst($urandom_range(1, 300));
      read_stash();
      if (i % 5 == 2) reg_write(12'h340, $urandom);
      if (i % 5 == 4) reg_write(12'h344, $urandom);
      if (i % 7 == 3) reg_write(12'h340, $urandom, 4'h7);
    end
    stash_burst(20);
    stash_clear_race(12'h340);
    stash_burst(20);
    stash_clear_race(12'h344);

    // Saturate from just below the top. Verilator takes a forced register as
    // driven twice, so this step runs in the event-driven simulator only.
`ifndef VERILATOR
    for (int d = 0; d < DUTS; d++) begin
      model[d].stash_sent    = 32'hFFFF_FFF0;
      model[d].stash_dropped = 32'hFFFF_FFF8;
    end
    @(negedge clk);
    force g_dut[0].dut.u_counters.stash_sent_count_r = 32'hFFFF_FFF0;
    force g_dut[0].dut.u_counters.stash_dropped_count_r = 32'hFFFF_FFF8;
    force g_dut[1].dut.u_counters.stash_sent_count_r = 32'hFFFF_FFF0;
    force g_dut[1].dut.u_counters.stash_dropped_count_r = 32'hFFFF_FFF8;
    @(negedge clk);
    release g_dut[0].dut.u_counters.stash_sent_count_r;
    release g_dut[0].dut.u_counters.stash_dropped_count_r;
    release g_dut[1].dut.u_counters.stash_sent_count_r;
    release g_dut[1].dut.u_counters.stash_dropped_count_r;
    stash_burst(2);
    read_stash();
    stash_burst(30);
    read_stash();
    reg_write(12'h344, 32'h0);
    read_stash();
    reg_write(12'h340, 32'h0);
    read_stash();
`else
    $display("ctrl_regs: stash counter saturation skipped under Verilator");
`endif
  endtask

  // Write WAY_LOCK and check its output on both sides of the edge that ends
  // the access phase
  task automatic lock_at_edge(logic [31:0] value);
    logic [11:0] addr;
    string       what;
    way_mask_t prior  [DUTS];
    bit        exp_err[DUTS];
    addr = 12'h030;
    what = "WAY_LOCK";
    for (int d = 0; d < DUTS; d++) begin
      prior[d]   = model[d].way_lock;
      exp_err[d] = model[d].write(addr, value, 4'hF);
    end
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = value;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #4;
    for (int d = 0; d < DUTS; d++) begin
      if (way_lock[d] !== prior[d]) begin
        errors++;
        $error("ctrl_regs: dut %0d %s output changed before the access edge", d, what);
      end
    end
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pslverr[d] !== exp_err[d]) begin
        errors++;
        $error("ctrl_regs: dut %0d write %h to %s: PSLVERR %b, expected %b", d, value, what,
               pslverr[d], exp_err[d]);
      end
    end
    #1;
    for (int d = 0; d < DUTS; d++) begin
      if (way_lock[d] !== model[d].way_lock) begin
        errors++;
        $error("ctrl_regs: dut %0d %s output %h after the access edge, expected %h", d, what,
               way_lock[d], model[d].way_lock);
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    check_outputs();
  endtask

  function automatic logic [15:0] random_ways();
    case ($urandom_range(0, 3))
      0: return 16'h1 << $urandom_range(0, 15);
      1: return ~(16'h1 << $urandom_range(0, 15));
      default: return 16'($urandom);
    endcase
  endfunction

  // WAY_LOCK against the way masks of all eight partitions
  task automatic test_way_lock();
    $display("ctrl_regs: WAY_LOCK and the way masks");
    reg_read(12'h030);

    // Every mask is 0xFFFF after reset, so a full lock starves them all
    reg_write(12'h030, 32'h0000_FFFF);
    reg_write(12'h030, 32'hFFFF_7FFF);
    reg_read(12'h030);
    lock_at_edge(32'h0000_00FF);
    lock_at_edge(32'h0000_0000);
    lock_at_edge(32'h0000_8001);

    // Each partition alone blocks a lock over its own mask
    for (int p = 0; p < NUM_PARTS; p++) begin
      reg_write(12'h030, 32'h0);
      reg_write(12'h100 + 12'(4 * p), 32'h0000_0003 << (2 * p));
      reg_write(12'h030, 32'h0000_0003 << (2 * p));
      reg_read(12'h030);
      reg_write(12'h030, 32'h0000_0001 << (2 * p));
      reg_read(12'h030);
      reg_write(12'h030, ~(32'h0000_0001 << (2 * p)));
      reg_read(12'h030);

      // A new mask must keep one unlocked way
      reg_write(12'h100 + 12'(4 * p), 32'h0000_0001 << (2 * p));
      reg_write(12'h100 + 12'(4 * p), 32'h0000_0000);
      reg_write(12'h100 + 12'(4 * p), 32'h0000_0003 << (2 * p));
      reg_read(12'h100 + 12'(4 * p));
      reg_write(12'h100 + 12'(4 * p), 32'h0000_FFFF);
      reg_write(12'h030, 32'h0);
    end

    // All locked but one way, and masks around it
    reg_write(12'h030, 32'h0000_7FFF);
    for (int p = 0; p < NUM_PARTS; p++) begin
      reg_write(12'h100 + 12'(4 * p), 32'h0000_7FFF);
      reg_write(12'h100 + 12'(4 * p), 32'h0000_8000 | (32'h1 << p));
      reg_read(12'h100 + 12'(4 * p));
    end
    reg_write(12'h030, 32'h0000_FFFF);
    reg_write(12'h030, 32'h0000_0000);

    // Random locks and masks
    for (int i = 0; i < 600; i++) begin
      if ($urandom_range(0, 2) == 0) begin
        reg_write(12'h100 + 12'(4 * $urandom_range(0, 7)), 32'(random_ways()));
      end else begin
        reg_write(12'h030, {16'($urandom), random_ways()});
      end
      if (i % 8 == 0) reg_read(12'h030);
      if (i % 100 == 99) $display("ctrl_regs:   %0d lock and mask writes", i + 1);
    end
    read_all();
    reg_write(12'h030, 32'h0);
    for (int p = 0; p < NUM_PARTS; p++) reg_write(12'h100 + 12'(4 * p), 32'h0000_FFFF);
  endtask

  // LOAD_SHORT from the short reports, kept past completion and cleared by
  // the next accepted START only
  task automatic test_load_short();
    $display("ctrl_regs: Load commands and LOAD_SHORT");
    reg_write(12'h204, 32'h0000_0000);
    reg_write(12'h208, 32'h0000_0000);
    reg_write(12'h20C, 32'h0000_4000);
    reg_write(12'h210, 32'h0000_0000);
    for (int i = 0; i < 12; i++) begin
      reg_write(12'h200, 32'h8000_0004 | (32'(i % 8) << 8));
      finish_command();
      reg_read(12'h220);
      reg_read(12'h200);

      // Refused starts leave the flag as it was
      reg_write(12'h200, 32'h8000_0014);
      reg_write(12'h200, 32'h8000_0005);
      reg_read(12'h220);
      if (i % 3 == 0) begin
        reg_write(12'h200, 32'h8000_0001);
        reg_read(12'h220);
        finish_command();
        reg_read(12'h220);
      end
    end

    // One short line, then a START
    reg_write(12'h200, 32'h8000_0204);
    repeat (2) @(negedge clk);
    check_start_pulses('{1, 1});
    for (int d = 0; d < DUTS; d++) model[d].started = 1'b0;
    @(negedge clk);
    mnt_issue = '1;
    mnt_short = '1;
    for (int d = 0; d < DUTS; d++) begin
      model[d].count++;
      model[d].load_short = 1'b1;
    end
    @(negedge clk);
    mnt_issue = '0;
    mnt_short = '0;
    reg_read(12'h220);
    @(negedge clk);
    mnt_done = '1;
    for (int d = 0; d < DUTS; d++) model[d].mnt_done();
    model_changed();
    @(negedge clk);
    mnt_done = '0;
    reg_read(12'h220);
    reg_write(12'h200, 32'h8000_0404);
    reg_read(12'h220);
    finish_command();
    reg_write(12'h010, 32'h100);
    reg_read(12'h220);
  endtask

  // Drive lock replacements for some cycles
  task automatic lock_burst(int cycles);
    for (int i = 0; i < cycles; i++) begin
      int replaced;
      @(negedge clk);
      replaced = 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        lock_replaced[b] = $urandom_range(0, 2) != 0;
        replaced += lock_replaced[b];
      end
      for (int d = 0; d < DUTS; d++) model[d].lock_events(replaced);
    end
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
  endtask

  // Clear LOCK_REPLACED by a write whose access cycle carries four events,
  // which are counted after the clear
  task automatic lock_clear_race();
    for (int d = 0; d < DUTS; d++) void'(model[d].write(12'h348, $urandom, 4'hF));
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'h348;
    pwdata  = $urandom;
    pstrb   = 4'hF;
    @(negedge clk);
    penable       = 1'b1;
    lock_replaced = '1;
    for (int d = 0; d < DUTS; d++) model[d].lock_events(NUM_BANKS);
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pslverr[d] !== 1'b0) begin
        errors++;
        $error("ctrl_regs: dut %0d refused the write to LOCK_REPLACED", d);
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);
    reg_read(12'h348);
  endtask

  // LOCK_REPLACED with four events a cycle, clears and saturation
  task automatic test_lock_replaced();
    $display("ctrl_regs: LOCK_REPLACED");
    reg_read(12'h348);
    @(negedge clk);
    lock_replaced = '1;
    for (int d = 0; d < DUTS; d++) model[d].lock_events(NUM_BANKS);
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    reg_read(12'h348);
    for (int i = 0; i < 10; i++) begin
      lock_burst($urandom_range(1, 200));
      reg_read(12'h348);
      if (i % 3 == 1) reg_write(12'h348, $urandom);
      if (i % 4 == 2) reg_write(12'h348, $urandom, 4'h3);
    end
    lock_clear_race();
    lock_burst(10);
    lock_clear_race();

    // Saturate from just below the top. Verilator takes a forced register as
    // driven twice, so this step runs in the event-driven simulator only.
`ifndef VERILATOR
    for (int d = 0; d < DUTS; d++) model[d].lock_replaced = 32'hFFFF_FFF9;
    @(negedge clk);
    force g_dut[0].dut.u_counters.lock_replaced_count_r = 32'hFFFF_FFF9;
    force g_dut[1].dut.u_counters.lock_replaced_count_r = 32'hFFFF_FFF9;
    @(negedge clk);
    release g_dut[0].dut.u_counters.lock_replaced_count_r;
    release g_dut[1].dut.u_counters.lock_replaced_count_r;
    @(negedge clk);
    lock_replaced = '1;
    for (int d = 0; d < DUTS; d++) model[d].lock_events(NUM_BANKS);
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    reg_read(12'h348);
    lock_burst(20);
    reg_read(12'h348);
    lock_clear_race();
    reg_read(12'h348);
`else
    $display("ctrl_regs: LOCK_REPLACED saturation skipped under Verilator");
`endif
  endtask

  // ---------------------------------------------------------------------
  // Prefetch control and counters

  // Counter values to force, static because a force takes no automatic
  // variable
  logic [NUM_PARTS-1:0][31:0] fills_near_top;
  logic [NUM_PARTS-1:0][31:0] useful_near_top;

  function automatic logic [31:0] pf_value(int en, int adapt, int degree, int distance);
    return {18'b0, 6'(distance), 1'b0, 3'(degree), 2'b0, 1'(adapt), 1'(en)};
  endfunction

  // Give each partition a new distance in use from the prefetcher
  task automatic set_cur_distance();
    @(negedge clk);
    for (int p = 0; p < NUM_PARTS; p++) begin
      pf_cur_distance[p] = 6'($urandom);
      for (int d = 0; d < DUTS; d++) model[d].cur_distance[p] = pf_cur_distance[p];
    end
  endtask

  task automatic check_pf_pulses();
    for (int d = 0; d < DUTS; d++) begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (pf_pulses[d][p] != model[d].pf_writes[p]) begin
          errors++;
          $error("ctrl_regs: dut %0d gave %0d PF_CTRL%0d write pulses, expected %0d", d,
                 pf_pulses[d][p], p, model[d].pf_writes[p]);
        end
        pf_pulses[d][p] = 0;
        model[d].pf_writes[p] = 0;
      end
    end
  endtask

  // Write PF_CTRLp and check its output and write pulse around the edge
  // that ends the access phase and one cycle later
  task automatic pf_ctrl_at_edge(int part, logic [31:0] value);
    logic     [         11:0] addr;
    pf_ctrl_t [NUM_PARTS-1:0] prior  [DUTS];
    bit                       exp_err[DUTS];
    addr = 12'h180 + 12'(4 * part);
    for (int d = 0; d < DUTS; d++) begin
      prior[d]   = pf_ctrl[d];
      exp_err[d] = model[d].write(addr, value, 4'hF);
    end
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = value;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #4;
    for (int d = 0; d < DUTS; d++) begin
      if (pf_ctrl[d] !== prior[d] || pf_ctrl_write[d] !== '0) begin
        errors++;
        $error("ctrl_regs: dut %0d PF_CTRL output or write pulse changed before the access edge",
               d);
      end
    end
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pslverr[d] !== exp_err[d]) begin
        errors++;
        $error("ctrl_regs: dut %0d write %h to PF_CTRL%0d: PSLVERR %b, expected %b", d, value,
               part, pslverr[d], exp_err[d]);
      end
    end
    #1;
    for (int d = 0; d < DUTS; d++) begin
      logic [NUM_PARTS-1:0] pulse;
      pulse = exp_err[d] ? '0 : NUM_PARTS'(1) << part;
      for (int p = 0; p < NUM_PARTS; p++) begin
        if (pf_ctrl[d][p] !== model_pf_ctrl(d, p)) begin
          errors++;
          $error("ctrl_regs: dut %0d PF_CTRL%0d output %h after the access edge, expected %h", d,
                 p, pf_ctrl[d][p], model_pf_ctrl(d, p));
        end
      end
      if (pf_ctrl_write[d] !== pulse) begin
        errors++;
        $error("ctrl_regs: dut %0d PF_CTRL write pulses %b after the access edge, expected %b", d,
               pf_ctrl_write[d], pulse);
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    @(posedge clk);
    #1;
    for (int d = 0; d < DUTS; d++) begin
      if (pf_ctrl_write[d] !== '0) begin
        errors++;
        $error("ctrl_regs: dut %0d PF_CTRL write pulse longer than one cycle", d);
      end
    end
    check_outputs();
  endtask

  // Drive one cycle of prefetch events from the next falling edge. A
  // partition or kind of -1 is drawn at random, and with both given every
  // bank reports.
  task automatic pf_event_cycle(int part = -1, int kind = -1);
    @(negedge clk);
    pf_drive(part, kind);
  endtask

  task automatic pf_drive(int part, int kind);
    int fills[NUM_PARTS];
    int uses [NUM_PARTS];
    foreach (fills[p]) begin
      fills[p] = 0;
      uses[p]  = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      pf_event_valid[b] = (part >= 0 && kind >= 0) || $urandom_range(0, 3) != 0;
      pf_event[b].kind  = pf_event_e'(kind >= 0 ? kind : $urandom_range(0, 2));
      pf_event[b].addr  = {2'($urandom), $urandom};
      pf_event[b].core  = 3'($urandom);
      pf_event[b].part  = part_t'(part >= 0 ? part : $urandom_range(0, NUM_PARTS - 1));
      if (pf_event_valid[b] && pf_event[b].kind == PF_EV_FILL) fills[pf_event[b].part]++;
      if (pf_event_valid[b] && pf_event[b].kind == PF_EV_USE) uses[pf_event[b].part]++;
    end
    for (int d = 0; d < DUTS; d++) model[d].pf_events(fills, uses);
  endtask

  task automatic pf_burst(int cycles);
    for (int i = 0; i < cycles; i++) pf_event_cycle();
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
  endtask

  task automatic read_pf();
    for (int p = 0; p < NUM_PARTS; p++) begin
      reg_read(12'h180 + 12'(4 * p));
      reg_read(12'h360 + 12'(4 * p));
      reg_read(12'h380 + 12'(4 * p));
    end
  endtask

  // Clear PF_FILLSp or PF_USEFULp by a write whose access cycle carries
  // events. Those of the cleared counter are counted after the clear, and
  // with mixed set the last bank reports for another partition and kind.
  // Four events of the cleared counter in the setup cycle and random events
  // in the cycle after are counted after the clear too, because the
  // counters take each event a cycle late.
  task automatic pf_clear_race(logic [11:0] base, int part, bit mixed);
    int fills[NUM_PARTS];
    int uses [NUM_PARTS];
    logic [11:0] addr;
    pf_event_e kind;
    addr = base + 12'(4 * part);
    kind = base == 12'h360 ? PF_EV_FILL : PF_EV_USE;
    for (int d = 0; d < DUTS; d++) void'(model[d].write(addr, $urandom, 4'hF));
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = addr;
    pwdata  = $urandom;
    pstrb   = 4'hF;
    pf_drive(part, int'(kind));
    @(negedge clk);
    penable = 1'b1;
    foreach (fills[p]) begin
      fills[p] = 0;
      uses[p]  = 0;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      pf_event_valid[b] = 1'b1;
      pf_event[b].kind  = kind;
      pf_event[b].part  = part_t'(part);
      pf_event[b].addr  = {2'($urandom), $urandom};
      pf_event[b].core  = 3'($urandom);
      if (mixed && b == NUM_BANKS - 1) begin
        pf_event[b].kind = kind == PF_EV_FILL ? PF_EV_USE : PF_EV_FILL;
        pf_event[b].part = part_t'((part + 1) % NUM_PARTS);
      end
      if (pf_event[b].kind == PF_EV_FILL) fills[pf_event[b].part]++;
      else uses[pf_event[b].part]++;
    end
    for (int d = 0; d < DUTS; d++) model[d].pf_events(fills, uses);
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pslverr[d] !== 1'b0) begin
        errors++;
        $error("ctrl_regs: dut %0d refused the write to %h", d, addr);
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pf_drive(-1, -1);
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    read_pf();
  endtask

  // PF_CTRL fields, refusals, CUR_DISTANCE and the write pulse, then the
  // fill and first use counters
  task automatic test_prefetch();
    $display("ctrl_regs: PF_CTRL and its write pulse");
    read_pf();
    for (int i = 0; i < 4; i++) begin
      set_cur_distance();
      for (int p = 0; p < NUM_PARTS; p++) reg_read(12'h180 + 12'(4 * p));
    end

    for (int p = 0; p < NUM_PARTS; p++) begin
      logic [11:0] addr;
      addr = 12'h180 + 12'(4 * p);

      // Ends of the ranges, then reserved and CUR_DISTANCE bits, which are
      // ignored
      pf_ctrl_at_edge(p, pf_value(1, p % 2, 1, 1));
      reg_read(addr);
      pf_ctrl_at_edge(p, pf_value(1, 1, 4, 32));
      reg_read(addr);
      pf_ctrl_at_edge(p, pf_value(1, 0, 3, 17) | 32'hFFFF_C08C);
      reg_read(addr);

      // Refused with EN set
      pf_ctrl_at_edge(p, pf_value(1, 0, 0, 8));
      pf_ctrl_at_edge(p, pf_value(1, 1, 5, 8));
      pf_ctrl_at_edge(p, pf_value(1, 0, 2, 0));
      pf_ctrl_at_edge(p, pf_value(1, 1, 2, 33));
      pf_ctrl_at_edge(p, pf_value(1, 0, 7, 63));
      reg_read(addr);

      // The same values taken with EN clear
      pf_ctrl_at_edge(p, pf_value(0, 0, 0, 8));
      reg_read(addr);
      pf_ctrl_at_edge(p, pf_value(0, 1, 5, 8));
      reg_read(addr);
      pf_ctrl_at_edge(p, pf_value(0, 0, 2, 0));
      reg_read(addr);
      pf_ctrl_at_edge(p, pf_value(0, 1, 2, 33));
      reg_read(addr);

      // Partial strobes
      reg_write(addr, pf_value(1, 0, 2, 8), 4'h7);
      reg_write(addr, pf_value(0, 0, 0, 0), 4'h1);
      reg_read(addr);
    end
    set_cur_distance();
    read_pf();
    check_pf_pulses();

    // Random values, several partitions written back to back
    for (int i = 0; i < 300; i++) begin
      int p;
      p = $urandom_range(0, NUM_PARTS - 1);
      if ($urandom_range(0, 1) == 1) begin
        pf_ctrl_at_edge(p, pf_value($urandom_range(0, 1), $urandom_range(0, 1),
                                    $urandom_range(0, 7), $urandom_range(0, 63)));
      end else begin
        pf_ctrl_at_edge(p, $urandom);
      end
      if (i % 4 == 0) reg_read(12'h180 + 12'(4 * p));
      if (i % 50 == 49) set_cur_distance();
    end
    for (int i = 0; i < 40; i++) begin
      reg_write(12'h180 + 12'(4 * $urandom_range(0, NUM_PARTS - 1)),
                pf_value(1, $urandom_range(0, 1), $urandom_range(1, 4), $urandom_range(1, 32)));
    end
    read_pf();
    check_pf_pulses();

    $display("ctrl_regs: PF_FILLS and PF_USEFUL");

    // Four events of one kind and partition in one cycle
    for (int p = 0; p < NUM_PARTS; p++) begin
      pf_event_cycle(p, int'(PF_EV_FILL));
      pf_event_cycle(p, int'(PF_EV_USE));
      pf_event_cycle(p, int'(PF_EV_FILL));
      pf_event_cycle(p, int'(PF_EV_MISS));
      @(negedge clk);
      idle_inputs();
      repeat (3) @(negedge clk);
      reg_read(12'h360 + 12'(4 * p));
      reg_read(12'h380 + 12'(4 * p));
    end

    // Events without their valid count nowhere
    for (int i = 0; i < 20; i++) begin
      @(negedge clk);
      pf_event_valid = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        pf_event[b].kind = pf_event_e'($urandom_range(1, 2));
        pf_event[b].part = part_t'($urandom);
      end
    end
    @(negedge clk);
    idle_inputs();
    repeat (3) @(negedge clk);
    read_pf();

    // Random bursts with clears
    for (int i = 0; i < 20; i++) begin
      pf_burst($urandom_range(1, 200));
      read_pf();
      if (i % 3 == 1) reg_write(12'h360 + 12'(4 * $urandom_range(0, NUM_PARTS - 1)), $urandom);
      if (i % 4 == 2) reg_write(12'h380 + 12'(4 * $urandom_range(0, NUM_PARTS - 1)), $urandom);
      if (i % 5 == 3) reg_write(12'h360 + 12'(4 * $urandom_range(0, NUM_PARTS - 1)), $urandom, 4'h3);
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      pf_burst(10);
      pf_clear_race(12'h360, p, p % 2 == 1);
      pf_burst(10);
      pf_clear_race(12'h380, p, p % 2 == 0);
    end

    // Saturate from just below the top. Verilator takes a forced register as
    // driven twice, so this step runs in the event-driven simulator only.
`ifndef VERILATOR
    begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        fills_near_top[p]  = 32'hFFFF_FFF0 + 32'(p);
        useful_near_top[p] = 32'hFFFF_FFF8 - 32'(p);
        for (int d = 0; d < DUTS; d++) begin
          model[d].pf_fills[p]  = fills_near_top[p];
          model[d].pf_useful[p] = useful_near_top[p];
        end
      end
      @(negedge clk);
      force g_dut[0].dut.u_counters.pf_fills_count_r = fills_near_top;
      force g_dut[0].dut.u_counters.pf_useful_count_r = useful_near_top;
      force g_dut[1].dut.u_counters.pf_fills_count_r = fills_near_top;
      force g_dut[1].dut.u_counters.pf_useful_count_r = useful_near_top;
      @(negedge clk);
      release g_dut[0].dut.u_counters.pf_fills_count_r;
      release g_dut[0].dut.u_counters.pf_useful_count_r;
      release g_dut[1].dut.u_counters.pf_fills_count_r;
      release g_dut[1].dut.u_counters.pf_useful_count_r;
      for (int p = 0; p < NUM_PARTS; p++) begin
        pf_event_cycle(p, int'(PF_EV_FILL));
        pf_event_cycle(p, int'(PF_EV_USE));
      end
      @(negedge clk);
      idle_inputs();
      repeat (3) @(negedge clk);
      read_pf();
      pf_burst(100);
      read_pf();
      pf_clear_race(12'h360, 3, 1'b1);
      pf_clear_race(12'h380, 6, 1'b0);
    end
`else
    $display("ctrl_regs: PF_FILLS and PF_USEFUL saturation skipped under Verilator");
`endif
  endtask

  // Write a register and read one in the very next transfer, whose setup
  // phase is the first cycle after the access phase of the write
  task automatic write_next_read(logic [11:0] wr_addr, logic [31:0] data, logic [11:0] rd_addr);
    bit    exp_err[DUTS];
    string result;
    for (int d = 0; d < DUTS; d++) exp_err[d] = model[d].write(wr_addr, data, 4'hF);
    model_changed();

    // Write
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = wr_addr;
    pwdata  = data;
    pstrb   = 4'hF;
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pready[d] !== 1'b1 || pslverr[d] !== exp_err[d]) begin
        errors++;
        $error("ctrl_regs: dut %0d write %h to %h: PREADY %b PSLVERR %b, expected 1 %b", d, data,
               wr_addr, pready[d], pslverr[d], exp_err[d]);
      end
    end

    // Read with no idle cycle between
    @(negedge clk);
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = rd_addr;
    pwdata  = $urandom;
    pstrb   = 4'($urandom);
    pprot   = 3'($urandom);
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      if (pready[d] !== 1'b1) begin
        errors++;
        $error("ctrl_regs: dut %0d inserted a wait state", d);
      end
      result = model[d].read(rd_addr, prdata[d], pslverr[d]);
      if (result != "") begin
        errors++;
        $error("ctrl_regs: dut %0d read of %h in the transfer after a write of %h to %h: %s", d,
               rd_addr, data, wr_addr, result);
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 12'($urandom);
    pwdata  = $urandom;
  endtask

  // Move the prefetcher's distance in use of a partition away from a value
  task automatic move_cur_distance(int part, logic [5:0] avoid);
    @(negedge clk);
    pf_cur_distance[part] = ~avoid;
    for (int d = 0; d < DUTS; d++) model[d].cur_distance[part] = ~avoid;
  endtask

  // Read back every register in the transfer after its write, and the
  // registers that a write changes besides its own
  task automatic test_next_read();
    logic [31:0] values[$];
    logic [11:0] addr;
    logic [31:0] data;
    int          other;
    $display("ctrl_regs: reads in the transfer after a write");

    // PF_CTRLp with EN set and clear, the distance in use first moved away
    // from the new DISTANCE
    for (int p = 0; p < NUM_PARTS; p++) begin
      addr = 12'h180 + 12'(4 * p);
      values.delete();
      values.push_back(pf_value(1, $urandom_range(0, 1), $urandom_range(1, 4), 1));
      values.push_back(pf_value(1, $urandom_range(0, 1), $urandom_range(1, 4), 32));
      values.push_back(pf_value(1, $urandom_range(0, 1), $urandom_range(1, 4), p + 9));
      values.push_back(pf_value(1, $urandom_range(0, 1), $urandom_range(1, 4),
                                $urandom_range(2, 31)));
      values.push_back(pf_value(0, $urandom_range(0, 1), $urandom_range(0, 7), 0));
      values.push_back(pf_value(0, $urandom_range(0, 1), $urandom_range(0, 7), 63));
      values.push_back(pf_value(0, $urandom_range(0, 1), $urandom_range(0, 7), 2 * p + 3));
      values.push_back(pf_value(0, $urandom_range(0, 1), $urandom_range(0, 7),
                                $urandom_range(0, 63)));
      values.push_back(pf_value(1, 0, 2, 33));
      foreach (values[i]) begin
        move_cur_distance(p, values[i][13:8]);
        write_next_read(addr, values[i], addr);
        reg_read(addr);
      end

      // Another partition read next keeps its own distance in use
      other = (p + 3) % NUM_PARTS;
      data  = pf_value(1, 1, 3, 5 + p);
      move_cur_distance(other, model[0].pf_distance[other]);
      write_next_read(addr, data, 12'h180 + 12'(4 * other));
      reg_read(addr);
    end
    check_pf_pulses();

    // Every mapped register, with no maintenance command started
    foreach (mapped_addrs[i]) begin
      data = random_data();
      if (mapped_addrs[i] == 12'h200) data[31] = 1'b0;
      write_next_read(mapped_addrs[i], data, mapped_addrs[i]);
    end
    check_outputs();

    // Counters cleared by a write after a burst of events
    counter_burst(30);
    for (int p = 0; p < NUM_PARTS; p++) write_next_read(12'h320 + 12'(4 * p), $urandom,
                                                        12'h320 + 12'(4 * p));
    stash_burst(30);
    write_next_read(12'h340, $urandom, 12'h340);
    write_next_read(12'h344, $urandom, 12'h344);
    lock_burst(30);
    write_next_read(12'h348, $urandom, 12'h348);
    pf_burst(60);
    for (int p = 0; p < NUM_PARTS; p++) begin
      write_next_read(12'h360 + 12'(4 * p), $urandom, 12'h360 + 12'(4 * p));
      write_next_read(12'h380 + 12'(4 * p), $urandom, 12'h380 + 12'(4 * p));
    end

    // Status, overflow and error counts cleared by a write after events
    reg_write(12'h014, 32'h1FF);
    for (int i = 0; i < 6; i++) error_cycle(SOURCES, 7);
    repeat (3) @(negedge clk);
    write_next_read(12'h400, $urandom, 12'h400);
    write_next_read(12'h404, $urandom, 12'h404);
    write_next_read(12'h010, 32'h0F0, 12'h010);
    write_next_read(12'h010, 32'h1FF, 12'h43C);

    // START read back in MNT_STATUS and MNT_COUNT
    reg_write(12'h200, 32'h8000_0023);
    finish_command();
    write_next_read(12'h200, 32'h8000_0023, 12'h220);
    finish_command();
    write_next_read(12'h200, 32'h8000_0023, 12'h224);
    finish_command();
    reg_write(12'h010, 32'h1FF);
    read_all();
  endtask

  // Initialization status as banks finish their sweep
  task automatic test_init_status();
    $display("ctrl_regs: initialization status");
    reg_read(12'h008);
    for (int b = 0; b < NUM_BANKS; b++) begin
      int bank;
      bank = (b * 3 + 1) % NUM_BANKS;
      @(negedge clk);
      init_done[bank] = 1'b1;
      for (int d = 0; d < DUTS; d++) model[d].init_done[bank] = 1'b1;
      reg_read(12'h008);
    end
  endtask

  // Reset in the middle of a transfer and of events, then an access in the
  // first cycle after reset
  task automatic test_reset_mid_traffic();
    logic [31:0] rdata[DUTS];
    logic        err  [DUTS];
    $display("ctrl_regs: reset under traffic");
    reg_write(12'h014, 32'h1FF);
    reg_write(12'h020, 32'h7654_3210);
    error_cycle(SOURCES, 7);
    counter_burst(20);
    @(negedge clk);
    psel = 1'b1;
    pwrite = 1'b1;
    paddr = 12'h024;
    pwdata = 32'h5;
    pstrb = 4'hF;
    bank_err_valid = '1;
    occ_inc = '1;
    pf_event_valid = '1;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    for (int d = 0; d < DUTS; d++) model[d].reset();
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    idle_inputs();
    repeat (3) @(negedge clk);

    // Setup phase in the first cycle after reset
    rst_n = 1'b1;
    model_changed();
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h024;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    for (int d = 0; d < DUTS; d++) begin
      rdata[d] = prdata[d];
      err[d]   = pslverr[d];
      if (pready[d] !== 1'b1) begin
        errors++;
        $error("ctrl_regs: dut %0d not ready in the first access after reset", d);
      end
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    for (int d = 0; d < DUTS; d++) begin
      if (err[d] !== 1'b0 || rdata[d] !== 32'h0) begin
        errors++;
        $error("ctrl_regs: dut %0d first read after reset %b/%h", d, err[d], rdata[d]);
      end
    end
    check_outputs();
    apply_reset(2);
    reg_write(12'h020, 32'h0123_4567);
    read_all();
  endtask

  initial begin
    rst_n = 1'b0;
    errors = 0;
    cycle = 0;
    irq_hold = 0;
    for (int d = 0; d < DUTS; d++) begin
      model[d] = new(d == 0 ? DEFAULT_SETS : SMALL_SETS);
      start_pulses[d] = 0;
    end
    build_map();
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = '0;
    pprot        = '0;
    bank_err     = '0;
    mem_err      = '0;
    ingress_err  = '0;
    occ_inc_part = '0;
    occ_dec_part = '0;
    miss_part    = '0;
    pf_event     = '0;
    pf_cur_distance = '0;
    idle_inputs();
    apply_reset(4);

    test_reset_values();
    test_init_status();
    test_write_rules();
    test_maintenance();
    test_errors();
    test_clear_race();
    test_counters();
    test_stash();
    test_way_lock();
    test_load_short();
    test_lock_replaced();
    test_prefetch();
    test_next_read();
    test_random_traffic();
    check_pf_pulses();
    test_reset_mid_traffic();

    repeat (4) @(negedge clk);
    check_start_pulses('{0, 0});
    check_pf_pulses();
    if (errors != 0) $fatal(1, "ctrl_regs: TEST FAILED with %0d errors", errors);
    $display("ctrl_regs: TEST PASSED");
    $finish;
  end

endmodule
