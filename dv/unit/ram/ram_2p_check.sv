// One-read one-write RAM check for one shape

module ram_2p_check #(
    parameter int DEPTH  = 16,
    parameter int WIDTH  = 64,
    parameter int CYCLES = 20000
) (
    input  logic i_clk,
    output logic o_done,
    output int   o_errors
);

  localparam int ADDR_WIDTH = $clog2(DEPTH);
  localparam bit MACRO = DEPTH * WIDTH > 4096;

  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;
  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;

  gw_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk    (i_clk),
      .i_rd_en  (rd_en),
      .i_rd_addr(rd_addr),
      .o_rd_data(rd_data),
      .i_wr_en  (wr_en),
      .i_wr_addr(wr_addr),
      .i_wr_data(wr_data)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit written[DEPTH];
  bit last_known;
  int errors;
  int reads;
  int writes;
  int collisions;

  assign o_errors = errors;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) value = WIDTH'({value, $urandom()});
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors < 10) $error("ram_2p %0dx%0d: %s", DEPTH, WIDTH, what);
  endtask

  // Storage of a row in the first tile, as tests reach it
  if (MACRO) begin : g_inject
    task automatic flip(input int row, input int bit_index);
      u_dut.g_macro.g_depth[0].g_width[0].g_cell.u_macro.mem[row][bit_index] ^= 1'b1;
    endtask

    task automatic describe();
      $display("ram_2p %0dx%0d: macro shape %0d in %0d x %0d tiles, injected flip read back", DEPTH,
               WIDTH, u_dut.g_macro.SHAPE, u_dut.g_macro.DEPTH_TILES, u_dut.g_macro.WIDTH_TILES);
    endtask
  end else begin : g_inject
    task automatic flip(input int row, input int bit_index);
      u_dut.g_flop.mem[row][bit_index] ^= 1'b1;
    endtask

    task automatic describe();
      $display("ram_2p %0dx%0d: flops, injected flip read back", DEPTH, WIDTH);
    endtask
  end

  // One cycle on both ports, then check the read port
  // A read of the row written in the same cycle returns the old row.
  task automatic access (input logic do_rd, input int rd_row, input logic do_wr, input int wr_row);
    @(negedge i_clk);
    rd_en   = do_rd;
    rd_addr = ADDR_WIDTH'(rd_row);
    wr_en   = do_wr;
    wr_addr = ADDR_WIDTH'(wr_row);
    wr_data = random_word();
    @(posedge i_clk);
    if (do_rd) begin
      last_read  = model[rd_row];
      last_known = written[rd_row];
      reads++;
    end
    if (do_wr) begin
      model[wr_row]   = wr_data;
      written[wr_row] = 1'b1;
      writes++;
    end
    if (do_rd && do_wr && rd_row == wr_row) collisions++;
    #1;
    if (last_known && rd_data !== last_read) begin
      fail($sformatf("read data %h, expected %h", rd_data, last_read));
    end
  endtask

  initial begin
    int window;
    o_done = 1'b0;
    errors = 0;
    reads = 0;
    writes = 0;
    collisions = 0;
    rd_en = 1'b0;
    rd_addr = '0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    last_known = 1'b0;
    for (int row = 0; row < DEPTH; row++) written[row] = 1'b0;

    // Fill every row
    for (int row = 0; row < DEPTH; row++) access (1'b0, 0, 1'b1, row);

    // Random traffic on both ports, sometimes on a few rows
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) window = ($urandom_range(1) == 0) ? DEPTH : 3;
      access ($urandom_range(2) != 0, $urandom_range(window - 1), $urandom_range(1) != 0,
              $urandom_range(window - 1));
    end

    // Error injection through the storage array
    access (1'b0, 0, 1'b1, 3);
    g_inject.flip(3, 0);
    model[3][0] ^= 1'b1;
    access (1'b1, 3, 1'b0, 0);
    g_inject.describe();

    $display("ram_2p %0dx%0d: %0d reads, %0d writes, %0d same-row pairs, %0d errors", DEPTH, WIDTH,
             reads, writes, collisions, errors);
    if (collisions == 0) fail("no read met a write of its row");
    o_done = 1'b1;
  end

endmodule
