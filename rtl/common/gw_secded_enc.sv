// SECDED encoder

module gw_secded_enc
  import gw_pkg::*;
#(
    parameter  int DATA_WIDTH  = 64,
    localparam int CHECK_WIDTH = secded_check_bits(DATA_WIDTH)
) (
    input  logic [ DATA_WIDTH-1:0] i_data,
    output logic [CHECK_WIDTH-1:0] o_check
);

  localparam int PARITY_BITS = CHECK_WIDTH - 1;

  // Code positions count from one with the Hamming bits at the powers of
  // two, so each data bit takes the next position that is not a power of two.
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

  logic [PARITY_BITS-1:0] parity;

  // Compute the Hamming bits
  for (genvar p = 0; p < PARITY_BITS; p++) begin : g_parity
    localparam logic [DATA_WIDTH-1:0] COVER = cover_mask(p);
    assign parity[p] = ^(i_data & COVER);
  end

  // Add the overall parity
  assign o_check = {^{i_data, parity}, parity};

endmodule
