// Flop register file

module gw_regfile
  import gw_ram_pkg::*;
#(
    parameter int DEPTH = 16,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Write the addressed row
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      mem[i_wr_addr] <= i_wr_data;
    end
  end

  // Read without a register, for arrays small enough to stay in flops
  assign o_rd_data = mem[i_rd_addr];

  // Keep macro-sized arrays in gw_ram_1p or gw_ram_2p
  if (DEPTH * WIDTH > FLOP_MAX_BITS) begin : g_size_check
    $error("gw_regfile holds at most FLOP_MAX_BITS bits, use gw_ram_2p");
  end

endmodule
