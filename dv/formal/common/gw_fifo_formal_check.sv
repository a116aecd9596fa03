// FIFO bounds and pointer check for the proofs

module gw_fifo_formal_check #(
    parameter int DEPTH = 4,
    localparam int PTR_WIDTH = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int COUNT_WIDTH = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic i_pop,
    input logic o_full,
    input logic o_empty,
    input logic [PTR_WIDTH-1:0] wr_ptr_r,
    input logic [PTR_WIDTH-1:0] rd_ptr_r,
    input logic [COUNT_WIDTH-1:0] count_r
);

  logic [COUNT_WIDTH:0] ptr_sum;
  logic [COUNT_WIDTH:0] ptr_wrap;

  assign ptr_sum  = (COUNT_WIDTH + 1)'(rd_ptr_r) + (COUNT_WIDTH + 1)'(count_r);
  assign ptr_wrap = (ptr_sum >= (COUNT_WIDTH + 1)'(DEPTH)) ? ptr_sum - (COUNT_WIDTH + 1)'(DEPTH) :
      ptr_sum;

  a_fifo_count :
  assert property (@(posedge i_clk) !i_rst_n || (count_r <= COUNT_WIDTH'(DEPTH) &&
                   o_full == (count_r == COUNT_WIDTH'(DEPTH)) && o_empty == (count_r == '0) &&
                   (COUNT_WIDTH + 1)'(wr_ptr_r) == ptr_wrap));

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) !i_rst_n || !(i_push && o_full && !i_pop));

  a_fifo_no_underflow :
  assert property (@(posedge i_clk) !i_rst_n || !(i_pop && o_empty));

endmodule

bind gw_fifo gw_fifo_formal_check #(.DEPTH(DEPTH)) u_formal_check (.*);
