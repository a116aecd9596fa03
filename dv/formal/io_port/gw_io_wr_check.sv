// Order and count checks of the I/O port's write side

module gw_io_wr_check
  import gw_pkg::*;
#(
    localparam int BURSTS = IO_MAX_WRITES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [  IO_ID_WIDTH-1:0] i_io_awid,
    input logic [IO_USER_WIDTH-1:0] i_io_awuser,
    input logic [              7:0] i_io_awlen,
    input logic                     i_io_wlast,
    input logic                     o_io_bvalid,
    input logic                     i_io_bready,
    input logic [  IO_ID_WIDTH-1:0] o_io_bid,

    input logic       [NUM_BANKS-1:0]                    o_offer_stash,
    input line_addr_t [NUM_BANKS-1:0]                    o_offer_addr,
    input logic       [NUM_BANKS-1:0]                    i_offer_grant,
    input trk_id_t    [NUM_BANKS-1:0]                    i_grant_entry,
    input logic       [NUM_BANKS-1:0]                    i_io_done_valid,
    input trk_id_t    [NUM_BANKS-1:0]                    i_io_done_entry,
    input logic       [NUM_BANKS-1:0]                    i_io_done_err,
    input logic       [NUM_BANKS-1:0]                    o_hint_valid,
    input logic       [NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] o_hint_core,
    input line_addr_t [NUM_BANKS-1:0]                    o_hint_addr,

    input logic                      aw_accept,
    input logic [IO_BURST_WIDTH-1:0] aw_pick,
    input logic                      w_accept,
    input logic [IO_BURST_WIDTH-1:0] w_head,
    input logic [IO_BURST_WIDTH-1:0] b_burst_r,
    input logic [        BURSTS-1:0] complete,
    input logic [IO_BURST_WIDTH-1:0] entry_burst_r[NUM_BANKS][TRK_ENTRIES]
);

  // Accepted bursts until their response, by table row
  logic       [        BURSTS-1:0]                    open_r;
  logic       [        BURSTS-1:0]                    data_done_r;
  logic       [        BURSTS-1:0][  IO_ID_WIDTH-1:0] id_r;
  logic       [        BURSTS-1:0][              7:0] len_r;
  logic       [        BURSTS-1:0][              7:0] beats_r;
  logic       [        BURSTS-1:0][CORE_ID_WIDTH-1:0] core_r;
  logic       [        BURSTS-1:0][       BURSTS-1:0] older_r;
  logic       [  IO_BURST_WIDTH:0]                    outstanding_r;

  logic                                               b_handshake;
  logic                                               w_target_found;
  logic       [IO_BURST_WIDTH-1:0]                    w_target;
  logic                                               older_same_id;

  // Write line operations from grant to done, by bank and entry
  logic       [     NUM_BANKS-1:0][  TRK_ENTRIES-1:0] op_write_r;
  logic       [     NUM_BANKS-1:0][  TRK_ENTRIES-1:0] op_stash_r;
  line_addr_t                                         op_line_r      [NUM_BANKS][TRK_ENTRIES];
  logic       [     NUM_BANKS-1:0]                    hint_due_r;
  line_addr_t [     NUM_BANKS-1:0]                    hint_line_r;
  logic       [     NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] hint_core_r;

  assign b_handshake = o_io_bvalid && i_io_bready;

  // Find the burst that write data belongs to, the oldest one still taking data
  always_comb begin
    w_target_found = 1'b0;
    w_target = '0;
    for (int row = 0; row < BURSTS; row++) begin
      if (open_r[row] && !data_done_r[row] && (older_r[row] & open_r & ~data_done_r) == '0) begin
        w_target_found = 1'b1;
        w_target = IO_BURST_WIDTH'(row);
      end
    end
  end

  always_comb begin
    older_same_id = 1'b0;
    for (int row = 0; row < BURSTS; row++) begin
      if (open_r[row] && older_r[b_burst_r][row] && id_r[row] == id_r[b_burst_r]) begin
        older_same_id = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      data_done_r   <= '0;
      outstanding_r <= '0;
    end else begin
      outstanding_r <= outstanding_r + (IO_BURST_WIDTH + 1)'(aw_accept) -
          (IO_BURST_WIDTH + 1)'(b_handshake);
      if (w_accept) begin
        beats_r[w_target] <= beats_r[w_target] + 1'b1;
        if (i_io_wlast) begin
          data_done_r[w_target] <= 1'b1;
        end
      end
      if (b_handshake) begin
        open_r[b_burst_r] <= 1'b0;
      end
      if (aw_accept) begin
        open_r[aw_pick]      <= 1'b1;
        data_done_r[aw_pick] <= 1'b0;
        beats_r[aw_pick]     <= '0;
      end
    end
  end

  // A row taken again is younger than every open burst
  always_ff @(posedge i_clk) begin
    if (aw_accept) begin
      for (int row = 0; row < BURSTS; row++) begin
        older_r[row][aw_pick] <= 1'b0;
      end
      id_r[aw_pick]    <= i_io_awid;
      len_r[aw_pick]   <= i_io_awlen;
      core_r[aw_pick]  <= i_io_awuser[CORE_ID_WIDTH-1:0];
      older_r[aw_pick] <= open_r & ~(b_handshake ? BURSTS'(1) << b_burst_r : '0);
    end
  end

  // No burst is taken over a row still open
  a_wr_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !aw_accept || !open_r[aw_pick]);

  // At most the table's bursts are outstanding
  a_wr_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   outstanding_r <= (IO_BURST_WIDTH + 1)'(BURSTS));

  // Write data goes to the bursts in address order, with WLAST on beat len + 1
  a_wr_data_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !w_accept || (w_target_found && w_head == w_target &&
                                 i_io_wlast == (beats_r[w_target] == len_r[w_target])));

  // Each response answers the oldest open burst of its id, complete, once
  a_wr_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !b_handshake || (open_r[b_burst_r] && data_done_r[b_burst_r] &&
                                    complete[b_burst_r] && o_io_bid == id_r[b_burst_r] &&
                                    !older_same_id));

  // Follow each granted write with the stash flag of its offer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op_write_r <= '0;
      hint_due_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        hint_due_r[bank] <= i_io_done_valid[bank] && op_write_r[bank][i_io_done_entry[bank]] &&
            op_stash_r[bank][i_io_done_entry[bank]] && !i_io_done_err[bank];
        if (i_io_done_valid[bank]) begin
          op_write_r[bank][i_io_done_entry[bank]] <= 1'b0;
        end
        if (i_offer_grant[bank]) begin
          op_write_r[bank][i_grant_entry[bank]] <= 1'b1;
        end
      end
    end
  end

  // Take the target core from the AWUSER of the done operation's burst, whose
  // row stays open until its response, so it cannot be taken again by then
  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      hint_line_r[bank] <= op_line_r[bank][i_io_done_entry[bank]];
      hint_core_r[bank] <= core_r[entry_burst_r[bank][i_io_done_entry[bank]]];
      if (i_offer_grant[bank]) begin
        op_stash_r[bank][i_grant_entry[bank]] <= o_offer_stash[bank];
        op_line_r[bank][i_grant_entry[bank]]  <= o_offer_addr[bank];
      end
    end
  end

  // A hint follows exactly each done without error of a stash write, with its
  // line and its burst's target core
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_hint
    a_wr_hint :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_hint_valid[bank] == hint_due_r[bank] &&
                     (!o_hint_valid[bank] || (o_hint_addr[bank] == hint_line_r[bank] &&
                                              o_hint_core[bank] == hint_core_r[bank])));
  end

endmodule

bind gw_io_wr gw_io_wr_check u_check (.*);
