// I/O checks against the cluster model

class gw_tb_io_scoreboard extends gw_tb_io_ref;
  gw_tb_model model;

  // Line values that the beats so far of each read's current line operation allow
  line_data_t op_values[int][$];
  longint op_keys[int][$];
  bit op_failed[int];
  line_addr_t op_line[int];
  gw_io_data_t op_first[int];
  int op_first_beat[int];

  // Slowest bursts, from acceptance to the last beat or the response
  longint worst_read;
  longint worst_write;
  string worst_read_name;
  string worst_write_name;

  // Kinds of bursts and line operations accepted
  longint kinds[string];

  function new(gw_tb_model model);
    this.model = model;
  endfunction

  virtual function void fail(string what);
    errors++;
    model.fail($sformatf("io: %s", what));
  endfunction

  virtual function void restart();
    super.restart();
    op_values.delete();
    op_keys.delete();
    op_failed.delete();
    op_line.delete();
  endfunction

  function void count(string kind);
    if (!kinds.exists(kind)) kinds[kind] = 0;
    kinds[kind]++;
  endfunction

  // Sort a burst and each of its lines by what the cluster holds at acceptance
  function void classify(gw_tb_io_burst b);
    string dir;
    dir = b.write ? "write" : "read";
    count({dir, b.kind == AXI_BURST_FIXED ? " FIXED" : b.kind == AXI_BURST_WRAP ? " WRAP" : " INCR"});
    if (b.size < 4) count({dir, " narrow"});
    if (b.addr % (1 << b.size) != 0) count({dir, " unaligned"});
    if (b.lock) count({dir, " exclusive"});
    if ((b.addr + longint'(b.len + 1) * (1 << b.size)) % GW_IO_PAGE_BYTES == 0 && b.kind == AXI_BURST_INCR)
      count({dir, " ending on 4 KiB"});
    foreach (b.lines[i]) begin
      line_addr_t l;
      begin
        int owners, sharers;
        owners = 0;
        sharers = 0;
        l = b.lines[i];
        for (int c = 0; c < NUM_CORES; c++) begin
          if (model.state_of(c, l) == L1_M || model.state_of(c, l) == L1_E) owners++;
          if (model.state_of(c, l) == L1_S) sharers++;
        end
        if (b.pieces[l] > 1) count({dir, " line touched twice"});
        if (b.write) count(b.mask[l] == '1 ? "write line full" : b.mask[l] == '0 ? "write line no strobe" :
                           "write line partial");
        if (owners > 0) count({dir, " line held in E or M"});
        if (sharers > 1) count({dir, " line shared by several cores"});
      end
    end
  endfunction

  virtual function void accept_read(gw_tb_io_burst b);
    b.accepted = 1;
    b.accept_cycle = cycle;
    classify(b);
    `GW_TB_NOTE(model, $sformatf("io: %s accepted, lines %p", b.describe(), b.lines));
  endfunction

  // Queue each line operation of the write with its bytes
  virtual function void accept_write(gw_tb_io_burst b);
    b.accepted = 1;
    b.accept_cycle = cycle;
    classify(b);
    `GW_TB_NOTE(model, $sformatf("io: %s accepted, lines %p", b.describe(), b.lines));
    foreach (b.lines[i]) begin
      line_addr_t l;
      line_data_t d;
      l = b.lines[i];
      d = '0;
      for (int k = 0; k < GW_IO_LINE_BYTES; k++)
        if (b.bytes.exists({l, 6'(k)})) d[k*8+:8] = b.bytes[{l, 6'(k)}];
      if (b.pieces[l] > 1) begin
        model.io_write_accepted(l, b.serial, b.first_mask[l], d, int'(b.id));
        model.io_write_accepted(l, b.serial, b.mask[l] ^ b.first_mask[l], d, int'(b.id));
      end else model.io_write_accepted(l, b.serial, b.mask[l], d, int'(b.id));
    end
    writes_open.push_back(b);
    if (model.stash != null) model.stash.write_accepted(b);
  endfunction

  function bit beat_matches(gw_tb_io_burst b, int n, gw_io_data_t data, line_data_t v);
    for (longint unsigned a = b.beat_addr(n); a <= b.beat_end(n); a++)
      if (data[(a%GW_IO_BUS_BYTES)*8+:8] !== v[(a%GW_IO_LINE_BYTES)*8+:8]) return 0;
    return 1;
  endfunction

  // One R beat: its bytes must come from one value the line held while the
  // read was open, the same value for every beat of its line operation
  virtual function void check_r_beat(gw_tb_io_burst b, int n, gw_io_data_t data, logic [1:0] resp);
    logic [1:0] expected;
    line_addr_t l;
    line_data_t values[$];
    longint keys[$];
    line_data_t kept[$];
    longint kept_keys[$];
    bit new_op;
    l = gw_io_line_of(b.beat_addr(n));
    new_op = n == 0 || !op_line.exists(b.serial) || op_line[b.serial] != l;
    op_line[b.serial] = l;
    if (n == b.len) begin
      op_line.delete(b.serial);
      if (cycle - b.accept_cycle > worst_read) begin
        worst_read = cycle - b.accept_cycle;
        worst_read_name = $sformatf("%s accepted at cycle %0d", b.describe(), b.accept_cycle);
      end
    end
    expected = AXI_RESP_OKAY;
    if (b.is_fixed() || bad_read.exists(l)) expected = AXI_RESP_SLVERR;

    // A line operation that met a memory read error or a data error
    if (new_op) op_failed.delete(b.serial);
    if (resp === AXI_RESP_SLVERR && expected == AXI_RESP_OKAY && new_op && model.take_read_error(l))
      op_failed[b.serial] = 1;

    // A read error a directed case expects is answered here too
    if (resp === AXI_RESP_SLVERR && bad_read.exists(l) && new_op && model.read_error_open(l))
      void'(model.take_read_error(l));
    if (op_failed.exists(b.serial)) expected = AXI_RESP_SLVERR;
    if (resp !== expected) begin
      fail($sformatf("%s beat %0d (line 0x%0h): RRESP %0d, expected %0d", b.describe(), n, l, resp,
                     expected));
      op_values.delete(b.serial);
      return;
    end
    if (expected != AXI_RESP_OKAY) begin
      rd_slverr++;
      return;
    end
    beats_checked++;
    if (new_op || !op_values.exists(b.serial)) begin
      model.io_candidates(l, b.accept_cycle, values, keys);
      op_values[b.serial] = values;
      op_keys[b.serial] = keys;
      op_first[b.serial] = data;
      op_first_beat[b.serial] = n;
    end
    for (int i = 0; i < op_values[b.serial].size(); i++)
      if (beat_matches(b, n, data, op_values[b.serial][i])) begin
        kept.push_back(op_values[b.serial][i]);
        kept_keys.push_back(op_keys[b.serial][i]);
      end
    if (kept.size() == 0) begin
      line_data_t now;
      now = model.value_of(l);
      for (longint unsigned a = b.beat_addr(n); a <= b.beat_end(n); a++)
        if (data[(a%GW_IO_BUS_BYTES)*8+:8] !== now[(a%GW_IO_LINE_BYTES)*8+:8]) begin
          fail($sformatf("%s beat %0d: byte 0x%0h reads 0x%02h, the line holds 0x%02h now, and no value it held since cycle %0d (%0d candidates) matches the beat%s",
                         b.describe(), n, a, data[(a%GW_IO_BUS_BYTES)*8+:8],
                         now[(a%GW_IO_LINE_BYTES)*8+:8], b.accept_cycle,
                         op_values[b.serial].size(), new_op ? "" : " together with the earlier beats of its line operation"));
          break;
        end
      if (beat_matches(b, n, data, now) || !new_op) begin
        fail($sformatf("%s beat %0d: beats of one line operation of line 0x%0h hold values of different moments",
                       b.describe(), n, l));
        model.io_candidates(l, b.accept_cycle, values, keys);
        $display("io: beat %0d 0x%032h, beat %0d 0x%032h, values of the line since cycle %0d:", op_first_beat[b.serial],
                 op_first[b.serial], n, data, b.accept_cycle);
        foreach (values[i])
          $display("io:   value %0d.%0d: beat %0d %0s, beat %0d %0s, bytes 0x%0h", keys[i] / 64, keys[i] % 64,
                   op_first_beat[b.serial], beat_matches(b, op_first_beat[b.serial], op_first[b.serial], values[i]) ? "matches" : "differs",
                   n, beat_matches(b, n, data, values[i]) ? "matches" : "differs", values[i]);
        model.io_history_dump(l);
      end
      op_values.delete(b.serial);
      return;
    end
    op_values[b.serial] = kept;
    op_keys[b.serial] = kept_keys;

    // Only memory's copy fits, so the line lost its value. Take the copy as
    // the line's value only if the line has not changed since the read was
    // accepted, because the read's line operation can have been performed
    // before that change (interface specification, I/O port, Ordering, and
    // Meeting requests).
    begin
      bit only_copy;
      only_copy = kept_keys.size() > 0;
      foreach (kept_keys[i]) if (kept_keys[i] >= 0 || kept_keys[i] <= -1000) only_copy = 0;
      if (only_copy && kept_keys.size() == 1 && !model.changed_since(l, b.accept_cycle))
        model.take_copy(l, kept[0], b.accept_cycle);
    end
    if (n == b.len) begin
      op_values.delete(b.serial);
      op_keys.delete(b.serial);
    end
  endfunction

  // A write response: its code, then its bytes become the lines' values
  virtual function void answer_write(gw_tb_io_burst b, logic [1:0] resp);
    logic [1:0] expected;
    bit failed[line_addr_t];
    expected = AXI_RESP_OKAY;
    if (b.is_fixed()) expected = AXI_RESP_SLVERR;
    foreach (b.lines[i])
      if (bad_write.exists(b.lines[i])) begin
        expected = AXI_RESP_SLVERR;
        if (resp === AXI_RESP_SLVERR && model.read_error_open(b.lines[i])) void'(model.take_read_error(b.lines[i]));
      end

    // A partial write miss whose refill met a memory read error is not
    // performed. Which of the lines with a read error failed is not seen,
    // so each of them may or may not have been performed. A line touched
    // twice takes two partial line operations, even when its strobes
    // cover it all together.
    if (resp === AXI_RESP_SLVERR && expected == AXI_RESP_OKAY) begin
      foreach (b.lines[i])
        if ((b.mask[b.lines[i]] != '1 || b.pieces[b.lines[i]] > 1) && model.read_error_open(b.lines[i]))
          failed[b.lines[i]] = 1;
      if (failed.num() > 0) begin
        expected = AXI_RESP_SLVERR;
        model.claims_min++;
        model.claims_max += failed.num();
      end
    end
    if (resp !== expected) fail($sformatf("%s: BRESP %0d, expected %0d", b.describe(), resp, expected));
    if (expected != AXI_RESP_OKAY) wr_slverr++;
    `GW_TB_NOTE(model, $sformatf("io: %s answered", b.describe()));
    foreach (b.lines[i])
      model.io_write_answered(b.lines[i], b.serial, !bad_write.exists(b.lines[i]), failed.exists(b.lines[i]));
    if (model.stash != null) model.stash.write_answered(b, resp);
    b.answered = 1;
    b.answer_cycle = cycle;
    if (cycle - b.accept_cycle > worst_write) begin
      worst_write = cycle - b.accept_cycle;
      worst_write_name = $sformatf("%s accepted at cycle %0d", b.describe(), b.accept_cycle);
    end
    foreach (writes_open[i])
      if (writes_open[i] == b) begin
        writes_open.delete(i);
        break;
      end
  endfunction

  virtual function void prune(longint oldest_read);
    model.io_prune(oldest_read);
  endfunction
endclass
