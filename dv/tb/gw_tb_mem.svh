// AXI4 memory model, one per master port

typedef struct {
  logic [MEM_ID_WIDTH-1:0] id;
  line_addr_t addr;
  longint due;
  bit err;
  int pf_serial;
} gw_mem_read_t;

typedef struct {
  logic [MEM_ID_WIDTH-1:0] id;
  line_addr_t addr;
} gw_mem_aw_t;

typedef struct {
  logic [MEM_ID_WIDTH-1:0] id;
  line_addr_t addr;
  line_data_t data;
  longint due;
  bit err;
} gw_mem_b_t;

class gw_tb_mem;
  gw_tb_cfg cfg;
  gw_tb_model model;
  virtual gw_tb_mem_if vif;
  int port;

  // Backing store shared by both ports
  static line_data_t store[line_addr_t];

  // Longest write response delay, raised by tests of completion order
  static int b_delay_max = 8;

  // Lines whose next read is answered with an error, set by directed tests
  static bit fail_next_read[line_addr_t];

  // Lines whose write responses are held back, set by directed tests
  static bit hold_b[line_addr_t];

  // Lines whose read data is held back, and ports whose write addresses
  // are not taken, set by directed tests
  static bit hold_r[line_addr_t];
  static bit hold_aw[NUM_MEM_PORTS];

  // Lines answered with an error, and the cycle of each write response
  line_addr_t read_error_lines[$];
  line_addr_t write_error_lines[$];
  longint b_done[line_addr_t];

  gw_mem_read_t reads[$];
  gw_mem_aw_t aws[$];
  logic [MEM_DATA_WIDTH-1:0] wbeats[$];
  bit wlasts[$];
  gw_mem_b_t bs[$];
  int writes_open[line_addr_t];
  int read_ids[int];
  int write_ids[int];
  int aw_count;
  int w_count;

  // Last write response per line, for the hazard counts
  longint last_b[line_addr_t];

  // Read and write addresses seen, kept when log_events is set
  tb_event_t ar_log[$];
  tb_event_t aw_log[$];

  // Writes in the order their data completed, kept when log_events is set
  gw_mem_b_t w_log[$];

  // R channel state
  bit r_busy;
  gw_mem_read_t r_cur;
  int r_beat;
  bit b_busy;
  gw_mem_b_t b_cur;

  // Counts
  longint reads_done;
  longint writes_done;
  longint read_errors;
  longint write_errors;
  longint read_beats;
  longint reads_reordered;
  longint writes_reordered;
  longint hazard_reads;
  longint hazard_writes;

  function new(gw_tb_cfg cfg, gw_tb_model model, int port);
    this.cfg = cfg;
    this.model = model;
    this.port = port;
    vif = mem_vif[port];
  endfunction

  static function line_data_t read_line(line_addr_t a);
    if (store.exists(a)) return store[a];
    return init_line(a);
  endfunction

  // Drop everything in flight; the contents stay
  function void reset();
    reads.delete();
    aws.delete();
    wbeats.delete();
    wlasts.delete();
    bs.delete();
    writes_open.delete();
    last_b.delete();
    read_ids.delete();
    write_ids.delete();
    aw_count = 0;
    w_count = 0;
    r_busy = 0;
    b_busy = 0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.arready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;
    vif.rid <= '0;
    vif.rdata <= '0;
    vif.rresp <= '0;
    vif.rlast <= 1'b0;
    vif.bid <= '0;
    vif.bresp <= '0;
  endfunction

  function bit busy();
    return reads.size() > 0 || aws.size() > 0 || wbeats.size() > 0 || bs.size() > 0 || r_busy
      || b_busy;
  endfunction

  function bit check_burst(string ch, logic [PA_WIDTH-1:0] addr, logic [7:0] len, logic [2:0] size,
                           logic [1:0] burst);
    bit ok;
    ok = 1;
    if (len != 8'd1 || size != 3'd5 || burst != AXI_BURST_INCR) begin
      model.fail($sformatf("memory port %0d %s: len %0d size %0d burst %0d, expected one line (len 1, size 5, INCR)",
                           port, ch, len, size, burst));
      ok = 0;
    end
    if (addr[LINE_OFFSET_BITS-1:0] != 0) begin
      model.fail($sformatf("memory port %0d %s: address 0x%0h not line aligned", port, ch, addr));
      ok = 0;
    end
    if (int'(addr[LINE_OFFSET_BITS+BANK_ID_WIDTH-1]) != port) begin
      model.fail($sformatf("memory port %0d %s: address 0x%0h belongs to the other port", port, ch,
                           addr));
      ok = 0;
    end
    return ok;
  endfunction

  // Sample the handshakes of the cycle that just ended
  function void sample();
    line_addr_t a;

    // Read address
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      gw_mem_read_t rd;
      a = vif.araddr[PA_WIDTH-1:LINE_OFFSET_BITS];
      void'(check_burst("AR", vif.araddr, vif.arlen, vif.arsize, vif.arburst));
      if (writes_open.exists(a))
        model.fail($sformatf("memory port %0d: read of line 0x%0h while a write of it is outstanding",
                             port, a));
      foreach (reads[i])
        if (reads[i].addr == a)
          model.fail($sformatf("memory port %0d: second read of line 0x%0h while the first is outstanding",
                               port, a));
      if (r_busy && r_cur.addr == a)
        model.fail($sformatf("memory port %0d: second read of line 0x%0h while the first is outstanding",
                             port, a));
      if (model.any_holder(a))
        model.fail($sformatf("memory port %0d: refill of line 0x%0h that an L1 still holds (inclusion lost)",
                             port, a));

      // A refill asked for while a write of its line was buffered or unanswered
      if (last_b.exists(a) && (last_b[a] >= model.request_cycle(a)
                               || model.cycle - last_b[a] <= longint'(cfg.hazard_window))) begin
        hazard_reads++;
        `GW_TB_NOTE(model,
                    $sformatf("mem%0d read of line 0x%0h %0d cycles after its write response",
                              port, a, model.cycle - last_b[a]));
      end
      if (read_ids.exists(int'(vif.arid)))
        model.fail($sformatf("memory port %0d: read id %0d reused while outstanding", port, vif.arid));
      read_ids[int'(vif.arid)] = 1;
      model.note_mem_read(a);
      rd.pf_serial = model.pf.read_start(a, port);
      rd.id = vif.arid;
      rd.addr = a;
      rd.due = model.cycle + longint'(cfg.mem_latency);
      if (cfg.mem_jitter > 0) rd.due += longint'($urandom_range(cfg.mem_jitter));
      rd.err = $urandom_range(99) < cfg.mem_rd_err_pct || fail_next_read.exists(a);
      fail_next_read.delete(a);
      reads.push_back(rd);
      if (cfg.log_events) begin
        tb_event_t e;
        e.cycle = model.cycle;
        e.op = 0;
        e.addr = a;
        e.err = 0;
        ar_log.push_back(e);
      end
      `GW_TB_NOTE(model, $sformatf("mem%0d AR id %0d line 0x%0h", port, rd.id, a));
    end

    // Write address
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      gw_mem_aw_t aw;
      a = vif.awaddr[PA_WIDTH-1:LINE_OFFSET_BITS];
      void'(check_burst("AW", vif.awaddr, vif.awlen, vif.awsize, vif.awburst));
      if (writes_open.exists(a))
        model.fail($sformatf("memory port %0d: second write of line 0x%0h before the first was answered",
                             port, a));
      foreach (reads[i])
        if (reads[i].addr == a)
          model.fail($sformatf("memory port %0d: write of line 0x%0h while a read of it is outstanding",
                               port, a));
      if (r_busy && r_cur.addr == a)
        model.fail($sformatf("memory port %0d: write of line 0x%0h while a read of it is outstanding",
                             port, a));
      if (write_ids.exists(int'(vif.awid)))
        model.fail($sformatf("memory port %0d: write id %0d reused while outstanding", port, vif.awid));
      if (last_b.exists(a) && model.cycle - last_b[a] <= longint'(cfg.hazard_window)) hazard_writes++;
      write_ids[int'(vif.awid)] = 1;
      aw_count++;
      aw.id = vif.awid;
      aw.addr = a;
      aws.push_back(aw);
      writes_open[a] = 1;
      if (cfg.log_events) begin
        tb_event_t e;
        e.cycle = model.cycle;
        e.op = 1;
        e.addr = a;
        e.err = 0;
        aw_log.push_back(e);
      end
    end

    // Write data
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      if (vif.wstrb !== '1) model.fail($sformatf("memory port %0d: partial write strobe", port));
      w_count++;
      if (w_count > aw_count * BEATS_PER_LINE)
        model.fail($sformatf("memory port %0d: write data ahead of its address", port));
      wbeats.push_back(vif.wdata);
      wlasts.push_back(vif.wlast);
    end

    // Complete writes that have their address and both beats
    while (aws.size() > 0 && wbeats.size() >= BEATS_PER_LINE) begin
      gw_mem_aw_t aw;
      gw_mem_b_t b;
      line_data_t d;
      aw = aws.pop_front();
      d[0+:BEAT_WIDTH] = wbeats.pop_front();
      d[BEAT_WIDTH+:BEAT_WIDTH] = wbeats.pop_front();
      if (wlasts[0] !== 1'b0 || wlasts[1] !== 1'b1)
        model.fail($sformatf("memory port %0d: WLAST not on the second beat of line 0x%0h", port,
                             aw.addr));
      void'(wlasts.pop_front());
      void'(wlasts.pop_front());

      // A line leaves the L2 only after every L1 copy is recalled, so what
      // is written must be the latest value in the line's store order, which
      // can already hold I/O writes not yet answered
      if (d === model.value_of(aw.addr)) model.note_mem_version(aw.addr);
      else if (model.io_explain(aw.addr, d) >= 0) model.note_mem_version(aw.addr);
      else if (!model.io_older_value(aw.addr, d) && !model.clean_value(aw.addr, d))
        for (int w = 0; w < WORDS_PER_LINE; w++)
          if (d[w*64+:64] !== model.value_of(aw.addr)[w*64+:64]) begin
            model.fail($sformatf("memory port %0d: write of line 0x%0h word %0d carries 0x%016h (%s), latest is 0x%016h (%s)",
                                 port, aw.addr, w, d[w*64+:64], word_origin(d[w*64+:64]),
                                 model.value_of(aw.addr)[w*64+:64],
                                 word_origin(model.value_of(aw.addr)[w*64+:64])));
            if (model.history.exists(aw.addr))
              foreach (model.history[aw.addr][k])
                if (model.history[aw.addr][k].value === d)
                  $display("memory port %0d: line 0x%0h was written with the value it held until cycle %0d",
                           port, aw.addr, model.history[aw.addr][k].ended);
            break;
          end
      b.id = aw.id;
      b.addr = aw.addr;
      b.data = d;
      // take the longer of the test's and the configuration's delay limit
      b.due = model.cycle + longint'($urandom_range(
          b_delay_max > cfg.mem_b_delay_max ? b_delay_max : cfg.mem_b_delay_max, 1));
      b.err = $urandom_range(99) < cfg.mem_wr_err_pct;
      bs.push_back(b);
      if (cfg.log_events) begin
        gw_mem_b_t w;
        w = b;
        w.due = model.cycle;
        w_log.push_back(w);
      end
      writes_done++;
      model.note_mem_write(aw.addr, d !== read_line(aw.addr));
      `GW_TB_NOTE(model, $sformatf("mem%0d write line 0x%0h", port, aw.addr));
    end

    // Read data and write response handshakes
    if (r_busy && vif.rready === 1'b1) begin
      read_beats++;
      r_beat++;
      if (r_beat == BEATS_PER_LINE) begin
        r_busy = 0;
        read_ids.delete(int'(r_cur.id));
        reads_done++;
        model.pf.read_end(r_cur.pf_serial, r_cur.err);

        // A read that only a prefetch explains owes no error grant, and one
        // that a prefetch or a request explains may owe none
        if (r_cur.err) begin
          read_errors++;
          read_error_lines.push_back(r_cur.addr);
          if (model.pf.error_owed(r_cur.pf_serial)) begin
            model.note_read_error(r_cur.addr);
            if (model.pf.error_maybe_prefetch(r_cur.pf_serial)) model.pf_errors_max++;
          end
        end
      end
    end
    if (b_busy && vif.bready === 1'b1) begin
      b_busy = 0;
      writes_open.delete(b_cur.addr);
      write_ids.delete(int'(b_cur.id));
      last_b[b_cur.addr] = model.cycle;
      b_done[b_cur.addr] = model.cycle;

      // A write answered with an error loses its data, so the line's latest
      // value is what memory held before
      if (b_cur.err) begin
        write_errors++;
        write_error_lines.push_back(b_cur.addr);
        model.lose_write(b_cur.addr, read_line(b_cur.addr));
      end else store[b_cur.addr] = b_cur.data;
    end
  endfunction

  // Drive the next cycle
  function void drive();
    line_data_t d;

    // Ready signals
    vif.arready <= ($urandom_range(99) < cfg.mem_ready_pct);
    vif.awready <= ($urandom_range(99) < cfg.mem_ready_pct) && !hold_aw[port];
    vif.wready <= ($urandom_range(99) < cfg.mem_ready_pct);

    // Pick a due read, oldest first within an id, any order across ids
    if (!r_busy) begin
      int pick[$];
      bit [(1 << MEM_ID_WIDTH)-1:0] id_seen;
      id_seen = '0;
      foreach (reads[i]) begin
        if (!id_seen[reads[i].id] && reads[i].due <= model.cycle && !hold_r.exists(reads[i].addr)) pick.push_back(i);
        id_seen[reads[i].id] = 1'b1;
      end
      if (pick.size() > 0) begin
        int k;
        k = pick[$urandom_range(pick.size() - 1)];
        if (k != 0) reads_reordered++;
        r_cur = reads[k];
        reads.delete(k);
        r_busy = 1;
        r_beat = 0;
      end
    end
    if (r_busy) begin
      d = r_cur.err ? {LINE_WIDTH / 32{32'hDEADBEEF}} : read_line(r_cur.addr);
      vif.rvalid <= 1'b1;
      vif.rid <= r_cur.id;
      vif.rdata <= d[r_beat*BEAT_WIDTH+:BEAT_WIDTH];
      vif.rresp <= r_cur.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      vif.rlast <= (r_beat == BEATS_PER_LINE - 1);
    end else begin
      vif.rvalid <= 1'b0;
      vif.rlast <= 1'b0;
    end

    // Pick a due write response, oldest first within an id, any order across ids
    if (!b_busy) begin
      int pick[$];
      bit [(1 << MEM_ID_WIDTH)-1:0] id_seen;
      id_seen = '0;
      foreach (bs[i]) begin
        if (!id_seen[bs[i].id] && bs[i].due <= model.cycle && !hold_b.exists(bs[i].addr))
          pick.push_back(i);
        id_seen[bs[i].id] = 1'b1;
      end
      if (pick.size() > 0) begin
        int k;
        k = pick[$urandom_range(pick.size() - 1)];
        if (k != 0) writes_reordered++;
        b_cur = bs[k];
        bs.delete(k);
        b_busy = 1;
      end
    end
    vif.bvalid <= b_busy;
    vif.bid <= b_cur.id;
    vif.bresp <= b_cur.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
  endfunction

  function bit outputs_low();
    return vif.arvalid === 1'b0 && vif.awvalid === 1'b0 && vif.wvalid === 1'b0;
  endfunction

  function void summary();
    $display("memory port %0d: reads %0d (errors %0d), writes %0d (errors %0d)", port, reads_done,
             read_errors, writes_done, write_errors);
    $display("memory port %0d: reads out of order %0d, write responses out of order %0d, reads behind a write of the line %0d, writes behind a write %0d",
             port, reads_reordered, writes_reordered, hazard_reads, hazard_writes);
  endfunction
endclass
