// Flop FIFO, first-word fall-through

module gw_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_push,
    input  logic [      WIDTH-1:0] i_data,
    output logic                   o_full,
    input  logic                   i_pop,
    output logic [      WIDTH-1:0] o_data,
    output logic                   o_empty,
    output logic [COUNT_WIDTH-1:0] o_count
);

  localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_WIDTH-1:0] LAST = PTR_WIDTH'(DEPTH - 1);
  localparam logic [COUNT_WIDTH-1:0] FULL_COUNT = COUNT_WIDTH'(DEPTH);

  logic [WIDTH-1:0] mem[DEPTH];

  logic [PTR_WIDTH-1:0] wr_ptr_r;
  logic [PTR_WIDTH-1:0] wr_ptr_nxt;
  logic [PTR_WIDTH-1:0] rd_ptr_r;
  logic [PTR_WIDTH-1:0] rd_ptr_nxt;
  logic [COUNT_WIDTH-1:0] count_r;
  logic [COUNT_WIDTH-1:0] count_nxt;
  logic full_r;
  logic empty_r;

  // Advance pointers and count
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (i_push) begin
      wr_ptr_nxt = (wr_ptr_r == LAST) ? '0 : wr_ptr_r + 1'b1;
    end
    if (i_pop) begin
      rd_ptr_nxt = (rd_ptr_r == LAST) ? '0 : rd_ptr_r + 1'b1;
    end
    if (i_push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (i_pop && !i_push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      full_r   <= 1'b0;
      empty_r  <= 1'b1;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
      full_r   <= count_nxt == FULL_COUNT;
      empty_r  <= count_nxt == '0;
    end
  end

  // Write the tail entry
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem[wr_ptr_r] <= i_data;
    end
  end

  // Read the head entry
  always_comb begin
    o_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      o_data |= mem[i] & {WIDTH{rd_ptr_r == PTR_WIDTH'(i)}};
    end
  end

  assign o_full  = full_r;
  assign o_empty = empty_r;
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("push into a full FIFO");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pop from an empty FIFO");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH);

  a_flags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (full_r == (count_r == FULL_COUNT)) && (empty_r == (count_r == '0)));

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (int'(rd_ptr_r) < DEPTH) && (int'(wr_ptr_r) < DEPTH));
`endif

endmodule
