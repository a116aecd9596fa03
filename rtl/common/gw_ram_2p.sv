// One-read one-write RAM wrapper

module gw_ram_2p
  import gw_ram_pkg::*;
#(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_rd_en,
    input  logic [ADDR_WIDTH-1:0] i_rd_addr,
    output logic [     WIDTH-1:0] o_rd_data,
    input  logic                  i_wr_en,
    input  logic [ADDR_WIDTH-1:0] i_wr_addr,
    input  logic [     WIDTH-1:0] i_wr_data
);

  // A read of the row written in the same cycle returns the old row, in the
  // flops and in the macro models. Callers bypass the new row themselves.

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flop

    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rd_data_r;

    always_ff @(posedge i_clk) begin
      if (i_wr_en) begin
        mem[i_wr_addr] <= i_wr_data;
      end
      if (i_rd_en) begin
        rd_data_r <= mem[i_rd_addr];
      end
    end

    assign o_rd_data = rd_data_r;

  end else begin : g_macro

    localparam int SHAPE = best_shape(RAM_2P, DEPTH, WIDTH);
    localparam int MACRO_DEPTH = shape_depth(RAM_2P, SHAPE);
    localparam int MACRO_WIDTH = shape_width(RAM_2P, SHAPE);
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int DEPTH_TILES = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int WIDTH_TILES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_WIDTH = WIDTH_TILES * MACRO_WIDTH;
    localparam int TILE_WIDTH = (DEPTH_TILES > 1) ? $clog2(DEPTH_TILES) : 1;

    logic [MACRO_ADDR_WIDTH-1:0] rd_macro_addr;
    logic [MACRO_ADDR_WIDTH-1:0] wr_macro_addr;
    logic [      TILE_WIDTH-1:0] rd_tile;
    logic [      TILE_WIDTH-1:0] wr_tile;
    logic [     DEPTH_TILES-1:0] tile_rd_en;
    logic [     DEPTH_TILES-1:0] tile_wr_en;
    logic [       PAD_WIDTH-1:0] wr_data_pad;
    // verilator lint_off UNUSEDSIGNAL
    // Pad columns of the last width tile are read but never used
    logic [       PAD_WIDTH-1:0] tile_rd_data  [DEPTH_TILES];
    // verilator lint_on UNUSEDSIGNAL
    logic [      TILE_WIDTH-1:0] rd_tile_r;

    // Split the addresses into tile and row
    assign rd_macro_addr = MACRO_ADDR_WIDTH'(i_rd_addr);
    assign wr_macro_addr = MACRO_ADDR_WIDTH'(i_wr_addr);
    if (ADDR_WIDTH > MACRO_ADDR_WIDTH) begin : g_tile
      assign rd_tile = TILE_WIDTH'(i_rd_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
      assign wr_tile = TILE_WIDTH'(i_wr_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH]);
    end else begin : g_one_tile
      assign rd_tile = '0;
      assign wr_tile = '0;
    end

    assign wr_data_pad = PAD_WIDTH'(i_wr_data);

    // The register file has separate read and write clocks, both on i_clk,
    // and a per-bit write mask that stays all ones because every write is a
    // whole row. Its only read arc starts at rclk (218 ps in its Liberty,
    // which is in ns where the cells are in ps), so the read data is taken to
    // hold while ren_in is low.
    for (genvar d = 0; d < DEPTH_TILES; d++) begin : g_depth
      assign tile_rd_en[d] = i_rd_en && (rd_tile == TILE_WIDTH'(d));
      assign tile_wr_en[d] = i_wr_en && (wr_tile == TILE_WIDTH'(d));

      for (genvar w = 0; w < WIDTH_TILES; w++) begin : g_width
        case (SHAPE)
          0: begin : g_cell
            fakeregfile_128x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_rd_en[d]),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rd_data[d][w*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (tile_wr_en[d]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          1: begin : g_cell
            fakeregfile_64x64 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_rd_en[d]),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rd_data[d][w*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (tile_wr_en[d]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
          default:
          begin : g_cell
            fakeregfile_32x46 u_macro (
                .rclk     (i_clk),
                .ren_in   (tile_rd_en[d]),
                .raddr_in (rd_macro_addr),
                .rdata_out(tile_rd_data[d][w*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (i_clk),
                .wen_in   (tile_wr_en[d]),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_pad[w*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        endcase
      end
    end

    // Select the tile of the last read
    always_ff @(posedge i_clk) begin
      if (i_rd_en) begin
        rd_tile_r <= rd_tile;
      end
    end

    always_comb begin
      o_rd_data = '0;
      for (int d = 0; d < DEPTH_TILES; d++) begin
        o_rd_data |= tile_rd_data[d][WIDTH-1:0] & {WIDTH{rd_tile_r == TILE_WIDTH'(d)}};
      end
    end

  end

`ifndef SYNTHESIS
  a_rd_addr_range :
  assert property (@(posedge i_clk) i_rd_en |-> int'(i_rd_addr) < DEPTH)
  else $error("RAM read address %0d past depth %0d", i_rd_addr, DEPTH);

  a_wr_addr_range :
  assert property (@(posedge i_clk) i_wr_en |-> int'(i_wr_addr) < DEPTH)
  else $error("RAM write address %0d past depth %0d", i_wr_addr, DEPTH);
`endif

endmodule
