// Core ingress testbench

module tb;
  import gw_pkg::*;

  localparam int INIT_CYCLES = 24;
  localparam int MAX_CYCLES = 60000;

  // A wb message: a PutM, or an atomic (one beat, malformed or not)
  typedef struct {
    line_addr_t addr;
    core_txn_t  txn;
    beat_t      data0;
    beat_t      data1;
    bit         atomic;
    bit         bad;
  } wb_item_t;

  typedef struct {
    trk_id_t entry;
    beat_t   data0;
    beat_t   data1;
    bit      atomic;
    int      core;
  } stream_item_t;

  // Kinds of malformed atomic
  typedef enum int {
    BAD_OP,
    BAD_SIZE,
    BAD_OFFSET
  } bad_kind_e;

  typedef struct {
    rspup_msg_t msg;
    beat_t      data1;
    bit         has_data;
  } rspup_item_t;

  logic                                          clk;
  logic                                          rst_n;

  // DUT ports
  logic       [NUM_BANKS-1:0]                    init_done;
  logic       [NUM_CORES-1:0]                    req_valid;
  req_msg_t   [NUM_CORES-1:0]                    req;
  logic       [NUM_CORES-1:0]                    req_credit;
  logic       [NUM_CORES-1:0]                    wb_valid;
  wb_msg_t    [NUM_CORES-1:0]                    wb;
  logic       [NUM_CORES-1:0]                    wb_credit;
  logic       [NUM_CORES-1:0]                    rspup_valid;
  rspup_msg_t [NUM_CORES-1:0]                    rspup;
  logic       [NUM_CORES-1:0]                    rspup_credit;
  logic       [NUM_BANKS-1:0][    NUM_CORES-1:0] adm_valid;
  adm_msg_t   [NUM_BANKS-1:0][    NUM_CORES-1:0] adm;
  logic       [NUM_BANKS-1:0][    NUM_CORES-1:0] adm_grant;
  trk_id_t    [NUM_BANKS-1:0]                    adm_entry;
  logic       [NUM_BANKS-1:0]                    putm_valid;
  trk_id_t    [NUM_BANKS-1:0]                    putm_entry;
  logic       [NUM_BANKS-1:0]                    putm_beat;
  beat_t      [NUM_BANKS-1:0]                    putm_data;
  logic       [NUM_BANKS-1:0]                    putm_ready;
  logic       [NUM_BANKS-1:0]                    putm_atomic;
  logic       [NUM_BANKS-1:0]                    bank_rspup_valid;
  logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] bank_rspup_core;
  rspup_msg_t [NUM_BANKS-1:0]                    bank_rspup;
  logic       [NUM_BANKS-1:0]                    bank_rspup_beat;
  logic       [NUM_BANKS-1:0]                    bank_rspup_ready;
  logic                                          err_valid;
  err_evt_t                                      err;

  gw_core_ingress u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_init_done       (init_done),
      .i_req_valid       (req_valid),
      .i_req             (req),
      .o_req_credit      (req_credit),
      .i_wb_valid        (wb_valid),
      .i_wb              (wb),
      .o_wb_credit       (wb_credit),
      .i_rspup_valid     (rspup_valid),
      .i_rspup           (rspup),
      .o_rspup_credit    (rspup_credit),
      .o_adm_core_valid  (adm_valid),
      .o_adm_core        (adm),
      .i_adm_core_grant  (adm_grant),
      .i_bank_at_free    ('1),
      .i_adm_entry       (adm_entry),
      .o_putm_valid      (putm_valid),
      .o_putm_entry      (putm_entry),
      .o_putm_beat       (putm_beat),
      .o_putm_data       (putm_data),
      .o_putm_atomic     (putm_atomic),
      .i_putm_ready      (putm_ready),
      .o_bank_rspup_valid(bank_rspup_valid),
      .o_bank_rspup_core (bank_rspup_core),
      .o_bank_rspup      (bank_rspup),
      .o_bank_rspup_beat (bank_rspup_beat),
      .i_bank_rspup_ready(bank_rspup_ready),
      .o_err_valid       (err_valid),
      .o_err             (err)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ---------------------------------------------------------------------
  // Knobs

  int                                            cycle;
  bit                                            traffic_on;
  int                                            pct_req;
  int                                            pct_wb;
  int                                            pct_atomic;
  int                                            pct_bad;
  int                                            pct_rspup;
  int                                            pct_grant;
  int                                            pct_putm_ready;
  int                                            pct_rspup_ready;
  bit         [NUM_BANKS-1:0]                    bank_blocked;
  bit         [NUM_CORES-1:0]                    core_quiet;
  int                                            init_count;
  int                                            errors;
  int                                            err_events;
  bit                                            expect_drops;

  // Expected protocol error info: core, channel, opcode and address
  int                                            exp_err_core    [$];
  int                                            exp_err_chan    [$];
  int                                            exp_err_op      [$];
  line_addr_t                                    exp_err_addr    [$];

  // Expected malformed atomic reports per core, in the order sent
  line_addr_t                                    exp_bad_addr    [NUM_CORES] [$];
  int                                            last_bad_cycle  [NUM_CORES];

  // ---------------------------------------------------------------------
  // Bank models: random admission grants, random ready

  logic       [NUM_BANKS-1:0]                    grant_roll_r;
  logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] grant_start_r;
  trk_id_t    [NUM_BANKS-1:0]                    entry_r;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      adm_grant[b] = '0;
      adm_entry[b] = entry_r[b];
      if (grant_roll_r[b] && !bank_blocked[b]) begin
        for (int i = 0; i < NUM_CORES; i++) begin
          if (adm_valid[b][(int'(grant_start_r[b])+i)%NUM_CORES] && adm_grant[b] == '0) begin
            adm_grant[b][(int'(grant_start_r[b])+i)%NUM_CORES] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      grant_roll_r[b]     <= ($urandom_range(99) < pct_grant);
      grant_start_r[b]    <= CORE_ID_WIDTH'($urandom_range(NUM_CORES - 1));
      putm_ready[b]       <= ($urandom_range(99) < pct_putm_ready);
      bank_rspup_ready[b] <= ($urandom_range(99) < pct_rspup_ready);
      if (!rst_n) begin
        entry_r[b] <= '0;
      end else if (adm_grant[b] != '0) begin
        entry_r[b] <= entry_r[b] + 1'b1;
      end
    end
  end

  // Initialization sweep of the banks
  always @(posedge clk) begin
    if (!rst_n) begin
      init_count <= 0;
      init_done  <= '0;
    end else begin
      if (init_count < INIT_CYCLES) init_count <= init_count + 1;
      init_done <= (init_count >= INIT_CYCLES - 1) ? '1 : '0;
    end
  end

  // ---------------------------------------------------------------------
  // Core models

  int           req_credits    [NUM_CORES];
  int           wb_credits     [NUM_CORES];
  int           rspup_credits  [NUM_CORES];
  int           req_pulses     [NUM_CORES];
  int           wb_pulses      [NUM_CORES];
  int           rspup_pulses   [NUM_CORES];
  bit           wb_second      [NUM_CORES];
  bit           rspup_second   [NUM_CORES];
  wb_item_t     wb_cur         [NUM_CORES];
  rspup_item_t  rspup_cur      [NUM_CORES];
  int           sent_req       [NUM_CORES];

  // Directed messages, sent ahead of random ones
  req_msg_t     dir_req        [NUM_CORES] [        $];
  wb_item_t     dir_wb         [NUM_CORES] [        $];
  rspup_item_t  dir_rspup      [NUM_CORES] [        $];
  bit           force_send;

  // Expected traffic per core and bank
  req_msg_t     exp_req        [NUM_CORES] [NUM_BANKS] [$];
  wb_item_t     exp_wb         [NUM_CORES] [NUM_BANKS] [$];
  rspup_item_t  exp_rspup      [NUM_CORES] [NUM_BANKS] [$];
  stream_item_t exp_stream     [NUM_BANKS] [        $];

  // Statistics
  int           n_req_granted;
  int           n_putm_granted;
  int           n_putm_beats;
  int           n_rspup_msgs;
  int           n_atomic_granted;
  int           n_bad_granted;
  int           n_atomic_beats;
  int           n_bad_reports;

  // Cycles of the last atomic beat taken, malformed atomic granted and wb
  // credit pulse of each core
  int           atomic_take_cycle[NUM_CORES];
  int           bad_grant_cycle  [NUM_CORES];
  int           wb_credit_cycle  [NUM_CORES];

  // Latency probe: cycle a request was sampled, checked one cycle later
  bit           probe_on;
  int           probe_cycle    [NUM_CORES];
  req_msg_t     probe_msg      [NUM_CORES];
  bit           probe_armed    [NUM_CORES];
  int           probe_hits;

  function automatic line_addr_t rand_addr(int bank);
    line_addr_t a;
    a = line_addr_t'({$urandom(), $urandom()});
    a[BANK_ID_WIDTH-1:0] = BANK_ID_WIDTH'(bank);
    return a;
  endfunction

  function automatic beat_t rand_beat();
    beat_t d;
    for (int i = 0; i < BEAT_WIDTH / 32; i++) d[i*32+:32] = $urandom();
    return d;
  endfunction

  function automatic req_msg_t rand_req(int bank);
    req_msg_t m;
    m.op   = req_op_e'($urandom_range(3));
    m.addr = rand_addr(bank);
    m.txn  = core_txn_t'($urandom());
    return m;
  endfunction

  function automatic wb_item_t rand_wb(int bank);
    wb_item_t w;
    w.addr  = rand_addr(bank);
    w.txn   = core_txn_t'($urandom());
    w.data0 = rand_beat();
    w.data1 = rand_beat();
    w.atomic = 0;
    w.bad = 0;
    return w;
  endfunction

  // An atomic's beat: fields in bits 139:0, zero above
  function automatic beat_t atomic_beat(int op, int size, int offset);
    atomic_t f;
    beat_t   d;
    f.op      = atomic_op_e'(op);
    f.size    = 2'(size);
    f.offset  = LINE_OFFSET_BITS'(offset);
    f.compare = {$urandom(), $urandom()};
    f.operand = {$urandom(), $urandom()};
    d = '0;
    d[AT_FIELD_WIDTH-1:0] = f;
    return d;
  endfunction

  function automatic wb_item_t make_atomic(int bank, int op, int size, int offset, bit bad);
    wb_item_t w;
    w.addr   = rand_addr(bank);
    w.txn    = core_txn_t'($urandom());
    w.data0  = atomic_beat(op, size, offset);
    w.data1  = '0;
    w.atomic = 1;
    w.bad    = bad;
    return w;
  endfunction

  // A well-formed atomic: any operation, 4 or 8 bytes, aligned
  function automatic wb_item_t rand_atomic(int bank);
    int size;
    size = $urandom_range(3, 2);
    return make_atomic(bank, $urandom_range(AT_OPS - 1), size,
                       $urandom_range(63) & ~((1 << size) - 1), 0);
  endfunction

  function automatic wb_item_t rand_bad_atomic(int bank, bad_kind_e kind);
    case (kind)
      BAD_OP: return make_atomic(bank, $urandom_range(15, AT_OPS), $urandom_range(3, 2), 0, 1);
      BAD_SIZE: return make_atomic(bank, $urandom_range(AT_OPS - 1), $urandom_range(1), 0, 1);
      default: begin
        int size;
        int offset;
        size = $urandom_range(3, 2);
        do offset = $urandom_range(63); while ((offset & ((1 << size) - 1)) == 0);
        return make_atomic(bank, $urandom_range(AT_OPS - 1), size, offset, 1);
      end
    endcase
  endfunction

  // Random wb message of the mix set by the knobs
  function automatic wb_item_t rand_wb_mix(int c, int bank);
    if ($urandom_range(99) >= pct_atomic) return rand_wb(bank);
    // Space a core's malformed atomics, so that each is reported on its own
    if ($urandom_range(99) < pct_bad && cycle - last_bad_cycle[c] >= 16) begin
      last_bad_cycle[c] = cycle;
      return rand_bad_atomic(bank, bad_kind_e'($urandom_range(2)));
    end
    return rand_atomic(bank);
  endfunction

  function automatic rspup_item_t rand_rspup(int bank);
    rspup_item_t r;
    r.msg.op = rspup_op_e'($urandom_range(4));
    r.msg.l2_txn.bank = BANK_ID_WIDTH'(bank);
    r.msg.l2_txn.entry = trk_id_t'($urandom());
    r.msg.data = rand_beat();
    r.data1 = rand_beat();
    r.has_data = r.msg.op == RSPUP_SNP_RESP_DATA_I || r.msg.op == RSPUP_SNP_RESP_DATA_S;
    return r;
  endfunction

  function automatic bank_op_e map_op(req_op_e op);
    case (op)
      REQ_READ_SHARED: return OP_READ_SHARED;
      REQ_READ_UNIQUE: return OP_READ_UNIQUE;
      REQ_UPGRADE:     return OP_UPGRADE;
      default:         return OP_EVICT;
    endcase
  endfunction

  task automatic clear_model();
    for (int c = 0; c < NUM_CORES; c++) begin
      req_credits[c]   = 0;
      wb_credits[c]    = 0;
      rspup_credits[c] = 0;
      req_pulses[c]    = 0;
      wb_pulses[c]     = 0;
      rspup_pulses[c]  = 0;
      wb_second[c]     = 0;
      rspup_second[c]  = 0;
      probe_armed[c]   = 0;
      last_bad_cycle[c] = -100;
      exp_bad_addr[c].delete();
      dir_req[c].delete();
      dir_wb[c].delete();
      dir_rspup[c].delete();
      for (int b = 0; b < NUM_BANKS; b++) begin
        exp_req[c][b].delete();
        exp_wb[c][b].delete();
        exp_rspup[c][b].delete();
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      exp_stream[b].delete();
    end
  endtask

  // Drive the core channels
  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid   <= '0;
      wb_valid    <= '0;
      rspup_valid <= '0;
    end else begin
      for (int c = 0; c < NUM_CORES; c++) begin
        // Count credit pulses
        if (req_credit[c]) begin
          req_credits[c]++;
          req_pulses[c]++;
        end
        if (wb_credit[c]) begin
          wb_credits[c]++;
          wb_pulses[c]++;
          wb_credit_cycle[c] = cycle;
        end
        if (rspup_credit[c]) begin
          rspup_credits[c]++;
          rspup_pulses[c]++;
        end

        // Request channel
        req_valid[c] <= 1'b0;
        if (dir_req[c].size() != 0 && (req_credits[c] > 0 || force_send)) begin
          req_msg_t m;
          m = dir_req[c].pop_front();
          req_valid[c] <= 1'b1;
          req[c] <= m;
          if (!force_send) begin
            req_credits[c]--;
            exp_req[c][m.addr[BANK_ID_WIDTH-1:0]].push_back(m);
          end
        end else if (traffic_on && !core_quiet[c] && req_credits[c] > 0 && $urandom_range(
                99
            ) < pct_req) begin
          req_msg_t m;
          m = rand_req($urandom_range(NUM_BANKS - 1));
          req_valid[c] <= 1'b1;
          req[c] <= m;
          req_credits[c]--;
          sent_req[c]++;
          exp_req[c][m.addr[BANK_ID_WIDTH-1:0]].push_back(m);
        end

        // Writeback channel, two beats for a PutM and one for an atomic
        wb_valid[c] <= 1'b0;
        if (wb_second[c]) begin
          wb_valid[c] <= 1'b1;
          wb[c].data  <= wb_cur[c].data1;
          wb_second[c] = 0;
        end else if ((dir_wb[c].size() != 0 && (wb_credits[c] > 0 || force_send)) ||
                     (traffic_on && !core_quiet[c] && wb_credits[c] > 0 &&
                      $urandom_range(
                99
            ) < pct_wb)) begin
          wb_item_t w;
          if (dir_wb[c].size() != 0) w = dir_wb[c].pop_front();
          else w = rand_wb_mix(c, $urandom_range(NUM_BANKS - 1));
          wb_cur[c] = w;
          wb_valid[c] <= 1'b1;
          wb[c] <= '{op: w.atomic ? WB_ATOMIC : WB_PUTM, addr: w.addr, txn: w.txn, data: w.data0};
          wb_second[c] = !w.atomic;
          if (!force_send) begin
            wb_credits[c]--;
            exp_wb[c][w.addr[BANK_ID_WIDTH-1:0]].push_back(w);
            if (w.bad) exp_bad_addr[c].push_back(w.addr);
          end
        end

        // Response channel, one or two beats
        rspup_valid[c] <= 1'b0;
        if (rspup_second[c]) begin
          rspup_valid[c] <= 1'b1;
          rspup[c].data  <= rspup_cur[c].data1;
          rspup_second[c] = 0;
        end else if ((dir_rspup[c].size() != 0 && (rspup_credits[c] > 0 || force_send)) ||
                     (traffic_on && !core_quiet[c] && rspup_credits[c] > 0 &&
                      $urandom_range(
                99
            ) < pct_rspup)) begin
          rspup_item_t r;
          if (dir_rspup[c].size() != 0) r = dir_rspup[c].pop_front();
          else r = rand_rspup($urandom_range(NUM_BANKS - 1));
          rspup_cur[c] = r;
          rspup_valid[c] <= 1'b1;
          rspup[c] <= r.msg;
          rspup_second[c] = r.has_data;
          if (!force_send) begin
            rspup_credits[c]--;
            exp_rspup[c][r.msg.l2_txn.bank].push_back(r);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Checkers

  int                   stream_beat    [NUM_BANKS];
  bit                   rspup_lock     [NUM_BANKS];
  int                   rspup_lock_core[NUM_BANKS];
  bit                   grant_log_on;
  bit                   grant_log      [        $];
  logic [NUM_BANKS-1:0] init_done_q;

  task automatic fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    init_done_q <= init_done;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
    if (!rst_n) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        stream_beat[b] = 0;
        rspup_lock[b]  = 0;
      end
    end else begin
      // No credit before every bank has initialized
      for (int c = 0; c < NUM_CORES; c++) begin
        if ((req_credit[c] || wb_credit[c] || rspup_credit[c]) && !(&init_done_q)) begin
          fail($sformatf("core %0d got a credit before initialization", c));
        end
      end

      // Latency probe
      for (int c = 0; c < NUM_CORES; c++) begin
        if (probe_armed[c] && cycle == probe_cycle[c] + 1) begin
          int b;
          b = int'(probe_msg[c].addr[BANK_ID_WIDTH-1:0]);
          if (adm_valid[b][c] && adm[b][c].addr == probe_msg[c].addr) begin
            probe_hits++;
          end else begin
            fail($sformatf(
                 "core %0d request not presented to bank %0d one cycle after it was accepted", c, b
                 ));
          end
          probe_armed[c] = 0;
        end
        if (probe_on && req_valid[c]) begin
          probe_armed[c] = 1;
          probe_cycle[c] = cycle;
          probe_msg[c]   = req[c];
        end
      end

      // Admission grants against the per-bank order of each core
      for (int b = 0; b < NUM_BANKS; b++) begin
        for (int c = 0; c < NUM_CORES; c++) begin
          if (adm_grant[b][c]) begin
            if (adm[b][c].op inside {OP_PUTM, OP_ATOMIC, OP_ATOMIC_BAD}) begin
              wb_item_t w;
              bank_op_e op;
              if (exp_wb[c][b].size() == 0) begin
                fail($sformatf("unexpected wb message from core %0d at bank %0d", c, b));
              end else begin
                w = exp_wb[c][b].pop_front();
                op = !w.atomic ? OP_PUTM : w.bad ? OP_ATOMIC_BAD : OP_ATOMIC;
                if (adm[b][c].op != op || adm[b][c].addr != w.addr || adm[b][c].txn != w.txn ||
                    adm[b][c].by_way) begin
                  fail($sformatf("wb message out of order from core %0d at bank %0d: op %s, expected %s",
                                 c, b, adm[b][c].op.name(), op.name()));
                end
                if (!w.bad) begin
                  exp_stream[b].push_back('{entry: adm_entry[b], data0: w.data0, data1: w.data1,
                                            atomic: w.atomic, core: c});
                end
              end
              if (adm[b][c].op == OP_PUTM) n_putm_granted++;
              else if (adm[b][c].op == OP_ATOMIC) n_atomic_granted++;
              else begin
                n_bad_granted++;
                bad_grant_cycle[c] = cycle;
              end
              if (grant_log_on) grant_log.push_back(1'b1);
            end else begin
              req_msg_t m;
              if (exp_req[c][b].size() == 0) begin
                fail($sformatf("unexpected request from core %0d at bank %0d", c, b));
              end else begin
                m = exp_req[c][b].pop_front();
                if (adm[b][c].op != map_op(
                        m.op
                    ) || adm[b][c].addr != m.addr || adm[b][c].txn != m.txn ||
                        adm[b][c].by_way) begin
                  fail($sformatf("request out of order from core %0d at bank %0d", c, b));
                end
              end
              n_req_granted++;
              if (grant_log_on) grant_log.push_back(1'b0);
            end
          end
        end
      end

      // PutM and atomic data streams
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (putm_valid[b] && putm_ready[b]) begin
          if (exp_stream[b].size() == 0) begin
            fail($sformatf("unexpected PutM beat at bank %0d", b));
          end else if (exp_stream[b][0].atomic) begin
            stream_item_t s;
            s = exp_stream[b].pop_front();
            // An atomic's only beat goes as beat 0 with the atomic flag
            if (putm_entry[b] != s.entry || putm_beat[b] || !putm_atomic[b] ||
                putm_data[b] != s.data0) begin
              fail($sformatf("atomic beat for entry %0d wrong at bank %0d", s.entry, b));
            end
            atomic_take_cycle[s.core] = cycle;
            n_atomic_beats++;
          end else begin
            stream_item_t s;
            s = exp_stream[b][0];
            if (putm_entry[b] != s.entry || putm_beat[b] != (stream_beat[b] == 1) ||
                putm_atomic[b] || putm_data[b] != (stream_beat[b] == 1 ? s.data1 : s.data0)) begin
              fail($sformatf(
                   "PutM beat %0d for entry %0d wrong at bank %0d", stream_beat[b], s.entry, b));
            end
            n_putm_beats++;
            if (stream_beat[b] == 1) begin
              void'(exp_stream[b].pop_front());
              stream_beat[b] = 0;
            end else begin
              stream_beat[b] = 1;
            end
          end
        end
      end

      // Response beats, routed by the bank in the transaction id
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (rspup_lock[b] && !(bank_rspup_valid[b] && int'(bank_rspup_core[b]) == rspup_lock_core[b] &&
                               bank_rspup_beat[b])) begin
          fail($sformatf("bank %0d second response beat not presented next", b));
        end
        if (bank_rspup_valid[b] && bank_rspup_ready[b]) begin
          int c;
          c = int'(bank_rspup_core[b]);
          if (exp_rspup[c][b].size() == 0) begin
            fail($sformatf("unexpected response from core %0d at bank %0d", c, b));
          end else if (rspup_lock[b]) begin
            if (!bank_rspup_beat[b] || bank_rspup[b].data != exp_rspup[c][b][0].data1 ||
                bank_rspup[b].op != exp_rspup[c][b][0].msg.op) begin
              fail($sformatf("second response beat wrong from core %0d at bank %0d", c, b));
            end
            void'(exp_rspup[c][b].pop_front());
            rspup_lock[b] = 0;
            n_rspup_msgs++;
          end else begin
            if (bank_rspup_beat[b] || bank_rspup[b] != exp_rspup[c][b][0].msg) begin
              fail($sformatf("response out of order from core %0d at bank %0d", c, b));
            end
            if (exp_rspup[c][b][0].has_data) begin
              rspup_lock[b] = 1;
              rspup_lock_core[b] = c;
            end else begin
              void'(exp_rspup[c][b].pop_front());
              n_rspup_msgs++;
            end
          end
        end
      end

      // Protocol errors: malformed atomics (cause 3) per core in the order
      // sent, drops for want of a credit (cause 0) in the expected order
      if (err_valid && err.info[13:12] == 2'd3) begin
        int c;
        c = int'(err.info[2:0]);
        n_bad_reports++;
        if (err.kind != ERR_PROTOCOL) fail("error report of the wrong kind");
        if (exp_bad_addr[c].size() == 0) begin
          fail($sformatf("malformed atomic report for core %0d, none expected", c));
        end else begin
          if (err.info[5:4] != 2'd1 || err.info[10:8] != 3'd1 || err.addr != exp_bad_addr[c][0] ||
              err.info[15:14] != '0 || err.info[11] || err.info[7:6] != '0 || err.info[3]) begin
            fail($sformatf("malformed atomic report info %h addr %h, expected core %0d addr %h",
                           err.info, err.addr, c, exp_bad_addr[c][0]));
          end
          void'(exp_bad_addr[c].pop_front());
        end
      end else if (err_valid) begin
        err_events++;
        if (!expect_drops) fail("unexpected protocol error report");
        if (err.kind != ERR_PROTOCOL) fail("error report of the wrong kind");
        if (err.info[13:12] != 2'd0) fail($sformatf("drop reported with cause %0d", err.info[13:12]));
        if (exp_err_core.size() == 0) begin
          fail("more error reports than drops");
        end else begin
          if (int'(err.info[2:0]) != exp_err_core[0] || int'(err.info[5:4]) != exp_err_chan[0] ||
              int'(err.info[10:8]) != exp_err_op[0] || err.addr != exp_err_addr[0]) begin
            fail($sformatf(
                 "error report info %h addr %h, expected core %0d chan %0d op %0d addr %h",
                 err.info,
                 err.addr,
                 exp_err_core[0],
                 exp_err_chan[0],
                 exp_err_op[0],
                 exp_err_addr[0]
                 ));
          end
          void'(exp_err_core.pop_front());
          void'(exp_err_chan.pop_front());
          void'(exp_err_op.pop_front());
          void'(exp_err_addr.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequence

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset();
    #1 rst_n = 1'b0;
    clear_model();
    wait_cycles(4);
    #1 rst_n = 1'b1;
  endtask

  function automatic bit drained();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (dir_req[c].size() != 0 || dir_wb[c].size() != 0 || dir_rspup[c].size() != 0) return 0;
      if (exp_bad_addr[c].size() != 0) return 0;
      if (wb_second[c] || rspup_second[c]) return 0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (exp_req[c][b].size() != 0 || exp_wb[c][b].size() != 0 || exp_rspup[c][b].size() != 0)
          return 0;
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (exp_stream[b].size() != 0) return 0;
    end
    return 1;
  endfunction

  function automatic bit credits_full();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (req_credits[c] != REQ_CREDITS || wb_credits[c] != WB_CREDITS ||
          rspup_credits[c] != RSPUP_CREDITS) begin
        return 0;
      end
    end
    return 1;
  endfunction

  task automatic drain(string name);
    int waited;
    traffic_on = 0;
    bank_blocked = '0;
    pct_grant = 100;
    pct_putm_ready = 100;
    pct_rspup_ready = 100;
    waited = 0;
    while (!(drained() && credits_full()) && waited < 2000) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(4);
    if (!drained()) fail($sformatf("%s: traffic left undelivered", name));
    if (!credits_full()) fail($sformatf("%s: credits not all returned", name));
    $display("[%0d] %s: drained in %0d cycles", cycle, name, waited);
  endtask

  initial begin
    int seed;
    bit saw;
    errors = 0;
    cycle = 0;
    traffic_on = 0;
    force_send = 0;
    expect_drops = 0;
    bank_blocked = '0;
    core_quiet = '0;
    probe_on = 0;
    grant_log_on = 0;
    pct_req = 30;
    pct_wb = 10;
    pct_atomic = 0;
    pct_bad = 0;
    pct_rspup = 20;
    pct_grant = 100;
    pct_putm_ready = 100;
    pct_rspup_ready = 100;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    $display("ingress test: starting");

    do_reset();

    // Messages sent without a credit are dropped and reported
    $display("[%0d] no-credit drop", cycle);
    expect_drops = 1;
    force_send   = 1;
    // Reports come lowest core first: core 3 req, core 5 wb, core 6 rsp up,
    // core 7 wb. Core 7's is a malformed atomic, which is dropped as any
    // message without a credit and not reported as malformed.
    begin
      req_msg_t    m;
      wb_item_t    w;
      wb_item_t    a;
      rspup_item_t r;
      m = rand_req(1);
      w = rand_wb(2);
      a = rand_bad_atomic(3, BAD_SIZE);
      r = rand_rspup(0);
      r.msg.op = RSPUP_SNP_RESP_DATA_S;
      r.has_data = 1;
      dir_req[3].push_back(m);
      dir_wb[5].push_back(w);
      dir_rspup[6].push_back(r);
      dir_wb[7].push_back(a);
      exp_err_core = '{3, 5, 6, 7};
      exp_err_chan = '{0, 1, 2, 1};
      exp_err_op   = '{int'(m.op), 0, int'(RSPUP_SNP_RESP_DATA_S), 1};
      // Push the addresses one by one, since the coverage build widened them
      // in an assignment pattern
      exp_err_addr.delete();
      exp_err_addr.push_back(m.addr);
      exp_err_addr.push_back(w.addr);
      exp_err_addr.push_back('0);
      exp_err_addr.push_back(a.addr);
    end
    wait_cycles(4);
    force_send = 0;
    wait_cycles(10);
    if (err_events != 4 || exp_err_core.size() != 0 || n_bad_reports != 0) begin
      fail($sformatf("no-credit drop: %0d error reports, expected 4", err_events));
    end
    expect_drops = 0;

    // Credits come back only after initialization, at full depth
    $display("[%0d] credits after initialization", cycle);
    wait (&init_done);
    wait_cycles(20);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (req_pulses[c] != REQ_CREDITS || wb_pulses[c] != WB_CREDITS ||
          rspup_pulses[c] != RSPUP_CREDITS) begin
        fail($sformatf(
             "core %0d credits %0d/%0d/%0d after initialization",
             c,
             req_pulses[c],
             wb_pulses[c],
             rspup_pulses[c]
             ));
      end
    end

    // A request to an idle bank passes one to a blocked bank
    $display("[%0d] idle-bank bypass and latency", cycle);
    bank_blocked[0] = 1;
    probe_on = 1;
    dir_req[0].push_back(rand_req(0));
    wait_cycles(1);
    dir_req[0].push_back(rand_req(1));
    wait_cycles(6);
    probe_on = 0;
    if (exp_req[0][1].size() != 0) fail("bypass: request to the idle bank not granted");
    if (exp_req[0][0].size() != 1) fail("bypass: request to the blocked bank was granted");
    if (probe_hits != 2)
      fail($sformatf("latency: %0d of 2 requests presented in cycle 1", probe_hits));
    bank_blocked[0] = 0;
    wait_cycles(4);

    // Requests and wb messages (a PutM, an atomic and a malformed atomic) to
    // one bank alternate
    $display("[%0d] req and wb alternation", cycle);
    bank_blocked[2] = 1;
    for (int i = 0; i < 3; i++) begin
      dir_req[1].push_back(rand_req(2));
    end
    dir_wb[1].push_back(rand_wb(2));
    dir_wb[1].push_back(rand_atomic(2));
    dir_wb[1].push_back(rand_bad_atomic(2, BAD_SIZE));
    wait_cycles(12);
    grant_log.delete();
    grant_log_on = 1;
    bank_blocked[2] = 0;
    wait_cycles(10);
    grant_log_on = 0;
    if (grant_log.size() != 6) begin
      fail($sformatf("alternation: %0d grants, expected 6", grant_log.size()));
    end else begin
      for (int i = 1; i < 6; i++) begin
        if (grant_log[i] == grant_log[i-1]) fail("alternation: req and wb did not alternate");
      end
    end
    wait_cycles(10);

    // Responses flow while admission and PutM data are stalled
    $display("[%0d] rsp up with admission stalled", cycle);
    bank_blocked   = '1;
    pct_putm_ready = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int i = 0; i < 2 * RSPUP_CREDITS; i++)
      dir_rspup[c].push_back(rand_rspup((c + i) % NUM_BANKS));
      dir_req[c].push_back(rand_req(c % NUM_BANKS));
      dir_wb[c].push_back(rand_wb((c + 1) % NUM_BANKS));
    end
    wait_cycles(120);
    saw = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (exp_rspup[c][b].size() != 0) saw = 1;
      end
    end
    if (saw) fail("rsp up waited on admission");
    drain("directed");

    // Atomics of every kind among PutMs of the same core, back to back
    $display("[%0d] atomics among PutMs", cycle);
    begin
      int granted;
      int reports;
      granted = n_atomic_granted;
      reports = n_bad_reports;
      dir_wb[2].push_back(rand_wb(1));
      dir_wb[2].push_back(make_atomic(1, int'(AT_ADD), 3, 8, 0));
      dir_wb[2].push_back(rand_bad_atomic(1, BAD_OP));
      dir_wb[2].push_back(rand_wb(1));
      dir_wb[2].push_back(make_atomic(1, 4'd15, 2, 0, 1));
      dir_wb[2].push_back(make_atomic(1, int'(AT_SWAP), 0, 0, 1));
      dir_wb[2].push_back(make_atomic(1, int'(AT_SWAP), 1, 2, 1));
      dir_wb[2].push_back(make_atomic(0, int'(AT_EOR), 2, 2, 1));
      dir_wb[2].push_back(make_atomic(1, int'(AT_CAS), 3, 4, 1));
      dir_wb[2].push_back(make_atomic(1, int'(AT_UMIN), 2, 4, 0));
      dir_wb[2].push_back(make_atomic(1, int'(AT_SWAP), 2, 60, 0));
      dir_wb[2].push_back(make_atomic(2, int'(AT_CAS), 3, 56, 0));
      dir_wb[2].push_back(rand_wb(1));
      dir_wb[2].push_back(make_atomic(1, int'(AT_SMAX), 3, 0, 0));
      dir_wb[2].push_back(make_atomic(1, int'(AT_UMIN), 3, 12, 1));
      dir_wb[2].push_back(make_atomic(3, int'(AT_SET), 2, 36, 0));
      drain("atomics among PutMs");
      if (n_atomic_granted - granted != 6) begin
        fail($sformatf("atomics among PutMs: %0d atomics granted, expected 6",
                       n_atomic_granted - granted));
      end
      if (n_bad_reports - reports != 7) begin
        fail($sformatf("atomics among PutMs: %0d malformed reports, expected 7",
                       n_bad_reports - reports));
      end
    end

    // An atomic holds its wb slot until the bank takes its beat
    $display("[%0d] atomic slot freed when its beat is taken", cycle);
    begin
      int base;
      base = wb_pulses[4];
      pct_putm_ready = 0;
      dir_wb[4].push_back(rand_atomic(3));
      wait_cycles(30);
      if (exp_wb[4][3].size() != 0) fail("atomic slot: atomic not granted");
      if (!(putm_valid[3] && putm_atomic[3] && !putm_beat[3])) fail("atomic slot: beat not offered");
      if (wb_pulses[4] != base) fail("atomic slot: credit returned before the beat was taken");
      pct_putm_ready = 100;
      wait_cycles(10);
      if (wb_pulses[4] != base + 1) fail("atomic slot: credit not returned after the beat");
      else if (wb_credit_cycle[4] - atomic_take_cycle[4] > 3) begin
        fail($sformatf("atomic slot: credit %0d cycles after the beat was taken",
                       wb_credit_cycle[4] - atomic_take_cycle[4]));
      end
    end

    // A malformed atomic streams nothing and frees its slot at its grant
    $display("[%0d] malformed atomic slot freed at grant", cycle);
    begin
      int base;
      base = wb_pulses[4];
      pct_putm_ready = 0;
      bank_blocked[3] = 1;
      dir_wb[4].push_back(rand_bad_atomic(3, BAD_OFFSET));
      wait_cycles(20);
      if (wb_pulses[4] != base) fail("malformed slot: credit returned before the grant");
      bank_blocked[3] = 0;
      for (int i = 0; i < 10; i++) begin
        @(posedge clk);
        if (putm_valid[3]) fail("malformed slot: a beat was streamed");
      end
      if (wb_pulses[4] != base + 1) fail("malformed slot: credit not returned after the grant");
      else if (wb_credit_cycle[4] - bad_grant_cycle[4] > 3) begin
        fail($sformatf("malformed slot: credit %0d cycles after the grant",
                       wb_credit_cycle[4] - bad_grant_cycle[4]));
      end
      pct_putm_ready = 100;
    end
    drain("atomic slots");

    // Random traffic with random grants and backpressure, reset in the middle
    $display("[%0d] random traffic", cycle);
    pct_grant = 60;
    pct_putm_ready = 70;
    pct_rspup_ready = 70;
    pct_atomic = 30;
    pct_bad = 10;
    traffic_on = 1;
    for (int phase = 0; phase < 8; phase++) begin
      pct_req = 10 + 10 * (phase % 4);
      pct_wb = 5 + 5 * (phase % 3);
      pct_rspup = 10 + 15 * (phase % 3);
      for (int b = 0; b < NUM_BANKS; b++) bank_blocked[b] = ($urandom_range(3) == 0);
      wait_cycles(400);
    end
    $display("[%0d] reset in mid-traffic", cycle);
    do_reset();
    wait (&init_done);
    wait_cycles(1);
    // Send in the first cycle credits allow
    for (int c = 0; c < NUM_CORES; c++) dir_req[c].push_back(rand_req(c % NUM_BANKS));
    bank_blocked = '0;
    for (int phase = 0; phase < 8; phase++) begin
      pct_req = 40;
      pct_wb = 15;
      pct_rspup = 30;
      pct_grant = 40 + 10 * (phase % 6);
      for (int b = 0; b < NUM_BANKS; b++) bank_blocked[b] = ($urandom_range(4) == 0);
      wait_cycles(400);
    end
    drain("random");

    $display("ingress test: %0d requests, %0d PutMs (%0d beats), %0d responses, %0d error reports",
             n_req_granted, n_putm_granted, n_putm_beats, n_rspup_msgs, err_events);
    $display("ingress test: %0d atomics (%0d beats), %0d malformed atomics, %0d malformed reports",
             n_atomic_granted, n_atomic_beats, n_bad_granted, n_bad_reports);
    if (n_putm_granted < 100 || n_rspup_msgs < 1000 || n_req_granted < 1000 ||
        n_atomic_granted < 100 || n_bad_granted < 20) begin
      fail("too little traffic");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
