// Single-port RAM wrapper

module gw_ram_1p
  import gw_ram_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_en,
    input  logic                  i_we,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    output logic [     WIDTH-1:0] o_rdata
);

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macro

    localparam int SHAPE = best_shape(RAM_1P, DEPTH, WIDTH);
    localparam int MACRO_DEPTH = shape_depth(RAM_1P, SHAPE);
    localparam int MACRO_WIDTH = shape_width(RAM_1P, SHAPE);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int WIDTH_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_WIDTH = WIDTH_TILES * MACRO_WIDTH;
    localparam int TILE_WIDTH = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [      TILE_WIDTH-1:0] tile;
    logic [     DEPTH_TILES-1:0] tile_en;
    logic [       PAD_WIDTH-1:0] wdata_pad;
    // verilator lint_off UNUSEDSIGNAL
    // Pad columns of the last width tile are read but never used
    logic [       PAD_WIDTH-1:0] tile_rdata  [DEPTH_TILES];
    // verilator lint_on UNUSEDSIGNAL
    logic                        read;
    logic                        read_r;
    logic [      TILE_WIDTH-1:0] tile_r;
    logic [           WIDTH-1:0] macro_rdata;
    logic [           WIDTH-1:0] hold_r;

    // Split the address into tile and row
    assign macro_addr = MACRO_ADDR_WIDTH'(i_addr);
    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_tile
      assign tile = TILE_WIDTH'(i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
    end else begin : g_one_tile
      assign tile = '0;
    end

    assign wdata_pad = PAD_WIDTH'(i_wdata);
    assign read = i_en && !i_we;

    for (genvar d = 0; d < DEPTH_TILES; d++) begin : g_depth
      assign tile_en[d] = i_en && (tile == TILE_WIDTH'(d));

      for (genvar w = 0; w < WIDTH_TILES; w++) begin : g_width
        case (SHAPE)
          0: begin : g_cell
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_cell
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_cell
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_cell
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          4: begin : g_cell
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          5: begin : g_cell
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          6: begin : g_cell
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          7: begin : g_cell
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_cell
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (tile_en[d]),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (tile_rdata[d][w*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

    // Track the last read
    // The macro's read data is undefined after a write, so the wrapper keeps
    // the last read word itself. read_r is loaded every cycle and needs no
    // reset.
    always_ff @(posedge i_clk) begin
      read_r <= read;
      if (read) begin
        tile_r <= tile;
      end
      if (read_r) begin
        hold_r <= macro_rdata;
      end
    end

    // Select the tile and hold
    always_comb begin
      macro_rdata = '0;
      for (int d = 0; d < DEPTH_TILES; d++) begin
        macro_rdata |= tile_rdata[d][WIDTH-1:0] & {WIDTH{tile_r == TILE_WIDTH'(d)}};
      end
    end

    assign o_rdata = read_r ? macro_rdata : hold_r;

  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> int'(i_addr) < DEPTH)
  else $error("RAM address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
