// Core egress testbench

module tb;
  import gw_pkg::*;

  localparam int MAX_CYCLES = 60000;
  localparam int ENTRIES = TRK_ENTRIES;

  typedef enum int {
    KIND_DATA,
    KIND_NODATA,
    KIND_FWD
  } kind_e;

  typedef struct {
    bit         live;
    kind_e      kind;
    int         core;
    rspdn_hdr_t hdr;
    fwd_msg_t   fwd;
    beat_t      data0;
    beat_t      data1;
    int         slot;
    int         beats_written;
    int         ready_cycle;
    int         complete_cycle;
    int         err_mask;
  } item_t;

  // Directed AtomicData: its core and the beats written with the error flag
  typedef struct {
    int         core;
    bit [1:0]   err_mask;
  } atomic_item_t;

  logic                                           clk;
  logic                                           rst_n;

  // DUT ports
  logic       [NUM_BANKS-1:0]                     bank_fwd_valid;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] bank_fwd_core;
  fwd_msg_t   [NUM_BANKS-1:0]                     bank_fwd;
  logic       [NUM_BANKS-1:0]                     bank_fwd_ready;
  logic       [NUM_BANKS-1:0][     NUM_CORES-1:0] rsp_slot_avail;
  logic       [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] rsp_slot_id;
  logic       [NUM_BANKS-1:0]                     rsp_slot_alloc;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] rsp_slot_core;
  rspdn_hdr_t [NUM_BANKS-1:0]                     rsp_slot_hdr;
  logic       [NUM_BANKS-1:0]                     rsp_wr_valid;
  logic       [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] rsp_wr_slot;
  logic       [NUM_BANKS-1:0]                     rsp_wr_beat;
  beat_t      [NUM_BANKS-1:0]                     rsp_wr_data;
  logic       [NUM_BANKS-1:0]                     rsp_wr_err;
  logic       [NUM_BANKS-1:0]                     plan_wr_valid;
  logic       [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] plan_wr_slot;
  logic       [NUM_BANKS-1:0]                     plan_wr_beat;
  beat_t      [NUM_BANKS-1:0]                     plan_wr_data;
  logic       [NUM_BANKS-1:0]                     plan_wr_err;
  logic       [NUM_BANKS-1:0]                     rsp_next_valid;
  logic       [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] rsp_next_slot;
  logic       [NUM_BANKS-1:0]                     nodata_valid;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] nodata_core;
  rspdn_hdr_t [NUM_BANKS-1:0]                     nodata_hdr;
  logic       [NUM_BANKS-1:0]                     nodata_ready;
  logic       [NUM_CORES-1:0]                     fwd_valid;
  fwd_msg_t   [NUM_CORES-1:0]                     fwd;
  logic       [NUM_CORES-1:0]                     fwd_credit;
  logic       [NUM_CORES-1:0]                     rspdn_valid;
  rspdn_msg_t [NUM_CORES-1:0]                     rspdn;
  logic       [NUM_CORES-1:0]                     rspdn_credit;
  logic       [NUM_BANKS-1:0]                     hint_valid;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] hint_core;
  line_addr_t [NUM_BANKS-1:0]                     hint_addr;
  logic       [NUM_BANKS-1:0]                     stash_sent;
  logic       [NUM_BANKS-1:0]                     stash_dropped;

  // Inputs as the DUT sees them, INPUT_SKEW after the edge that set them
  logic       [NUM_BANKS-1:0]                     dut_bank_fwd_valid;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] dut_bank_fwd_core;
  fwd_msg_t   [NUM_BANKS-1:0]                     dut_bank_fwd;
  logic       [NUM_BANKS-1:0]                     dut_rsp_slot_alloc;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] dut_rsp_slot_core;
  rspdn_hdr_t [NUM_BANKS-1:0]                     dut_rsp_slot_hdr;
  logic       [NUM_BANKS-1:0]                     dut_rsp_wr_valid;
  logic       [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] dut_rsp_wr_slot;
  logic       [NUM_BANKS-1:0]                     dut_rsp_wr_beat;
  beat_t      [NUM_BANKS-1:0]                     dut_rsp_wr_data;
  logic       [NUM_BANKS-1:0]                     dut_rsp_wr_err;
  logic       [NUM_BANKS-1:0]                     dut_rsp_next_valid;
  logic       [NUM_BANKS-1:0][RSP_SLOT_WIDTH-1:0] dut_rsp_next_slot;
  logic       [NUM_BANKS-1:0]                     dut_nodata_valid;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] dut_nodata_core;
  rspdn_hdr_t [NUM_BANKS-1:0]                     dut_nodata_hdr;
  logic       [NUM_CORES-1:0]                     dut_fwd_credit;
  logic       [NUM_CORES-1:0]                     dut_rspdn_credit;
  logic       [NUM_BANKS-1:0]                     dut_hint_valid;
  logic       [NUM_BANKS-1:0][ CORE_ID_WIDTH-1:0] dut_hint_core;
  line_addr_t [NUM_BANKS-1:0]                     dut_hint_addr;

  // Delay every input past the edge, so that a path from an input to a core
  // channel moves the channel between edges, where the edge check sees it
  localparam int INPUT_SKEW = 2;

  assign #INPUT_SKEW dut_bank_fwd_valid = bank_fwd_valid;
  assign #INPUT_SKEW dut_bank_fwd_core = bank_fwd_core;
  assign #INPUT_SKEW dut_bank_fwd = bank_fwd;
  assign #INPUT_SKEW dut_rsp_slot_alloc = rsp_slot_alloc;
  assign #INPUT_SKEW dut_rsp_slot_core = rsp_slot_core;
  assign #INPUT_SKEW dut_rsp_slot_hdr = rsp_slot_hdr;
  assign #INPUT_SKEW dut_rsp_wr_valid = rsp_wr_valid;
  assign #INPUT_SKEW dut_rsp_wr_slot = rsp_wr_slot;
  assign #INPUT_SKEW dut_rsp_wr_beat = rsp_wr_beat;
  assign #INPUT_SKEW dut_rsp_wr_data = rsp_wr_data;
  assign #INPUT_SKEW dut_rsp_wr_err = rsp_wr_err;
  assign #INPUT_SKEW dut_rsp_next_valid = rsp_next_valid;
  assign #INPUT_SKEW dut_rsp_next_slot = rsp_next_slot;
  assign #INPUT_SKEW dut_nodata_valid = nodata_valid;
  assign #INPUT_SKEW dut_nodata_core = nodata_core;
  assign #INPUT_SKEW dut_nodata_hdr = nodata_hdr;
  assign #INPUT_SKEW dut_fwd_credit = fwd_credit;
  assign #INPUT_SKEW dut_rspdn_credit = rspdn_credit;
  assign #INPUT_SKEW dut_hint_valid = hint_valid;
  assign #INPUT_SKEW dut_hint_core = hint_core;
  assign #INPUT_SKEW dut_hint_addr = hint_addr;

  gw_core_egress u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_bank_fwd_valid(dut_bank_fwd_valid),
      .i_bank_fwd_core (dut_bank_fwd_core),
      .i_bank_fwd      (dut_bank_fwd),
      .o_bank_fwd_ready(bank_fwd_ready),
      .i_hint_valid    (dut_hint_valid),
      .i_hint_core     (dut_hint_core),
      .i_hint_addr     (dut_hint_addr),
      .o_stash_sent    (stash_sent),
      .o_stash_dropped (stash_dropped),
      .o_rsp_slot_avail(rsp_slot_avail),
      .o_rsp_slot_id   (rsp_slot_id),
      .i_rsp_slot_alloc(dut_rsp_slot_alloc),
      .i_rsp_slot_core (dut_rsp_slot_core),
      .i_rsp_slot_hdr  (dut_rsp_slot_hdr),
      .i_rsp_wr_valid  (dut_rsp_wr_valid),
      .i_rsp_wr_slot   (dut_rsp_wr_slot),
      .i_rsp_wr_beat   (dut_rsp_wr_beat),
      .i_rsp_wr_data   (dut_rsp_wr_data),
      .i_rsp_wr_err    (dut_rsp_wr_err),
      .i_rsp_next_valid(dut_rsp_next_valid),
      .i_rsp_next_slot (dut_rsp_next_slot),
      .i_nodata_valid  (dut_nodata_valid),
      .i_nodata_core   (dut_nodata_core),
      .i_nodata_hdr    (dut_nodata_hdr),
      .o_nodata_ready  (nodata_ready),
      .o_fwd_valid     (fwd_valid),
      .o_fwd           (fwd),
      .i_fwd_credit    (dut_fwd_credit),
      .o_rspdn_valid   (rspdn_valid),
      .o_rspdn         (rspdn),
      .i_rspdn_credit  (dut_rspdn_credit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Knobs and state

  int                    cycle;
  int                    errors;
  int                    pct_alloc;
  int                    pct_nodata;
  int                    pct_fwd;
  int                    pct_consume;
  int                    pct_gap;
  int                    pct_hint;
  bit    [NUM_CORES-1:0] core_targets;
  bit    [NUM_CORES-1:0] credits_on;
  int                    rspdn_depth  [NUM_CORES];
  int                    fwd_depth    [NUM_CORES];

  // Directed traffic: one message per entry of these queues (core number)
  int                    dir_alloc    [NUM_BANKS] [            $];
  int                    dir_nodata   [NUM_BANKS] [            $];
  int                    dir_fwd      [NUM_BANKS] [            $];
  int                    dir_hint     [NUM_BANKS] [            $];
  atomic_item_t          dir_atomic   [NUM_BANKS] [            $];

  // Expected messages by bank and tracker entry
  item_t                 items        [NUM_BANKS] [      ENTRIES];
  int                    slot_entry   [NUM_BANKS] [RSP_BUF_LINES];
  bit                    slot_busy    [NUM_BANKS] [RSP_BUF_LINES];
  int                    slot_held    [NUM_BANKS] [    NUM_CORES];

  // Statistics
  int                    n_data;
  int                    n_nodata;
  int                    n_fwd;
  int                    n_atomic;
  int                    n_atomic_err;
  int                    lat_min;
  int                    lat_max;
  int                    lat_ones;
  int                    max_held     [NUM_CORES];
  int                    order_log    [        $];
  bit                    order_log_on;
  int                    order_core;
  fwd_msg_t              fwd_log      [        $];
  fwd_msg_t              push_log     [        $];
  bit                    fwd_log_on;
  int                    fwd_log_core;

  // Snoops each fwd queue holds, oldest first, the hint in each slot, and
  // the hint counts
  fwd_msg_t              fwd_queued   [NUM_BANKS] [NUM_CORES] [$];
  bit                    slot_full    [NUM_BANKS] [NUM_CORES];
  fwd_msg_t              slot_hint    [NUM_BANKS] [NUM_CORES];
  bit                    snoop_waiting[NUM_CORES];
  int                    n_hint;
  int                    n_hint_sent;
  int                    n_hint_dropped;
  int                    n_hint_delivered;
  int                    n_hint_waited;
  int                    n_snoop_beside_hint;
  int                    n_pulse_sent;
  int                    n_pulse_dropped;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  function automatic beat_t rand_beat();
    beat_t d;
    for (int i = 0; i < BEAT_WIDTH / 32; i++) d[i*32+:32] = $urandom();
    return d;
  endfunction

  function automatic int free_entry(int b);
    int start;
    start = $urandom_range(ENTRIES - 1);
    for (int i = 0; i < ENTRIES; i++) begin
      if (!items[b][(start+i)%ENTRIES].live) return (start + i) % ENTRIES;
    end
    return -1;
  endfunction

  function automatic int pick_target();
    int start;
    start = $urandom_range(NUM_CORES - 1);
    for (int i = 0; i < NUM_CORES; i++) begin
      if (core_targets[(start+i)%NUM_CORES]) return (start + i) % NUM_CORES;
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------
  // Bank models

  bit         [NUM_BANKS-1:0] alloc_want_r;
  int                         alloc_core_r [NUM_BANKS];
  rspdn_hdr_t                 alloc_hdr_r  [NUM_BANKS];
  int                         alloc_entry_r[NUM_BANKS];
  bit                         alloc_dir_r  [NUM_BANKS];
  bit                         alloc_atomic_r[NUM_BANKS];

  // Reserve only when the egress offers a slot for that core
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rsp_slot_alloc[b] = alloc_want_r[b] && rsp_slot_avail[b][alloc_core_r[b]];
      rsp_slot_core[b]  = CORE_ID_WIDTH'(alloc_core_r[b]);
      rsp_slot_hdr[b]   = alloc_hdr_r[b];
    end
  end

  // Announce beat 1 a cycle before it is written, as the data array does
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      rsp_next_valid[b] = plan_wr_valid[b] && plan_wr_beat[b];
      rsp_next_slot[b]  = plan_wr_slot[b];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_want_r   <= '0;
      plan_wr_valid  <= '0;
      rsp_wr_valid   <= '0;
      nodata_valid   <= '0;
      bank_fwd_valid <= '0;
    end else begin
      // Write the beats planned in the previous cycle
      rsp_wr_valid <= plan_wr_valid;
      rsp_wr_slot  <= plan_wr_slot;
      rsp_wr_beat  <= plan_wr_beat;
      rsp_wr_data  <= plan_wr_data;
      rsp_wr_err   <= plan_wr_err;

      for (int b = 0; b < NUM_BANKS; b++) begin
        // Slot taken this cycle
        if (rsp_slot_alloc[b]) begin
          int s;
          s = int'(rsp_slot_id[b]);
          if (slot_busy[b][s]) fail($sformatf("bank %0d offered busy slot %0d", b, s));
          slot_busy[b][s]  = 1;
          slot_entry[b][s] = alloc_entry_r[b];
          slot_held[b][alloc_core_r[b]]++;
          items[b][alloc_entry_r[b]].slot = s;
          items[b][alloc_entry_r[b]].ready_cycle = cycle + 2 + $urandom_range(10);
          if (alloc_dir_r[b]) void'(dir_alloc[b].pop_front());
          if (alloc_atomic_r[b]) void'(dir_atomic[b].pop_front());
        end
        // An offer not taken is withdrawn and decided again
        if (alloc_want_r[b] && !rsp_slot_alloc[b]) items[b][alloc_entry_r[b]].live = 0;
        begin
          int c;
          int e;
          bit dir;
          bit atomic;
          dir    = dir_alloc[b].size() != 0;
          atomic = !dir && dir_atomic[b].size() != 0;
          c      = dir ? dir_alloc[b][0] : atomic ? dir_atomic[b][0].core : pick_target();
          e      = free_entry(b);
          if ((dir || atomic || $urandom_range(99) < pct_alloc) && c >= 0 && e >= 0) begin
            rspdn_hdr_t h;
            // Any data message, AtomicData among them but for directed ones
            case ($urandom_range(dir ? 2 : 3))
              0: h.op = RSPDN_DATA_S;
              1: h.op = RSPDN_DATA_E;
              2: h.op = RSPDN_DATA_M;
              default: h.op = RSPDN_ATOMIC_DATA;
            endcase
            if (atomic) h.op = RSPDN_ATOMIC_DATA;
            h.txn = core_txn_t'($urandom());
            h.l2_txn.bank = BANK_ID_WIDTH'(b);
            h.l2_txn.entry = trk_id_t'(e);
            h.err = !atomic && ($urandom_range(19) == 0);
            items[b][e] = '{
                live: 1,
                kind: KIND_DATA,
                core: c,
                hdr: h,
                fwd: '0,
                data0: rand_beat(),
                data1: rand_beat(),
                slot: -1,
                beats_written: 0,
                ready_cycle: 0,
                complete_cycle: 0,
                err_mask: atomic ? int'(dir_atomic[b][0].err_mask) : -1
            };
            alloc_want_r[b]   <= 1'b1;
            alloc_core_r[b]   <= c;
            alloc_hdr_r[b]    <= h;
            alloc_entry_r[b]  <= e;
            alloc_dir_r[b]    <= dir;
            alloc_atomic_r[b] <= atomic;
          end else begin
            alloc_want_r[b] <= 1'b0;
          end
        end

        // Plan one beat per cycle: the first slot due
        plan_wr_valid[b] <= 1'b0;
        for (int s = 0; s < RSP_BUF_LINES; s++) begin
          int e;
          e = slot_entry[b][s];
          if (slot_busy[b][s] && items[b][e].beats_written < 2 &&
              items[b][e].ready_cycle <= cycle && items[b][e].slot == s) begin
            bit beat;
            bit err;
            beat = items[b][e].beats_written == 1;
            if (items[b][e].err_mask >= 0) err = items[b][e].err_mask[beat];
            else err = ($urandom_range(29) == 0);
            plan_wr_valid[b] <= 1'b1;
            plan_wr_slot[b]  <= RSP_SLOT_WIDTH'(s);
            plan_wr_beat[b]  <= beat;
            plan_wr_data[b]  <= beat ? items[b][e].data1 : items[b][e].data0;
            plan_wr_err[b]   <= err;
            if (err) items[b][e].hdr.err = 1'b1;
            items[b][e].beats_written++;
            items[b][e].ready_cycle = cycle + 1 + (($urandom_range(99) < pct_gap) ? 2 : 0);
            // The write is seen by the egress two cycles later
            if (beat) items[b][e].complete_cycle = cycle + 2;
            break;
          end
        end

        // Responses without data, held until taken
        if (!nodata_valid[b] || nodata_ready[b]) begin
          int c;
          int e;
          bit dir;
          dir = dir_nodata[b].size() != 0;
          c   = dir ? dir_nodata[b][0] : pick_target();
          e   = free_entry(b);
          nodata_valid[b] <= 1'b0;
          if ((dir || $urandom_range(99) < pct_nodata) && c >= 0 && e >= 0) begin
            rspdn_hdr_t h;
            h.op = ($urandom_range(1) == 0) ? RSPDN_GRANT_M : RSPDN_WB_ACK;
            h.txn = core_txn_t'($urandom());
            h.l2_txn.bank = BANK_ID_WIDTH'(b);
            h.l2_txn.entry = trk_id_t'(e);
            h.err = ($urandom_range(19) == 0);
            items[b][e] = '{
                live: 1,
                kind: KIND_NODATA,
                core: c,
                hdr: h,
                fwd: '0,
                data0: '0,
                data1: '0,
                slot: -1,
                beats_written: 0,
                ready_cycle: 0,
                complete_cycle: 0,
                err_mask: -1
            };
            if (dir) void'(dir_nodata[b].pop_front());
            nodata_valid[b] <= 1'b1;
            nodata_core[b]  <= CORE_ID_WIDTH'(c);
            nodata_hdr[b]   <= h;
          end
        end

        // Snoops, held until taken
        if (!bank_fwd_valid[b] || bank_fwd_ready[b]) begin
          int c;
          int e;
          bit dir;
          dir = dir_fwd[b].size() != 0;
          c   = dir ? dir_fwd[b][0] : pick_target();
          e   = free_entry(b);
          bank_fwd_valid[b] <= 1'b0;
          if ((dir || $urandom_range(99) < pct_fwd) && c >= 0 && e >= 0) begin
            fwd_msg_t f;
            f.op = fwd_op_e'($urandom_range(1));
            f.addr = line_addr_t'({$urandom(), $urandom()});
            f.l2_txn.bank = BANK_ID_WIDTH'(b);
            f.l2_txn.entry = trk_id_t'(e);
            items[b][e] = '{
                live: 1,
                kind: KIND_FWD,
                core: c,
                hdr: '0,
                fwd: f,
                data0: '0,
                data1: '0,
                slot: -1,
                beats_written: 0,
                ready_cycle: 0,
                complete_cycle: 0,
                err_mask: -1
            };
            if (dir) void'(dir_fwd[b].pop_front());
            bank_fwd_valid[b] <= 1'b1;
            bank_fwd_core[b]  <= CORE_ID_WIDTH'(c);
            bank_fwd[b]       <= f;
          end
        end
      end
    end
  end

  // Stash hints, one cycle each and never held. A directed entry of -1 is
  // an idle cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      hint_valid <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        int c;
        bit dir;
        dir = dir_hint[b].size() != 0;
        c   = dir ? dir_hint[b].pop_front() : pick_target();
        hint_valid[b] <= 1'b0;
        if ((dir || $urandom_range(99) < pct_hint) && c >= 0) begin
          hint_valid[b] <= 1'b1;
          hint_core[b]  <= CORE_ID_WIDTH'(c);
          hint_addr[b]  <= {LINE_ADDR_WIDTH'({$urandom(), $urandom()}) >> BANK_ID_WIDTH,
                            BANK_ID_WIDTH'(b)};
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Fwd queue model: every snoop a queue takes, in order, and every hint a
  // slot takes, against what the cores receive. A message seen on a core
  // channel left its queue or slot at the previous edge, so the model holds
  // exactly what the queues and slots hold once the messages seen now are
  // taken off. The egress chose that message from what the model held at the
  // previous edge, kept in snoop_waiting.

  function automatic int queued_count();
    int n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int c = 0; c < NUM_CORES; c++) n += fwd_queued[b][c].size() + slot_full[b][c];
    end
    return n;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // Take off the messages delivered now
      for (int c = 0; c < NUM_CORES; c++) begin
        if (fwd_valid[c]) begin
          int from;
          from = -1;
          for (int b = 0; b < NUM_BANKS; b++) begin
            if (from < 0 && fwd_queued[b][c].size() != 0 && fwd_queued[b][c][0] == fwd[c] &&
                int'(fwd[c].l2_txn.bank) == b) begin
              from = b;
            end
          end
          if (fwd[c].op == FWD_STASH_HINT) begin
            // A hint comes from the slot of its line's bank, and only when
            // no bank had a snoop queued for the core
            from = int'(fwd[c].addr[BANK_ID_WIDTH-1:0]);
            if (!slot_full[from][c] || slot_hint[from][c] != fwd[c]) begin
              fail($sformatf("core %0d hint for addr %h is not the one in the slot of bank %0d",
                             c, fwd[c].addr, from));
            end else begin
              slot_full[from][c] = 0;
              n_hint_delivered++;
            end
            if (snoop_waiting[c]) begin
              fail($sformatf("core %0d got a hint while a snoop for it was queued", c));
            end
          end else if (from < 0) begin
            fail($sformatf("core %0d fwd message op %0d addr %h is not the oldest of its queue",
                           c, fwd[c].op, fwd[c].addr));
          end else begin
            void'(fwd_queued[from][c].pop_front());
          end
          if (fwd_log_on && c == fwd_log_core) fwd_log.push_back(fwd[c]);
        end
      end

      // Note what the egress chooses from now
      for (int c = 0; c < NUM_CORES; c++) begin
        bit hint_held;
        snoop_waiting[c] = 0;
        hint_held = 0;
        for (int b = 0; b < NUM_BANKS; b++) begin
          if (fwd_queued[b][c].size() != 0) snoop_waiting[c] = 1;
          if (slot_full[b][c]) hint_held = 1;
        end
        if (snoop_waiting[c] && hint_held) n_hint_waited++;
      end

      for (int b = 0; b < NUM_BANKS; b++) begin
        // Hints: taken by an empty slot, else dropped
        if (hint_valid[b]) begin
          int c;
          bit full;
          c = int'(hint_core[b]);
          full = slot_full[b][c];
          n_hint++;
          if (stash_sent[b] != !full || stash_dropped[b] != full) begin
            fail($sformatf("bank %0d hint for core %0d: sent %0b dropped %0b, slot full %0b",
                           b, c, stash_sent[b], stash_dropped[b], full));
          end
          if (!full) begin
            slot_full[b][c] = 1;
            slot_hint[b][c] = '{op: FWD_STASH_HINT, addr: hint_addr[b], l2_txn: '0};
            if (fwd_log_on && c == fwd_log_core) push_log.push_back(slot_hint[b][c]);
            n_hint_sent++;
          end else begin
            n_hint_dropped++;
          end
        end else if (stash_sent[b] || stash_dropped[b]) begin
          fail($sformatf("bank %0d stash pulse without a hint", b));
        end
        n_pulse_sent += stash_sent[b];
        n_pulse_dropped += stash_dropped[b];

        // Snoops: refused only by a full queue, also in the cycle of a hint
        if (bank_fwd_valid[b]) begin
          int c;
          bit same;
          bit expect_ready;
          c = int'(bank_fwd_core[b]);
          same = hint_valid[b] && hint_core[b] == bank_fwd_core[b];
          expect_ready = fwd_queued[b][c].size() < 2;
          if (bank_fwd_ready[b] != expect_ready) begin
            fail($sformatf("bank %0d snoop for core %0d: ready %0b, expected %0b", b, c,
                           bank_fwd_ready[b], expect_ready));
          end
          if (same && expect_ready) n_snoop_beside_hint++;
          if (expect_ready) begin
            fwd_queued[b][c].push_back(bank_fwd[b]);
            if (fwd_log_on && c == fwd_log_core) push_log.push_back(bank_fwd[b]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Core models: buffer occupancy, credit return, message checks

  int rspdn_owed  [NUM_CORES];
  int fwd_owed    [NUM_CORES];
  int rspdn_occ   [NUM_CORES];
  int fwd_occ     [NUM_CORES];
  bit second_beat [NUM_CORES];
  int second_bank [NUM_CORES];
  int second_entry[NUM_CORES];

  task automatic deliver(int b, int e);
    items[b][e].live = 0;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    if (!rst_n) begin
      rspdn_credit <= '0;
      fwd_credit   <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        // Response channel
        if (second_beat[c]) begin
          int b;
          int e;
          b = second_bank[c];
          e = second_entry[c];
          if (!rspdn_valid[c]) begin
            fail($sformatf("core %0d second beat missing", c));
          end else if (rspdn[c].hdr != items[b][e].hdr || rspdn[c].data != items[b][e].data1) begin
            fail($sformatf("core %0d second beat wrong (bank %0d entry %0d)", c, b, e));
          end
          second_beat[c] = 0;
          deliver(b, e);
        end else if (rspdn_valid[c]) begin
          int b;
          int e;
          b = int'(rspdn[c].hdr.l2_txn.bank);
          e = int'(rspdn[c].hdr.l2_txn.entry);
          rspdn_occ[c]++;
          if (rspdn_occ[c] > rspdn_depth[c])
            fail($sformatf("core %0d got rsp down without credit", c));
          if (order_log_on && c == order_core) order_log.push_back(b);
          if (!items[b][e].live || items[b][e].kind == KIND_FWD) begin
            fail($sformatf("core %0d unexpected response (bank %0d entry %0d)", c, b, e));
          end else if (items[b][e].core != c) begin
            fail($sformatf("response for core %0d went to core %0d", items[b][e].core, c));
          end else if (rspdn[c].hdr != items[b][e].hdr) begin
            fail($sformatf("core %0d response header wrong (bank %0d entry %0d)", c, b, e));
          end else if (items[b][e].kind == KIND_DATA) begin
            int lat;
            if (items[b][e].beats_written != 2) fail("data sent before both beats were written");
            if (rspdn[c].data != items[b][e].data0) fail($sformatf("core %0d first beat wrong", c));
            lat = cycle - items[b][e].complete_cycle;
            if (lat < lat_min) lat_min = lat;
            if (lat > lat_max) lat_max = lat;
            if (lat == 1) lat_ones++;
            second_beat[c] = 1;
            second_bank[c] = b;
            second_entry[c] = e;
            slot_busy[b][items[b][e].slot] = 0;
            slot_held[b][c]--;
            n_data++;
            if (rspdn[c].hdr.op == RSPDN_ATOMIC_DATA) begin
              n_atomic++;
              if (rspdn[c].hdr.err) n_atomic_err++;
            end
          end else begin
            deliver(b, e);
            n_nodata++;
          end
        end

        // Forward channel
        if (fwd_valid[c]) begin
          int b;
          int e;
          b = int'(fwd[c].l2_txn.bank);
          e = int'(fwd[c].l2_txn.entry);
          fwd_occ[c]++;
          if (fwd_occ[c] > fwd_depth[c]) fail($sformatf("core %0d got fwd without credit", c));
          if (fwd[c].op == FWD_STASH_HINT) begin
            if (fwd[c].l2_txn != '0) fail($sformatf("core %0d hint with l2_txn %h", c, fwd[c].l2_txn));
          end else if (!items[b][e].live || items[b][e].kind != KIND_FWD || items[b][e].core != c ||
              items[b][e].fwd != fwd[c]) begin
            fail($sformatf("core %0d unexpected snoop (bank %0d entry %0d)", c, b, e));
          end else begin
            deliver(b, e);
            n_fwd++;
          end
        end

        // Consume messages and return credits, one pulse per cycle
        if (credits_on[c]) begin
          if (rspdn_occ[c] > 0 && $urandom_range(99) < pct_consume) begin
            rspdn_occ[c]--;
            rspdn_owed[c]++;
          end
          if (fwd_occ[c] > 0 && $urandom_range(99) < pct_consume) begin
            fwd_occ[c]--;
            fwd_owed[c]++;
          end
        end
        rspdn_credit[c] <= 1'b0;
        fwd_credit[c]   <= 1'b0;
        if (credits_on[c] && rspdn_owed[c] > 0) begin
          rspdn_credit[c] <= 1'b1;
          rspdn_owed[c]--;
        end
        if (credits_on[c] && fwd_owed[c] > 0) begin
          fwd_credit[c] <= 1'b1;
          fwd_owed[c]--;
        end
      end

    end
  end

  // Slot offers against the model, after both edge processes have run
  bit checks_on;
  always @(posedge clk) checks_on <= rst_n;

  always @(negedge clk) begin
    if (rst_n && checks_on) begin
      // Slot offers against the model: a free slot and fewer than eight held
      for (int b = 0; b < NUM_BANKS; b++) begin
        int free;
        free = 0;
        for (int s = 0; s < RSP_BUF_LINES; s++) if (!slot_busy[b][s]) free++;
        for (int c = 0; c < NUM_CORES; c++) begin
          bit expect_avail;
          expect_avail = free > 0 && slot_held[b][c] < RSP_LINES_PER_CORE;
          if (rsp_slot_avail[b][c] != expect_avail) begin
            fail($sformatf(
                 "bank %0d slot offer to core %0d is %0b, expected %0b",
                 b,
                 c,
                 rsp_slot_avail[b][c],
                 expect_avail
                 ));
          end
          if (slot_held[b][c] > max_held[c]) max_held[c] = slot_held[b][c];
        end
        if (free > 0 && slot_busy[b][int'(rsp_slot_id[b])]) begin
          fail($sformatf("bank %0d next slot %0d is busy", b, rsp_slot_id[b]));
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Core channels change only at a clock edge, from registers

  realtime                    edge_time;
  realtime                    edge_copy_time;
  int                         edge_changes;
  int                         between_changes;
  logic       [NUM_CORES-1:0] rspdn_valid_copy;
  rspdn_msg_t [NUM_CORES-1:0] rspdn_copy;
  logic       [NUM_CORES-1:0] fwd_valid_copy;
  fwd_msg_t   [NUM_CORES-1:0] fwd_copy;

  // Copy the channels one step after the edge
  always @(posedge clk) begin
    edge_time = $realtime;
    #1;
    edge_copy_time = $realtime;
    rspdn_valid_copy = rspdn_valid;
    rspdn_copy = rspdn;
    fwd_valid_copy = fwd_valid;
    fwd_copy = fwd;
  end

  // Flag any change away from the edge, and any later difference to the copy
  always @(rspdn_valid or rspdn or fwd_valid or fwd) begin
    if (rst_n && checks_on) begin
      if ($realtime != edge_time) begin
        fail($sformatf("core channel changed at %0t, between clock edges", $realtime));
        between_changes++;
      end else begin
        edge_changes++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && checks_on && edge_copy_time > edge_time &&
        (rspdn_valid != rspdn_valid_copy || rspdn != rspdn_copy ||
         fwd_valid != fwd_valid_copy || fwd != fwd_copy)) begin
      fail("core channel differs from its copy taken after the edge");
    end
  end

  // ---------------------------------------------------------------------
  // Sequence

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    #1 rst_n = 1'b0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) items[b][e].live = 0;
      for (int s = 0; s < RSP_BUF_LINES; s++) slot_busy[b][s] = 0;
      for (int c = 0; c < NUM_CORES; c++) slot_held[b][c] = 0;
      dir_alloc[b].delete();
      dir_nodata[b].delete();
      dir_fwd[b].delete();
      dir_hint[b].delete();
      dir_atomic[b].delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        fwd_queued[b][c].delete();
        slot_full[b][c] = 0;
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      snoop_waiting[c] = 0;
      rspdn_occ[c]   = 0;
      fwd_occ[c]     = 0;
      second_beat[c] = 0;
      rspdn_owed[c]  = rspdn_depth[c];
      fwd_owed[c]    = fwd_depth[c];
    end
    wait_cycles(4);
    #1 rst_n = 1'b1;
  endtask

  function automatic int live_count(int core);
    int n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (items[b][e].live && (core < 0 || items[b][e].core == core)) n++;
      end
    end
    return n;
  endfunction

  task automatic drain(string name);
    int waited;
    pct_alloc = 0;
    pct_nodata = 0;
    pct_fwd = 0;
    pct_hint = 0;
    pct_consume = 100;
    credits_on = '1;
    waited = 0;
    while ((live_count(-1) != 0 || queued_count() != 0) && waited < 3000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(10);
    if (live_count(-1) != 0) fail($sformatf("%s: %0d messages undelivered", name, live_count(-1)));
    if (queued_count() != 0) fail($sformatf("%s: %0d fwd messages still queued", name, queued_count()));
    $display("[%0d] %s: drained in %0d cycles", cycle, name, waited);
  endtask

  task automatic quiet();
    pct_alloc = 0;
    pct_nodata = 0;
    pct_fwd = 0;
    pct_hint = 0;
  endtask

  // Check that core fwd_log_core received the messages taken for it, the
  // snoops of each bank in the order taken and each hint once, with hints
  // where expected
  task automatic check_fwd_log(string name, bit hints[$]);
    fwd_msg_t got_snoops[NUM_BANKS][$];
    fwd_msg_t took_snoops[NUM_BANKS][$];
    fwd_msg_t took_hints[$];
    if (fwd_log.size() != hints.size() || push_log.size() != hints.size()) begin
      fail($sformatf("%s: core %0d took %0d and got %0d fwd messages, expected %0d", name,
                     fwd_log_core, push_log.size(), fwd_log.size(), hints.size()));
      return;
    end
    foreach (push_log[i]) begin
      if (push_log[i].op == FWD_STASH_HINT) took_hints.push_back(push_log[i]);
      else took_snoops[push_log[i].l2_txn.bank].push_back(push_log[i]);
    end
    for (int i = 0; i < hints.size(); i++) begin
      if ((fwd_log[i].op == FWD_STASH_HINT) != hints[i]) begin
        fail($sformatf("%s: fwd message %0d is op %0d", name, i, fwd_log[i].op));
      end
      if (fwd_log[i].op != FWD_STASH_HINT) begin
        got_snoops[fwd_log[i].l2_txn.bank].push_back(fwd_log[i]);
      end else begin
        int found[$];
        found = took_hints.find_first_index(h) with (h == fwd_log[i]);
        if (found.size() == 0) fail($sformatf("%s: fwd message %0d is a hint not taken", name, i));
        else took_hints.delete(found[0]);
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (got_snoops[b] != took_snoops[b]) fail($sformatf("%s: snoops of bank %0d out of order", name, b));
    end
  endtask

  task automatic start_fwd_log(int core);
    fwd_log.delete();
    push_log.delete();
    fwd_log_core = core;
    fwd_log_on = 1;
  endtask

  initial begin
    int seed;
    errors = 0;
    cycle = 0;
    edge_changes = 0;
    between_changes = 0;
    lat_min = 1000;
    lat_max = 0;
    lat_ones = 0;
    order_log_on = 0;
    fwd_log_on = 0;
    n_hint = 0;
    n_hint_sent = 0;
    n_hint_dropped = 0;
    n_hint_delivered = 0;
    n_snoop_beside_hint = 0;
    n_hint_waited = 0;
    n_pulse_sent = 0;
    n_pulse_dropped = 0;
    n_atomic = 0;
    n_atomic_err = 0;
    pct_gap = 10;
    pct_consume = 100;
    core_targets = '1;
    credits_on = '1;
    quiet();
    for (int c = 0; c < NUM_CORES; c++) begin
      rspdn_depth[c] = 8;
      fwd_depth[c]   = 4;
    end
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("egress test: starting");

    // Slot reservation and the per-core limit, with no credits returned
    credits_on = '0;
    do_reset();
    $display("[%0d] slot reservation and per-core limit", cycle);
    for (int i = 0; i < 12; i++) dir_alloc[0].push_back(0);
    wait_cycles(40);
    if (slot_held[0][0] != RSP_LINES_PER_CORE) begin
      fail($sformatf(
           "core 0 holds %0d slots of bank 0, expected %0d", slot_held[0][0], RSP_LINES_PER_CORE));
    end
    if (rsp_slot_avail[0][0] || !rsp_slot_avail[0][1]) fail("per-core limit offers wrong");
    dir_alloc[0].delete();
    for (int i = 0; i < 10; i++) dir_alloc[0].push_back(1);
    wait_cycles(40);
    if (slot_held[0][1] != RSP_LINES_PER_CORE || rsp_slot_avail[0] != '0) begin
      fail("bank 0 should be full with eight slots for cores 0 and 1");
    end
    dir_alloc[0].delete();

    // Out-of-order drain: core 1 drains past core 0, which has no credits
    $display("[%0d] out-of-order drain", cycle);
    credits_on[1] = 1;
    wait_cycles(60);
    if (live_count(1) != 0) fail("core 1 responses stuck behind core 0");
    if (live_count(0) != RSP_LINES_PER_CORE) fail("core 0 responses sent without credits");
    credits_on[0] = 1;
    wait_cycles(60);
    if (live_count(0) != 0) fail("core 0 responses not drained");

    // Latency from the written slot to the core channel
    $display("[%0d] latency", cycle);
    credits_on = '1;
    lat_min = 1000;
    lat_max = 0;
    pct_gap = 0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      dir_alloc[b].push_back(b + 2);
      wait_cycles(30);
    end
    if (lat_min != 1 || lat_max != 1) begin
      fail($sformatf("unloaded latency %0d to %0d cycles, expected 1", lat_min, lat_max));
    end
    pct_gap = 10;

    // Round robin over banks for one core
    $display("[%0d] round robin", cycle);
    drain("latency");
    credits_on = 8'hfe;
    do_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < 3; i++) dir_nodata[b].push_back(0);
    end
    wait_cycles(20);
    order_log.delete();
    order_log_on = 1;
    order_core = 0;
    credits_on[0] = 1;
    wait_cycles(40);
    order_log_on = 0;
    if (order_log.size() != 12) begin
      fail($sformatf("round robin: %0d messages, expected 12", order_log.size()));
    end else begin
      for (int w = 0; w < 3; w++) begin
        bit [NUM_BANKS-1:0] seen;
        seen = '0;
        for (int i = 0; i < NUM_BANKS; i++) seen[order_log[w*NUM_BANKS+i]] = 1;
        if (seen != '1) fail($sformatf("round robin: window %0d misses a bank", w));
      end
    end
    drain("directed");

    // AtomicData is sent as any data message, with the error flag on both
    // beats when either beat was written with it. Without gaps, beat 1 is
    // written in the cycle its message starts.
    $display("[%0d] AtomicData and its error flag", cycle);
    credits_on = '1;
    do_reset();
    begin
      int atomics_before;
      int errs_before;
      atomics_before = n_atomic;
      errs_before = n_atomic_err;
      pct_gap = 0;
      for (int mask = 0; mask < 4; mask++) begin
        dir_atomic[mask].push_back('{core: 5, err_mask: 2'(mask)});
        dir_alloc[mask].push_back(5);
        dir_atomic[mask].push_back('{core: 6, err_mask: 2'(3 - mask)});
        wait_cycles(3);
      end
      pct_gap = 10;
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int mask = 0; mask < 4; mask++) dir_atomic[b].push_back('{core: b, err_mask: 2'(mask)});
      end
      drain("AtomicData");
      if (n_atomic - atomics_before != 24 || n_atomic_err - errs_before != 18) begin
        fail($sformatf("AtomicData: %0d delivered, %0d with the error flag, expected 24 and 18",
                       n_atomic - atomics_before, n_atomic_err - errs_before));
      end
    end
    do_reset();

    // Snoops for a core without credits do not block another core
    $display("[%0d] fwd isolation", cycle);
    credits_on = 8'hfb;
    do_reset();
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int i = 0; i < 2; i++) dir_fwd[b].push_back(2);
      for (int i = 0; i < 6; i++) dir_fwd[b].push_back(3);
    end
    wait_cycles(80);
    if (live_count(3) != 0) fail("fwd isolation: core 3 snoops blocked by core 2");
    if (live_count(2) != 2 * NUM_BANKS) fail("fwd isolation: core 2 snoops sent without credit");
    credits_on[2] = 1;
    drain("fwd isolation");

    // A hint waits in its slot behind the snoops of every bank for its core,
    // is dropped on a full slot, and never holds a snoop. A snoop is refused
    // only by a full queue of snoops.
    $display("[%0d] stash hints: slot, drop and order", cycle);
    credits_on = 8'hfd;
    do_reset();
    begin
      int  sent_before;
      int  dropped_before;
      bit  hints[$];
      wait_cycles(5);
      #1;
      start_fwd_log(1);
      sent_before = n_pulse_sent;
      dropped_before = n_pulse_dropped;
      dir_fwd[0].push_back(1);
      wait_cycles(4);
      #1;
      dir_hint[0].push_back(1);
      wait_cycles(4);
      #1;
      dir_hint[0].push_back(1);
      dir_fwd[0].push_back(1);
      wait_cycles(4);
      #1;
      dir_fwd[0].push_back(1);
      wait_cycles(20);
      if (n_pulse_sent - sent_before != 1 || n_pulse_dropped - dropped_before != 1) begin
        fail($sformatf("stash slot: %0d sent and %0d dropped, expected 1 and 1",
                       n_pulse_sent - sent_before, n_pulse_dropped - dropped_before));
      end
      if (!bank_fwd_valid[0] || bank_fwd_ready[0]) fail("stash slot: snoop to a full queue not held");
      if (fwd_log.size() != 0) fail("stash slot: core 1 got fwd messages without credits");
      #1;
      dir_hint[0].push_back(5);
      dir_hint[2].push_back(1);
      wait_cycles(4);
      if (n_pulse_sent - sent_before != 3) fail("stash slot: hint for another core or bank not sent");
      credits_on[1] = 1;
      drain("stash slot");
      hints = '{0, 0, 0, 1, 1};
      check_fwd_log("stash slot", hints);
      fwd_log_on = 0;
    end

    // A snoop in the cycle of a hint for the same core and bank is taken at
    // once, and leaves ahead of hints that came before it
    $display("[%0d] stash hints: snoop in the cycle of a hint", cycle);
    credits_on = 8'hef;
    do_reset();
    begin
      int beside_before;
      bit hints[$];
      wait_cycles(5);
      #1;
      start_fwd_log(4);
      beside_before = n_snoop_beside_hint;
      dir_hint[0].push_back(4);
      dir_hint[1].push_back(4);
      wait_cycles(4);
      #1;
      dir_fwd[2].push_back(4);
      dir_hint[2].push_back(4);
      dir_fwd[3].push_back(6);
      dir_hint[3].push_back(5);
      wait_cycles(4);
      #1;
      dir_fwd[1].push_back(4);
      wait_cycles(20);
      if (n_snoop_beside_hint - beside_before != 1) begin
        fail($sformatf("snoop with hint: %0d snoops taken beside a hint, expected 1",
                       n_snoop_beside_hint - beside_before));
      end
      credits_on[4] = 1;
      drain("snoop with hint");
      hints = '{0, 0, 1, 1, 1};
      check_fwd_log("snoop with hint", hints);
      fwd_log_on = 0;
    end

    // Each hint takes one fwd credit: with two credits, two of four slots
    // empty and take the next hints, while the other two drop theirs
    $display("[%0d] stash hints: one credit each", cycle);
    credits_on = '1;
    pct_consume = 0;
    fwd_depth[2] = 2;
    do_reset();
    begin
      int  sent_before;
      int  dropped_before;
      int  held;
      bit  hints[$];
      wait_cycles(5);
      #1;
      start_fwd_log(2);
      sent_before = n_pulse_sent;
      dropped_before = n_pulse_dropped;
      for (int b = 0; b < NUM_BANKS; b++) dir_hint[b].push_back(2);
      wait_cycles(20);
      held = 0;
      for (int b = 0; b < NUM_BANKS; b++) held += slot_full[b][2];
      if (fwd_log.size() != 2 || held != 2) begin
        fail($sformatf("one credit each: core 2 got %0d hints on 2 credits, %0d left in slots",
                       fwd_log.size(), held));
      end
      #1;
      for (int b = 0; b < NUM_BANKS; b++) dir_hint[b].push_back(2);
      wait_cycles(20);
      if (n_pulse_sent - sent_before != 6 || n_pulse_dropped - dropped_before != 2) begin
        fail($sformatf("one credit each: %0d sent and %0d dropped, expected 6 and 2",
                       n_pulse_sent - sent_before, n_pulse_dropped - dropped_before));
      end
      pct_consume = 100;
      drain("one credit each");
      hints = '{1, 1, 1, 1, 1, 1};
      check_fwd_log("one credit each", hints);
      fwd_log_on = 0;
    end
    fwd_depth[2] = 4;
    do_reset();

    // Random traffic with random credit return
    $display("[%0d] random traffic, 8 rsp down and 4 fwd credits", cycle);
    for (int phase = 0; phase < 6; phase++) begin
      pct_alloc = 20 + 15 * (phase % 4);
      pct_nodata = 10 + 10 * (phase % 3);
      pct_fwd = 10 + 10 * (phase % 2);
      pct_hint = 5 + 10 * (phase % 3);
      pct_consume = 30 + 15 * phase;
      core_targets = (phase == 2) ? 8'h0f : '1;
      wait_cycles(500);
    end
    core_targets = '1;
    $display("[%0d] reset in mid-traffic, then 2 credits per channel", cycle);
    for (int c = 0; c < NUM_CORES; c++) begin
      rspdn_depth[c] = 2;
      fwd_depth[c]   = 2;
    end
    do_reset();
    for (int phase = 0; phase < 6; phase++) begin
      pct_alloc = 30 + 10 * phase;
      pct_nodata = 20;
      pct_fwd = 20;
      pct_hint = 15;
      pct_consume = 20 + 15 * phase;
      wait_cycles(500);
    end
    drain("random");

    $display("egress test: %0d data, %0d no-data, %0d snoops delivered", n_data, n_nodata, n_fwd);
    $display("egress test: %0d AtomicData, %0d of them with the error flag", n_atomic, n_atomic_err);
    $display("egress test: slot to channel latency %0d to %0d cycles", lat_min, lat_max);
    $display("egress test: %0d hints, %0d sent, %0d dropped, %0d delivered, %0d snoops taken beside a hint",
             n_hint, n_hint_sent, n_hint_dropped, n_hint_delivered, n_snoop_beside_hint);
    $display("egress test: %0d cycles with a core's hint waiting behind its snoops", n_hint_waited);
    if (n_pulse_sent != n_hint_sent || n_pulse_dropped != n_hint_dropped) begin
      fail($sformatf("stash pulses %0d sent and %0d dropped, model %0d and %0d", n_pulse_sent,
                     n_pulse_dropped, n_hint_sent, n_hint_dropped));
    end
    if (n_hint_delivered < 500 || n_hint_dropped < 100 || n_snoop_beside_hint < 20 ||
        n_hint_waited < 20) begin
      fail("too few hints delivered, dropped, beside a snoop or behind one");
    end
    $display("egress test: core channels changed at %0d clock edges and %0d times between",
             edge_changes, between_changes);
    if (edge_changes < 1000) fail("too few core channel changes seen by the edge check");
    if (n_data < 2000 || n_nodata < 1000 || n_fwd < 1000 || n_atomic < 400) fail("too little traffic");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
