// Refill and writeback ordering checks of the memory interface

module gw_mem_if_check
  import gw_pkg::*;
#(
    parameter int PORTS = NUM_MEM_PORTS,
    parameter int ENTRIES = TRK_ENTRIES,
    localparam int BANKS_PER_PORT = NUM_BANKS / NUM_MEM_PORTS,
    localparam int LOCAL_BITS = $clog2(BANKS_PER_PORT)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       [NUM_BANKS-1:0] i_rd_valid,
    input trk_id_t    [NUM_BANKS-1:0] i_rd_entry,
    input line_addr_t [NUM_BANKS-1:0] i_rd_addr,
    input logic       [NUM_BANKS-1:0] o_fill_valid,
    input trk_id_t    [NUM_BANKS-1:0] o_fill_entry,
    input logic       [NUM_BANKS-1:0] o_fill_beat,
    input logic       [NUM_BANKS-1:0] i_fill_ready,

    input logic       [NUM_BANKS-1:0]                    i_wb_commit_valid,
    input logic       [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] i_wb_commit_slot,
    input logic       [NUM_BANKS-1:0]                    i_wb_commit_drop,
    input line_addr_t [NUM_BANKS-1:0]                    i_wb_commit_addr,

    input logic [NUM_MEM_PORTS-1:0]                   o_mem_awvalid,
    input logic [NUM_MEM_PORTS-1:0]                   i_mem_awready,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] o_mem_awid,
    input logic [NUM_MEM_PORTS-1:0][    PA_WIDTH-1:0] o_mem_awaddr,
    input logic [NUM_MEM_PORTS-1:0]                   o_mem_arvalid,
    input logic [NUM_MEM_PORTS-1:0]                   i_mem_arready,
    input logic [NUM_MEM_PORTS-1:0][MEM_ID_WIDTH-1:0] o_mem_arid,
    input logic [NUM_MEM_PORTS-1:0][    PA_WIDTH-1:0] o_mem_araddr,

    input logic       [NUM_BANKS-1:0]                    read_pop,
    input line_addr_t [NUM_BANKS-1:0]                    read_head_addr,
    input logic       [NUM_BANKS-1:0]                    b_valid,
    input logic       [NUM_BANKS-1:0][WB_SLOT_WIDTH-1:0] b_slot
);

  localparam int SLOTS = WB_BUF_LINES;
  localparam int BANKS = PORTS * BANKS_PER_PORT;

  typedef enum logic [1:0] {
    READ_IDLE,
    READ_QUEUED,
    READ_BEAT0,
    READ_BEAT1
  } read_state_e;

  // Committed writes until their response, with the writes committed before each
  logic       [BANKS-1:0][SLOTS-1:0]            write_open_r;
  logic       [BANKS-1:0][SLOTS-1:0]            write_sent_r;
  line_addr_t [BANKS-1:0][SLOTS-1:0]            write_addr_r;
  logic       [BANKS-1:0][SLOTS-1:0][SLOTS-1:0] write_older_r;
  logic       [BANKS-1:0]                       commit_write;

  // Refill reads until their second beat reaches the bank
  read_state_e [BANKS-1:0][ENTRIES-1:0] read_state_r;
  line_addr_t  [BANKS-1:0][ENTRIES-1:0] read_addr_r;

  // Writes of a line that a read of it must not pass
  logic [BANKS-1:0] read_hazard;
  logic [PORTS-1:0] aw_handshake;
  logic [PORTS-1:0] ar_handshake;
  logic [PORTS-1:0][BANK_ID_WIDTH-1:0] aw_bank;
  logic [PORTS-1:0][WB_SLOT_WIDTH-1:0] aw_slot;
  line_addr_t [PORTS-1:0] aw_line;
  logic [PORTS-1:0] aw_older_same_line;
  logic [PORTS-1:0][BANK_ID_WIDTH-1:0] ar_bank;
  trk_id_t [PORTS-1:0] ar_entry;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      commit_write[b] = i_wb_commit_valid[b] && !i_wb_commit_drop[b];
      read_hazard[b] = commit_write[b] && i_wb_commit_addr[b] == read_head_addr[b];
      for (int s = 0; s < SLOTS; s++) begin
        if (write_open_r[b][s] && write_addr_r[b][s] == read_head_addr[b]) begin
          read_hazard[b] = 1'b1;
        end
      end
    end
  end

  // Decode the write address and read address handshakes
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      aw_handshake[p] = o_mem_awvalid[p] && i_mem_awready[p];
      ar_handshake[p] = o_mem_arvalid[p] && i_mem_arready[p];
      aw_bank[p] = BANK_ID_WIDTH'(p * BANKS_PER_PORT) +
          BANK_ID_WIDTH'(o_mem_awid[p][MEM_ID_WIDTH-1-:LOCAL_BITS]);
      aw_slot[p] = o_mem_awid[p][WB_SLOT_WIDTH-1:0];
      aw_line[p] = o_mem_awaddr[p][PA_WIDTH-1:LINE_OFFSET_BITS];
      ar_bank[p] = BANK_ID_WIDTH'(p * BANKS_PER_PORT) +
          BANK_ID_WIDTH'(o_mem_arid[p][TRK_ID_WIDTH+:LOCAL_BITS]);
      ar_entry[p] = o_mem_arid[p][TRK_ID_WIDTH-1:0];
      aw_older_same_line[p] = 1'b0;
      for (int s = 0; s < SLOTS; s++) begin
        if (write_older_r[aw_bank[p]][aw_slot[p]][s] && write_open_r[aw_bank[p]][s] &&
            write_addr_r[aw_bank[p]][s] == aw_line[p]) begin
          aw_older_same_line[p] = 1'b1;
        end
      end
    end
  end

  // Follow each committed write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_open_r <= '0;
      write_sent_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (b_valid[b]) begin
          write_open_r[b][b_slot[b]] <= 1'b0;
        end
        if (commit_write[b]) begin
          write_open_r[b][i_wb_commit_slot[b]] <= 1'b1;
          write_sent_r[b][i_wb_commit_slot[b]] <= 1'b0;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (aw_handshake[p]) begin
          write_sent_r[aw_bank[p]][aw_slot[p]] <= 1'b1;
        end
      end
    end
  end

  // A slot committed again is younger than every write
  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (commit_write[b]) begin
        for (int s = 0; s < SLOTS; s++) begin
          write_older_r[b][s][i_wb_commit_slot[b]] <= 1'b0;
        end
        write_addr_r[b][i_wb_commit_slot[b]]  <= i_wb_commit_addr[b];
        write_older_r[b][i_wb_commit_slot[b]] <= write_open_r[b];
      end
    end
  end

  // Follow each refill read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_state_r <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (o_fill_valid[b] && i_fill_ready[b]) begin
          read_state_r[b][o_fill_entry[b]] <= o_fill_beat[b] ? READ_IDLE : READ_BEAT1;
        end
        if (i_rd_valid[b]) begin
          read_state_r[b][i_rd_entry[b]] <= READ_QUEUED;
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (ar_handshake[p]) begin
          read_state_r[ar_bank[p]][ar_entry[p]] <= READ_BEAT0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (i_rd_valid[b]) begin
        read_addr_r[b][i_rd_entry[b]] <= i_rd_addr[b];
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    // A refill leaves its queue only with no write of its line buffered or unanswered
    a_refill_after_writes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_pop[b] || !read_hazard[b]);

    // A bank asks for one refill per entry at a time
    a_refill_new_entry :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !i_rd_valid[b] || read_state_r[b][i_rd_entry[b]] == READ_IDLE);

    // Both beats of a refill reach the entry that asked, once and in order
    a_fill_expected :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !o_fill_valid[b] ||
                     read_state_r[b][o_fill_entry[b]] == (o_fill_beat[b] ? READ_BEAT1 : READ_BEAT0));

    // A write response answers a write sent to memory
    a_response_sent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !b_valid[b] || (write_open_r[b][b_slot[b]] && write_sent_r[b][b_slot[b]]));
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Writes of one line reach the port one at a time, in commit order
    a_write_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !aw_handshake[p] ||
                     (write_open_r[aw_bank[p]][aw_slot[p]] && !write_sent_r[aw_bank[p]][aw_slot[p]] &&
                      write_addr_r[aw_bank[p]][aw_slot[p]] == aw_line[p] && !aw_older_same_line[p]));

    // A refill address leaves once, for the line its entry asked for
    a_refill_sent_once :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     !ar_handshake[p] ||
                     (read_state_r[ar_bank[p]][ar_entry[p]] == READ_QUEUED &&
                      read_addr_r[ar_bank[p]][ar_entry[p]] ==
                      o_mem_araddr[p][PA_WIDTH-1:LINE_OFFSET_BITS]));
  end

endmodule

`ifndef FORMAL
bind gw_mem_if gw_mem_if_check u_check (.*);
`endif
