// Memory interface unit testbench

module tb;
  import gw_pkg::*;

  localparam int BANKS_PER_PORT = NUM_BANKS / NUM_MEM_PORTS;
  localparam int LINES_PER_BANK = 10;
  localparam int TRAFFIC_CYCLES = 12000;
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int MAX_RREADY_LOW = 16;

  typedef struct {beat_t beats[2];} line_t;

  // Read burst held by the memory model
  typedef struct {
    int id;
    line_addr_t addr;
    int ready_cycle;
    logic err;
    line_t data;
    int order;
  } rd_txn_t;

  // Write burst waiting for its response in the memory model
  typedef struct {
    int id;
    line_addr_t addr;
    int ready_cycle;
    logic err;
    line_t data;
  } b_txn_t;

  typedef struct {
    int id;
    line_addr_t addr;
  } aw_txn_t;

  // Writeback slot as the bank model sees it
  typedef enum int {
    WB_IDLE,
    WB_FILLING,
    WB_WAITING
  } wb_state_e;

  logic                                               i_clk;
  logic                                               i_rst_n;

  logic       [    NUM_BANKS-1:0]                     i_rd_valid;
  trk_id_t    [    NUM_BANKS-1:0]                     i_rd_entry;
  line_addr_t [    NUM_BANKS-1:0]                     i_rd_addr;
  part_t      [    NUM_BANKS-1:0]                     i_rd_part;
  logic       [    NUM_BANKS-1:0]                     o_fill_valid;
  trk_id_t    [    NUM_BANKS-1:0]                     o_fill_entry;
  logic       [    NUM_BANKS-1:0]                     o_fill_beat;
  beat_t      [    NUM_BANKS-1:0]                     o_fill_data;
  logic       [    NUM_BANKS-1:0]                     o_fill_err;
  logic       [    NUM_BANKS-1:0]                     i_fill_ready;
  logic       [    NUM_BANKS-1:0]                     o_wb_slot_avail;
  logic       [    NUM_BANKS-1:0][ WB_SLOT_WIDTH-1:0] o_wb_slot_id;
  logic       [    NUM_BANKS-1:0]                     i_wb_slot_alloc;
  logic       [    NUM_BANKS-1:0]                     i_wbd_valid;
  logic       [    NUM_BANKS-1:0][ WB_SLOT_WIDTH-1:0] i_wbd_slot;
  logic       [    NUM_BANKS-1:0]                     i_wbd_beat;
  beat_t      [    NUM_BANKS-1:0]                     i_wbd_data;
  logic       [    NUM_BANKS-1:0]                     i_wb_commit_valid;
  logic       [    NUM_BANKS-1:0][ WB_SLOT_WIDTH-1:0] i_wb_commit_slot;
  logic       [    NUM_BANKS-1:0]                     i_wb_commit_drop;
  line_addr_t [    NUM_BANKS-1:0]                     i_wb_commit_addr;
  part_t      [    NUM_BANKS-1:0]                     i_wb_commit_part;
  logic       [NUM_MEM_PORTS-1:0]                     o_mem_awvalid;
  logic       [NUM_MEM_PORTS-1:0]                     i_mem_awready;
  logic       [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] o_mem_awid;
  logic       [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] o_mem_awaddr;
  logic       [NUM_MEM_PORTS-1:0][               7:0] o_mem_awlen;
  logic       [NUM_MEM_PORTS-1:0][               2:0] o_mem_awsize;
  logic       [NUM_MEM_PORTS-1:0][               1:0] o_mem_awburst;
  logic       [NUM_MEM_PORTS-1:0][               3:0] o_mem_awcache;
  logic       [NUM_MEM_PORTS-1:0][               2:0] o_mem_awprot;
  logic       [NUM_MEM_PORTS-1:0]                     o_mem_wvalid;
  logic       [NUM_MEM_PORTS-1:0]                     i_mem_wready;
  logic       [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] o_mem_wdata;
  logic       [NUM_MEM_PORTS-1:0][MEM_STRB_WIDTH-1:0] o_mem_wstrb;
  logic       [NUM_MEM_PORTS-1:0]                     o_mem_wlast;
  logic       [NUM_MEM_PORTS-1:0]                     i_mem_bvalid;
  logic       [NUM_MEM_PORTS-1:0]                     o_mem_bready;
  logic       [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] i_mem_bid;
  logic       [NUM_MEM_PORTS-1:0][               1:0] i_mem_bresp;
  logic       [NUM_MEM_PORTS-1:0]                     o_mem_arvalid;
  logic       [NUM_MEM_PORTS-1:0]                     i_mem_arready;
  logic       [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] o_mem_arid;
  logic       [NUM_MEM_PORTS-1:0][      PA_WIDTH-1:0] o_mem_araddr;
  logic       [NUM_MEM_PORTS-1:0][               7:0] o_mem_arlen;
  logic       [NUM_MEM_PORTS-1:0][               2:0] o_mem_arsize;
  logic       [NUM_MEM_PORTS-1:0][               1:0] o_mem_arburst;
  logic       [NUM_MEM_PORTS-1:0][               3:0] o_mem_arcache;
  logic       [NUM_MEM_PORTS-1:0][               2:0] o_mem_arprot;
  logic       [NUM_MEM_PORTS-1:0]                     i_mem_rvalid;
  logic       [NUM_MEM_PORTS-1:0]                     o_mem_rready;
  logic       [NUM_MEM_PORTS-1:0][  MEM_ID_WIDTH-1:0] i_mem_rid;
  logic       [NUM_MEM_PORTS-1:0][MEM_DATA_WIDTH-1:0] i_mem_rdata;
  logic       [NUM_MEM_PORTS-1:0][               1:0] i_mem_rresp;
  logic       [NUM_MEM_PORTS-1:0]                     i_mem_rlast;
  logic                                               o_err_valid;
  err_evt_t                                           o_err;
  logic       [    NUM_BANKS-1:0]                     o_wb_busy;

  gw_mem_if dut (.*);

  // Memory model state
  line_t memory[line_addr_t];
  rd_txn_t rd_pending[NUM_MEM_PORTS][$];
  int r_active[NUM_MEM_PORTS];
  int r_beat[NUM_MEM_PORTS];
  aw_txn_t aw_q[NUM_MEM_PORTS][$];
  beat_t w_q[NUM_MEM_PORTS][$];
  b_txn_t b_pending[NUM_MEM_PORTS][$];
  int b_active[NUM_MEM_PORTS];
  logic read_err_of_id[NUM_MEM_PORTS][int];
  int ar_order[NUM_MEM_PORTS];

  // Bank model state
  logic entry_busy[NUM_BANKS][TRK_ENTRIES];
  line_addr_t entry_addr[NUM_BANKS][TRK_ENTRIES];
  line_t entry_expect[NUM_BANKS][TRK_ENTRIES];
  logic entry_known[NUM_BANKS][TRK_ENTRIES];
  int entry_beats[NUM_BANKS][TRK_ENTRIES];
  line_t golden[line_addr_t];
  logic golden_known[line_addr_t];
  int golden_writer[line_addr_t];
  int line_reads[line_addr_t];
  int line_writes[line_addr_t];
  wb_state_e wb_state[NUM_BANKS][WB_BUF_LINES];
  line_t wb_data[NUM_BANKS][WB_BUF_LINES];
  int wb_beats_sent[NUM_BANKS][WB_BUF_LINES];
  line_addr_t wb_addr[NUM_BANKS][WB_BUF_LINES];
  int wb_serial[NUM_BANKS][WB_BUF_LINES];
  int wb_alloc_cycle[NUM_BANKS][WB_BUF_LINES];
  int wb_outstanding[NUM_BANKS];
  line_addr_t failed_writes[$];

  int cycle;
  int cycles_out_of_reset;
  int errors;
  bit traffic_on;
  int serial;
  int reads_done;
  int reads_issued;
  int writes_done;
  int drops;
  int read_errors;
  int write_errors;
  int out_of_order;
  int raw_waits;
  int waw_chains;
  int rready_low_run[NUM_MEM_PORTS];
  int ar_grants[NUM_BANKS];
  int aw_grants[NUM_BANKS];
  int last_r_order[NUM_MEM_PORTS];

  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    cycles_out_of_reset <= i_rst_n ? cycles_out_of_reset + 1 : 0;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  task automatic fail(string what);
    errors++;
    $error("[%0d] %s", cycle, what);
  endtask

  function automatic beat_t random_beat();
    beat_t value;
    for (int i = 0; i < BEAT_WIDTH / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  // Memory starts with a pattern of the address
  function automatic line_t initial_line(line_addr_t addr);
    line_t line;
    for (int beat = 0; beat < 2; beat++) begin
      line.beats[beat] = {8{addr[31:0] ^ 32'(beat * 32'h9e37_79b9)}};
    end
    return line;
  endfunction

  function automatic line_t memory_line(line_addr_t addr);
    return memory.exists(addr) ? memory[addr] : initial_line(addr);
  endfunction

  // Line n of a bank: bank in the low line bits, so the port follows
  function automatic line_addr_t bank_line(int bank, int n);
    return line_addr_t'((n * 64 + 5) * NUM_BANKS + bank);
  endfunction

  function automatic int port_of(int bank);
    return bank / BANKS_PER_PORT;
  endfunction

  function automatic void reset_golden();
    golden.delete();
    golden_known.delete();
    golden_writer.delete();
    line_reads.delete();
    line_writes.delete();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int n = 0; n < LINES_PER_BANK; n++) begin
        automatic line_addr_t addr = bank_line(bank, n);
        golden[addr] = memory_line(addr);
        golden_known[addr] = 1'b1;
        golden_writer[addr] = -1;
        line_reads[addr] = 0;
        line_writes[addr] = 0;
      end
    end
  endfunction

  // Memory model: accept channels at the rising edge
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int port = 0; port < NUM_MEM_PORTS; port++) begin
        if (o_mem_arvalid[port] && i_mem_arready[port]) begin
          rd_txn_t t;
          automatic int bank = port * BANKS_PER_PORT + int'(o_mem_arid[port][TRK_ID_WIDTH]);
          if (o_mem_arlen[port] != 8'd1 || o_mem_arsize[port] != 3'd5 ||
              o_mem_arburst[port] != AXI_BURST_INCR || o_mem_arcache[port] != 4'b0011 ||
              o_mem_arprot[port] != 3'd0 || o_mem_araddr[port][5:0] != 6'd0) begin
            fail("read address attributes");
          end
          t.id   = int'(o_mem_arid[port]);
          t.addr = line_addr_t'(o_mem_araddr[port] >> LINE_OFFSET_BITS);
          if (int'(t.addr[1:0]) != bank) begin
            fail($sformatf("read of line %h on bank %0d id", t.addr, bank));
          end
          if (line_writes.exists(t.addr) && line_writes[t.addr] != 0) begin
            fail($sformatf("read of line %h sent while its write is unanswered", t.addr));
          end
          t.ready_cycle = cycle + $urandom_range(4, 70);
          t.err = $urandom_range(0, 29) == 0;
          t.data = memory_line(t.addr);
          t.order = ar_order[port]++;
          if (read_err_of_id[port].exists(t.id)) begin
            fail($sformatf("read id %0d reused while outstanding", t.id));
          end
          read_err_of_id[port][t.id] = t.err;
          rd_pending[port].push_back(t);
          ar_grants[bank]++;
        end
        if (i_mem_rvalid[port] && o_mem_rready[port]) begin
          if (r_beat[port] == 1) begin
            automatic rd_txn_t t = rd_pending[port][r_active[port]];
            if (t.order < last_r_order[port]) begin
              out_of_order++;
            end
            last_r_order[port] = t.order;
            rd_pending[port].delete(r_active[port]);
            r_active[port] = -1;
            r_beat[port]   = 0;
          end else begin
            r_beat[port] = 1;
          end
        end
        if (o_mem_awvalid[port] && i_mem_awready[port]) begin
          aw_txn_t a;
          automatic int bank = port * BANKS_PER_PORT + int'(o_mem_awid[port][MEM_ID_WIDTH-1]);
          if (o_mem_awlen[port] != 8'd1 || o_mem_awsize[port] != 3'd5 ||
              o_mem_awburst[port] != AXI_BURST_INCR || o_mem_awcache[port] != 4'b0011 ||
              o_mem_awprot[port] != 3'd0 || o_mem_awaddr[port][5:0] != 6'd0 ||
              o_mem_awid[port][WB_SLOT_WIDTH] != 1'b0) begin
            fail("write address attributes");
          end
          a.id   = int'(o_mem_awid[port]);
          a.addr = line_addr_t'(o_mem_awaddr[port] >> LINE_OFFSET_BITS);
          if (int'(a.addr[1:0]) != bank) begin
            fail($sformatf("write of line %h on bank %0d id", a.addr, bank));
          end
          aw_q[port].push_back(a);
          aw_grants[bank]++;
        end
        if (o_mem_wvalid[port] && i_mem_wready[port]) begin
          if (o_mem_wstrb[port] != '1 || o_mem_wlast[port] != (w_q[port].size() % 2 == 1)) begin
            fail("write data strobe or last");
          end
          w_q[port].push_back(o_mem_wdata[port]);
        end
        if (aw_q[port].size() != 0 && w_q[port].size() >= 2) begin
          b_txn_t b;
          automatic aw_txn_t a = aw_q[port].pop_front();
          b.id = a.id;
          b.addr = a.addr;
          b.data.beats[0] = w_q[port].pop_front();
          b.data.beats[1] = w_q[port].pop_front();
          b.ready_cycle = cycle + $urandom_range(2, 40);
          b.err = $urandom_range(0, 24) == 0;
          b_pending[port].push_back(b);
        end
        if (i_mem_bvalid[port] && o_mem_bready[port]) begin
          automatic b_txn_t b = b_pending[port][b_active[port]];
          automatic int bank = port * BANKS_PER_PORT + int'(b.id[MEM_ID_WIDTH-1]);
          automatic int slot = b.id % WB_BUF_LINES;
          if (!b.err) begin
            memory[b.addr] = b.data;
          end else begin
            failed_writes.push_back(b.addr);
            write_errors++;
            if (golden_writer[b.addr] == wb_serial[bank][slot]) begin
              golden_known[b.addr] = 1'b0;
              for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
                if (entry_busy[bank][entry] && entry_addr[bank][entry] == b.addr) begin
                  entry_known[bank][entry] = 1'b0;
                end
              end
            end
          end
          if (b.data != wb_data[bank][slot] || b.addr != wb_addr[bank][slot]) begin
            fail($sformatf("bank %0d slot %0d written with other data or address", bank, slot));
          end
          line_writes[b.addr]--;
          wb_outstanding[bank]--;
          wb_state[bank][slot] = WB_IDLE;
          writes_done++;
          b_pending[port].delete(b_active[port]);
          b_active[port] = -1;
        end
        if (o_mem_bready[port] !== 1'b1 && cycles_out_of_reset > 1) begin
          fail("BREADY low out of reset");
        end
        if (i_mem_rvalid[port] && !o_mem_rready[port]) begin
          rready_low_run[port]++;
          if (rready_low_run[port] > MAX_RREADY_LOW) begin
            fail($sformatf("RREADY of port %0d low for %0d cycles", port, rready_low_run[port]));
          end
        end else begin
          rready_low_run[port] = 0;
        end
      end
    end
  end

  // Memory model: drive responses and ready at the falling edge
  bit ready_waits;

  always @(negedge i_clk) begin
    for (int port = 0; port < NUM_MEM_PORTS; port++) begin
      // Ready goes ahead of valid early in the test and waits for valid later
      ready_waits = cycle >= 6000;
      i_mem_arready[port] = (!ready_waits || o_mem_arvalid[port]) && $urandom_range(0, 3) != 0;
      i_mem_awready[port] = (!ready_waits || o_mem_awvalid[port]) && $urandom_range(0, 3) != 0;
      i_mem_wready[port]  = (!ready_waits || o_mem_wvalid[port]) && $urandom_range(0, 4) != 0;
      if (!i_rst_n) begin
        i_mem_rvalid[port] = 1'b0;
        i_mem_bvalid[port] = 1'b0;
      end else begin
        drive_responses(port);
      end
    end
  end

  task automatic drive_responses(int port);
    // Return a ready burst in any order
    if (r_active[port] < 0) begin
      int ready_index[$];
      for (int i = 0; i < rd_pending[port].size(); i++) begin
        if (rd_pending[port][i].ready_cycle <= cycle) begin
          ready_index.push_back(i);
        end
      end
      if (ready_index.size() != 0) begin
        r_active[port] = ready_index[$urandom_range(0, ready_index.size()-1)];
        r_beat[port]   = 0;
      end
    end
    if (r_active[port] >= 0 && (i_mem_rvalid[port] || $urandom_range(0, 4) != 0)) begin
      automatic rd_txn_t t = rd_pending[port][r_active[port]];
      i_mem_rvalid[port] = 1'b1;
      i_mem_rid[port] = MEM_ID_WIDTH'(t.id);
      i_mem_rdata[port] = t.data.beats[r_beat[port]];
      i_mem_rlast[port] = r_beat[port] == 1;
      i_mem_rresp[port] = t.err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else begin
      i_mem_rvalid[port] = 1'b0;
    end

    // Answer a completed write in any order
    if (b_active[port] < 0) begin
      int ready_index[$];
      for (int i = 0; i < b_pending[port].size(); i++) begin
        if (b_pending[port][i].ready_cycle <= cycle) begin
          ready_index.push_back(i);
        end
      end
      if (ready_index.size() != 0) begin
        b_active[port] = ready_index[$urandom_range(0, ready_index.size()-1)];
      end
    end
    if (b_active[port] >= 0) begin
      i_mem_bvalid[port] = 1'b1;
      i_mem_bid[port] = MEM_ID_WIDTH'(b_pending[port][b_active[port]].id);
      i_mem_bresp[port] = b_pending[port][b_active[port]].err ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else begin
      i_mem_bvalid[port] = 1'b0;
    end
  endtask

  // Bank models: check refill beats and write error reports at the rising edge
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (o_fill_valid[bank] && i_fill_ready[bank]) begin
          automatic int entry = int'(o_fill_entry[bank]);
          automatic int port = port_of(bank);
          automatic int id = int'({bank[0], o_fill_entry[bank]});
          if (!entry_busy[bank][entry]) begin
            fail($sformatf("refill beat for idle entry %0d of bank %0d", entry, bank));
          end else begin
            automatic logic err = read_err_of_id[port].exists(id) ? read_err_of_id[port][id] : 1'b0;
            if (int'(o_fill_beat[bank]) != entry_beats[bank][entry]) begin
              fail($sformatf(
                   "bank %0d entry %0d beat %0d out of order", bank, entry, o_fill_beat[bank]));
            end
            if (o_fill_err[bank] != err) begin
              fail($sformatf("bank %0d entry %0d error flag %0b", bank, entry, o_fill_err[bank]));
            end
            if (!err && entry_known[bank][entry] &&
                o_fill_data[bank] != entry_expect[bank][entry].beats[o_fill_beat[bank]]) begin
              fail($sformatf(
                   "bank %0d entry %0d line %h beat %0d data",
                   bank,
                   entry,
                   entry_addr[bank][entry],
                   o_fill_beat[bank]
                   ));
            end
            read_errors += int'(err && o_fill_beat[bank]);
            entry_beats[bank][entry]++;
            if (entry_beats[bank][entry] == 2) begin
              entry_busy[bank][entry] = 1'b0;
              line_reads[entry_addr[bank][entry]]--;
              read_err_of_id[port].delete(id);
              reads_done++;
            end
          end
        end
        if (wb_outstanding[bank] != 0 && !o_wb_busy[bank]) begin
          fail($sformatf(
               "bank %0d shows no busy writeback with %0d unanswered", bank, wb_outstanding[bank]));
        end
      end
      if (o_err_valid) begin
        automatic int index[$] = failed_writes.find_first_index(a) with (a == o_err.addr);
        if (o_err.kind != ERR_MEM_WRITE || index.size() == 0) begin
          fail($sformatf("unexpected error report %s %h", o_err.kind.name(), o_err.addr));
        end else begin
          failed_writes.delete(index[0]);
        end
      end
    end
  end

  // Bank models: drive reads, writeback slots, data and commits at the falling edge
  always @(negedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      i_rd_valid[bank] = 1'b0;
      i_wb_slot_alloc[bank] = 1'b0;
      i_wbd_valid[bank] = 1'b0;
      i_wb_commit_valid[bank] = 1'b0;
      i_fill_ready[bank] = $urandom_range(0, 4) != 0;
      if (i_rst_n && traffic_on) begin
        drive_bank(bank);
      end
    end
  end

  task automatic drive_bank(int bank);
    // Issue a refill into a free entry
    if ($urandom_range(0, 2) == 0) begin
      automatic int entry = $urandom_range(0, TRK_ENTRIES - 1);
      automatic line_addr_t addr = bank_line(bank, $urandom_range(0, LINES_PER_BANK - 1));
      if (!entry_busy[bank][entry] && line_reads[addr] == 0) begin
        i_rd_valid[bank] = 1'b1;
        i_rd_entry[bank] = trk_id_t'(entry);
        i_rd_addr[bank] = addr;
        i_rd_part[bank] = part_t'(bank);
        entry_busy[bank][entry] = 1'b1;
        entry_addr[bank][entry] = addr;
        entry_expect[bank][entry] = golden[addr];
        entry_known[bank][entry] = golden_known[addr];
        entry_beats[bank][entry] = 0;
        line_reads[addr]++;
        reads_issued++;
        raw_waits += int'(line_writes[addr] != 0);
      end
    end

    // Take a writeback slot
    if (o_wb_slot_avail[bank] && $urandom_range(0, 3) == 0) begin
      automatic int slot = int'(o_wb_slot_id[bank]);
      if (wb_state[bank][slot] != WB_IDLE) begin
        fail($sformatf("bank %0d offered busy slot %0d", bank, slot));
      end
      i_wb_slot_alloc[bank] = 1'b1;
      wb_state[bank][slot] = WB_FILLING;
      wb_beats_sent[bank][slot] = 0;
      wb_alloc_cycle[bank][slot] = cycle;
      wb_data[bank][slot].beats[0] = random_beat();
      wb_data[bank][slot].beats[1] = random_beat();
    end

    // Send one data beat of a filling slot, then commit it
    begin
      automatic int slot = $urandom_range(0, WB_BUF_LINES - 1);
      if (wb_state[bank][slot] == WB_FILLING && wb_beats_sent[bank][slot] < 2 &&
            wb_alloc_cycle[bank][slot] < cycle) begin
        i_wbd_valid[bank] = 1'b1;
        i_wbd_slot[bank]  = WB_SLOT_WIDTH'(slot);
        i_wbd_beat[bank]  = wb_beats_sent[bank][slot][0];
        i_wbd_data[bank]  = wb_data[bank][slot].beats[wb_beats_sent[bank][slot]];
        wb_beats_sent[bank][slot]++;
      end
    end
    begin
      automatic int slot = $urandom_range(0, WB_BUF_LINES - 1);
      automatic line_addr_t addr = bank_line(bank, $urandom_range(0, LINES_PER_BANK - 1));
      if (wb_state[bank][slot] == WB_FILLING && wb_beats_sent[bank][slot] == 2 &&
            line_reads[addr] == 0 && $urandom_range(
              0, 1
          ) == 0) begin
        i_wb_commit_valid[bank] = 1'b1;
        i_wb_commit_slot[bank]  = WB_SLOT_WIDTH'(slot);
        i_wb_commit_drop[bank]  = $urandom_range(0, 9) == 0;
        i_wb_commit_addr[bank]  = addr;
        i_wb_commit_part[bank]  = part_t'(bank);
        if (i_wb_commit_drop[bank]) begin
          wb_state[bank][slot] = WB_IDLE;
          drops++;
        end else begin
          serial++;
          wb_state[bank][slot]  = WB_WAITING;
          wb_addr[bank][slot]   = addr;
          wb_serial[bank][slot] = serial;
          waw_chains += int'(line_writes[addr] != 0);
          line_writes[addr]++;
          wb_outstanding[bank]++;
          golden[addr] = wb_data[bank][slot];
          golden_known[addr] = 1'b1;
          golden_writer[addr] = serial;
        end
      end
    end
  endtask

  function automatic void clear_models();
    for (int port = 0; port < NUM_MEM_PORTS; port++) begin
      rd_pending[port].delete();
      aw_q[port].delete();
      w_q[port].delete();
      b_pending[port].delete();
      read_err_of_id[port].delete();
      r_active[port] = -1;
      b_active[port] = -1;
      r_beat[port] = 0;
      rready_low_run[port] = 0;
      last_r_order[port] = 0;
      ar_order[port] = 0;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wb_outstanding[bank] = 0;
      for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
        entry_busy[bank][entry] = 1'b0;
      end
      for (int slot = 0; slot < WB_BUF_LINES; slot++) begin
        wb_state[bank][slot] = WB_IDLE;
      end
    end
    failed_writes.delete();
    reset_golden();
  endfunction

  function automatic logic models_idle();
    for (int port = 0; port < NUM_MEM_PORTS; port++) begin
      if (rd_pending[port].size() != 0 || b_pending[port].size() != 0) begin
        return 1'b0;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < TRK_ENTRIES; entry++) begin
        if (entry_busy[bank][entry]) begin
          return 1'b0;
        end
      end
      if (wb_outstanding[bank] != 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Drain every writeback slot the bank models hold
  task automatic drain();
    int waited = 0;
    traffic_on = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int slot = 0; slot < WB_BUF_LINES; slot++) begin
        if (wb_state[bank][slot] == WB_FILLING) begin
          @(negedge i_clk);
          #1;
          for (int beat = wb_beats_sent[bank][slot]; beat < 2; beat++) begin
            i_wbd_valid[bank] = 1'b1;
            i_wbd_slot[bank]  = WB_SLOT_WIDTH'(slot);
            i_wbd_beat[bank]  = beat[0];
            i_wbd_data[bank]  = wb_data[bank][slot].beats[beat];
            @(negedge i_clk);
            #1;
          end
          i_wb_commit_valid[bank] = 1'b1;
          i_wb_commit_slot[bank] = WB_SLOT_WIDTH'(slot);
          i_wb_commit_drop[bank] = 1'b1;
          wb_state[bank][slot] = WB_IDLE;
          @(negedge i_clk);
        end
      end
    end
    while (!models_idle() && waited < 5000) begin
      @(posedge i_clk);
      waited++;
    end
    repeat (10) @(posedge i_clk);
    if (!models_idle()) begin
      fail("traffic did not drain");
    end
  endtask

  task automatic check_memory(string phase);
    int checked = 0;
    foreach (golden[addr]) begin
      if (golden_known[addr]) begin
        checked++;
        if (memory_line(addr) != golden[addr]) begin
          fail($sformatf("%s: memory line %h holds an older write", phase, addr));
        end
      end
    end
    if (o_wb_busy != '0) begin
      fail($sformatf("%s: writeback busy %b after drain", phase, o_wb_busy));
    end
    if (failed_writes.size() != 0) begin
      fail($sformatf("%s: %0d write errors never reported", phase, failed_writes.size()));
    end
    $display("[%0d] %s: %0d lines match memory", cycle, phase, checked);
  endtask

  task automatic report();
    $display(
        "[%0d] reads %0d issued %0d done (%0d with error), writes %0d done (%0d with error), %0d dropped",
        cycle, reads_issued, reads_done, read_errors, writes_done, write_errors, drops);
    $display(
        "[%0d] %0d reads returned out of order, %0d reads behind a buffered write, %0d writes behind a write",
        cycle, out_of_order, raw_waits, waw_chains);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      $display("[%0d] bank %0d: %0d reads and %0d writes granted", cycle, bank, ar_grants[bank],
               aw_grants[bank]);
    end
  endtask

  initial begin
    cycle = 0;
    cycles_out_of_reset = 0;
    errors = 0;
    serial = 0;
    traffic_on = 1'b0;
    i_rst_n = 1'b0;
    i_rd_valid = '0;
    i_rd_entry = '0;
    i_rd_addr = '0;
    i_rd_part = '0;
    i_fill_ready = '0;
    i_wb_slot_alloc = '0;
    i_wbd_valid = '0;
    i_wbd_slot = '0;
    i_wbd_beat = '0;
    i_wbd_data = '0;
    i_wb_commit_valid = '0;
    i_wb_commit_slot = '0;
    i_wb_commit_drop = '0;
    i_wb_commit_addr = '0;
    i_wb_commit_part = '0;
    i_mem_rvalid = '0;
    i_mem_rid = '0;
    i_mem_rdata = '0;
    i_mem_rresp = '0;
    i_mem_rlast = '0;
    i_mem_bvalid = '0;
    i_mem_bid = '0;
    i_mem_bresp = '0;
    clear_models();
    $display("mem_if: start, %0d banks on %0d ports, %0d lines per bank", NUM_BANKS, NUM_MEM_PORTS,
             LINES_PER_BANK);
    repeat (5) @(negedge i_clk);
    if (o_mem_arvalid != '0 || o_mem_awvalid != '0 || o_mem_wvalid != '0 ||
        o_mem_rready != '0 || o_mem_bready != '0) begin
      fail("AXI handshake signals active in reset");
    end

    // Random traffic with a read in the first cycle out of reset
    i_rst_n = 1'b1;
    traffic_on = 1'b1;
    $display("[%0d] traffic: random reads and writebacks for %0d cycles", cycle, TRAFFIC_CYCLES);
    repeat (TRAFFIC_CYCLES) @(posedge i_clk);
    drain();
    check_memory("traffic");
    report();

    // Reset in mid-traffic, then traffic again from the first cycle
    $display("[%0d] reset: in mid-traffic", cycle);
    traffic_on = 1'b1;
    repeat (700) @(posedge i_clk);
    @(negedge i_clk);
    i_rst_n = 1'b0;
    traffic_on = 1'b0;
    repeat (4) @(negedge i_clk);
    if (o_mem_arvalid != '0 || o_mem_awvalid != '0 || o_mem_wvalid != '0 || o_fill_valid != '0 ||
        o_wb_busy != '0 || o_err_valid) begin
      fail("outputs active in reset");
    end
    clear_models();
    #1;
    i_rst_n = 1'b1;
    traffic_on = 1'b1;
    i_rd_valid[0] = 1'b1;
    i_rd_entry[0] = '0;
    i_rd_addr[0] = bank_line(0, 0);
    entry_busy[0][0] = 1'b1;
    entry_addr[0][0] = bank_line(0, 0);
    entry_expect[0][0] = golden[bank_line(0, 0)];
    entry_known[0][0] = 1'b1;
    entry_beats[0][0] = 0;
    line_reads[bank_line(0, 0)]++;
    reads_issued++;
    repeat (3000) @(posedge i_clk);
    drain();
    check_memory("after reset");
    report();

    if (out_of_order == 0 || raw_waits == 0 || waw_chains == 0 || read_errors == 0 ||
        write_errors == 0) begin
      fail("traffic missed out-of-order returns, same-line ordering or error responses");
    end
    if (errors == 0) begin
      $display("mem_if: TEST PASSED");
    end else begin
      $display("mem_if: TEST FAILED with %0d errors", errors);
      $fatal(1, "mem_if failed");
    end
    $finish;
  end

endmodule
