// Simulation model of the fakeram7_64x28 macro

module fakeram7_64x28 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 5:0] addr_in,
    input  logic [27:0] wd_in,
    output logic [27:0] rd_out
);

  logic [27:0] mem[64];

  // Write, or read one cycle later
  // The macro's views leave read data after a write undefined, so it is X
  // here. A plain always block lets tests deposit errors into mem.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
