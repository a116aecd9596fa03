// Bank model behind the I/O port's bank interface

typedef enum int {
  ENTRY_FREE,
  ENTRY_WAIT,
  ENTRY_READ_OUT,
  ENTRY_FETCH,
  ENTRY_MERGE,
  ENTRY_DONE,
  ENTRY_RELEASE
} io_entry_state_e;

class io_bank_model;
  int bank;
  virtual io_bank_if vif;
  gw_tb_io_ref ref_model;

  // Timing settings
  int grant_pct = 60;
  int perform_min = 1;
  int perform_max = 24;
  int max_busy = 16;
  int out_pct = 70;
  bit stall;

  // Line contents of this bank
  gw_io_line_t mem[line_addr_t];

  // Tracker entries
  io_entry_state_e state[TRK_ENTRIES];
  bank_op_e op[TRK_ENTRIES];
  line_addr_t line[TRK_ENTRIES];
  longint due[TRK_ENTRIES];
  gw_io_line_t buffer[TRK_ENTRIES];
  gw_io_line_strb_t strobes[TRK_ENTRIES];
  bit err[TRK_ENTRIES];
  bit beat_out[TRK_ENTRIES][BEATS_PER_LINE];
  bit beat_got[TRK_ENTRIES][BEATS_PER_LINE];
  int fetch_left[TRK_ENTRIES][$];
  bit done_with_last[TRK_ENTRIES];

  // Fetches of the last three cycles, newest first
  bit fetch_valid[3];
  trk_id_t fetch_entry[3];
  int fetch_beat[3];

  // Counts
  longint granted;
  longint reads_done;
  longint writes_done;
  longint fetches;
  longint errors_sent;
  int max_in_flight;

  function new(int bank, virtual io_bank_if vif, gw_tb_io_ref ref_model);
    this.bank = bank;
    this.vif = vif;
    this.ref_model = ref_model;
    foreach (state[e]) state[e] = ENTRY_FREE;
  endfunction

  function void fail(string what);
    ref_model.fail($sformatf("bank %0d: %s", bank, what));
  endfunction

  // The stash model checks the op, and the reference takes a full-line stash as a full-line write
  function bank_op_e ref_op(bank_op_e op);
    return op == OP_IO_STASH_FULL ? OP_IO_WRITE_FULL : op;
  endfunction

  function gw_io_line_t line_data(line_addr_t l);
    if (!mem.exists(l)) mem[l] = ref_model.line_of(l);
    return mem[l];
  endfunction

  function int in_flight();
    int n;
    n = 0;
    foreach (state[e]) if (state[e] != ENTRY_FREE) n++;
    return n;
  endfunction

  function bit busy();
    return in_flight() > 0;
  endfunction

  // A write of the line between its fetch and its merge
  function bit line_locked(line_addr_t l, int self);
    foreach (state[e])
    if (e != self && line[e] == l && op[e] != OP_IO_READ &&
          (state[e] == ENTRY_FETCH || state[e] == ENTRY_MERGE))
      return 1;
    return 0;
  endfunction

  // Drop every operation, as the bank does in reset; the contents stay
  function void reset();
    foreach (state[e]) begin
      state[e] = ENTRY_FREE;
      fetch_left[e].delete();
    end
    foreach (fetch_valid[i]) fetch_valid[i] = 0;
    vif.grant_ready <= 1'b0;
    vif.rd_valid <= 1'b0;
    vif.wd_req_valid <= 1'b0;
    vif.done_valid <= 1'b0;
  endfunction

  // Sample the cycle that just ended
  function void sample ();
    if (vif.rst_n !== 1'b1) return;

    // Entries released by last cycle's done
    foreach (state[e]) if (state[e] == ENTRY_RELEASE) state[e] = ENTRY_FREE;

    // Admission
    if (vif.adm_valid === 1'b1 && vif.grant === 1'b1) begin
      int e;
      e = int'(vif.entry);
      granted++;
      if (state[e] != ENTRY_FREE) fail($sformatf("entry %0d granted while busy", e));
      if (vif.adm.by_way !== 1'b0) fail("admission with by_way set");
      ref_model.op_admitted(bank, ref_op(vif.adm.op), vif.adm.addr);
      state[e] = ENTRY_WAIT;
      op[e] = vif.adm.op;
      line[e] = vif.adm.addr;
      due[e] = ref_model.cycle + longint'($urandom_range(perform_max, perform_min));
      err[e] = 0;
      strobes[e] = '0;
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        beat_out[e][b] = 0;
        beat_got[e][b] = 0;
      end
      fetch_left[e].delete();
    end

    // Write data two cycles after its fetch
    if (fetch_valid[2]) begin
      int e;
      int b;
      e = int'(fetch_entry[2]);
      b = fetch_beat[2];
      if (state[e] != ENTRY_FETCH) fail($sformatf("fetch data for entry %0d in no fetch", e));
      else begin
        if ($isunknown(vif.wd_strb)) fail($sformatf("X on the strobes of entry %0d", e));
        for (int i = 0; i < BEAT_WIDTH / 8; i++)
        if (vif.wd_strb[i] === 1'b1 && $isunknown(vif.wd_data[i*8+:8]))
          fail($sformatf("X on strobed write data of entry %0d", e));
        if (ref_op(op[e]) == OP_IO_WRITE_FULL && vif.wd_strb !== '1)
          fail($sformatf("full-line entry %0d beat %0d with strobes 0x%0h", e, b, vif.wd_strb));
        if (beat_got[e][b] &&
            (buffer[e][b*BEAT_WIDTH+:BEAT_WIDTH] !== vif.wd_data ||
             strobes[e][b*(BEAT_WIDTH/8)+:BEAT_WIDTH/8] !== vif.wd_strb))
          fail($sformatf("entry %0d beat %0d changed between two fetches", e, b));
        buffer[e][b*BEAT_WIDTH+:BEAT_WIDTH] = vif.wd_data;
        strobes[e][b*(BEAT_WIDTH/8)+:BEAT_WIDTH/8] = vif.wd_strb;
        beat_got[e][b] = 1;
      end
    end
  endfunction

  // Merge a fetched write into the line, at once
  function void perform_write(int e);
    gw_io_line_t d;
    d = line_data(line[e]);
    if (!err[e])
      for (int i = 0; i < GW_IO_LINE_BYTES; i++) if (strobes[e][i]) d[i*8+:8] = buffer[e][i*8+:8];
    mem[line[e]] = d;
    ref_model.write_performed(bank, ref_op(op[e]), line[e], strobes[e], buffer[e], err[e],
                              beat_got[e][0] || beat_got[e][1]);
    writes_done++;
  endfunction

  // Drive the next cycle
  function void drive();
    int pick[$];
    int n;
    bit done_sent;
    done_sent = 0;
    if (vif.rst_n !== 1'b1) return;

    // Start the due operations
    foreach (state[e])
    if (state[e] == ENTRY_WAIT && due[e] <= ref_model.cycle && !line_locked(line[e], e)) begin
      if (op[e] == OP_IO_READ) begin
        err[e] = ref_model.bad_read.exists(line[e]);
        buffer[e] = err[e] ? {LINE_WIDTH / 32{32'hdead_beef}} : line_data(line[e]);
        done_with_last[e] = $urandom_range(1);
        state[e] = ENTRY_READ_OUT;
        reads_done++;
      end else begin
        int first;
        err[e] = ref_model.bad_write.exists(line[e]);
        first  = $urandom_range(1);
        if (!(err[e] && $urandom_range(1))) begin
          fetch_left[e].push_back(first);
          fetch_left[e].push_back(1 - first);
          if ($urandom_range(7) == 0) fetch_left[e].push_back($urandom_range(1));
        end
        state[e] = ENTRY_FETCH;
      end
      if (err[e]) errors_sent++;
    end

    // One read beat per cycle
    pick.delete();
    foreach (state[e])
    if (state[e] == ENTRY_READ_OUT && (!beat_out[e][0] || !beat_out[e][1])) pick.push_back(e);
    vif.rd_valid   <= 1'b0;
    vif.done_valid <= 1'b0;
    if (pick.size() > 0 && $urandom_range(99) < out_pct) begin
      int e;
      int b;
      e = pick[$urandom_range(pick.size()-1)];
      b = beat_out[e][0] ? 1 : beat_out[e][1] ? 0 : ($urandom_range(4) == 0);
      beat_out[e][b] = 1;
      vif.rd_valid <= 1'b1;
      vif.rd_entry <= trk_id_t'(e);
      vif.rd_beat  <= 1'(b);
      vif.rd_data  <= buffer[e][b*BEAT_WIDTH+:BEAT_WIDTH];
      vif.rd_err   <= err[e];
      if (beat_out[e][0] && beat_out[e][1]) begin
        state[e] = ENTRY_DONE;
        if (done_with_last[e]) begin
          vif.done_valid <= 1'b1;
          vif.done_entry <= trk_id_t'(e);
          vif.done_err   <= err[e];
          state[e]  = ENTRY_RELEASE;
          done_sent = 1;
        end
      end
    end else begin
      vif.rd_entry <= trk_id_t'($urandom);
      vif.rd_data  <= {BEAT_WIDTH / 32{$urandom}};
    end

    // One fetch per cycle
    for (int i = 2; i > 0; i--) begin
      fetch_valid[i] = fetch_valid[i-1];
      fetch_entry[i] = fetch_entry[i-1];
      fetch_beat[i]  = fetch_beat[i-1];
    end
    fetch_valid[0] = 0;
    pick.delete();
    foreach (state[e]) if (state[e] == ENTRY_FETCH && fetch_left[e].size() > 0) pick.push_back(e);
    if (pick.size() > 0 && $urandom_range(99) < out_pct) begin
      int e;
      e = pick[$urandom_range(pick.size()-1)];
      fetch_valid[0] = 1;
      fetch_entry[0] = trk_id_t'(e);
      fetch_beat[0] = fetch_left[e].pop_front();
      fetches++;
    end
    vif.wd_req_valid <= fetch_valid[0];
    vif.wd_req_entry <= fetch_valid[0] ? fetch_entry[0] : trk_id_t'($urandom);
    vif.wd_req_beat  <= fetch_valid[0] ? 1'(fetch_beat[0]) : 1'($urandom);

    // Merge writes whose beats are all in
    foreach (state[e])
    if (state[e] == ENTRY_FETCH && fetch_left[e].size() == 0) begin
      bit pending;
      pending = 0;
      foreach (fetch_valid[i]) if (fetch_valid[i] && int'(fetch_entry[i]) == e) pending = 1;
      if (!pending && (err[e] || (beat_got[e][0] && beat_got[e][1]))) state[e] = ENTRY_MERGE;
    end
    foreach (state[e])
    if (state[e] == ENTRY_MERGE && $urandom_range(3) != 0) begin
      perform_write(e);
      state[e] = ENTRY_DONE;
    end

    // One done per cycle, unless a read's last beat took it
    pick.delete();
    foreach (state[e]) if (state[e] == ENTRY_DONE) pick.push_back(e);
    if (!done_sent && pick.size() > 0 && $urandom_range(99) < out_pct) begin
      int e;
      e = pick[$urandom_range(pick.size()-1)];
      vif.done_valid <= 1'b1;
      vif.done_entry <= trk_id_t'(e);
      vif.done_err   <= err[e];
      state[e] = ENTRY_RELEASE;
    end

    // Offer the next entry for a grant
    n = in_flight();
    if (n > max_in_flight) max_in_flight = n;
    pick.delete();
    foreach (state[e]) if (state[e] == ENTRY_FREE) pick.push_back(e);
    if (!stall && n < max_busy && pick.size() > 0 && $urandom_range(99) < grant_pct) begin
      vif.grant_ready <= 1'b1;

      // Take the lowest free entry half the time, so entries are reused at once
      vif.entry <= trk_id_t'($urandom_range(1) ? pick[0] : pick[$urandom_range(pick.size()-1)]);
    end else begin
      vif.grant_ready <= 1'b0;
      vif.entry <= trk_id_t'($urandom);
    end
  endfunction
endclass
