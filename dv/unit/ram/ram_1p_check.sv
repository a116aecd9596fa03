// Single-port RAM check for one shape

module ram_1p_check #(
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

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wdata;
  logic [     WIDTH-1:0] rdata;

  gw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  logic [WIDTH-1:0] model[DEPTH];
  logic [WIDTH-1:0] last_read;
  bit written[DEPTH];
  bit last_known;
  int errors;
  int reads;
  int writes;
  int held;

  assign o_errors = errors;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < WIDTH; i += 32) value = WIDTH'({value, $urandom()});
    return value;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors < 10) $error("ram_1p %0dx%0d: %s", DEPTH, WIDTH, what);
  endtask

  // One access, then check the read port in the next cycle
  task automatic access (input logic do_en, input logic do_we, input int row);
    @(negedge i_clk);
    en = do_en;
    we = do_we;
    addr = ADDR_WIDTH'(row);
    wdata = random_word();
    @(posedge i_clk);
    if (do_en && do_we) begin
      model[row]   = wdata;
      written[row] = 1'b1;
      writes++;
    end else if (do_en) begin
      last_read  = model[row];
      last_known = written[row];
      reads++;
    end else begin
      held++;
    end
    #1;
    if (last_known && rdata !== last_read) begin
      fail($sformatf("read data %h, expected %h", rdata, last_read));
    end
  endtask

  // Storage of row 3 in the first tile, as tests reach it
  if (MACRO) begin : g_inject
    task automatic flip(input int row, input int bit_index);
      u_dut.g_macro.g_depth[0].g_width[0].g_cell.u_macro.mem[row][bit_index] ^= 1'b1;
    endtask

    task automatic describe();
      $display("ram_1p %0dx%0d: macro shape %0d in %0d x %0d tiles, injected flip read back", DEPTH,
               WIDTH, u_dut.g_macro.SHAPE, u_dut.g_macro.DEPTH_TILES, u_dut.g_macro.WIDTH_TILES);
    endtask
  end else begin : g_inject
    task automatic flip(input int row, input int bit_index);
      u_dut.g_flop.mem[row][bit_index] ^= 1'b1;
    endtask

    task automatic describe();
      $display("ram_1p %0dx%0d: flops, injected flip read back", DEPTH, WIDTH);
    endtask
  end

  initial begin
    int window;
    o_done = 1'b0;
    errors = 0;
    reads = 0;
    writes = 0;
    held = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    last_known = 1'b0;
    for (int row = 0; row < DEPTH; row++) written[row] = 1'b0;

    // Fill every row
    for (int row = 0; row < DEPTH; row++) access (1'b1, 1'b1, row);

    // Random reads, writes and idle cycles, sometimes on a few rows
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (cycle % 1000 == 0) window = ($urandom_range(1) == 0) ? DEPTH : 4;
      case ($urandom_range(
          3
      ))
        0: access (1'b0, 1'b0, 0);
        1: access (1'b1, 1'b1, $urandom_range(window - 1));
        default: access (1'b1, 1'b0, $urandom_range(window - 1));
      endcase
    end

    // Error injection through the storage array
    access (1'b1, 1'b1, 3);
    g_inject.flip(3, 0);
    model[3][0] ^= 1'b1;
    access (1'b1, 1'b0, 3);
    g_inject.describe();

    $display("ram_1p %0dx%0d: %0d reads, %0d writes, %0d idle, %0d errors", DEPTH, WIDTH, reads,
             writes, held, errors);
    o_done = 1'b1;
  end

endmodule
