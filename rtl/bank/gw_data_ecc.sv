// Data beat SECDED

module gw_data_ecc
  import gw_pkg::*;
(
    // Encode
    input  beat_t                        i_enc_data,
    input  logic  [  WORDS_PER_BEAT-1:0] i_enc_poison,
    output logic  [BEAT_CHECK_WIDTH-1:0] o_enc_check,

    // Decode and correct
    input  beat_t                        i_dec_data,
    input  logic  [BEAT_CHECK_WIDTH-1:0] i_dec_check,
    output beat_t                        o_dec_data,
    output logic  [  WORDS_PER_BEAT-1:0] o_dec_single,
    output logic  [  WORDS_PER_BEAT-1:0] o_dec_double
);

  localparam int WORD_WIDTH = BEAT_WIDTH / WORDS_PER_BEAT;

  // A poisoned word is encoded as if its two lowest bits were flipped, so the
  // stored word always decodes as a double-bit error.
  localparam logic [WORD_WIDTH-1:0] POISON_FLIP = WORD_WIDTH'(2'b11);

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
    logic [WORD_WIDTH-1:0] enc_word;

    // Encode one word
    assign enc_word = i_enc_data[word*WORD_WIDTH+:WORD_WIDTH] ^
        (i_enc_poison[word] ? POISON_FLIP : '0);

    gw_secded_enc #(
        .DATA_WIDTH(WORD_WIDTH)
    ) u_enc (
        .i_data (enc_word),
        .o_check(o_enc_check[word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH])
    );

    // Decode one word
    gw_secded_dec #(
        .DATA_WIDTH(WORD_WIDTH)
    ) u_dec (
        .i_data  (i_dec_data[word*WORD_WIDTH+:WORD_WIDTH]),
        .i_check (i_dec_check[word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH]),
        .o_data  (o_dec_data[word*WORD_WIDTH+:WORD_WIDTH]),
        .o_single(o_dec_single[word]),
        .o_double(o_dec_double[word])
    );
  end

  // Check the package width against the code
  if (secded_check_bits(WORD_WIDTH) != DATA_CHECK_WIDTH) begin : g_width_check
    $error("DATA_CHECK_WIDTH does not match the SECDED code of a word");
  end

endmodule
