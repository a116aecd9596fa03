// Bank data array and line buffer

module gw_data_array
  import gw_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS,
    parameter int CMD_DEPTH = 8,
    parameter int CMD_FREE_WIDTH = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    // Data commands from the decision stage
    input  logic                           i_cmd_valid,
    input  data_cmd_t                      i_cmd,
    output logic      [CMD_FREE_WIDTH-1:0] o_cmd_free,

    // Operand store of the bank's atomics
    input atomic_t [AT_SLOTS-1:0] i_at_fields,
    input logic    [AT_SLOTS-1:0] i_at_ready,

    // Line buffer writes: refill, snoop data, PutM data
    input  logic    i_lb_fill_valid,
    input  trk_id_t i_lb_fill_entry,
    input  logic    i_lb_fill_beat,
    input  beat_t   i_lb_fill_data,
    output logic    o_lb_fill_ready,
    input  logic    i_lb_snp_valid,
    input  trk_id_t i_lb_snp_entry,
    input  logic    i_lb_snp_beat,
    input  beat_t   i_lb_snp_data,
    output logic    o_lb_snp_ready,
    input  logic    i_lb_putm_valid,
    input  trk_id_t i_lb_putm_entry,
    input  logic    i_lb_putm_beat,
    input  beat_t   i_lb_putm_data,
    output logic    o_lb_putm_ready,

    // Response buffer beats
    output logic                       o_rsp_wr_valid,
    output logic  [RSP_SLOT_WIDTH-1:0] o_rsp_wr_slot,
    output logic                       o_rsp_wr_beat,
    output beat_t                      o_rsp_wr_data,
    output logic                       o_rsp_wr_err,

    // Beat 1 of this response slot is written in the next cycle
    output logic                      o_rsp_next_valid,
    output logic [RSP_SLOT_WIDTH-1:0] o_rsp_next_slot,

    // Writeback buffer beats
    output logic                      o_wbd_valid,
    output logic  [WB_SLOT_WIDTH-1:0] o_wbd_slot,
    output logic                      o_wbd_beat,
    output beat_t                     o_wbd_data,

    // I/O read beats to the port, never refused
    output logic    o_io_rd_valid,
    output trk_id_t o_io_rd_entry,
    output logic    o_io_rd_beat,
    output beat_t   o_io_rd_data,
    output logic    o_io_rd_err,

    // I/O write data fetch, answered IO_WD_LATENCY cycles later
    output logic       o_io_wd_req_valid,
    output trk_id_t    o_io_wd_req_entry,
    output logic       o_io_wd_req_beat,
    input  beat_t      i_io_wd_data,
    input  beat_strb_t i_io_wd_strb,

    // Command completion, after its last beat
    output logic      o_done_valid,
    output trk_id_t   o_done_entry,
    output data_cmd_e o_done_kind,
    output logic      o_done_err,

    // Data errors
    output logic     o_err_valid,
    output err_evt_t o_err
);

  // Geometry
  localparam int SET_BITS = $clog2(SETS);
  localparam int ROWS = SETS * WAYS * BEATS_PER_LINE;
  localparam int ROW_BITS = $clog2(ROWS);
  // Rows per RAM instance. Each instance is registered beside its macros and
  // the select stage picks one, so no read path crosses the whole array.
  localparam int MACRO_ROWS = (ROWS < 2048) ? ROWS : 2048;
  localparam int MACRO_ADDR_BITS = $clog2(MACRO_ROWS);
  localparam int TILES = ROWS / MACRO_ROWS;
  localparam int TILE_BITS = (TILES > 1) ? $clog2(TILES) : 1;
  localparam int LB_ROWS = TRK_ENTRIES * BEATS_PER_LINE;
  localparam int LB_ADDR_BITS = $clog2(LB_ROWS);
  localparam int WORD_INDEX_BITS = $clog2(WORDS_PER_BEAT);

  // Copies of the scrub and merge selects, one for each word of each tile's
  // write data
  localparam int SELECT_COPIES = TILES * WORDS_PER_BEAT;
  localparam int WORD_WIDTH = BEAT_WIDTH / WORDS_PER_BEAT;

  // Stages a late write is still to be written from
  localparam int PENDING_STAGES = 7;

  typedef logic [ROW_BITS-1:0] row_t;
  typedef logic [ROW_BITS-2:0] line_t;
  typedef logic [TILE_BITS-1:0] tile_t;
  typedef logic [BEAT_CHECK_WIDTH-1:0] check_t;

  // One beat moving down the read pipeline
  typedef struct packed {
    data_cmd_e kind;
    trk_id_t entry;
    logic beat;
    logic from_array;
    logic writes_array;
    logic to_rsp;
    logic to_wb;
    logic to_io;
    logic io_err;
    logic clean_base;
    logic from_port;
    logic late_write;
    logic copy;
    logic atomic;
    logic [AT_SLOT_WIDTH-1:0] at_slot;
    logic [RSP_SLOT_WIDTH-1:0] rsp_slot;
    logic [WB_SLOT_WIDTH-1:0] wb_slot;
    row_t row;
    row_t wr_row;
    line_addr_t addr;
  } beat_ctl_t;

  function automatic tile_t row_tile(row_t row);
    return TILE_BITS'(row >> MACRO_ADDR_BITS);
  endfunction

  // Line buffer

  logic                     lb_wr_en;
  logic  [LB_ADDR_BITS-1:0] lb_wr_addr;
  beat_t                    lb_wr_data;
  logic                     lb_rd_en;
  logic  [LB_ADDR_BITS-1:0] lb_rd_addr;
  beat_t                    lb_rd_data;

  // Grant the write port: refill, then snoop data, then PutM data
  assign o_lb_fill_ready = 1'b1;
  assign o_lb_snp_ready  = !i_lb_fill_valid;
  assign o_lb_putm_ready = !i_lb_fill_valid && !i_lb_snp_valid;

  always_comb begin
    lb_wr_en   = 1'b1;
    lb_wr_addr = {i_lb_putm_entry, i_lb_putm_beat};
    lb_wr_data = i_lb_putm_data;
    if (i_lb_fill_valid) begin
      lb_wr_addr = {i_lb_fill_entry, i_lb_fill_beat};
      lb_wr_data = i_lb_fill_data;
    end else if (i_lb_snp_valid) begin
      lb_wr_addr = {i_lb_snp_entry, i_lb_snp_beat};
      lb_wr_data = i_lb_snp_data;
    end else if (!i_lb_putm_valid) begin
      lb_wr_en = 1'b0;
    end
  end

  // Write the line buffer a cycle after the beat is taken. The write selects
  // come from the bank's ports through the tracker's rsp up match, and those
  // paths carry hold buffers, so they end at flops rather than at the macro.
  // A row is read only after its entry has counted its beats and made a pass,
  // several cycles after the write.
  logic                    lb_wr_en_r;
  logic [LB_ADDR_BITS-1:0] lb_wr_addr_r;
  beat_t                   lb_wr_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb_wr_en_r <= 1'b0;
    end else begin
      lb_wr_en_r <= lb_wr_en;
    end
    lb_wr_addr_r <= lb_wr_addr;
    lb_wr_data_r <= lb_wr_data;
  end

  gw_ram_2p #(
      .DEPTH(LB_ROWS),
      .WIDTH(BEAT_WIDTH)
  ) u_line_buffer (
      .i_clk    (i_clk),
      .i_rd_en  (lb_rd_en),
      .i_rd_addr(lb_rd_addr),
      .o_rd_data(lb_rd_data),
      .i_wr_en  (lb_wr_en_r),
      .i_wr_addr(lb_wr_addr_r),
      .i_wr_data(lb_wr_data_r)
  );

  // Command queue

  data_cmd_t head_cmd;
  logic      head_beat;
  logic      head_reads_array;
  logic      head_writes_array;
  logic      head_late_write;
  row_t      head_row;
  row_t      head_wr_row;
  logic      head_copy;
  logic      head_atomic;
  logic      head_hold;
  line_t     head_rd_line;
  line_t     head_wr_line;
  logic      [PENDING_STAGES-1:0] pending_valid;
  line_t     pending_line[PENDING_STAGES];
  logic      issue;
  logic      stage_pop;
  beat_t     stage_data;
  check_t    stage_check;
  check_t    lb_rd_check;

  logic      scrub_write;
  logic      merge_write;
  logic      merge_write_nxt;
  logic      rewrite_nxt;
  logic      rewrite_r;
  row_t      rewrite_row_r;

  gw_data_queue #(
      .CMD_DEPTH     (CMD_DEPTH),
      .CMD_FREE_WIDTH(CMD_FREE_WIDTH)
  ) u_queue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cmd_valid        (i_cmd_valid),
      .i_cmd              (i_cmd),
      .o_cmd_free         (o_cmd_free),
      .o_lb_rd_en         (lb_rd_en),
      .o_lb_rd_addr       (lb_rd_addr),
      .i_lb_rd_data       (lb_rd_data),
      .i_lb_rd_check      (lb_rd_check),
      .o_head             (head_cmd),
      .o_head_beat        (head_beat),
      .o_head_reads_array (head_reads_array),
      .o_head_writes_array(head_writes_array),
      .o_head_late_write  (head_late_write),
      .o_issue            (issue),
      .i_rewrite          (rewrite_nxt),
      .i_head_hold        (head_hold),
      .o_stage_pop        (stage_pop),
      .o_stage_data       (stage_data),
      .o_stage_check      (stage_check)
  );

  // Read a copy from its source way and write it to its own way
  // The queue gives every head its read way in src_way.
  assign head_copy = head_cmd.kind == DC_COPY;
  assign head_atomic = head_cmd.kind == DC_ATOMIC || head_cmd.kind == DC_ATOMIC_LB;
  assign head_row = {head_cmd.set[SET_BITS-1:0], head_cmd.src_way, head_beat};
  assign head_wr_row = {head_cmd.set[SET_BITS-1:0], head_cmd.way, head_beat};

  // Data macros

  logic                             array_en;
  logic                             array_we;
  row_t                             array_row;
  tile_t                            array_tile;
  beat_t                            array_data        [TILES];
  check_t                           array_check       [TILES];
  beat_t                            macro_data        [TILES];
  check_t                           macro_check       [TILES];
  beat_t                            tile_data_r       [TILES];
  check_t                           tile_check_r      [TILES];

  beat_ctl_t                        mac_ctl_r;
  beat_ctl_t                        sel_ctl_r;
  beat_ctl_t                        cor_ctl_r;
  // The output stage has no use for writes_array
  /* verilator lint_off UNUSEDSIGNAL */
  beat_ctl_t                        out_ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                             mac_valid_r;
  logic                             sel_valid_r;
  logic                             cor_valid_r;
  logic                             out_valid_r;
  beat_t                            out_data_r;
  check_t                           out_check_r;

  beat_ctl_t                        issue_ctl;
  beat_t                            mac_lb_data_r;
  beat_t                            sel_lb_data_r;
  beat_t                            cor_data_r;
  check_t                           cor_check_r;
  beat_t                            dec_data;
  check_t                           dec_check;
  logic       [ WORDS_PER_BEAT-1:0] dec_single;
  logic       [ WORDS_PER_BEAT-1:0] dec_double;
  logic       [WORD_INDEX_BITS-1:0] dec_word;
  logic                             out_single_r;
  logic                             out_double_r;
  logic       [ WORDS_PER_BEAT-1:0] out_double_word_r;
  logic       [WORD_INDEX_BITS-1:0] out_word_r;
  logic                             done_err_r;
  logic                             younger_write;
  logic                             scrub_early;
  logic                             scrub_write_nxt;
  logic       [  SELECT_COPIES-1:0] scrub_copy_r;

  beat_t                            wd_data_r;
  beat_strb_t                       wd_strb_r;
  beat_t                            merge_data;
  check_t                           merge_check;
  logic                             merge_poisoned;
  logic                             merge_err_r;
  beat_t                            merge_data_r;
  check_t                           merge_check_r;
  logic                             wr_valid_r;
  logic                             out_done;
  logic                             wr_done;
  // The write stage uses the entry, kind, beat and row
  /* verilator lint_off UNUSEDSIGNAL */
  beat_ctl_t                        wr_ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [  SELECT_COPIES-1:0] merge_copy_r;
  beat_t                            merge_base;
  logic       [ WORDS_PER_BEAT-1:0] merge_base_double;
  beat_t                            merge_port;
  beat_strb_t                       merge_strb;
  logic                             merge_from_out;

  atomic_t                          at_field_r;
  logic                             at_load;
  logic       [               63:0] at_value;
  beat_strb_t                       at_strb;
  logic                             at_target;
  logic                             at_last;
  logic                             at_fail_nxt;
  beat_t                            at_base_r;
  logic       [ WORDS_PER_BEAT-1:0] at_base_double_r;
  beat_strb_t                       at_base_strb_r;
  beat_t                            at_next_r;
  logic       [ WORDS_PER_BEAT-1:0] at_next_double_r;
  beat_strb_t                       at_next_strb_r;
  logic       [ WORDS_PER_BEAT-1:0] at_merge_copy_r;
  logic                             at_answer_r;
  // The atomic's steps use its entry, kind, slot, row and base flag
  /* verilator lint_off UNUSEDSIGNAL */
  beat_ctl_t                        at_ctl_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [                2:0] at_step_r;
  logic                             at_merging;
  logic                             at_beat;
  logic                             at_clean_err_r;
  logic                             at_fail_r;
  logic                             at_write_nxt;
  logic                             at_rsp_valid;
  logic                             at_done;

  // Drive the array port
  assign array_en   = rewrite_r || (issue && (head_reads_array || head_writes_array));
  assign array_we   = rewrite_r || (issue && head_writes_array);
  assign array_row  = rewrite_r ? rewrite_row_r : head_row;
  assign array_tile = row_tile(array_row);

  // Encode line buffer beats and correct read data
  gw_data_ecc u_ecc (
      .i_enc_data  (lb_rd_data),
      .i_enc_poison('0),
      .o_enc_check (lb_rd_check),
      .i_dec_data  (cor_data_r),
      .i_dec_check (cor_check_r),
      .o_dec_data  (dec_data),
      .o_dec_check (dec_check),
      .o_dec_single(dec_single),
      .o_dec_double(dec_double)
  );

  for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
    logic tile_en;

    assign tile_en = array_en && array_tile == TILE_BITS'(tile);

    // Select write data by word, each word of each tile under its own copies
    // of the selects. One shared select would drive the data pins of every
    // macro of the bank through a single gate.
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_write_word
      localparam int COPY = tile * WORDS_PER_BEAT + word;

      assign array_data[tile][word*WORD_WIDTH+:WORD_WIDTH] =
          merge_copy_r[COPY] ? merge_data_r[word*WORD_WIDTH+:WORD_WIDTH] :
          scrub_copy_r[COPY] ? out_data_r[word*WORD_WIDTH+:WORD_WIDTH] :
          stage_data[word*WORD_WIDTH+:WORD_WIDTH];
      assign array_check[tile][word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH] =
          merge_copy_r[COPY] ? merge_check_r[word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH] :
          scrub_copy_r[COPY] ? out_check_r[word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH] :
          stage_check[word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH];
    end

    gw_ram_1p #(
        .DEPTH(MACRO_ROWS),
        .WIDTH(BEAT_WIDTH)
    ) u_data (
        .i_clk  (i_clk),
        .i_en   (tile_en),
        .i_we   (array_we),
        .i_addr (array_row[MACRO_ADDR_BITS-1:0]),
        .i_wdata(array_data[tile]),
        .o_rdata(macro_data[tile])
    );

    gw_ram_1p #(
        .DEPTH(MACRO_ROWS),
        .WIDTH(BEAT_CHECK_WIDTH)
    ) u_check (
        .i_clk  (i_clk),
        .i_en   (tile_en),
        .i_we   (array_we),
        .i_addr (array_row[MACRO_ADDR_BITS-1:0]),
        .i_wdata(array_check[tile]),
        .o_rdata(macro_check[tile])
    );

    // Register the macro outputs next to the macro
    always_ff @(posedge i_clk) begin
      if (mac_valid_r && mac_ctl_r.from_array && row_tile(mac_ctl_r.row) == TILE_BITS'(tile)) begin
        tile_data_r[tile]  <= macro_data[tile];
        tile_check_r[tile] <= macro_check[tile];
      end
    end
  end

  // Read pipeline

  // Describe the issued beat
  always_comb begin
    issue_ctl.kind = head_cmd.kind;
    issue_ctl.entry = head_cmd.entry;
    issue_ctl.beat = head_beat;
    issue_ctl.from_array = head_reads_array;
    issue_ctl.writes_array = head_writes_array;
    issue_ctl.to_rsp = head_cmd.kind == DC_READ_RSP || head_cmd.kind == DC_LB_RSP ||
        (head_cmd.kind == DC_FILL && head_cmd.rsp_en);
    issue_ctl.to_wb = head_cmd.kind == DC_READ_WB || head_cmd.kind == DC_LB_WB ||
        head_cmd.kind == DC_IO_WB;
    issue_ctl.to_io = head_cmd.kind == DC_READ_IO || head_cmd.kind == DC_LB_IO ||
        head_cmd.kind == DC_WRITE_IO;
    issue_ctl.io_err = (issue_ctl.to_io || head_cmd.kind == DC_LB_RSP) && head_cmd.io_err;
    issue_ctl.clean_base = head_cmd.clean_base && !head_copy;
    issue_ctl.from_port = head_cmd.kind == DC_IO_WB || (head_late_write && !head_copy && !head_atomic);
    issue_ctl.late_write = head_late_write && !head_atomic;
    issue_ctl.copy = head_copy;
    issue_ctl.atomic = head_atomic;
    issue_ctl.at_slot = head_cmd.at_slot;
    issue_ctl.rsp_slot = head_cmd.rsp_slot;
    issue_ctl.wb_slot = head_cmd.wb_slot;
    issue_ctl.row = head_row;
    issue_ctl.wr_row = head_wr_row;
    issue_ctl.addr = head_cmd.addr;
  end

  // Advance the stage valids
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mac_valid_r <= 1'b0;
      sel_valid_r <= 1'b0;
      cor_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
      wr_valid_r  <= 1'b0;
    end else begin
      mac_valid_r <= issue;
      sel_valid_r <= mac_valid_r;
      cor_valid_r <= sel_valid_r;
      out_valid_r <= cor_valid_r;
      wr_valid_r  <= out_valid_r && out_ctl_r.late_write;
    end
  end

  // Advance beat control and line buffer data
  always_ff @(posedge i_clk) begin
    mac_ctl_r <= issue_ctl;
    sel_ctl_r <= mac_ctl_r;
    cor_ctl_r <= sel_ctl_r;
    out_ctl_r <= cor_ctl_r;
    wr_ctl_r  <= out_ctl_r;
    if (stage_pop) begin
      mac_lb_data_r <= stage_data;
    end
    sel_lb_data_r <= mac_lb_data_r;
  end

  // Select the macro or the line buffer
  always_ff @(posedge i_clk) begin
    if (sel_ctl_r.from_array) begin
      cor_data_r  <= tile_data_r[row_tile(sel_ctl_r.row)];
      cor_check_r <= tile_check_r[row_tile(sel_ctl_r.row)];
    end else begin
      cor_data_r  <= sel_lb_data_r;
      cor_check_r <= '0;
    end
  end

  // Find the first failing word for the log
  always_comb begin
    dec_word = '0;
    for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
      if (dec_single[word] || dec_double[word]) begin
        dec_word = WORD_INDEX_BITS'(word);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r  <= cor_ctl_r.from_array ? dec_data : cor_data_r;
    out_check_r <= dec_check;
    out_word_r  <= dec_word;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_single_r <= 1'b0;
      out_double_r <= 1'b0;
      out_double_word_r <= '0;
    end else begin
      out_single_r <= cor_valid_r && cor_ctl_r.from_array && (|dec_single);
      out_double_r <= cor_valid_r && cor_ctl_r.from_array && (|dec_double);
      out_double_word_r <= (cor_valid_r && cor_ctl_r.from_array) ? dec_double : '0;
    end
  end

  // Port write data

  // Fetch the port beat from the macro stage, so it arrives while the beat
  // is in the correction stage
  assign o_io_wd_req_valid = mac_valid_r && mac_ctl_r.from_port;
  assign o_io_wd_req_entry = mac_ctl_r.entry;
  assign o_io_wd_req_beat  = mac_ctl_r.beat;

  // Register the port beat as it arrives, and no strobe for a copy
  always_ff @(posedge i_clk) begin
    if (cor_valid_r && cor_ctl_r.from_port) begin
      wd_data_r <= i_io_wd_data;
      wd_strb_r <= i_io_wd_strb;
    end else if (cor_valid_r && cor_ctl_r.copy) begin
      wd_strb_r <= '0;
    end
  end

  // Atomic stage

  // Take the slot's fields behind the first read
  always_ff @(posedge i_clk) begin
    if (mac_valid_r && mac_ctl_r.atomic && !mac_ctl_r.beat) begin
      at_field_r <= i_at_fields[mac_ctl_r.at_slot];
    end
  end

  // Mark the location's bytes in its beat
  always_comb begin
    logic [4:2] lane;
    for (int byte_index = 0; byte_index < BEAT_STRB_WIDTH; byte_index++) begin
      lane = 3'(byte_index >> 2);
      at_strb[byte_index] = lane[4:3] == at_field_r.offset[4:3] &&
          (at_field_r.size == AT_SIZE_8 || lane[2] == at_field_r.offset[2]);
    end
  end

  // Load the ALU from the output stage of the location's beat
  assign at_target = at_field_r.offset[LINE_OFFSET_BITS-1];
  assign at_load = out_valid_r && out_ctl_r.atomic && out_ctl_r.beat == at_target;

  gw_data_atomic u_atomic (
      .i_clk    (i_clk),
      .i_load   (at_load),
      .i_op     (at_field_r.op),
      .i_size   (at_field_r.size),
      .i_high   (at_field_r.offset[2]),
      .i_word   (out_data_r[at_field_r.offset[4:3]*WORD_WIDTH+:WORD_WIDTH]),
      .i_operand(at_field_r.operand),
      .i_compare(at_field_r.compare),
      .o_value  (at_value)
  );

  // Hold both beats as read
  // The beat to answer and merge is always in the base register, beat 0
  // first and beat 1 behind it, so the merge stage selects between two
  // registers only.
  always_ff @(posedge i_clk) begin
    if (out_valid_r && out_ctl_r.atomic && !out_ctl_r.beat) begin
      at_base_r        <= out_data_r;
      at_base_double_r <= out_double_word_r;
    end else if (at_step_r[0]) begin
      at_base_r        <= at_next_r;
      at_base_double_r <= at_next_double_r;
    end
    if (at_last) begin
      at_next_r        <= out_data_r;
      at_next_double_r <= out_double_word_r;
    end
  end

  // Decide once both beats are checked
  // A clean line with any uncorrectable word is answered by a refill, so the
  // atomic sends and writes nothing. A dirty line with an uncorrectable
  // location is written back as read and answered with the error flag.
  assign at_last = out_valid_r && out_ctl_r.atomic && out_ctl_r.beat;
  assign at_fail_nxt = at_target ? out_double_word_r[at_field_r.offset[4:3]] :
      at_base_double_r[at_field_r.offset[4:3]];

  always_ff @(posedge i_clk) begin
    if (at_last) begin
      at_ctl_r <= out_ctl_r;
      at_clean_err_r <= out_ctl_r.clean_base && (at_base_double_r != '0 || out_double_word_r != '0);
      at_fail_r <= at_fail_nxt;
      at_base_strb_r <= (!at_target && !at_fail_nxt) ? at_strb : '0;
      at_next_strb_r <= (at_target && !at_fail_nxt) ? at_strb : '0;
    end else if (at_step_r[0]) begin
      at_base_strb_r <= at_next_strb_r;
    end
  end

  // Step through the cycles after the second beat
  // The first step answers and merges beat 0, the second answers and merges
  // beat 1 while beat 0 is written, and the third writes beat 1. The merge
  // select has a copy for each word, as the write selects do.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      at_step_r <= '0;
      at_merge_copy_r <= '0;
      at_answer_r <= 1'b0;
    end else begin
      at_step_r <= {at_step_r[1:0], at_last};
      at_merge_copy_r <= {WORDS_PER_BEAT{at_last || at_step_r[0]}};
      at_answer_r <= at_last || at_step_r[0];
    end
  end

  assign at_merging = at_step_r[0] || at_step_r[1];
  assign at_beat = at_step_r[1];

  assign at_write_nxt = at_merging && !at_clean_err_r;
  assign at_rsp_valid = at_merging && !at_clean_err_r;
  assign at_done = at_step_r[2];

  // Merge over the corrected base and encode
  assign merge_from_out = out_valid_r && out_ctl_r.late_write;
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_merge_word
    localparam int WORD_BYTES = BEAT_STRB_WIDTH / WORDS_PER_BEAT;

    assign merge_base[word*WORD_WIDTH+:WORD_WIDTH] = at_merge_copy_r[word] ?
        at_base_r[word*WORD_WIDTH+:WORD_WIDTH] : out_data_r[word*WORD_WIDTH+:WORD_WIDTH];
    assign merge_base_double[word] = at_merge_copy_r[word] ? at_base_double_r[word] :
        out_double_word_r[word];
    assign merge_port[word*WORD_WIDTH+:WORD_WIDTH] = at_merge_copy_r[word] ? at_value :
        wd_data_r[word*WORD_WIDTH+:WORD_WIDTH];
    assign merge_strb[word*WORD_BYTES+:WORD_BYTES] = at_merge_copy_r[word] ?
        at_base_strb_r[word*WORD_BYTES+:WORD_BYTES] : wd_strb_r[word*WORD_BYTES+:WORD_BYTES];
  end

  gw_data_merge u_merge (
      .i_base_data  (merge_base),
      .i_base_double(merge_base_double),
      .i_port_data  (merge_port),
      .i_port_strb  (merge_strb),
      .o_data       (merge_data),
      .o_check      (merge_check),
      .o_poisoned   (merge_poisoned)
  );

  always_ff @(posedge i_clk) begin
    if (merge_write_nxt) begin
      merge_data_r  <= merge_data;
      merge_check_r <= merge_check;
    end
  end

  // Write merged beats one cycle after the output stage or the atomic step
  assign merge_write_nxt = merge_from_out || at_write_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_copy_r <= '0;
    end else begin
      merge_copy_r <= {SELECT_COPIES{merge_write_nxt}};
    end
  end

  assign merge_write = merge_copy_r[0];

  // Decide a scrub one stage early
  // The rewrite is decided while the beat is still in the correction stage,
  // against the beats one stage behind where they will be, so the select of
  // the array port comes straight from a register.
  assign scrub_early =
      (issue && head_writes_array && head_row == cor_ctl_r.row) ||
      (mac_valid_r && mac_ctl_r.writes_array && mac_ctl_r.row == cor_ctl_r.row) ||
      (sel_valid_r && sel_ctl_r.writes_array && sel_ctl_r.row == cor_ctl_r.row);

  // Rewrite a corrected beat; a beat with any uncorrectable word is left as
  // it is, and a merged beat is written by the merge
  assign scrub_write_nxt = cor_valid_r && cor_ctl_r.from_array && !cor_ctl_r.late_write &&
      !cor_ctl_r.atomic && (|dec_single) && !(|dec_double) && !scrub_early;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_copy_r <= '0;
    end else begin
      scrub_copy_r <= {SELECT_COPIES{scrub_write_nxt}};
    end
  end

  assign scrub_write = scrub_copy_r[0];

  // Register the rewrite and its row for the array port
  // A scrub and a merged write never fall in one cycle, so the row is taken
  // by the merge flag, which comes from registers, rather than by the late
  // scrub decision.
  assign rewrite_nxt = scrub_write_nxt || merge_write_nxt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rewrite_r <= 1'b0;
    end else begin
      rewrite_r <= rewrite_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rewrite_row_r <= at_merging ? {at_ctl_r.wr_row[ROW_BITS-1:1], at_beat} :
        merge_from_out ? out_ctl_r.wr_row : cor_ctl_r.row;
  end

  // Hold a command behind a late write to its line
  // A merge, copy or atomic writes its line several cycles after its read,
  // so a command issued in the gaps behind it would read the old line, or
  // write a row that the late write then overwrites. This lets the tracker
  // release a line once its atomic is queued. The check is made at beat 0
  // only, because the write in flight may be the head's own beat 0.
  always_comb begin
    pending_valid[0] = mac_valid_r && (mac_ctl_r.late_write || mac_ctl_r.atomic);
    pending_valid[1] = sel_valid_r && (sel_ctl_r.late_write || sel_ctl_r.atomic);
    pending_valid[2] = cor_valid_r && (cor_ctl_r.late_write || cor_ctl_r.atomic);
    pending_valid[3] = out_valid_r && (out_ctl_r.late_write || out_ctl_r.atomic);
    pending_line[0] = mac_ctl_r.wr_row[ROW_BITS-1:1];
    pending_line[1] = sel_ctl_r.wr_row[ROW_BITS-1:1];
    pending_line[2] = cor_ctl_r.wr_row[ROW_BITS-1:1];
    pending_line[3] = out_ctl_r.wr_row[ROW_BITS-1:1];
    for (int step = 0; step < 3; step++) begin
      pending_valid[4+step] = at_step_r[step];
      pending_line[4+step] = at_ctl_r.wr_row[ROW_BITS-1:1];
    end
  end

  assign head_rd_line = head_row[ROW_BITS-1:1];
  assign head_wr_line = head_wr_row[ROW_BITS-1:1];

  always_comb begin
    head_hold = 1'b0;
    for (int stage = 0; stage < PENDING_STAGES; stage++) begin
      if (pending_valid[stage] && (pending_line[stage] == head_rd_line ||
                                pending_line[stage] == head_wr_line)) begin
        head_hold = 1'b1;
      end
    end
    // Wait for the atomic's operand beat
    if (head_atomic && !i_at_ready[head_cmd.at_slot]) begin
      head_hold = 1'b1;
    end
    if (head_beat || !(head_reads_array || head_writes_array || head_late_write)) begin
      head_hold = 1'b0;
    end
  end

  // Output stage

  // Note a scrub skipped because a younger beat already rewrote the row
  assign younger_write =
      (mac_valid_r && mac_ctl_r.writes_array && mac_ctl_r.row == out_ctl_r.row) ||
      (sel_valid_r && sel_ctl_r.writes_array && sel_ctl_r.row == out_ctl_r.row) ||
      (cor_valid_r && cor_ctl_r.writes_array && cor_ctl_r.row == out_ctl_r.row);

  // Answer an atomic from its held beats, which are sent only once both
  // are checked
  assign o_rsp_wr_valid = (out_valid_r && out_ctl_r.to_rsp) || at_rsp_valid;
  assign o_rsp_wr_slot = at_answer_r ? at_ctl_r.rsp_slot : out_ctl_r.rsp_slot;
  assign o_rsp_wr_beat = at_answer_r ? at_beat : out_ctl_r.beat;
  // Send zeros with an error-only answer from the line buffer, which holds
  // whatever line the entry had before
  assign o_rsp_wr_data = at_answer_r ? at_base_r : out_ctl_r.io_err ? '0 : out_data_r;
  assign o_rsp_wr_err = at_answer_r ? at_fail_r : out_double_r || out_ctl_r.io_err;

  // Announce beat 1 from the correction stage, which always moves on to the
  // output stage in the next cycle, or from the atomic's first step
  assign o_rsp_next_valid = (cor_valid_r && cor_ctl_r.to_rsp && cor_ctl_r.beat) ||
      (at_step_r[0] && !at_clean_err_r);
  assign o_rsp_next_slot = at_step_r[0] ? at_ctl_r.rsp_slot : cor_ctl_r.rsp_slot;

  assign o_wbd_valid = out_valid_r && out_ctl_r.to_wb;
  assign o_wbd_slot = out_ctl_r.wb_slot;
  assign o_wbd_beat = out_ctl_r.beat;
  assign o_wbd_data = out_ctl_r.from_port ? wd_data_r : out_data_r;

  assign o_io_rd_valid = out_valid_r && out_ctl_r.to_io;
  assign o_io_rd_entry = out_ctl_r.entry;
  assign o_io_rd_beat = out_ctl_r.beat;
  // Send zeros with a line operation that failed, because the line buffer
  // of a refill that never came still holds the entry's previous line
  assign o_io_rd_data = out_ctl_r.io_err ? '0 : out_data_r;
  assign o_io_rd_err = out_double_r || out_ctl_r.io_err;

  // Collect errors over both beats
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_err_r <= 1'b0;
    end else if (out_valid_r) begin
      done_err_r <= !out_ctl_r.beat && out_double_r;
    end
  end

  // Note a merge that keeps an uncorrectable word in either beat
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      merge_err_r <= 1'b0;
    end else if (out_valid_r && out_ctl_r.late_write) begin
      merge_err_r <= merge_poisoned || (out_ctl_r.beat && merge_err_r);
    end
  end

  // Complete a command with its last beat, a late write with its last array
  // write. A merge that keeps an uncorrectable word of a clean base is an
  // error, because the bank then drops the line.
  assign out_done = out_valid_r && out_ctl_r.beat && !out_ctl_r.late_write && !out_ctl_r.atomic;
  assign wr_done = wr_valid_r && wr_ctl_r.beat;

  // Complete an atomic with its second write, or in that cycle with the
  // error flag when a clean base kept it from writing
  assign o_done_valid = out_done || wr_done || at_done;
  assign o_done_entry = at_done ? at_ctl_r.entry : wr_done ? wr_ctl_r.entry : out_ctl_r.entry;
  assign o_done_kind = at_done ? at_ctl_r.kind : wr_done ? wr_ctl_r.kind : out_ctl_r.kind;
  assign o_done_err = at_done ? at_clean_err_r : wr_done ? merge_err_r && wr_ctl_r.clean_base :
      done_err_r || out_double_r || (out_ctl_r.io_err && out_ctl_r.to_io);

  // Report data errors
  assign o_err_valid = out_single_r || out_double_r;
  assign o_err.kind = out_double_r ? ERR_DATA_UNCORR : ERR_DATA_CORR;
  assign o_err.addr = out_ctl_r.addr;
  assign o_err.info = 16'({
    out_word_r,
    out_ctl_r.row[0],
    out_ctl_r.row[WAY_ID_WIDTH:1],
    MAX_SET_BITS'(out_ctl_r.row[ROW_BITS-1:WAY_ID_WIDTH+1])
  });

  // Assertions

`ifndef SYNTHESIS

  a_rsp_next :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_next_valid |=> o_rsp_wr_valid && o_rsp_wr_beat && o_rsp_wr_slot == $past(
      o_rsp_next_slot
  ));

  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_rsp_wr_valid && o_wbd_valid));

  a_scrub_decided_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   scrub_write == (out_valid_r && !out_ctl_r.late_write && !out_ctl_r.atomic &&
                                   out_single_r && !out_double_r && !younger_write));

  a_scrub_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_copy_r == '0 || &scrub_copy_r);

  a_scrub_has_array_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scrub_write |-> out_ctl_r.from_array);

  a_snp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lb_snp_valid && !o_lb_snp_ready |=>
                   i_lb_snp_valid && $stable(
      i_lb_snp_entry
  ) && $stable(
      i_lb_snp_beat
  ) && $stable(
      i_lb_snp_data
  ));

  a_putm_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_lb_putm_valid && !o_lb_putm_ready |=>
                   i_lb_putm_valid && $stable(
      i_lb_putm_entry
  ) && $stable(
      i_lb_putm_beat
  ) && $stable(
      i_lb_putm_data
  ));

  a_lb_read_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(lb_rd_en && lb_wr_en_r && lb_rd_addr == lb_wr_addr_r))
  else $error("line buffer row read in the cycle of its delayed write");

  a_merge_write_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_write |-> !scrub_write && !issue)
  else $error("merged beat write met a scrub or an issued beat");

  a_merge_copies_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_copy_r == '0 || &merge_copy_r);

  // An atomic writes its beats in its second and third steps
  logic at_write;
  row_t at_write_row;

  assign at_write = (at_step_r[1] || at_step_r[2]) && !at_clean_err_r;
  assign at_write_row = {at_ctl_r.wr_row[ROW_BITS-1:1], at_step_r[2]};

  a_merge_write_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge_write == (wr_valid_r || at_write));

  a_rewrite_row :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   rewrite_r == (scrub_write || merge_write) &&
                   (!scrub_write || rewrite_row_r == out_ctl_r.row) &&
                   (!merge_write || !wr_valid_r || rewrite_row_r == wr_ctl_r.wr_row) &&
                   (!merge_write || !at_write || rewrite_row_r == at_write_row));

  a_one_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(out_done && wr_done));

  a_one_output_io :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(o_io_rd_valid && (o_rsp_wr_valid || o_wbd_valid)));

  a_full_line_strobes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid_r && (out_ctl_r.kind == DC_IO_WRITE || out_ctl_r.kind == DC_IO_WB) |->
                   &wd_strb_r)
  else $error("full-line I/O write fetched a beat without every strobe");

  // A read or write of a row whose merged beat is still to be written would
  // see or be overwritten by stale data. The tracker keeps every other
  // command of the line behind the merge's completion, and the head hold
  // keeps it behind a copy.
  // A read or write of a row whose merged, copied or atomic beat is still to
  // be written would see or be overwritten by stale data. The head hold
  // keeps every command of the line behind it.
  logic head_row_pending;

  always_comb begin
    head_row_pending = 1'b0;
    if ((mac_valid_r && (mac_ctl_r.late_write || mac_ctl_r.atomic) &&
         (mac_ctl_r.wr_row == head_row || mac_ctl_r.wr_row == head_wr_row)) ||
        (sel_valid_r && (sel_ctl_r.late_write || sel_ctl_r.atomic) &&
         (sel_ctl_r.wr_row == head_row || sel_ctl_r.wr_row == head_wr_row)) ||
        (cor_valid_r && (cor_ctl_r.late_write || cor_ctl_r.atomic) &&
         (cor_ctl_r.wr_row == head_row || cor_ctl_r.wr_row == head_wr_row)) ||
        (out_valid_r && (out_ctl_r.late_write || out_ctl_r.atomic) &&
         (out_ctl_r.wr_row == head_row || out_ctl_r.wr_row == head_wr_row))) begin
      head_row_pending = 1'b1;
    end
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      if (at_step_r != '0 && !at_clean_err_r &&
          ({at_ctl_r.wr_row[ROW_BITS-1:1], beat[0]} == head_row ||
           {at_ctl_r.wr_row[ROW_BITS-1:1], beat[0]} == head_wr_row)) begin
        head_row_pending = 1'b1;
      end
    end
  end

  a_no_access_behind_merge :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && (head_reads_array || head_writes_array || head_late_write) |->
                   !head_row_pending)
  else $error("data command issued to a row with a late write not yet done");

  a_atomic_waits_for_operand :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && head_atomic && !head_beat |-> i_at_ready[head_cmd.at_slot])
  else $error("atomic issued before its operand beat arrived");

  a_atomic_steps_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(at_step_r))
  else $error("two atomics in their final steps at once");

  a_atomic_output_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   at_merging |->
                   !(out_valid_r && (out_ctl_r.to_rsp || out_ctl_r.to_wb || out_ctl_r.to_io ||
                                     out_ctl_r.late_write)) &&
                   !(at_step_r[0] && cor_valid_r && cor_ctl_r.to_rsp && cor_ctl_r.beat))
  else $error("atomic answer or merge met another beat");

  a_atomic_selects_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   at_merge_copy_r == {WORDS_PER_BEAT{at_merging}} && at_answer_r == at_merging);

  a_atomic_done_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) at_done |-> !out_done && !wr_done)
  else $error("atomic completion met another completion");

  a_atomic_done_with_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   at_done |-> (at_clean_err_r ? !merge_write : merge_write && rewrite_row_r[0]))
  else $error("atomic completed away from its last write");

  a_atomic_clean_err_silent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   at_merging && at_clean_err_r |-> !at_rsp_valid && !at_write_nxt)
  else $error("atomic over a failed clean base sent or wrote a beat");

  a_copy_ways_differ :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_cmd_valid && i_cmd.kind == DC_COPY |-> i_cmd.src_way != i_cmd.way)
  else $error("copy with one way as its source and target");

  // Write each copied beat to the target five cycles after its source read
  a_copy_write_follows_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   issue && head_copy |->
                   ##5 merge_write && wr_ctl_r.copy && rewrite_row_r == $past(head_wr_row, 5))
  else $error("copied beat not written to its target behind its read");

  a_copy_keeps_base :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   out_valid_r && out_ctl_r.copy |-> wd_strb_r == '0 && !out_ctl_r.from_port)
  else $error("copy merged a byte from the port");

  a_copy_no_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (out_valid_r && out_ctl_r.copy |->
                    !o_rsp_wr_valid && !o_wbd_valid && !o_io_rd_valid) and
                   (mac_valid_r && mac_ctl_r.copy |-> !o_io_wd_req_valid))
  else $error("copy sent a beat to a slot or fetched port data");

  a_copy_done_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_done_valid && o_done_kind == DC_COPY |-> wr_done && !o_done_err)
  else $error("copy completed outside its last write or with an error");

  a_set_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> 32'(i_cmd.set) < SETS);
`endif

endmodule
