// Order and count checks of the I/O port's read side

module gw_io_rd_check
  import gw_pkg::*;
#(
    localparam int BURSTS = IO_MAX_READS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [IO_ID_WIDTH-1:0] i_io_arid,
    input logic [            7:0] i_io_arlen,
    input logic                   o_io_rvalid,
    input logic                   i_io_rready,
    input logic                   o_io_rlast,

    input logic                      ar_accept,
    input logic [IO_BURST_WIDTH-1:0] ar_pick,
    input logic                      r_issue,
    input logic                      r_last_beat,
    input logic [IO_BURST_WIDTH-1:0] r_burst_r,
    input io_burst_t                 r_info_r
);

  // Accepted bursts until their last beat leaves the buffer, by table row
  logic [BURSTS-1:0]                  open_r;
  logic [BURSTS-1:0][IO_ID_WIDTH-1:0] id_r;
  logic [BURSTS-1:0][            7:0] len_r;
  logic [BURSTS-1:0][            7:0] beats_r;
  logic [BURSTS-1:0][     BURSTS-1:0] older_r;

  // Bursts accepted and not yet ended at the R channel, and last beats on their way
  logic [IO_BURST_WIDTH:0] outstanding_r;
  logic [             1:0] lasts_r;
  logic                    r_end;
  logic                    older_same_id;

  assign r_end = o_io_rvalid && i_io_rready && o_io_rlast;

  always_comb begin
    older_same_id = 1'b0;
    for (int row = 0; row < BURSTS; row++) begin
      if (open_r[row] && older_r[r_burst_r][row] && id_r[row] == id_r[r_burst_r]) begin
        older_same_id = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r        <= '0;
      outstanding_r <= '0;
      lasts_r       <= '0;
    end else begin
      outstanding_r <= outstanding_r + (IO_BURST_WIDTH + 1)'(ar_accept) -
          (IO_BURST_WIDTH + 1)'(r_end);
      lasts_r <= lasts_r + 2'(r_issue && r_last_beat) - 2'(r_end);
      if (r_issue) begin
        beats_r[r_burst_r] <= beats_r[r_burst_r] + 1'b1;
        if (r_last_beat) begin
          open_r[r_burst_r] <= 1'b0;
        end
      end
      if (ar_accept) begin
        open_r[ar_pick] <= 1'b1;
        beats_r[ar_pick] <= '0;
      end
    end
  end

  // A row taken again is younger than every open burst
  always_ff @(posedge i_clk) begin
    if (ar_accept) begin
      for (int row = 0; row < BURSTS; row++) begin
        older_r[row][ar_pick] <= 1'b0;
      end
      id_r[ar_pick]    <= i_io_arid;
      len_r[ar_pick]   <= i_io_arlen;
      older_r[ar_pick] <= open_r & ~((r_issue && r_last_beat) ? BURSTS'(1) << r_burst_r : '0);
    end
  end

  // No burst is taken over a row still open
  a_rd_row_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !ar_accept || !open_r[ar_pick]);

  // At most the table's bursts are outstanding
  a_rd_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   outstanding_r <= (IO_BURST_WIDTH + 1)'(BURSTS));

  // Beats leave for the oldest open burst of their id, len + 1 of them, once
  a_rd_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !r_issue || (open_r[r_burst_r] && r_info_r.id == id_r[r_burst_r] &&
                                !older_same_id));

  a_rd_beat_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !r_issue || r_last_beat == (beats_r[r_burst_r] == len_r[r_burst_r]));

  // RLAST ends only a burst that was accepted and sent in full
  a_rd_last_sent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !r_end || (lasts_r != '0 && outstanding_r != '0));

endmodule

bind gw_io_rd gw_io_rd_check u_check (.*);
