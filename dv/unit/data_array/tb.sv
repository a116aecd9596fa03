// Data array unit testbench

module tb;
  import gw_pkg::*;

  localparam int SETS = 128;
  localparam int CMD_DEPTH = 8;
  localparam int CMD_FREE_WIDTH = 4;
  localparam int ROWS = SETS * WAYS * BEATS_PER_LINE;
  localparam int MACRO_ROWS = 2048;
  localparam int TILES = ROWS / MACRO_ROWS;
  localparam int LB_ROWS = TRK_ENTRIES * BEATS_PER_LINE;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RANDOM_COMMANDS = 3000;
  localparam int SOURCES = 3;
  localparam int SRC_FILL = 0;
  localparam int SRC_SNP = 1;
  localparam int SRC_PUTM = 2;

  // Expected error of a beat read from the array
  typedef enum int {
    INJ_NONE,
    INJ_SINGLE,
    INJ_DOUBLE
  } inject_e;

  // Destination of an output beat
  typedef enum int {
    DEST_RSP,
    DEST_WB,
    DEST_IO
  } dest_e;

  // An I/O beat names its entry in the slot field
  typedef struct {
    dest_e dest;
    int slot;
    logic beat;
    beat_t data;
    logic err;
    logic data_known;
  } exp_beat_t;

  typedef struct {
    trk_id_t entry;
    logic beat;
  } fetch_t;

  typedef struct {
    trk_id_t entry;
    data_cmd_e kind;
    logic err;
  } exp_done_t;

  typedef struct {
    err_kind_e kind;
    line_addr_t addr;
  } exp_err_t;

  typedef struct {
    trk_id_t entry;
    logic beat;
    beat_t data;
  } lb_beat_t;

  // An atomic carries its fields, and a command may skip the tracker's
  // hold behind a merge to test the data array's own interlock
  typedef struct {
    data_cmd_t cmd;
    inject_e inj[2];
    atomic_t at;
    logic no_hold;
  } queued_cmd_t;

  // Atomic as the testbench saw it, with the location's old and new values
  typedef struct {
    logic performed;
    logic sent;
    logic [63:0] old_value;
    logic [63:0] new_value;
  } at_result_t;

  logic i_clk;
  logic i_rst_n;

  logic i_cmd_valid;
  data_cmd_t i_cmd;
  logic [CMD_FREE_WIDTH-1:0] o_cmd_free;
  atomic_t [AT_SLOTS-1:0] at_fields;
  logic [AT_SLOTS-1:0] at_ready;
  logic [SOURCES-1:0] lb_valid;
  trk_id_t lb_entry[SOURCES];
  logic lb_beat[SOURCES];
  beat_t lb_data[SOURCES];
  logic [SOURCES-1:0] lb_ready;
  logic o_rsp_wr_valid;
  logic [RSP_SLOT_WIDTH-1:0] o_rsp_wr_slot;
  logic o_rsp_wr_beat;
  beat_t o_rsp_wr_data;
  logic o_rsp_wr_err;
  logic o_wbd_valid;
  logic [WB_SLOT_WIDTH-1:0] o_wbd_slot;
  logic o_wbd_beat;
  beat_t o_wbd_data;
  logic o_io_rd_valid;
  trk_id_t o_io_rd_entry;
  logic o_io_rd_beat;
  beat_t o_io_rd_data;
  logic o_io_rd_err;
  logic o_io_wd_req_valid;
  trk_id_t o_io_wd_req_entry;
  logic o_io_wd_req_beat;
  beat_t i_io_wd_data;
  beat_strb_t i_io_wd_strb;
  logic o_done_valid;
  trk_id_t o_done_entry;
  data_cmd_e o_done_kind;
  logic o_done_err;
  logic o_err_valid;
  err_evt_t o_err;

  gw_data_array #(
    .SETS(SETS),
    .CMD_DEPTH(CMD_DEPTH),
    .CMD_FREE_WIDTH(CMD_FREE_WIDTH)
  ) dut (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_cmd_valid    (i_cmd_valid),
    .i_cmd          (i_cmd),
    .o_cmd_free     (o_cmd_free),
    .i_at_fields    (at_fields),
    .i_at_ready     (at_ready),
    .i_lb_fill_valid(lb_valid[SRC_FILL]),
    .i_lb_fill_entry(lb_entry[SRC_FILL]),
    .i_lb_fill_beat (lb_beat[SRC_FILL]),
    .i_lb_fill_data (lb_data[SRC_FILL]),
    .o_lb_fill_ready(lb_ready[SRC_FILL]),
    .i_lb_snp_valid (lb_valid[SRC_SNP]),
    .i_lb_snp_entry (lb_entry[SRC_SNP]),
    .i_lb_snp_beat  (lb_beat[SRC_SNP]),
    .i_lb_snp_data  (lb_data[SRC_SNP]),
    .o_lb_snp_ready (lb_ready[SRC_SNP]),
    .i_lb_putm_valid(lb_valid[SRC_PUTM]),
    .i_lb_putm_entry(lb_entry[SRC_PUTM]),
    .i_lb_putm_beat (lb_beat[SRC_PUTM]),
    .i_lb_putm_data (lb_data[SRC_PUTM]),
    .o_lb_putm_ready(lb_ready[SRC_PUTM]),
    .o_rsp_wr_valid (o_rsp_wr_valid),
    .o_rsp_wr_slot  (o_rsp_wr_slot),
    .o_rsp_wr_beat  (o_rsp_wr_beat),
    .o_rsp_wr_data  (o_rsp_wr_data),
    .o_rsp_wr_err   (o_rsp_wr_err),
    .o_wbd_valid    (o_wbd_valid),
    .o_wbd_slot     (o_wbd_slot),
    .o_wbd_beat     (o_wbd_beat),
    .o_wbd_data     (o_wbd_data),
    .o_io_rd_valid  (o_io_rd_valid),
    .o_io_rd_entry  (o_io_rd_entry),
    .o_io_rd_beat   (o_io_rd_beat),
    .o_io_rd_data   (o_io_rd_data),
    .o_io_rd_err    (o_io_rd_err),
    .o_io_wd_req_valid(o_io_wd_req_valid),
    .o_io_wd_req_entry(o_io_wd_req_entry),
    .o_io_wd_req_beat(o_io_wd_req_beat),
    .i_io_wd_data   (i_io_wd_data),
    .i_io_wd_strb   (i_io_wd_strb),
    .o_done_valid   (o_done_valid),
    .o_done_entry   (o_done_entry),
    .o_done_kind    (o_done_kind),
    .o_done_err     (o_done_err),
    .o_err_valid    (o_err_valid),
    .o_err          (o_err)
  );

  // Reference state
  beat_t ref_array[int];
  beat_t ref_lb[LB_ROWS];
  int lb_pending[TRK_ENTRIES];
  int lb_refs[TRK_ENTRIES];
  logic lb_loaded[TRK_ENTRIES];
  inject_e row_inject[int];
  lb_beat_t src_q[SOURCES][$];
  queued_cmd_t cmd_q[$];
  exp_beat_t exp_beats[$];
  exp_done_t exp_done[$];
  exp_err_t exp_errs[$];

  // Port write data per entry, words that decode as uncorrectable per row,
  // and array lines with a merged write still to come
  beat_t port_data[TRK_ENTRIES][2];
  beat_strb_t port_strb[TRK_ENTRIES][2];
  int port_refs[TRK_ENTRIES];
  logic [WORDS_PER_BEAT-1:0] ref_double[int];
  fetch_t exp_fetch[$];
  int late_lines[$];

  // Operand store: slots in use, in the order their atomics complete, and
  // the cycle each slot turns ready
  logic [AT_SLOTS-1:0] slot_busy;
  int slot_order[$];
  int slot_ready_cycle[AT_SLOTS];
  at_result_t at_results[$];
  int atomics_sent;
  int atomics_done;
  int last_slot;

  int cycle;
  int errors;
  int beats_checked;
  int dones_checked;
  int errs_checked;
  int scrub_writes;
  int scrubs_skipped;
  int io_beats_checked;
  int fetches_checked;
  int merge_writes;
  int copies_sent;
  int copies_done;
  int copy_hold_cycles;
  int last_done_cycle;
  int first_io_cycle;
  int first_wb_cycle;
  int contention_cycles;
  int last_push_cycle;
  int first_beat_cycle;
  bit measure_latency;
  string test_name;
  bit quiet_lb;

  // Clock and watchdog
  initial i_clk = 1'b0;
  always #5 i_clk = !i_clk;

  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  function automatic int row_of(data_cmd_t c, int beat);
    return (int'(c.set) * WAYS + int'(c.way)) * BEATS_PER_LINE + beat;
  endfunction

  // A copy reads its source way and writes its own way
  function automatic int read_row_of(data_cmd_t c, int beat);
    if (c.kind == DC_COPY) begin
      return (int'(c.set) * WAYS + int'(c.src_way)) * BEATS_PER_LINE + beat;
    end
    return row_of(c, beat);
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int i = 0; i < BEAT_WIDTH / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic logic reads_lb(data_cmd_e kind);
    return kind inside {DC_FILL, DC_WRITE, DC_LB_RSP, DC_LB_WB, DC_LB_IO, DC_WRITE_IO, DC_MERGE_LB,
                        DC_ATOMIC_LB};
  endfunction

  function automatic logic reads_array(data_cmd_e kind);
    return kind inside {DC_READ_RSP, DC_READ_WB, DC_READ_IO, DC_MERGE, DC_COPY, DC_ATOMIC};
  endfunction

  function automatic logic is_atomic(data_cmd_e kind);
    return kind inside {DC_ATOMIC, DC_ATOMIC_LB};
  endfunction

  function automatic logic from_port(data_cmd_e kind);
    return kind inside {DC_IO_WRITE, DC_IO_WB, DC_MERGE, DC_MERGE_LB};
  endfunction

  function automatic logic writes_merged(data_cmd_e kind);
    return kind inside {DC_IO_WRITE, DC_MERGE, DC_MERGE_LB, DC_COPY};
  endfunction

  function automatic logic touches_array(data_cmd_e kind);
    return reads_array(kind) || writes_merged(kind) || is_atomic(kind) ||
        kind inside {DC_FILL, DC_WRITE, DC_WRITE_IO};
  endfunction

  // Read and write the location of an atomic in a line, little-endian
  function automatic logic [63:0] get_location(beat_t beat0, beat_t beat1, atomic_t at);
    logic [LINE_WIDTH-1:0] line = {beat1, beat0};
    logic [63:0] value = '0;
    int bytes = (at.size == AT_SIZE_8) ? 8 : 4;
    for (int i = 0; i < bytes; i++) begin
      value[i*8+:8] = line[(int'(at.offset) + i)*8+:8];
    end
    return value;
  endfunction

  function automatic logic [LINE_WIDTH-1:0] put_location(beat_t beat0, beat_t beat1, atomic_t at,
                                                         logic [63:0] value);
    logic [LINE_WIDTH-1:0] line = {beat1, beat0};
    int bytes = (at.size == AT_SIZE_8) ? 8 : 4;
    for (int i = 0; i < bytes; i++) begin
      line[(int'(at.offset) + i)*8+:8] = value[i*8+:8];
    end
    return line;
  endfunction

  // Work out the new value of a location on sign-extended values of its size
  function automatic logic [63:0] atomic_value(atomic_t at, logic [63:0] old_value);
    longint unsigned mask = (at.size == AT_SIZE_8) ? 64'hffff_ffff_ffff_ffff : 64'hffff_ffff;
    longint unsigned a = old_value & mask;
    longint unsigned b = at.operand & mask;
    longint sa = (at.size == AT_SIZE_8) ? longint'(a) : longint'(int'(a[31:0]));
    longint sb = (at.size == AT_SIZE_8) ? longint'(b) : longint'(int'(b[31:0]));
    longint unsigned result;
    case (at.op)
      AT_ADD:  result = a + b;
      AT_CLR:  result = a & ~b;
      AT_EOR:  result = a ^ b;
      AT_SET:  result = a | b;
      AT_SMAX: result = (sa >= sb) ? a : b;
      AT_SMIN: result = (sa <= sb) ? a : b;
      AT_UMAX: result = (a >= b) ? a : b;
      AT_UMIN: result = (a <= b) ? a : b;
      AT_SWAP: result = b;
      AT_CAS:  result = (a == (at.compare & mask)) ? b : a;
      default: $fatal(1, "testbench atomic with op %0d", at.op);
    endcase
    return result & mask;
  endfunction

  function automatic int line_of(data_cmd_t c);
    return int'(c.set) * WAYS + int'(c.way);
  endfunction

  function automatic int read_line_of(data_cmd_t c);
    return read_row_of(c, 0) / BEATS_PER_LINE;
  endfunction

  function automatic logic [WORDS_PER_BEAT-1:0] row_double(int row);
    return ref_double.exists(row) ? ref_double[row] : '0;
  endfunction

  // Take strobed bytes from the port and the rest from the base
  function automatic beat_t merge_bytes(beat_t base, beat_t port, beat_strb_t strb);
    beat_t merged;
    for (int b = 0; b < BEAT_STRB_WIDTH; b++) begin
      merged[b*8+:8] = strb[b] ? port[b*8+:8] : base[b*8+:8];
    end
    return merged;
  endfunction

  function automatic logic [WORDS_PER_BEAT-1:0] full_words(beat_strb_t strb);
    logic [WORDS_PER_BEAT-1:0] full;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      full[w] = &strb[w*8+:8];
    end
    return full;
  endfunction

  // Encode one word with Hamming bits over the positions that are not powers
  // of two and the overall parity on top
  function automatic logic [DATA_CHECK_WIDTH-1:0] word_code(logic [63:0] data);
    logic [DATA_CHECK_WIDTH-2:0] parity = '0;
    int position = 1;
    for (int i = 0; i < 64; i++) begin
      while ((position & (position - 1)) == 0) position++;
      for (int p = 0; p < DATA_CHECK_WIDTH - 1; p++) begin
        if (((position >> p) & 1) != 0) parity[p] ^= data[i];
      end
      position++;
    end
    return {^{data, parity}, parity};
  endfunction

  // Check bits a beat is stored with, poisoned words flipped in bits 0 and 1
  function automatic logic [BEAT_CHECK_WIDTH-1:0] beat_code(beat_t data,
                                                            logic [WORDS_PER_BEAT-1:0] poison);
    logic [BEAT_CHECK_WIDTH-1:0] code;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      code[w*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH] = word_code(data[w*64+:64] ^ (poison[w] ? 64'h3 : 64'h0));
    end
    return code;
  endfunction

  function automatic beat_strb_t random_strb(int mode);
    beat_strb_t strb;
    strb = beat_strb_t'($urandom);
    // Mode 1: whole words, mode 2: sparse bytes, mode 3: all ones
    if (mode == 1) begin
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        strb[w*8+:8] = {8{strb[w*8]}};
      end
    end else if (mode == 2) begin
      strb = strb & beat_strb_t'($urandom) & beat_strb_t'($urandom);
    end else if (mode == 3) begin
      strb = '1;
    end
    return strb;
  endfunction

  // Macro access by row for error injection. The RAM wrapper builds a group
  // of 2048 data rows from 256-row macros and its check bits from one
  // 2048-row macro, so each access is steered to the macro holding the row.
  localparam int DATA_MACRO_ROWS = 256;
  localparam int DATA_MACROS = MACRO_ROWS / DATA_MACRO_ROWS;

  typedef enum int {
    ACCESS_PEEK,
    ACCESS_FLIP_DATA,
    ACCESS_FLIP_CHECK
  } access_e;

  event access_event;
  access_e access_op;
  int access_row;
  int access_bit;
  beat_t access_data;
  logic [BEAT_CHECK_WIDTH-1:0] access_check;

  for (genvar t = 0; t < TILES; t++) begin : g_access
    for (genvar m = 0; m < DATA_MACROS; m++) begin : g_data
      always @(access_event) begin
        if (access_row / MACRO_ROWS == t && access_row % MACRO_ROWS / DATA_MACRO_ROWS == m) begin
          if (access_op == ACCESS_FLIP_DATA) begin
            dut.g_tile[t].u_data.g_macro.g_depth[m].g_width[0].g_cell.u_macro.mem[
                access_row % DATA_MACRO_ROWS][access_bit] =
                !dut.g_tile[t].u_data.g_macro.g_depth[m].g_width[0].g_cell.u_macro.mem[
                access_row % DATA_MACRO_ROWS][access_bit];
          end
          access_data =
              dut.g_tile[t].u_data.g_macro.g_depth[m].g_width[0].g_cell.u_macro.mem[
              access_row % DATA_MACRO_ROWS];
        end
      end
    end
    always @(access_event) begin
      if (access_row / MACRO_ROWS == t) begin
        if (access_op == ACCESS_FLIP_CHECK) begin
          dut.g_tile[t].u_check.g_macro.g_depth[0].g_width[0].g_cell.u_macro.mem[
              access_row % MACRO_ROWS][access_bit] =
              !dut.g_tile[t].u_check.g_macro.g_depth[0].g_width[0].g_cell.u_macro.mem[
              access_row % MACRO_ROWS][access_bit];
        end
        access_check = BEAT_CHECK_WIDTH'(
            dut.g_tile[t].u_check.g_macro.g_depth[0].g_width[0].g_cell.u_macro.mem[
            access_row % MACRO_ROWS]);
      end
    end
  end

  task automatic macro_access(access_e op, int row, int bit_index);
    access_op  = op;
    access_row = row;
    access_bit = bit_index;
    ->access_event;
    #1;
  endtask

  task automatic peek(int row, output beat_t data, output logic [BEAT_CHECK_WIDTH-1:0] check);
    macro_access(ACCESS_PEEK, row, 0);
    data  = access_data;
    check = access_check;
  endtask

  task automatic flip_data(int row, int bit_index);
    macro_access(ACCESS_FLIP_DATA, row, bit_index);
  endtask

  task automatic flip_check(int row, int bit_index);
    macro_access(ACCESS_FLIP_CHECK, row, bit_index);
  endtask

  // Drive line buffer sources at the falling edge
  always @(negedge i_clk) begin
    for (int s = 0; s < SOURCES; s++) begin
      if (!lb_valid[s] && src_q[s].size() != 0 && i_rst_n && ($urandom_range(0, 3) != 0 || quiet_lb))
      begin
        lb_valid[s] = 1'b1;
        lb_entry[s] = src_q[s][0].entry;
        lb_beat[s]  = src_q[s][0].beat;
        lb_data[s]  = src_q[s][0].data;
      end
    end
  end

  // Accept line buffer beats and check the write priority
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (&lb_valid) begin
        contention_cycles++;
      end
      if (lb_ready[SRC_FILL] !== 1'b1 ||
          lb_ready[SRC_SNP] !== !lb_valid[SRC_FILL] ||
          lb_ready[SRC_PUTM] !== !(lb_valid[SRC_FILL] || lb_valid[SRC_SNP])) begin
        errors++;
        $error("line buffer ready %b against valid %b breaks the priority", lb_ready, lb_valid);
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (lb_valid[s] && lb_ready[s]) begin
          ref_lb[{lb_entry[s], lb_beat[s]}] = lb_data[s];
          lb_pending[lb_entry[s]]--;
          void'(src_q[s].pop_front());
          lb_valid[s] <= 1'b0;
        end
      end
    end
  end

  // Answer each port fetch exactly two cycles later, with noise in every
  // other cycle
  logic fetch_valid_d1;
  logic fetch_valid_d2;
  fetch_t fetch_d1;
  fetch_t fetch_d2;

  always @(posedge i_clk) begin
    fetch_valid_d1 <= i_rst_n && o_io_wd_req_valid;
    fetch_d1.entry <= o_io_wd_req_entry;
    fetch_d1.beat  <= o_io_wd_req_beat;
    fetch_valid_d2 <= fetch_valid_d1;
    fetch_d2       <= fetch_d1;
  end

  always @(negedge i_clk) begin
    if (fetch_valid_d2) begin
      i_io_wd_data = port_data[fetch_d2.entry][fetch_d2.beat];
      i_io_wd_strb = port_strb[fetch_d2.entry][fetch_d2.beat];
    end else begin
      i_io_wd_data = random_beat();
      i_io_wd_strb = beat_strb_t'($urandom);
    end
  end

  // Check fetches against the commands
  always @(posedge i_clk) begin
    if (i_rst_n && o_io_wd_req_valid) begin
      if (exp_fetch.size() == 0) begin
        errors++;
        $error("unexpected port fetch for entry %0d beat %0d", o_io_wd_req_entry, o_io_wd_req_beat);
      end else begin
        fetch_t f;
        f = exp_fetch.pop_front();
        if (f.entry != o_io_wd_req_entry || f.beat != o_io_wd_req_beat) begin
          errors++;
          $error("port fetch entry %0d beat %0d, expected entry %0d beat %0d", o_io_wd_req_entry,
                 o_io_wd_req_beat, f.entry, f.beat);
        end
        fetches_checked++;
      end
    end
  end

  // Give an entry a line of port write data
  task automatic load_port(trk_id_t entry, beat_strb_t strb0, beat_strb_t strb1);
    port_data[entry][0] = random_beat();
    port_data[entry][1] = random_beat();
    port_strb[entry][0] = strb0;
    port_strb[entry][1] = strb1;
  endtask

  // Queue a line into the line buffer through one source
  task automatic load_line(trk_id_t entry, int source);
    lb_beat_t b;
    lb_pending[entry] += 2;
    lb_loaded[entry] = 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      b.entry = entry;
      b.beat  = beat[0];
      b.data  = random_beat();
      src_q[source].push_back(b);
    end
  endtask

  // Reuse a loaded line or load one into an idle entry
  task automatic reuse_or_load_line(int entry);
    if (!lb_loaded[entry] || (lb_refs[entry] == 0 && $urandom_range(0, 1) == 0)) begin
      while (lb_refs[entry] != 0 || lb_pending[entry] != 0) begin
        @(posedge i_clk);
      end
      load_line(trk_id_t'(entry), $urandom_range(0, SOURCES - 1));
    end
  endtask

  // Work out the outputs of a command as it enters the queue
  function automatic void expect_command(queued_cmd_t q);
    data_cmd_t c = q.cmd;
    logic any_double = 1'b0;
    logic any_poison = 1'b0;
    logic io_err = c.io_err && c.kind inside {DC_READ_IO, DC_LB_IO, DC_WRITE_IO};
    // An error-only answer from the line buffer sends zeros with the flag
    logic zero_rsp = c.io_err && c.kind == DC_LB_RSP;
    beat_t read_data[2];
    logic [WORDS_PER_BEAT-1:0] read_double[2];
    logic atomic_clean_err = 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      int row = row_of(c, beat);
      int rd_row = read_row_of(c, beat);
      beat_t data = '0;
      exp_beat_t e;
      logic double_err = 1'b0;
      logic data_known = 1'b1;
      logic [WORDS_PER_BEAT-1:0] base_double = '0;
      if (from_port(c.kind)) begin
        fetch_t f;
        f.entry = c.entry;
        f.beat = beat[0];
        exp_fetch.push_back(f);
      end
      if (reads_lb(c.kind)) begin
        data = ref_lb[{c.entry, beat[0]}];
      end else if (reads_array(c.kind)) begin
        inject_e inj = q.inj[beat];
        if (!ref_array.exists(rd_row)) begin
          $fatal(1, "testbench read row %0d before writing it", rd_row);
        end
        data = ref_array[rd_row];
        base_double = row_double(rd_row);
        if (base_double != '0) begin
          inj = INJ_DOUBLE;
        end else if (inj == INJ_DOUBLE) begin
          data_known = 1'b0;
        end
        if (inj != INJ_NONE) begin
          exp_err_t ee;
          ee.kind = (inj == INJ_DOUBLE) ? ERR_DATA_UNCORR : ERR_DATA_CORR;
          ee.addr = c.addr;
          exp_errs.push_back(ee);
          double_err = inj == INJ_DOUBLE;
        end
      end
      any_double |= double_err;
      read_data[beat] = data;
      read_double[beat] = base_double;
      if (is_atomic(c.kind) && double_err && !data_known) begin
        $fatal(1, "testbench gave an atomic a double-bit error it cannot place");
      end

      // Update the reference array
      if (c.kind inside {DC_FILL, DC_WRITE, DC_WRITE_IO}) begin
        ref_array[row] = data;
        ref_double.delete(row);
      end else if (writes_merged(c.kind)) begin
        beat_strb_t strb = (c.kind == DC_COPY) ? '0 : port_strb[c.entry][beat];
        logic [WORDS_PER_BEAT-1:0] poison = base_double & ~full_words(strb);
        if (!data_known) begin
          $fatal(1, "testbench merged over a double-bit error it cannot model");
        end
        ref_array[row] = merge_bytes(data, port_data[c.entry][beat], strb);
        any_poison |= poison != '0;
        if (poison != '0) begin
          ref_double[row] = poison;
        end else begin
          ref_double.delete(row);
        end
      end

      // Expect the output beat
      e.beat = beat[0];
      e.data = data;
      e.err = double_err;
      e.data_known = data_known;
      if (c.kind inside {DC_READ_RSP, DC_LB_RSP} || (c.kind == DC_FILL && c.rsp_en)) begin
        e.dest = DEST_RSP;
        e.slot = int'(c.rsp_slot);
        if (zero_rsp) begin
          e.data = '0;
          e.err = 1'b1;
        end
        exp_beats.push_back(e);
      end else if (c.kind inside {DC_READ_WB, DC_LB_WB, DC_IO_WB}) begin
        e.dest = DEST_WB;
        e.slot = int'(c.wb_slot);
        if (c.kind == DC_IO_WB) begin
          e.data = port_data[c.entry][beat];
        end
        exp_beats.push_back(e);
      end else if (c.kind inside {DC_READ_IO, DC_LB_IO, DC_WRITE_IO}) begin
        e.dest = DEST_IO;
        e.slot = int'(c.entry);
        e.err = double_err || io_err;
        if (io_err) begin
          e.data = '0;
          e.data_known = 1'b1;
        end
        exp_beats.push_back(e);
      end
    end
    begin
      exp_done_t d;
      d.entry = c.entry;
      d.kind = c.kind;
      d.err = from_port(c.kind) ? c.clean_base && any_poison : any_double || io_err;
      if (c.kind == DC_COPY) begin
        d.err = 1'b0;
        copies_sent++;
      end
      if (is_atomic(c.kind)) begin
        atomic_clean_err = expect_atomic(q, read_data, read_double);
        d.err = atomic_clean_err;
      end
      exp_done.push_back(d);
    end
    if (writes_merged(c.kind) && c.kind != DC_COPY) begin
      late_lines.push_back(line_of(c));
    end
  endfunction

  // Work out an atomic's answer and write from the beats it reads, and
  // return whether a clean base stops it
  function automatic logic expect_atomic(queued_cmd_t q, beat_t read_data[2],
                                         logic [WORDS_PER_BEAT-1:0] read_double[2]);
    data_cmd_t c = q.cmd;
    atomic_t at = q.at;
    int target = int'(at.offset[5]);
    int word = int'(at.offset[4:3]);
    logic clean_err = c.clean_base && (read_double[0] != '0 || read_double[1] != '0);
    logic fail = read_double[target][word];
    at_result_t r;
    logic [LINE_WIDTH-1:0] line;
    r.old_value = get_location(read_data[0], read_data[1], at);
    r.new_value = atomic_value(at, r.old_value);
    r.sent = !clean_err;
    r.performed = !clean_err && !fail;
    at_results.push_back(r);
    atomics_sent++;
    if (clean_err) begin
      return 1'b1;
    end
    line = r.performed ? put_location(read_data[0], read_data[1], at, r.new_value) :
        {read_data[1], read_data[0]};
    for (int beat = 0; beat < 2; beat++) begin
      exp_beat_t e;
      int row = row_of(c, beat);
      e.dest = DEST_RSP;
      e.slot = int'(c.rsp_slot);
      e.beat = beat[0];
      e.data = read_data[beat];
      e.err = fail;
      e.data_known = 1'b1;
      exp_beats.push_back(e);
      ref_array[row] = line[beat*BEAT_WIDTH+:BEAT_WIDTH];
      if (read_double[beat] != '0) begin
        ref_double[row] = read_double[beat];
      end else begin
        ref_double.delete(row);
      end
    end
    return 1'b0;
  endfunction

  // A command waits while a merged write to its line is still to come, as
  // the tracker holds it. Nothing waits for a copy, whose target the data
  // array itself keeps in order.
  function automatic logic line_free(data_cmd_t c);
    if (!touches_array(c.kind)) begin
      return 1'b1;
    end
    foreach (late_lines[i]) begin
      if (late_lines[i] == line_of(c) || late_lines[i] == read_line_of(c)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Drive commands at the falling edge once their line buffer data is in
  always @(negedge i_clk) begin
    i_cmd_valid = 1'b0;
    if (i_rst_n && cmd_q.size() != 0 && o_cmd_free != 0 &&
        (!reads_lb(cmd_q[0].cmd.kind) || lb_pending[cmd_q[0].cmd.entry] == 0) &&
        (cmd_q[0].no_hold || line_free(cmd_q[0].cmd))) begin
      queued_cmd_t q;
      q = cmd_q.pop_front();
      i_cmd_valid = 1'b1;
      i_cmd = q.cmd;
      expect_command(q);
      last_push_cycle = cycle;
    end
  end

  // Check response, writeback, completion and error outputs
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (o_rsp_wr_valid || o_wbd_valid || o_io_rd_valid) begin
        exp_beat_t e;
        dest_e dest;
        int slot;
        logic beat;
        beat_t data;
        logic err;
        if (o_rsp_wr_valid && measure_latency) begin
          first_beat_cycle = cycle;
          measure_latency  = 1'b0;
        end
        if (o_io_rd_valid && first_io_cycle < 0) begin
          first_io_cycle = cycle;
        end
        if (o_wbd_valid && first_wb_cycle < 0) begin
          first_wb_cycle = cycle;
        end
        if (o_rsp_wr_valid + o_wbd_valid + o_io_rd_valid > 1) begin
          errors++;
          $error("two output beats in one cycle");
        end
        if (o_io_rd_valid) begin
          dest = DEST_IO;
          slot = int'(o_io_rd_entry);
          beat = o_io_rd_beat;
          data = o_io_rd_data;
          err  = o_io_rd_err;
          io_beats_checked++;
        end else if (o_wbd_valid) begin
          dest = DEST_WB;
          slot = int'(o_wbd_slot);
          beat = o_wbd_beat;
          data = o_wbd_data;
          err  = 1'bx;
        end else begin
          dest = DEST_RSP;
          slot = int'(o_rsp_wr_slot);
          beat = o_rsp_wr_beat;
          data = o_rsp_wr_data;
          err  = o_rsp_wr_err;
        end
        if (exp_beats.size() == 0) begin
          errors++;
          $error("unexpected output beat");
        end else begin
          e = exp_beats.pop_front();
          if (e.dest != dest || e.slot != slot || e.beat != beat ||
              ((!e.err || e.data_known) && data != e.data) || (dest != DEST_WB && err != e.err)) begin
            errors++;
            $error("beat mismatch: %s slot %0d beat %0d err %0b, expected %s slot %0d beat %0d err %0b%s",
                   dest.name(), slot, beat, err, e.dest.name(), e.slot, e.beat, e.err,
                   data != e.data ? " (data differs)" : "");
          end
          beats_checked++;
        end
      end
      if (o_done_valid) begin
        exp_done_t d;
        if (exp_done.size() == 0) begin
          errors++;
          $error("unexpected completion");
        end else begin
          d = exp_done.pop_front();
          if (d.entry != o_done_entry || d.kind != o_done_kind || d.err != o_done_err) begin
            errors++;
            $error("completion mismatch: entry %0d kind %s err %0b, expected %0d %s %0b",
                   o_done_entry, o_done_kind.name(), o_done_err, d.entry, d.kind.name(), d.err);
          end
          lb_refs[o_done_entry]--;
          if (from_port(o_done_kind)) begin
            port_refs[o_done_entry]--;
          end
          if (is_atomic(o_done_kind)) begin
            free_slot();
            atomics_done++;
          end
          if (o_done_kind == DC_COPY) begin
            copies_done++;
          end else if (writes_merged(o_done_kind)) begin
            void'(late_lines.pop_front());
            merge_writes++;
          end
          last_done_cycle = cycle;
          dones_checked++;
        end
      end
      if (o_err_valid) begin
        exp_err_t ee;
        if (exp_errs.size() == 0) begin
          errors++;
          $error("unexpected error report %s", o_err.kind.name());
        end else begin
          ee = exp_errs.pop_front();
          if (ee.kind != o_err.kind || ee.addr != o_err.addr) begin
            errors++;
            $error("error report mismatch: %s %h, expected %s %h", o_err.kind.name(), o_err.addr,
                   ee.kind.name(), ee.addr);
          end
          errs_checked++;
        end
      end
      if (dut.scrub_write) begin
        scrub_writes++;
      end
      if (dut.head_hold && dut.u_queue.head_valid) begin
        copy_hold_cycles++;
      end
      if (dut.out_valid_r && dut.out_single_r && !dut.out_double_r && dut.younger_write) begin
        scrubs_skipped++;
      end
    end
  end

  // Queue one command
  task automatic send(data_cmd_e kind, int entry, int set, int way, int slot,
                      logic rsp_en = 1'b1, inject_e inj0 = INJ_NONE, inject_e inj1 = INJ_NONE,
                      logic io_err = 1'b0, logic clean_base = 1'b0);
    queued_cmd_t q;
    q.cmd = '0;
    q.cmd.kind = kind;
    q.cmd.entry = trk_id_t'(entry);
    q.cmd.set = MAX_SET_BITS'(set);
    q.cmd.way = WAY_ID_WIDTH'(way);
    q.cmd.rsp_en = rsp_en;
    q.cmd.rsp_slot = RSP_SLOT_WIDTH'(slot);
    q.cmd.wb_slot = WB_SLOT_WIDTH'(slot);
    q.cmd.addr = line_addr_t'({$urandom, $urandom});
    q.cmd.io_err = io_err;
    q.cmd.clean_base = clean_base;
    q.inj[0] = inj0;
    q.inj[1] = inj1;
    q.at = '0;
    q.no_hold = 1'b0;
    lb_refs[entry]++;
    if (from_port(kind)) begin
      port_refs[entry]++;
    end
    cmd_q.push_back(q);
  endtask

  task automatic wait_idle();
    int quiet = 0;
    while (quiet < 8) begin
      @(posedge i_clk);
      if (cmd_q.size() == 0 && exp_done.size() == 0 && !dut.mac_valid_r && !dut.sel_valid_r &&
          !dut.cor_valid_r && !dut.out_valid_r && !dut.wr_valid_r && src_q[0].size() == 0 &&
          src_q[1].size() == 0 && src_q[2].size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic check(logic ok, string what);
    if (!ok) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // Write a known line to set and way through the line buffer
  task automatic write_line(int entry, int set, int way);
    load_line(trk_id_t'(entry), $urandom_range(0, SOURCES - 1));
    send(DC_WRITE, entry, set, way, 0);
  endtask

  // Directed: every command kind and the idle latency
  task automatic test_kinds();
    $display("[%0d] kinds: every command kind", cycle);
    write_line(1, 3, 5);
    write_line(2, 70, 9);
    wait_idle();
    measure_latency = 1'b1;
    send(DC_READ_RSP, 3, 3, 5, 7);
    wait_idle();
    $display("[%0d] kinds: queue to first response beat %0d cycles", cycle,
             first_beat_cycle - last_push_cycle);
    check(first_beat_cycle - last_push_cycle == 5, "queue to first response beat is 5 cycles");
    send(DC_READ_WB, 4, 70, 9, 11);
    load_line(5, SRC_FILL);
    send(DC_FILL, 5, 12, 0, 2, 1'b1);
    load_line(6, SRC_FILL);
    send(DC_FILL, 6, 13, 15, 3, 1'b0);
    load_line(7, SRC_SNP);
    send(DC_LB_RSP, 7, 0, 0, 4);
    load_line(8, SRC_PUTM);
    send(DC_LB_WB, 8, 0, 0, 5);
    send(DC_READ_RSP, 9, 12, 0, 6);
    send(DC_READ_WB, 10, 13, 15, 8);
    wait_idle();
  endtask

  // Directed: write then read of one row back to back, both orders
  task automatic test_same_row();
    $display("[%0d] same row: back-to-back write and read", cycle);
    write_line(1, 40, 2);
    wait_idle();
    load_line(2, SRC_PUTM);
    wait_idle();
    send(DC_READ_RSP, 3, 40, 2, 1);
    send(DC_WRITE, 2, 40, 2, 0);
    send(DC_READ_WB, 4, 40, 2, 2);
    send(DC_READ_RSP, 5, 40, 2, 3);
    wait_idle();
  endtask

  // Directed: single and double-bit errors, with the scrub checked in the macro
  task automatic test_errors();
    int row;
    beat_t data;
    beat_t corrupted;
    logic [BEAT_CHECK_WIDTH-1:0] check_bits;
    logic [BEAT_CHECK_WIDTH-1:0] saved_check;

    $display("[%0d] errors: single-bit data error in beat 0", cycle);
    write_line(1, 20, 4);
    write_line(2, 100, 7);
    write_line(3, 21, 1);
    write_line(4, 22, 8);
    wait_idle();
    row = (20 * WAYS + 4) * 2;
    flip_data(row, 77);
    send(DC_READ_RSP, 5, 20, 4, 0, 1'b1, INJ_SINGLE, INJ_NONE);
    wait_idle();
    peek(row, data, check_bits);
    check(data == ref_array[row], "scrub rewrote the corrected data");
    send(DC_READ_RSP, 5, 20, 4, 0);
    wait_idle();

    $display("[%0d] errors: single-bit check error in beat 1 of the upper group", cycle);
    row = (100 * WAYS + 7) * 2 + 1;
    peek(row, data, saved_check);
    flip_check(row, 13);
    send(DC_READ_WB, 6, 100, 7, 1, 1'b1, INJ_NONE, INJ_SINGLE);
    wait_idle();
    peek(row, data, check_bits);
    check(check_bits == saved_check, "scrub rewrote the check bits");
    send(DC_READ_WB, 6, 100, 7, 1);
    wait_idle();

    $display("[%0d] errors: single-bit errors in both beats", cycle);
    row = (21 * WAYS + 1) * 2;
    flip_data(row, 3);
    flip_data(row + 1, 255);
    send(DC_READ_RSP, 7, 21, 1, 2, 1'b1, INJ_SINGLE, INJ_SINGLE);
    send(DC_READ_RSP, 8, 20, 4, 3);
    wait_idle();
    peek(row, data, check_bits);
    check(data == ref_array[row], "beat 0 scrubbed");
    peek(row + 1, data, check_bits);
    check(data == ref_array[row+1], "beat 1 scrubbed");

    $display("[%0d] errors: double-bit error leaves the row alone", cycle);
    row = (22 * WAYS + 8) * 2 + 1;
    flip_data(row, 64);
    flip_data(row, 100);
    peek(row, corrupted, saved_check);
    send(DC_READ_RSP, 9, 22, 8, 4, 1'b1, INJ_NONE, INJ_DOUBLE);
    send(DC_READ_WB, 10, 22, 8, 5, 1'b1, INJ_NONE, INJ_DOUBLE);
    wait_idle();
    peek(row, data, check_bits);
    check(data == corrupted && check_bits == saved_check, "double-bit row unchanged");

    $display("[%0d] errors: single and double in one beat is not scrubbed", cycle);
    flip_data(row, 5);
    peek(row, corrupted, saved_check);
    send(DC_READ_RSP, 11, 22, 8, 6, 1'b1, INJ_NONE, INJ_DOUBLE);
    wait_idle();
    peek(row, data, check_bits);
    check(data == corrupted, "mixed-error row unchanged");

    $display("[%0d] errors: rewrite right behind a corrected read skips the scrub", cycle);
    write_line(12, 30, 3);
    wait_idle();
    row = (30 * WAYS + 3) * 2;
    flip_data(row, 200);
    load_line(13, SRC_FILL);
    wait_idle();
    send(DC_READ_WB, 14, 30, 3, 7, 1'b1, INJ_SINGLE, INJ_NONE);
    send(DC_FILL, 13, 30, 3, 8, 1'b1);
    send(DC_READ_RSP, 15, 30, 3, 9);
    wait_idle();
    peek(row, data, check_bits);
    check(data == ref_array[row], "fill data survives the skipped scrub");
    check(scrubs_skipped == 1, "the scrub was skipped for the younger fill");

    $display("[%0d] errors: reads of one row issued before the scrub both correct", cycle);
    flip_data(row, 1);
    send(DC_READ_RSP, 16, 30, 3, 10, 1'b1, INJ_SINGLE, INJ_NONE);
    send(DC_READ_RSP, 17, 30, 3, 11, 1'b1, INJ_SINGLE, INJ_NONE);
    send(DC_READ_RSP, 18, 30, 3, 12);
    wait_idle();
    peek(row, data, check_bits);
    check(data == ref_array[row], "row scrubbed after repeated reads");
  endtask

  // Directed: all three line buffer sources at once
  task automatic test_contention();
    $display("[%0d] contention: three line buffer writers", cycle);
    quiet_lb = 1'b1;
    for (int i = 0; i < 4; i++) begin
      load_line(trk_id_t'(i), SRC_FILL);
      load_line(trk_id_t'(8 + i), SRC_SNP);
      load_line(trk_id_t'(16 + i), SRC_PUTM);
    end
    wait_idle();
    quiet_lb = 1'b0;
    check(contention_cycles > 0, "all three sources were valid together");
    for (int i = 0; i < 4; i++) begin
      send(DC_LB_RSP, i, 0, 0, i);
      send(DC_LB_WB, 8 + i, 0, 0, i);
      send(DC_LB_RSP, 16 + i, 0, 0, 4 + i);
    end
    wait_idle();
  endtask

  // Random: back-to-back commands of every kind with line buffer traffic
  task automatic test_random(int count);
    int rows_written[$];
    $display("[%0d] random: %0d commands", cycle, count);
    for (int n = 0; n < count; n++) begin
      int choice = $urandom_range(0, 9);
      int entry = $urandom_range(0, TRK_ENTRIES - 1);
      int set = $urandom_range(0, 7) * 17 % SETS;
      int way = $urandom_range(0, 3);
      data_cmd_e kind;
      if (rows_written.size() == 0 || choice < 4) begin
        kind = (choice % 2 == 1) ? DC_FILL : DC_WRITE;
      end else if (choice < 8) begin
        kind = (choice % 2 == 1) ? DC_READ_RSP : DC_READ_WB;
      end else begin
        kind = (choice % 2 == 1) ? DC_LB_RSP : DC_LB_WB;
      end
      if (kind inside {DC_READ_RSP, DC_READ_WB}) begin
        int pick = rows_written[$urandom_range(0, rows_written.size() - 1)];
        set = pick / WAYS;
        way = pick % WAYS;
      end
      if (reads_lb(kind)) begin
        reuse_or_load_line(entry);
      end
      if (kind inside {DC_FILL, DC_WRITE}) begin
        rows_written.push_back(set * WAYS + way);
      end
      send(kind, entry, set, way, $urandom_range(0, 15), 1'($urandom_range(0, 1)), INJ_NONE, INJ_NONE,
           1'b0, 1'($urandom_range(0, 1)));
      while (cmd_q.size() > 12) begin
        @(posedge i_clk);
      end
      if ($urandom_range(0, 15) == 0) begin
        repeat ($urandom_range(1, 12)) @(posedge i_clk);
      end
    end
    wait_idle();
  endtask

  // Flip two bits of one word, which the read path passes on uncorrected
  task automatic inject_double(int row, int word);
    int first = $urandom_range(0, 63);
    int second = (first + $urandom_range(1, 63)) % 64;
    flip_data(row, word * 64 + first);
    flip_data(row, word * 64 + second);
    ref_array[row][word*64+first] ^= 1'b1;
    ref_array[row][word*64+second] ^= 1'b1;
    ref_double[row] = row_double(row) | WORDS_PER_BEAT'(1 << word);
  endtask

  // Compare a row of the macros with the reference, check bits included
  task automatic check_row(int row, string what);
    beat_t data;
    logic [BEAT_CHECK_WIDTH-1:0] check_bits;
    peek(row, data, check_bits);
    check(data == ref_array[row], $sformatf("%s: row %0d data", what, row));
    check(check_bits == beat_code(ref_array[row], row_double(row)),
          $sformatf("%s: row %0d check bits", what, row));
  endtask

  task automatic check_line(int set, int way, string what);
    for (int beat = 0; beat < 2; beat++) begin
      check_row((set * WAYS + way) * 2 + beat, what);
    end
  endtask

  // Wait for the port data of an entry to be free and load a new line
  task automatic new_port_line(int entry, beat_strb_t strb0, beat_strb_t strb1);
    while (port_refs[entry] != 0) begin
      @(posedge i_clk);
    end
    load_port(trk_id_t'(entry), strb0, strb1);
  endtask

  // Directed: every I/O kind once, with its latency
  task automatic test_io_kinds();
    $display("[%0d] io kinds: reads to the port, full-line writes and merges", cycle);
    write_line(1, 81, 2);
    write_line(2, 82, 3);
    write_line(3, 83, 4);
    wait_idle();

    first_io_cycle = -1;
    send(DC_READ_IO, 4, 81, 2, 0);
    wait_idle();
    $display("[%0d] io kinds: queue to first port read beat %0d cycles", cycle,
             first_io_cycle - last_push_cycle);
    check(first_io_cycle - last_push_cycle == 5, "queue to first port read beat is 5 cycles");

    send(DC_READ_IO, 5, 82, 3, 0, 1'b1, INJ_NONE, INJ_NONE, 1'b1);
    load_line(6, SRC_FILL);
    send(DC_LB_IO, 6, 0, 0, 0);
    load_line(7, SRC_SNP);
    send(DC_LB_IO, 7, 0, 0, 0, 1'b1, INJ_NONE, INJ_NONE, 1'b1);
    load_line(8, SRC_SNP);
    send(DC_WRITE_IO, 8, 83, 4, 0);
    send(DC_READ_RSP, 9, 83, 4, 1);
    wait_idle();
    check_line(83, 4, "line written from the line buffer to the port");

    load_port(10, '1, '1);
    send(DC_IO_WRITE, 10, 84, 5, 0);
    send(DC_READ_IO, 11, 84, 5, 0);
    wait_idle();
    check_line(84, 5, "full-line write");

    first_wb_cycle = -1;
    load_port(12, '1, '1);
    send(DC_IO_WB, 12, 0, 0, 9);
    wait_idle();
    $display("[%0d] io kinds: queue to first writeback beat of a full-line miss %0d cycles, done %0d",
             cycle, first_wb_cycle - last_push_cycle, last_done_cycle - last_push_cycle);
    check(first_wb_cycle - last_push_cycle == 5, "queue to first writeback beat is 5 cycles");
    check(last_done_cycle - last_push_cycle == 6, "full-line miss done with its second beat");

    load_port(13, random_strb(0), random_strb(2));
    send(DC_MERGE, 13, 81, 2, 0);
    wait_idle();
    $display("[%0d] io kinds: queue to merge done %0d cycles", cycle, last_done_cycle - last_push_cycle);
    check(last_done_cycle - last_push_cycle == 7, "merge done with its second array write, 7 cycles");
    check_line(81, 2, "merge from the array");

    load_line(14, SRC_PUTM);
    load_port(14, random_strb(1), random_strb(0));
    send(DC_MERGE_LB, 14, 86, 7, 0);
    send(DC_READ_IO, 15, 86, 7, 0);
    wait_idle();
    check_line(86, 7, "merge from the line buffer");
  endtask

  // Directed: errors in I/O reads and in the base of a merge
  task automatic test_io_errors();
    int row;
    int scrubs_before;
    beat_strb_t strb;

    $display("[%0d] io errors: double-bit error in a port read", cycle);
    write_line(1, 87, 0);
    write_line(2, 88, 1);
    write_line(3, 89, 2);
    write_line(4, 90, 3);
    write_line(5, 91, 4);
    write_line(6, 92, 5);
    wait_idle();
    row = (87 * WAYS + 0) * 2;
    inject_double(row, 2);
    send(DC_READ_IO, 7, 87, 0, 0);
    wait_idle();

    $display("[%0d] io errors: single-bit error in a port read is corrected and scrubbed", cycle);
    row = (88 * WAYS + 1) * 2 + 1;
    flip_data(row, 130);
    scrubs_before = scrub_writes;
    send(DC_READ_IO, 8, 88, 1, 0, 1'b1, INJ_NONE, INJ_SINGLE);
    wait_idle();
    check(scrub_writes == scrubs_before + 1, "port read scrubbed its corrected beat");
    check_line(88, 1, "scrubbed after a port read");

    $display("[%0d] io errors: single-bit error in a merge base", cycle);
    row = (89 * WAYS + 2) * 2;
    flip_data(row, 7);
    flip_check(row + 1, 20);
    scrubs_before = scrub_writes;
    load_port(9, random_strb(2), random_strb(2));
    send(DC_MERGE, 9, 89, 2, 0, 1'b1, INJ_SINGLE, INJ_SINGLE);
    wait_idle();
    check(scrub_writes == scrubs_before, "a merge is not scrubbed");
    check_line(89, 2, "merge over corrected base");

    $display("[%0d] io errors: scrub of a read right behind a merge", cycle);
    row = (88 * WAYS + 1) * 2;
    flip_data(row, 200);
    scrubs_before = scrub_writes;
    load_port(21, random_strb(2), random_strb(0));
    send(DC_MERGE, 21, 89, 2, 0);
    send(DC_READ_WB, 22, 88, 1, 3, 1'b1, INJ_SINGLE, INJ_NONE);
    load_port(23, random_strb(1), random_strb(2));
    send(DC_MERGE, 23, 92, 5, 0);
    send(DC_READ_RSP, 24, 88, 1, 4);
    wait_idle();
    check(scrub_writes == scrubs_before + 1, "read behind a merge scrubbed its beat");
    check_line(88, 1, "scrubbed behind a merge");
    check_line(89, 2, "merge ahead of a scrubbed read");
    check_line(92, 5, "merge behind a scrubbed read");

    $display("[%0d] io errors: double-bit word partly overwritten stays uncorrectable", cycle);
    row = (87 * WAYS + 0) * 2;
    strb = random_strb(2);
    strb[2*8+:8] = 8'b0111_1110;
    load_port(10, strb, random_strb(0));
    send(DC_MERGE, 10, 87, 0, 0);
    wait_idle();
    check(row_double(row) == 4'b0100, "reference keeps word 2 poisoned");
    check_line(87, 0, "poisoned word");
    send(DC_READ_IO, 11, 87, 0, 0);
    send(DC_READ_RSP, 12, 87, 0, 1);
    wait_idle();

    $display("[%0d] io errors: double-bit word with no byte written stays uncorrectable", cycle);
    row = (90 * WAYS + 3) * 2 + 1;
    inject_double(row, 0);
    inject_double(row, 3);
    strb = '1;
    strb[0+:8] = 8'h00;
    strb[3*8+:8] = 8'h80;
    load_port(13, random_strb(0), strb);
    send(DC_MERGE, 13, 90, 3, 0);
    wait_idle();
    check(row_double(row) == 4'b1001, "reference poisons words 0 and 3");
    check_line(90, 3, "two poisoned words");

    $display("[%0d] io errors: a clean base that keeps a double-bit word fails its merge", cycle);
    strb = '1;
    strb[3*8+:8] = 8'h7f;
    load_port(24, random_strb(0), strb);
    send(DC_MERGE, 24, 90, 3, 0, 1'b1, INJ_NONE, INJ_NONE, 1'b0, 1'b1);
    wait_idle();
    check(row_double(row) == 4'b1000, "reference keeps word 3 poisoned");
    check_line(90, 3, "failed merge over a clean base");

    $display("[%0d] io errors: double-bit word fully overwritten is clean", cycle);
    strb = random_strb(2);
    strb[0+:8] = 8'hff;
    strb[3*8+:8] = 8'hff;
    load_port(14, random_strb(0), strb);
    send(DC_MERGE, 14, 90, 3, 0, 1'b1, INJ_NONE, INJ_NONE, 1'b0, 1'b1);
    send(DC_READ_IO, 15, 90, 3, 0);
    wait_idle();
    check(row_double(row) == '0, "reference has no poisoned word left");
    check_line(90, 3, "fully overwritten words");

    $display("[%0d] io errors: single and double-bit words in one merged beat", cycle);
    row = (91 * WAYS + 4) * 2;
    inject_double(row, 1);
    flip_data(row, 3 * 64 + 17);
    strb = random_strb(2);
    strb[1*8+:8] = 8'h0f;
    load_port(16, strb, random_strb(0));
    send(DC_MERGE, 16, 91, 4, 0, 1'b1, INJ_DOUBLE, INJ_NONE);
    wait_idle();
    check_line(91, 4, "single corrected, double poisoned");

    $display("[%0d] io errors: merge from the line buffer over a poisoned row is clean", cycle);
    load_line(17, SRC_FILL);
    load_port(17, random_strb(2), random_strb(2));
    send(DC_MERGE_LB, 17, 91, 4, 0);
    send(DC_READ_IO, 18, 91, 4, 0);
    wait_idle();
    check(row_double(row) == '0, "line buffer base replaces the poisoned row");
    check_line(91, 4, "merge from the line buffer");

    $display("[%0d] io errors: full-line write over a poisoned row is clean", cycle);
    row = (92 * WAYS + 5) * 2 + 1;
    inject_double(row, 2);
    load_port(19, '1, '1);
    send(DC_IO_WRITE, 19, 92, 5, 0);
    send(DC_READ_IO, 20, 92, 5, 0);
    wait_idle();
    check_line(92, 5, "full-line write over a double-bit error");
  endtask

  // Directed: merges and port reads back to back on different lines
  task automatic test_io_back_to_back();
    $display("[%0d] io back to back: merges, full-line writes and port reads", cycle);
    for (int i = 0; i < 4; i++) begin
      write_line(i, 93 + i, i);
    end
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      load_port(trk_id_t'(4 + i), random_strb(i), random_strb(3 - i));
      load_line(trk_id_t'(8 + i), SRC_FILL);
      load_port(trk_id_t'(8 + i), random_strb(i), random_strb(2));
      load_port(trk_id_t'(12 + i), '1, '1);
    end
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      send(DC_MERGE, 4 + i, 93 + i, i, 0);
      send(DC_MERGE_LB, 8 + i, 98 + i, i, 0);
      send(DC_IO_WB, 12 + i, 0, 0, i);
      send(DC_READ_IO, 16 + i, 93 + (i + 1) % 4, (i + 1) % 4, 0);
    end
    wait_idle();
    for (int i = 0; i < 4; i++) begin
      check_line(93 + i, i, "back-to-back merge from the array");
      check_line(98 + i, i, "back-to-back merge from the line buffer");
    end
  endtask

  // Random: every kind back to back, with random strobes and port errors
  task automatic test_io_random(int count);
    int lines[$];
    $display("[%0d] io random: %0d commands of every kind", cycle, count);
    for (int n = 0; n < count; n++) begin
      int choice = $urandom_range(0, 15);
      int entry = $urandom_range(0, TRK_ENTRIES - 1);
      int set = $urandom_range(0, 7) * 17 % SETS;
      int way = $urandom_range(4, 7);
      logic io_err = $urandom_range(0, 7) == 0;
      data_cmd_e kind;
      if (lines.size() == 0 || choice < 2) begin
        kind = (choice % 2 == 1) ? DC_FILL : DC_WRITE;
      end else begin
        data_cmd_e kinds[14] = '{DC_READ_RSP, DC_READ_WB, DC_LB_RSP, DC_LB_WB, DC_READ_IO,
                                 DC_LB_IO, DC_WRITE_IO, DC_IO_WRITE, DC_IO_WB, DC_MERGE,
                                 DC_MERGE_LB, DC_MERGE, DC_READ_IO, DC_WRITE_IO};
        kind = kinds[$urandom_range(0, 13)];
      end
      if (reads_array(kind)) begin
        int pick = lines[$urandom_range(0, lines.size() - 1)];
        set = pick / WAYS;
        way = pick % WAYS;
      end
      if (reads_lb(kind)) begin
        reuse_or_load_line(entry);
      end
      if (from_port(kind)) begin
        if (kind inside {DC_IO_WRITE, DC_IO_WB}) begin
          new_port_line(entry, '1, '1);
        end else begin
          new_port_line(entry, random_strb($urandom_range(0, 3)), random_strb($urandom_range(0, 3)));
        end
      end
      if (kind inside {DC_FILL, DC_WRITE, DC_WRITE_IO, DC_IO_WRITE, DC_MERGE_LB} &&
          !((set * WAYS + way) inside {lines})) begin
        lines.push_back(set * WAYS + way);
      end
      send(kind, entry, set, way, $urandom_range(0, 15), 1'($urandom_range(0, 1)), INJ_NONE,
           INJ_NONE, io_err);
      while (cmd_q.size() > 12) begin
        @(posedge i_clk);
      end
      if ($urandom_range(0, 15) == 0) begin
        repeat ($urandom_range(1, 12)) @(posedge i_clk);
      end
    end
    wait_idle();
    foreach (lines[i]) begin
      check_line(lines[i] / WAYS, lines[i] % WAYS, "after random traffic");
    end
  endtask

  // Directed: reset in mid-traffic, then a command in the first cycle after it
  task automatic test_reset();
    $display("[%0d] reset: in mid-traffic", cycle);
    write_line(1, 50, 6);
    wait_idle();
    for (int i = 0; i < 6; i++) begin
      send(DC_READ_RSP, 2 + i, 50, 6, i);
      load_port(trk_id_t'(20 + i), '1, '1);
      send((i % 2 == 0) ? DC_IO_WRITE : DC_IO_WB, 20 + i, 52 + i, 6, i);
      send(DC_READ_IO, 26 + i, 50, 6, 0);
    end
    repeat (4) @(posedge i_clk);
    @(negedge i_clk);
    i_rst_n = 1'b0;
    cmd_q.delete();
    exp_beats.delete();
    exp_done.delete();
    exp_errs.delete();
    exp_fetch.delete();
    late_lines.delete();
    slot_order.delete();
    slot_busy = '0;
    for (int s = 0; s < SOURCES; s++) begin
      src_q[s].delete();
      lb_valid[s] = 1'b0;
    end
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      lb_refs[e] = 0;
      lb_pending[e] = 0;
      lb_loaded[e] = 1'b0;
      port_refs[e] = 0;
    end
    repeat (3) @(negedge i_clk);
    check(!o_rsp_wr_valid && !o_wbd_valid && !o_done_valid && !o_err_valid && !o_io_rd_valid &&
          !o_io_wd_req_valid && !dut.merge_write, "no output while in reset");
    check(o_cmd_free == CMD_FREE_WIDTH'(CMD_DEPTH), "queue empty in reset");

    // Drive a read and a line buffer write in the first cycle out of reset
    #1;
    i_rst_n = 1'b1;
    send(DC_READ_RSP, 9, 50, 6, 1);
    begin
      queued_cmd_t q = cmd_q.pop_front();
      i_cmd_valid = 1'b1;
      i_cmd = q.cmd;
      expect_command(q);
    end
    load_line(10, SRC_FILL);
    lb_valid[SRC_FILL] = 1'b1;
    lb_entry[SRC_FILL] = src_q[SRC_FILL][0].entry;
    lb_beat[SRC_FILL]  = src_q[SRC_FILL][0].beat;
    lb_data[SRC_FILL]  = src_q[SRC_FILL][0].data;
    @(posedge i_clk);
    send(DC_LB_RSP, 10, 0, 0, 2);
    wait_idle();
  endtask

  // Queue a copy of a line from one way of a set to another
  task automatic send_copy(int entry, int set, int src_way, int way, inject_e inj0 = INJ_NONE,
                           inject_e inj1 = INJ_NONE);
    queued_cmd_t q;
    q.cmd = '0;
    q.cmd.kind = DC_COPY;
    q.cmd.entry = trk_id_t'(entry);
    q.cmd.set = MAX_SET_BITS'(set);
    q.cmd.way = WAY_ID_WIDTH'(way);
    q.cmd.src_way = WAY_ID_WIDTH'(src_way);
    q.cmd.addr = line_addr_t'({$urandom, $urandom});
    q.inj[0] = inj0;
    q.inj[1] = inj1;
    q.at = '0;
    q.no_hold = 1'b0;
    lb_refs[entry]++;
    cmd_q.push_back(q);
  endtask

  function automatic int row_at(int set, int way, int beat);
    return (set * WAYS + way) * BEATS_PER_LINE + beat;
  endfunction

  // Directed: copies of clean lines and of lines with single and double-bit words
  task automatic test_copy_errors();
    int row;
    int scrubs_before;
    int errs_before;
    beat_t data;
    beat_t source_data[2];
    logic [BEAT_CHECK_WIDTH-1:0] check_bits;
    logic [BEAT_CHECK_WIDTH-1:0] source_check[2];

    $display("[%0d] copy: clean line", cycle);
    write_line(1, 60, 2);
    write_line(2, 60, 9);
    write_line(3, 61, 5);
    write_line(4, 62, 0);
    wait_idle();
    send_copy(5, 60, 2, 9);
    wait_idle();
    $display("[%0d] copy: queue to done %0d cycles", cycle, last_done_cycle - last_push_cycle);
    check(last_done_cycle - last_push_cycle == 7, "copy done with its second array write, 7 cycles");
    check_line(60, 9, "copied clean line");
    check_line(60, 2, "source of a clean copy");

    $display("[%0d] copy: single-bit data error in beat 0, check bit error in beat 1", cycle);
    row = row_at(61, 5, 0);
    flip_data(row, 64 + 11);
    flip_check(row + 1, 9);
    peek(row, source_data[0], source_check[0]);
    peek(row + 1, source_data[1], source_check[1]);
    scrubs_before = scrub_writes;
    errs_before = errs_checked;
    send_copy(6, 61, 5, 12, INJ_SINGLE, INJ_SINGLE);
    wait_idle();
    check(errs_checked == errs_before + 2, "both corrected beats logged");
    check(scrub_writes == scrubs_before, "a copy rewrites no source row");
    check_line(61, 12, "target of a corrected copy");
    peek(row, data, check_bits);
    check(data == source_data[0] && check_bits == source_check[0], "source beat 0 left as read");
    peek(row + 1, data, check_bits);
    check(data == source_data[1] && check_bits == source_check[1], "source beat 1 left as read");
    send(DC_READ_RSP, 7, 61, 12, 0);
    wait_idle();

    $display("[%0d] copy: double-bit words in both beats, one beside a single-bit word", cycle);
    row = row_at(62, 0, 0);
    inject_double(row, 3);
    flip_data(row, 64 + 40);
    inject_double(row + 1, 2);
    peek(row, source_data[0], source_check[0]);
    peek(row + 1, source_data[1], source_check[1]);
    errs_before = errs_checked;
    send_copy(8, 62, 0, 15);
    wait_idle();
    check(errs_checked == errs_before + 2, "both uncorrectable beats logged");
    check(row_double(row_at(62, 15, 0)) == 4'b1000 && row_double(row_at(62, 15, 1)) == 4'b0100,
          "reference poisons the copied double-bit words");
    check_line(62, 15, "target keeps the double-bit words uncorrectable");
    peek(row, data, check_bits);
    check(data == source_data[0] && check_bits == source_check[0], "source beat 0 left as read");
    peek(row + 1, data, check_bits);
    check(data == source_data[1] && check_bits == source_check[1], "source beat 1 left as read");

    $display("[%0d] copy: reads of the poisoned target carry the error", cycle);
    errs_before = errs_checked;
    send(DC_READ_RSP, 9, 62, 15, 1);
    send(DC_READ_WB, 10, 62, 15, 2);
    send(DC_READ_IO, 11, 62, 15, 0);
    wait_idle();
    check(errs_checked == errs_before + 6, "every read of the target logged DATA_UNCORR");

    $display("[%0d] copy: target copied on, poison kept", cycle);
    send_copy(12, 62, 15, 7);
    wait_idle();
    check_line(62, 7, "copy of a poisoned target");
  endtask

  // Directed: ordering of a copy against the commands around it
  task automatic test_copy_order();
    int holds_before;

    $display("[%0d] copy order: read of the target and fill of the source right behind", cycle);
    write_line(1, 63, 1);
    write_line(2, 63, 4);
    load_line(3, SRC_FILL);
    load_line(4, SRC_PUTM);
    wait_idle();
    holds_before = copy_hold_cycles;
    send_copy(5, 63, 1, 4);
    send(DC_READ_RSP, 6, 63, 4, 1);
    send(DC_FILL, 3, 63, 1, 2, 1'b0);
    send(DC_READ_WB, 7, 63, 1, 3);
    wait_idle();
    check(copy_hold_cycles > holds_before, "the read of the target waited for the copy");
    check_line(63, 4, "target read right behind its copy");
    check_line(63, 1, "source filled right behind its copy");

    $display("[%0d] copy order: write of the target right behind", cycle);
    send_copy(8, 63, 4, 7);
    send(DC_WRITE, 4, 63, 7, 0);
    send(DC_READ_IO, 9, 63, 7, 0);
    wait_idle();
    check_line(63, 7, "target written right behind its copy");

    $display("[%0d] copy order: copy behind a queue of other commands", cycle);
    write_line(10, 64, 0);
    write_line(11, 64, 1);
    write_line(12, 65, 3);
    load_line(13, SRC_SNP);
    load_port(14, random_strb(2), random_strb(1));
    load_line(15, SRC_FILL);
    wait_idle();
    send(DC_READ_RSP, 16, 64, 0, 4);
    send(DC_MERGE, 14, 65, 3, 0);
    send(DC_READ_WB, 17, 64, 1, 5);
    send(DC_WRITE, 13, 64, 0, 0);
    send(DC_LB_RSP, 15, 0, 0, 6);
    send_copy(18, 64, 0, 13);
    send(DC_READ_RSP, 19, 64, 13, 7);
    send(DC_READ_IO, 20, 65, 3, 0);
    wait_idle();
    check_line(64, 13, "copy of a line written ahead of it in the queue");
    check_line(65, 3, "merge ahead of a copy");

    $display("[%0d] copy order: back-to-back copies", cycle);
    for (int way = 0; way < 4; way++) begin
      write_line(way, 66, way);
    end
    write_line(12, 67, 0);
    wait_idle();
    holds_before = copy_hold_cycles;
    send_copy(4, 66, 0, 8);
    send_copy(5, 66, 1, 9);
    send_copy(6, 66, 8, 10);
    send_copy(7, 66, 9, 0);
    send_copy(8, 66, 2, 11);
    send_copy(9, 66, 3, 12);
    send_copy(10, 67, 0, 1);
    send(DC_READ_RSP, 11, 66, 0, 8);
    wait_idle();
    check(copy_hold_cycles > holds_before, "chained copies waited for their source");
    for (int way = 8; way < 13; way++) begin
      check_line(66, way, "target of back-to-back copies");
    end
    check_line(66, 0, "source rewritten by a later copy");
  endtask

  // Random: copies among reads, writes and merges of a few sets
  task automatic test_copy_random(int count);
    int lines[$];
    $display("[%0d] copy random: %0d commands", cycle, count);
    for (int n = 0; n < count; n++) begin
      int choice = $urandom_range(0, 11);
      int entry = $urandom_range(0, TRK_ENTRIES - 1);
      int set = 70 + $urandom_range(0, 2);
      int way = $urandom_range(0, 5);
      int src_way = 0;
      data_cmd_e kind;
      if (lines.size() == 0 || choice < 2) begin
        kind = (choice % 2 == 1) ? DC_FILL : DC_WRITE;
      end else if (choice < 7) begin
        kind = DC_COPY;
      end else begin
        data_cmd_e kinds[5] = '{DC_READ_RSP, DC_READ_WB, DC_READ_IO, DC_MERGE, DC_IO_WRITE};
        kind = kinds[$urandom_range(0, 4)];
      end
      if (reads_array(kind)) begin
        int pick = lines[$urandom_range(0, lines.size() - 1)];
        set = pick / WAYS;
        way = pick % WAYS;
      end
      if (kind == DC_COPY) begin
        src_way = way;
        way = (src_way + $urandom_range(1, 5)) % 6;
      end
      if (reads_lb(kind)) begin
        reuse_or_load_line(entry);
      end
      if (from_port(kind)) begin
        if (kind == DC_IO_WRITE) begin
          new_port_line(entry, '1, '1);
        end else begin
          new_port_line(entry, random_strb($urandom_range(0, 3)), random_strb($urandom_range(0, 3)));
        end
      end
      if (writes_merged(kind) || kind inside {DC_FILL, DC_WRITE}) begin
        if (!((set * WAYS + way) inside {lines})) begin
          lines.push_back(set * WAYS + way);
        end
      end
      if (kind == DC_COPY) begin
        send_copy(entry, set, src_way, way);
      end else begin
        send(kind, entry, set, way, $urandom_range(0, 15), 1'($urandom_range(0, 1)));
      end
      while (cmd_q.size() > 12) begin
        @(posedge i_clk);
      end
      if ($urandom_range(0, 15) == 0) begin
        repeat ($urandom_range(1, 12)) @(posedge i_clk);
      end
    end
    wait_idle();
    foreach (lines[i]) begin
      check_line(lines[i] / WAYS, lines[i] % WAYS, "after random copies");
    end
  endtask

  // Operand store

  // Drive each slot's ready from its cycle, away from the clock edge
  always @(negedge i_clk) begin
    for (int slot = 0; slot < AT_SLOTS; slot++) begin
      at_ready[slot] = slot_busy[slot] && slot_ready_cycle[slot] >= 0 && cycle >= slot_ready_cycle[slot];
    end
  end

  // Free the slot of the oldest atomic at its done report
  function automatic void free_slot();
    int slot;
    if (slot_order.size() == 0) begin
      errors++;
      $error("atomic completed with no operand slot in use");
      return;
    end
    slot = slot_order.pop_front();
    slot_busy[slot] = 1'b0;
    slot_ready_cycle[slot] = -1;
  endfunction

  // Queue an atomic, taking a free slot whose operand beat arrives after
  // ready_delay cycles, or only at make_ready when ready_delay is negative
  task automatic send_atomic(data_cmd_e kind, int entry, int set, int way, int rsp_slot, atomic_t at,
                             logic clean_base = 1'b0, int ready_delay = 0,
                             inject_e inj0 = INJ_NONE, inject_e inj1 = INJ_NONE,
                             logic no_hold = 1'b0);
    queued_cmd_t q;
    int slot;
    while (slot_busy == '1) begin
      @(posedge i_clk);
    end
    do begin
      slot = $urandom_range(0, AT_SLOTS - 1);
    end while (slot_busy[slot]);
    slot_busy[slot] = 1'b1;
    at_fields[slot] = at;
    slot_ready_cycle[slot] = (ready_delay < 0) ? -1 : cycle + ready_delay;
    slot_order.push_back(slot);
    last_slot = slot;
    q.cmd = '0;
    q.cmd.kind = kind;
    q.cmd.entry = trk_id_t'(entry);
    q.cmd.set = MAX_SET_BITS'(set);
    q.cmd.way = WAY_ID_WIDTH'(way);
    q.cmd.rsp_en = 1'($urandom_range(0, 1));
    q.cmd.rsp_slot = RSP_SLOT_WIDTH'(rsp_slot);
    q.cmd.wb_slot = WB_SLOT_WIDTH'($urandom);
    q.cmd.addr = line_addr_t'({$urandom, $urandom});
    q.cmd.clean_base = clean_base;
    q.cmd.at_slot = AT_SLOT_WIDTH'(slot);
    q.inj[0] = inj0;
    q.inj[1] = inj1;
    q.at = at;
    q.no_hold = no_hold;
    lb_refs[entry]++;
    cmd_q.push_back(q);
  endtask

  task automatic make_ready(int slot);
    slot_ready_cycle[slot] = cycle;
  endtask

  function automatic atomic_t random_atomic();
    atomic_t at;
    at.op = atomic_op_e'($urandom_range(0, AT_OPS - 1));
    at.size = $urandom_range(0, 1) ? AT_SIZE_8 : AT_SIZE_4;
    at.offset = LINE_OFFSET_BITS'($urandom_range(0, 63) & ((at.size == AT_SIZE_8) ? 56 : 60));
    at.operand = {$urandom, $urandom};
    at.compare = {$urandom, $urandom};
    return at;
  endfunction

  // Count atomics as they issue their first beat
  int at_issue_cycles[$];

  always @(posedge i_clk) begin
    if (i_rst_n && dut.issue && dut.head_atomic && !dut.head_beat) begin
      at_issue_cycles.push_back(cycle);
    end
  end

  // Load a given line into the line buffer of an idle entry
  task automatic load_line_data(int entry, beat_t beat0, beat_t beat1);
    lb_beat_t b;
    while (lb_refs[entry] != 0 || lb_pending[entry] != 0) begin
      @(posedge i_clk);
    end
    lb_pending[entry] += 2;
    lb_loaded[entry] = 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      b.entry = trk_id_t'(entry);
      b.beat  = beat[0];
      b.data  = beat == 0 ? beat0 : beat1;
      src_q[$urandom_range(0, SOURCES - 1)].push_back(b);
    end
  endtask

  // Make a random line with a chosen value at an atomic's location
  function automatic logic [LINE_WIDTH-1:0] line_with(atomic_t at, logic [63:0] value);
    return put_location(random_beat(), random_beat(), at, value);
  endfunction

  // Check the testbench's own result function on hand-worked values
  task automatic test_atomic_values();
    atomic_t at;
    $display("[%0d] atomic values: reference results at the limits", cycle);
    at = '0;
    at.size = AT_SIZE_4;
    at.op = AT_ADD;
    at.operand = 64'hffff_ffff_0000_0001;
    check(atomic_value(at, 64'hffff_ffff) == 0, "4-byte add wraps");
    check(atomic_value(at, 64'h7fff_ffff) == 64'h8000_0000, "4-byte add into the sign bit");
    at.size = AT_SIZE_8;
    at.operand = 1;
    check(atomic_value(at, '1) == 0, "8-byte add wraps");
    at.op = AT_CLR;
    at.operand = 64'h0ff0_0ff0;
    check(atomic_value(at, 64'hff00_ff00) == 64'hf000_f000, "clear");
    at.size = AT_SIZE_4;
    at.operand = 64'h8000_0000;
    at.op = AT_SMAX;
    check(atomic_value(at, 64'h7fff_ffff) == 64'h7fff_ffff, "4-byte signed max");
    at.op = AT_SMIN;
    check(atomic_value(at, 64'h7fff_ffff) == 64'h8000_0000, "4-byte signed min");
    at.op = AT_UMAX;
    check(atomic_value(at, 64'h7fff_ffff) == 64'h8000_0000, "4-byte unsigned max");
    at.op = AT_UMIN;
    check(atomic_value(at, 64'h7fff_ffff) == 64'h7fff_ffff, "4-byte unsigned min");
    at.op = AT_SMIN;
    at.operand = 0;
    check(atomic_value(at, 64'hffff_ffff) == 64'hffff_ffff, "4-byte signed min of -1 and 0");
    at.size = AT_SIZE_8;
    at.op = AT_SMAX;
    at.operand = 1;
    check(atomic_value(at, 64'h8000_0000_0000_0000) == 1, "8-byte signed max");
    at.op = AT_UMAX;
    check(atomic_value(at, 64'h8000_0000_0000_0000) == 64'h8000_0000_0000_0000, "8-byte unsigned max");
    at.op = AT_CAS;
    at.operand = 9;
    at.compare = 5;
    check(atomic_value(at, 5) == 9, "8-byte compare and swap matches");
    at.compare = 6;
    check(atomic_value(at, 5) == 5, "8-byte compare and swap fails");
    at.size = AT_SIZE_4;
    at.compare = 64'hdead_beef_0000_0005;
    check(atomic_value(at, 5) == 9, "4-byte compare ignores the upper half");
    at.op = AT_SWAP;
    at.operand = 64'h1234_5678_9abc_def0;
    check(atomic_value(at, 5) == 64'h9abc_def0, "4-byte swap");
  endtask

  // Directed: every operation at both sizes over the limits, both kinds
  task automatic test_atomic_ops();
    logic [63:0] limits4[8] = '{64'h0, 64'h1, 64'h7fff_ffff, 64'h8000_0000, 64'hffff_ffff,
                                64'h8000_0001, 64'hffff_fffe, 64'h0};
    logic [63:0] limits8[8] = '{64'h0, 64'h1, 64'h7fff_ffff_ffff_ffff, 64'h8000_0000_0000_0000,
                                64'hffff_ffff_ffff_ffff, 64'h8000_0000_0000_0001,
                                64'hffff_ffff_ffff_fffe, 64'h0000_0000_ffff_ffff};
    int lines[$];
    int count = 0;
    int issued_before = at_issue_cycles.size();
    $display("[%0d] atomic ops: every operation, size and limit pair, both kinds", cycle);
    for (int kind_index = 0; kind_index < 2; kind_index++) begin
      data_cmd_e kind = kind_index == 0 ? DC_ATOMIC : DC_ATOMIC_LB;
      for (int size_index = 0; size_index < 2; size_index++) begin
        for (int op = 0; op < AT_OPS; op++) begin
          for (int i = 0; i < 8; i++) begin
            for (int j = 0; j < 8; j++) begin
              atomic_t at;
              logic [63:0] old_value;
              logic [LINE_WIDTH-1:0] line;
              int entry = count % TRK_ENTRIES;
              int set = 16 + (count / WAYS) % 32;
              int way = count % WAYS;
              at.op = atomic_op_e'(op);
              at.size = size_index == 0 ? AT_SIZE_4 : AT_SIZE_8;
              at.offset = LINE_OFFSET_BITS'($urandom_range(0, 63) & ((size_index == 0) ? 60 : 56));
              // Noise above a 4-byte operand and compare must be ignored
              at.operand = size_index == 0 ? {$urandom, limits4[j][31:0]} : limits8[j];
              old_value = size_index == 0 ? limits4[i] : limits8[i];
              if (i == 7 && size_index == 0) begin
                old_value = 64'($urandom);
              end
              at.compare = (j % 2 == 0) ? old_value : old_value ^ (64'h1 << $urandom_range(0, 31));
              if (size_index == 0) begin
                at.compare[63:32] = $urandom;
              end
              line = line_with(at, old_value);
              if (kind == DC_ATOMIC) begin
                load_line_data(entry, line[0+:BEAT_WIDTH], line[BEAT_WIDTH+:BEAT_WIDTH]);
                send(DC_WRITE, entry, set, way, 0);
                send_atomic(kind, (entry + 16) % TRK_ENTRIES, set, way, count % 16, at,
                            1'($urandom_range(0, 1)), $urandom_range(0, 3));
              end else begin
                load_line_data(entry, line[0+:BEAT_WIDTH], line[BEAT_WIDTH+:BEAT_WIDTH]);
                send_atomic(kind, entry, set, way, count % 16, at, 1'b0, $urandom_range(0, 3));
              end
              // Read the new value back, since the next pass writes the line again
              send(DC_READ_RSP, (entry + 8) % TRK_ENTRIES, set, way, (count + 1) % 16);
              if (!((set * WAYS + way) inside {lines})) begin
                lines.push_back(set * WAYS + way);
              end
              count++;
              while (cmd_q.size() > 8) begin
                @(posedge i_clk);
              end
            end
          end
        end
      end
    end
    wait_idle();
    foreach (lines[i]) begin
      check_line(lines[i] / WAYS, lines[i] % WAYS, "line after atomics");
    end
    check(at_issue_cycles.size() - issued_before == count, "every atomic issued once");
    $display("[%0d] atomic ops: %0d atomics checked", cycle, count);
  endtask

  // Directed: errors in the beats an atomic reads
  task automatic test_atomic_errors();
    atomic_t at;
    int row;
    int errs_before;
    beat_t data[2];
    beat_t raw[2];
    logic [BEAT_CHECK_WIDTH-1:0] check_bits[2];
    logic [BEAT_CHECK_WIDTH-1:0] raw_check[2];
    logic [LINE_WIDTH-1:0] line;

    $display("[%0d] atomic errors: clean base, double-bit word in the other beat", cycle);
    at = '0;
    at.op = AT_ADD;
    at.size = AT_SIZE_8;
    at.offset = 6'd8;
    at.operand = 64'd3;
    write_line(1, 110, 1);
    wait_idle();
    row = row_at(110, 1, 1);
    inject_double(row, 2);
    peek(row - 1, raw[0], raw_check[0]);
    peek(row, raw[1], raw_check[1]);
    errs_before = errs_checked;
    send_atomic(DC_ATOMIC, 2, 110, 1, 3, at, 1'b1);
    wait_idle();
    check(at_results[$].sent == 1'b0, "clean base with a double-bit word sent nothing");
    check(errs_checked == errs_before + 1, "DATA_UNCORR logged for the beat read");
    peek(row - 1, data[0], check_bits[0]);
    peek(row, data[1], check_bits[1]);
    check(data[0] == raw[0] && check_bits[0] == raw_check[0] && data[1] == raw[1] &&
          check_bits[1] == raw_check[1], "clean base error left both rows as they were");

    $display("[%0d] atomic errors: clean base, double-bit word at the location", cycle);
    row = row_at(110, 1, 0);
    inject_double(row, 1);
    peek(row, raw[0], raw_check[0]);
    send_atomic(DC_ATOMIC, 3, 110, 1, 4, at, 1'b1);
    wait_idle();
    check(at_results[$].sent == 1'b0, "clean base with its location uncorrectable sent nothing");
    peek(row, data[0], check_bits[0]);
    check(data[0] == raw[0] && check_bits[0] == raw_check[0], "location row left as it was");

    $display("[%0d] atomic errors: clean base, single-bit error beside a double-bit word", cycle);
    write_line(4, 111, 2);
    wait_idle();
    row = row_at(111, 2, 0);
    flip_data(row, 100);
    inject_double(row + 1, 3);
    peek(row, raw[0], raw_check[0]);
    errs_before = errs_checked;
    send_atomic(DC_ATOMIC, 5, 111, 2, 5, at, 1'b1, 0, INJ_SINGLE, INJ_NONE);
    wait_idle();
    check(errs_checked == errs_before + 2, "DATA_CORR and DATA_UNCORR logged");
    peek(row, data[0], check_bits[0]);
    check(data[0] == raw[0] && check_bits[0] == raw_check[0],
          "corrected beat not rewritten when nothing is written");

    $display("[%0d] atomic errors: dirty line, double-bit word at the location", cycle);
    write_line(6, 112, 3);
    wait_idle();
    at.offset = 6'd48;
    at.size = AT_SIZE_4;
    at.op = AT_SWAP;
    row = row_at(112, 3, 1);
    inject_double(row, 2);
    inject_double(row, 0);
    flip_data(row - 1, 17);
    send_atomic(DC_ATOMIC, 7, 112, 3, 6, at, 1'b0, 0, INJ_SINGLE, INJ_NONE);
    wait_idle();
    check(at_results[$].sent && !at_results[$].performed, "not performed, answered with the error");
    check(row_double(row) == 4'b0101, "reference keeps both words poisoned");
    check_line(112, 3, "written back as read, poison kept, single-bit error scrubbed");
    send(DC_READ_RSP, 8, 112, 3, 7);
    wait_idle();

    $display("[%0d] atomic errors: dirty line, double-bit words elsewhere", cycle);
    write_line(9, 113, 4);
    wait_idle();
    at.offset = 6'd36;
    at.op = AT_EOR;
    at.operand = 64'hffff_0000_a5a5_5a5a;
    row = row_at(113, 4, 1);
    inject_double(row, 1);
    inject_double(row - 1, 3);
    send_atomic(DC_ATOMIC, 10, 113, 4, 8, at);
    wait_idle();
    check(at_results[$].performed, "performed beside poisoned words");
    check(row_double(row) == 4'b0010 && row_double(row - 1) == 4'b1000, "poison kept in both beats");
    check_line(113, 4, "performed with poisoned words kept");

    $display("[%0d] atomic errors: 4-byte location beside a double-bit half word", cycle);
    at.offset = 6'd40;
    row = row_at(113, 4, 1);
    send_atomic(DC_ATOMIC, 11, 113, 4, 9, at);
    wait_idle();
    check(at_results[$].sent && !at_results[$].performed,
          "a 4-byte location in a poisoned word is not performed");
    check_line(113, 4, "poisoned word of a 4-byte location");

    $display("[%0d] atomic errors: single-bit errors in the beat not targeted are scrubbed", cycle);
    for (int target = 0; target < 2; target++) begin
      write_line(12, 114, target);
      wait_idle();
      at.offset = target == 0 ? 6'd16 : 6'd56;
      at.size = AT_SIZE_8;
      at.op = AT_UMAX;
      at.operand = {$urandom, $urandom};
      row = row_at(114, target, 1 - target);
      flip_data(row, 200);
      flip_check(row_at(114, target, target), 9);
      errs_before = errs_checked;
      send_atomic(DC_ATOMIC, 13, 114, target, 10, at, 1'b1, 0, INJ_SINGLE, INJ_SINGLE);
      wait_idle();
      check(errs_checked == errs_before + 2, "DATA_CORR logged for both beats");
      check(at_results[$].performed, "performed over corrected beats");
      check_line(114, target, "both beats rewritten with clean check bits");
    end

    $display("[%0d] atomic errors: line buffer base over a poisoned way", cycle);
    write_line(14, 115, 5);
    wait_idle();
    inject_double(row_at(115, 5, 0), 2);
    at.offset = 6'd0;
    line = line_with(at, 64'd77);
    load_line_data(15, line[0+:BEAT_WIDTH], line[BEAT_WIDTH+:BEAT_WIDTH]);
    send_atomic(DC_ATOMIC_LB, 15, 115, 5, 11, at, 1'b1);
    wait_idle();
    check(at_results[$].performed && row_double(row_at(115, 5, 0)) == '0,
          "line buffer base replaces the poisoned way");
    check_line(115, 5, "line written from the line buffer");
  endtask

  // Directed: atomics against the commands around them
  task automatic test_atomic_order();
    atomic_t at;
    int first;
    int holds_before;
    int slot;
    int outputs_before;
    logic [LINE_WIDTH-1:0] line;

    $display("[%0d] atomic order: latency of one atomic", cycle);
    write_line(1, 116, 0);
    write_line(2, 116, 1);
    wait_idle();
    at = '0;
    at.op = AT_ADD;
    at.size = AT_SIZE_8;
    at.offset = 6'd24;
    at.operand = 64'd1;
    measure_latency = 1'b1;
    send_atomic(DC_ATOMIC, 3, 116, 0, 0, at);
    wait_idle();
    $display("[%0d] atomic order: queue to first response beat %0d cycles, to done %0d", cycle,
             first_beat_cycle - last_push_cycle, last_done_cycle - last_push_cycle);
    check(first_beat_cycle - last_push_cycle == 7, "queue to first atomic response beat is 7 cycles");
    check(last_done_cycle - last_push_cycle == 9, "queue to atomic done is 9 cycles");

    $display("[%0d] atomic order: atomics on one line with reads between", cycle);
    for (int i = 0; i < 6; i++) begin
      send_atomic(DC_ATOMIC, 3 + i, 116, 0, i, at);
      send(DC_READ_RSP, 10 + i, 116, 0, 6 + i);
      send(DC_READ_WB, 16 + i, 116, 1, i);
    end
    wait_idle();
    check_line(116, 0, "counter after atomics with reads between");
    for (int i = 1; i < 6; i++) begin
      check(at_results[at_results.size() - i].old_value ==
            at_results[at_results.size() - i - 1].old_value + 1,
            "each atomic sees the one before it");
    end

    $display("[%0d] atomic order: back-to-back atomics on one line", cycle);
    first = at_issue_cycles.size();
    for (int i = 0; i < 8; i++) begin
      at.op = (i % 3 == 2) ? AT_CAS : AT_ADD;
      at.compare = 64'd0;
      send_atomic(DC_ATOMIC, 3 + i, 116, 0, i, at);
    end
    wait_idle();
    check_line(116, 0, "counter after back-to-back atomics");
    for (int i = first + 1; i < at_issue_cycles.size(); i++) begin
      check(at_issue_cycles[i] - at_issue_cycles[i-1] == 9, "atomics on one line issue 9 cycles apart");
    end
    $display("[%0d] atomic order: one line, %0d cycles from atomic to atomic", cycle,
             at_issue_cycles[$] - at_issue_cycles[$-1]);

    $display("[%0d] atomic order: atomics on different lines back to back", cycle);
    for (int way = 0; way < 16; way++) begin
      write_line(way, 117, way);
    end
    wait_idle();
    first = at_issue_cycles.size();
    for (int way = 0; way < 16; way++) begin
      at = random_atomic();
      send_atomic(way % 2 == 0 ? DC_ATOMIC : DC_ATOMIC, 16 + way, 117, way, way, at);
    end
    wait_idle();
    for (int way = 0; way < 16; way++) begin
      check_line(117, way, "atomics on different lines");
    end
    $display("[%0d] atomic order: %0d atomics on different lines in %0d cycles", cycle, 16,
             at_issue_cycles[$] - at_issue_cycles[first]);
    check(at_issue_cycles[$] - at_issue_cycles[first] <= 15 * 5,
          "atomics on different lines issue every 5 cycles");

    $display("[%0d] atomic order: read and write of the line right behind an atomic", cycle);
    holds_before = copy_hold_cycles;
    load_line(20, SRC_PUTM);
    wait_idle();
    at = random_atomic();
    send_atomic(DC_ATOMIC, 1, 117, 3, 1, at);
    send(DC_READ_RSP, 2, 117, 3, 2);
    at = random_atomic();
    send_atomic(DC_ATOMIC, 3, 117, 4, 3, at);
    send(DC_WRITE, 20, 117, 4, 0);
    send(DC_READ_IO, 4, 117, 4, 0);
    wait_idle();
    check(copy_hold_cycles > holds_before, "the read and the write waited for the atomic");
    check_line(117, 3, "read right behind an atomic");
    check_line(117, 4, "write right behind an atomic");

    $display("[%0d] atomic order: copy of an atomic's line, atomic on a copy's target", cycle);
    at = random_atomic();
    send_atomic(DC_ATOMIC, 5, 117, 5, 4, at);
    send_copy(6, 117, 5, 6);
    at = random_atomic();
    send_atomic(DC_ATOMIC, 7, 117, 6, 5, at);
    send(DC_READ_RSP, 8, 117, 6, 6);
    wait_idle();
    check_line(117, 5, "source of a copy behind an atomic");
    check_line(117, 6, "target of a copy with an atomic behind");

    $display("[%0d] atomic order: merge and atomic with no tracker hold", cycle);
    load_port(9, random_strb(2), random_strb(1));
    send(DC_MERGE, 9, 117, 7, 0);
    cmd_q[$].no_hold = 1'b1;
    at = random_atomic();
    send_atomic(DC_ATOMIC, 10, 117, 7, 7, at, 1'b0, 0, INJ_NONE, INJ_NONE, 1'b1);
    send(DC_READ_RSP, 11, 117, 7, 8);
    cmd_q[$].no_hold = 1'b1;
    load_port(12, random_strb(1), random_strb(2));
    send(DC_MERGE, 12, 117, 7, 0);
    cmd_q[$].no_hold = 1'b1;
    send(DC_READ_WB, 13, 117, 7, 9);
    cmd_q[$].no_hold = 1'b1;
    wait_idle();
    check_line(117, 7, "merges and an atomic on one line");

    $display("[%0d] atomic order: corrected reads of other lines right behind an atomic", cycle);
    write_line(16, 118, 0);
    write_line(17, 118, 1);
    wait_idle();
    for (int i = 0; i < 2; i++) begin
      flip_data(row_at(118, 1, i), 40 + i);
      at = random_atomic();
      send_atomic(DC_ATOMIC, 18, 118, 0, 12, at);
      send(DC_READ_RSP, 19, 118, 1, 13, 1'b1, i == 0 ? INJ_SINGLE : INJ_NONE, i == 1 ? INJ_SINGLE : INJ_NONE);
      wait_idle();
      check_line(118, 1, "read scrubbed behind an atomic");
      check_line(118, 0, "atomic ahead of a scrubbed read");
    end

    $display("[%0d] atomic order: the head waits for its operand beat", cycle);
    first = at_issue_cycles.size();
    at = random_atomic();
    send_atomic(DC_ATOMIC, 14, 117, 8, 10, at, 1'b0, -1);
    slot = last_slot;
    send(DC_READ_RSP, 15, 117, 9, 11);
    repeat (30) @(posedge i_clk);
    outputs_before = beats_checked;
    repeat (10) @(posedge i_clk);
    check(at_issue_cycles.size() == first && beats_checked == outputs_before,
          "nothing issues while the operand is missing");
    make_ready(slot);
    wait_idle();
    check(at_issue_cycles.size() == first + 1, "the atomic issued once its operand arrived");
    check_line(117, 8, "atomic after its operand wait");
  endtask

  // Random: atomics among reads, writes, merges and copies of a few sets
  task automatic test_atomic_random(int count);
    int lines[$];
    $display("[%0d] atomic random: %0d commands", cycle, count);
    for (int n = 0; n < count; n++) begin
      int choice = $urandom_range(0, 15);
      int entry = $urandom_range(0, TRK_ENTRIES - 1);
      int set = 120 + $urandom_range(0, 2);
      int way = $urandom_range(0, 5);
      int src_way = 0;
      data_cmd_e kind;
      if (lines.size() == 0 || choice < 2) begin
        kind = (choice % 2 == 1) ? DC_FILL : DC_WRITE;
      end else if (choice < 8) begin
        kind = (choice % 2 == 1) ? DC_ATOMIC : DC_ATOMIC_LB;
      end else begin
        data_cmd_e kinds[8] = '{DC_READ_RSP, DC_READ_WB, DC_READ_IO, DC_MERGE, DC_IO_WRITE,
                                DC_COPY, DC_LB_RSP, DC_MERGE_LB};
        kind = kinds[$urandom_range(0, 7)];
      end
      if (reads_array(kind)) begin
        int pick = lines[$urandom_range(0, lines.size() - 1)];
        set = pick / WAYS;
        way = pick % WAYS;
      end
      if (kind == DC_COPY) begin
        src_way = way;
        way = (src_way + $urandom_range(1, 5)) % 6;
      end
      if (reads_lb(kind)) begin
        reuse_or_load_line(entry);
      end
      if (from_port(kind)) begin
        if (kind == DC_IO_WRITE) begin
          new_port_line(entry, '1, '1);
        end else begin
          new_port_line(entry, random_strb($urandom_range(0, 3)), random_strb($urandom_range(0, 3)));
        end
      end
      if (writes_merged(kind) || is_atomic(kind) || kind inside {DC_FILL, DC_WRITE}) begin
        if (!((set * WAYS + way) inside {lines})) begin
          lines.push_back(set * WAYS + way);
        end
      end
      if (kind == DC_COPY) begin
        send_copy(entry, set, src_way, way);
      end else if (is_atomic(kind)) begin
        send_atomic(kind, entry, set, way, $urandom_range(0, 15), random_atomic(),
                    1'($urandom_range(0, 1)), $urandom_range(0, 1) ? 0 : $urandom_range(0, 12));
      end else begin
        send(kind, entry, set, way, $urandom_range(0, 15), 1'($urandom_range(0, 1)));
      end
      while (cmd_q.size() > 12) begin
        @(posedge i_clk);
      end
      if ($urandom_range(0, 15) == 0) begin
        repeat ($urandom_range(1, 12)) @(posedge i_clk);
      end
    end
    wait_idle();
    foreach (lines[i]) begin
      check_line(lines[i] / WAYS, lines[i] % WAYS, "after random atomics");
    end
  endtask

  // Check the poison encoding of the ECC block on its own
  beat_t poison_data;
  logic [WORDS_PER_BEAT-1:0] poison_mask;
  logic [BEAT_CHECK_WIDTH-1:0] poison_check;
  beat_t poison_out;
  logic [WORDS_PER_BEAT-1:0] poison_single;
  logic [WORDS_PER_BEAT-1:0] poison_double;
  logic [BEAT_CHECK_WIDTH-1:0] poison_fixed_check;
  beat_t word_flip_data;
  logic [BEAT_CHECK_WIDTH-1:0] word_flip_check;
  beat_t flip_out;
  logic [BEAT_CHECK_WIDTH-1:0] flip_fixed_check;
  logic [WORDS_PER_BEAT-1:0] flip_single;
  logic [WORDS_PER_BEAT-1:0] flip_double;

  gw_data_ecc u_flip_ecc (
    .i_enc_data  ('0),
    .i_enc_poison('0),
    .o_enc_check (),
    .i_dec_data  (word_flip_data),
    .i_dec_check (word_flip_check),
    .o_dec_data  (flip_out),
    .o_dec_check (flip_fixed_check),
    .o_dec_single(flip_single),
    .o_dec_double(flip_double)
  );

  gw_data_ecc u_poison_ecc (
    .i_enc_data  (poison_data),
    .i_enc_poison(poison_mask),
    .o_enc_check (poison_check),
    .i_dec_data  (poison_data),
    .i_dec_check (poison_check),
    .o_dec_data  (poison_out),
    .o_dec_check (poison_fixed_check),
    .o_dec_single(poison_single),
    .o_dec_double(poison_double)
  );

  task automatic test_poison();
    $display("[%0d] poison: uncorrectable check bits on request", cycle);
    for (int i = 0; i < 16; i++) begin
      poison_data = random_beat();
      poison_mask = WORDS_PER_BEAT'(i);
      #1;
      check(poison_double == poison_mask && poison_single == '0,
            "poisoned words decode as double-bit errors, others clean");
    end
  endtask

  // Check the corrected check bits after one flip in every word
  task automatic test_check_correction();
    int flip_bit;
    $display("[%0d] check correction: corrected check bits match the clean code", cycle);
    for (int i = 0; i < 64; i++) begin
      poison_data = random_beat();
      poison_mask = '0;
      #1;
      word_flip_data  = poison_data;
      word_flip_check = poison_check;
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        flip_bit = $urandom_range(BEAT_WIDTH / WORDS_PER_BEAT + DATA_CHECK_WIDTH - 1);
        if (flip_bit < BEAT_WIDTH / WORDS_PER_BEAT) begin
          word_flip_data[w*(BEAT_WIDTH/WORDS_PER_BEAT)+flip_bit] ^= 1'b1;
        end else begin
          word_flip_check[w*DATA_CHECK_WIDTH+flip_bit-BEAT_WIDTH/WORDS_PER_BEAT] ^= 1'b1;
        end
      end
      #1;
      check(flip_single == '1 && flip_double == '0 && flip_out == poison_data &&
            flip_fixed_check == poison_check,
            "one flip per word corrects data and check bits");
      check(poison_fixed_check == poison_check, "a clean beat keeps its check bits");
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    scrubs_skipped = 0;
    scrub_writes = 0;
    contention_cycles = 0;
    i_rst_n = 1'b0;
    i_cmd_valid = 1'b0;
    i_cmd = '0;
    at_fields = '0;
    at_ready = '0;
    lb_valid = '0;
    measure_latency = 1'b0;
    quiet_lb = 1'b0;
    for (int s = 0; s < SOURCES; s++) begin
      lb_entry[s] = '0;
      lb_beat[s]  = 1'b0;
      lb_data[s]  = '0;
    end
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      lb_refs[e] = 0;
      lb_pending[e] = 0;
      lb_loaded[e] = 1'b0;
      port_refs[e] = 0;
    end
    io_beats_checked = 0;
    fetches_checked = 0;
    merge_writes = 0;
    copies_sent = 0;
    copies_done = 0;
    copy_hold_cycles = 0;
    atomics_sent = 0;
    atomics_done = 0;
    slot_busy = '0;
    for (int slot = 0; slot < AT_SLOTS; slot++) begin
      slot_ready_cycle[slot] = -1;
    end
    first_io_cycle = -1;
    first_wb_cycle = -1;
    i_io_wd_data = '0;
    i_io_wd_strb = '0;
    $display("data_array: start, %0d sets, %0d macro tiles", SETS, TILES);
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;

    // Run every test, or with +TEST=atomic the atomic tests and a longer
    // random run of them
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "all";
    end
    $display("data_array: test %s", test_name);
    if (test_name == "all") begin
      test_poison();
      test_check_correction();
      test_kinds();
      test_same_row();
      test_errors();
      test_contention();
      test_random(RANDOM_COMMANDS);
      test_io_kinds();
      test_io_errors();
      test_io_back_to_back();
      test_io_random(RANDOM_COMMANDS);
      test_copy_errors();
      test_copy_order();
      test_copy_random(RANDOM_COMMANDS);
      test_atomic_values();
      test_atomic_ops();
      test_atomic_errors();
      test_atomic_order();
      test_atomic_random(RANDOM_COMMANDS);
      test_reset();
    end else if (test_name == "atomic") begin
      test_atomic_values();
      test_atomic_ops();
      test_atomic_errors();
      test_atomic_order();
      test_atomic_random(4 * RANDOM_COMMANDS);
    end else begin
      $fatal(1, "unknown test %s", test_name);
    end

    check(exp_beats.size() == 0 && exp_done.size() == 0 && exp_errs.size() == 0 &&
          exp_fetch.size() == 0, "every expected output seen");
    $display("data_array: %0d beats, %0d completions, %0d error reports, %0d scrub writes checked",
             beats_checked, dones_checked, errs_checked, scrub_writes);
    $display("data_array: %0d port read beats, %0d port fetches, %0d merged line writes checked",
             io_beats_checked, fetches_checked, merge_writes);
    $display("data_array: %0d of %0d copies completed, %0d cycles of a command held at the head",
             copies_done, copies_sent, copy_hold_cycles);
    check(copies_done == copies_sent, "every copy completed");
    $display("data_array: %0d of %0d atomics completed", atomics_done, atomics_sent);
    check(atomics_done == atomics_sent, "every atomic completed");
    if (errors == 0) begin
      $display("data_array: TEST PASSED");
    end else begin
      $display("data_array: TEST FAILED with %0d errors", errors);
      $fatal(1, "data_array failed");
    end
    $finish;
  end

endmodule
