// SECDED decoder

module gw_secded_dec
  import gw_pkg::*;
#(
    parameter  int DATA_WIDTH  = 64,
    localparam int CHECK_WIDTH = secded_check_bits(DATA_WIDTH)
) (
    input  logic [ DATA_WIDTH-1:0] i_data,
    input  logic [CHECK_WIDTH-1:0] i_check,
    output logic [ DATA_WIDTH-1:0] o_data,
    output logic                   o_single,
    output logic                   o_double
);

  localparam int PARITY_BITS = CHECK_WIDTH - 1;
  localparam int CODE_BITS = DATA_WIDTH + PARITY_BITS;

  // Position map, the same as the encoder's
  function automatic int data_position(int data_index);
    int position;
    position = 1;
    for (int bit_index = 0; bit_index <= data_index; bit_index++) begin
      while ((position & (position - 1)) == 0) position++;
      if (bit_index < data_index) position++;
    end
    return position;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] cover_mask(int parity_index);
    logic [DATA_WIDTH-1:0] mask;
    for (int bit_index = 0; bit_index < DATA_WIDTH; bit_index++) begin
      mask[bit_index] = 1'((data_position(bit_index) >> parity_index) & 1);
    end
    return mask;
  endfunction

  logic [PARITY_BITS-1:0] syndrome;
  logic                   overall;
  logic                   in_range;
  logic [ DATA_WIDTH-1:0] flip;

  // Compute the syndrome
  for (genvar p = 0; p < PARITY_BITS; p++) begin : g_syndrome
    localparam logic [DATA_WIDTH-1:0] COVER = cover_mask(p);
    assign syndrome[p] = ^(i_data & COVER) ^ i_check[p];
  end

  assign overall  = ^{i_data, i_check};
  assign in_range = int'(syndrome) <= CODE_BITS;

  // Flip the data bit that the syndrome names
  for (genvar d = 0; d < DATA_WIDTH; d++) begin : g_flip
    localparam logic [PARITY_BITS-1:0] POSITION = PARITY_BITS'(data_position(d));
    assign flip[d] = overall && (syndrome == POSITION);
  end

  assign o_data   = i_data ^ flip;

  // Classify the error
  // An odd overall parity with a syndrome past the last code position can
  // only come from three or more flips, so it is reported as uncorrectable.
  assign o_single = overall && in_range;
  assign o_double = (!overall && (syndrome != '0)) || (overall && !in_range);

endmodule
