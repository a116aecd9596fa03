// Tag row SECDED

module gw_tag_ecc
  import gw_pkg::*;
#(
    parameter int TAG_DATA_WIDTH = 26,
    localparam int CHECK_WIDTH = secded_check_bits(TAG_DATA_WIDTH),
    localparam int WAY_WIDTH = TAG_DATA_WIDTH + CHECK_WIDTH
) (
    // Correct a row as read
    input  logic      [WAYS-1:0][     WAY_WIDTH-1:0] i_dec_row,
    output logic      [WAYS-1:0][TAG_DATA_WIDTH-1:0] o_dec_tags,
    output way_mask_t                                o_dec_single,
    output way_mask_t                                o_dec_double,

    // Encode a row for writing
    input  logic      [WAYS-1:0][TAG_DATA_WIDTH-1:0] i_enc_tags,
    input  way_mask_t                                i_enc_poison,
    output logic      [WAYS-1:0][     WAY_WIDTH-1:0] o_enc_row
);

  // A poisoned way is encoded as if its two lowest bits were flipped, so it
  // keeps decoding as a double-bit error.
  localparam logic [TAG_DATA_WIDTH-1:0] POISON_FLIP = TAG_DATA_WIDTH'(2'b11);

  for (genvar w = 0; w < WAYS; w++) begin : g_way
    logic [CHECK_WIDTH-1:0] enc_check;

    gw_secded_dec #(
        .DATA_WIDTH(TAG_DATA_WIDTH)
    ) u_dec (
        .i_data  (i_dec_row[w][TAG_DATA_WIDTH-1:0]),
        .i_check (i_dec_row[w][WAY_WIDTH-1:TAG_DATA_WIDTH]),
        .o_data  (o_dec_tags[w]),
        .o_single(o_dec_single[w]),
        .o_double(o_dec_double[w])
    );

    gw_secded_enc #(
        .DATA_WIDTH(TAG_DATA_WIDTH)
    ) u_enc (
        .i_data (i_enc_tags[w] ^ (i_enc_poison[w] ? POISON_FLIP : '0)),
        .o_check(enc_check)
    );

    assign o_enc_row[w] = {enc_check, i_enc_tags[w]};
  end

endmodule
