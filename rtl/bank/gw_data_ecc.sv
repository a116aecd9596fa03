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
    output logic  [BEAT_CHECK_WIDTH-1:0] o_dec_check,
    output logic  [  WORDS_PER_BEAT-1:0] o_dec_single,
    output logic  [  WORDS_PER_BEAT-1:0] o_dec_double
);

  localparam int WORD_WIDTH = BEAT_WIDTH / WORDS_PER_BEAT;
  localparam int PARITY_BITS = DATA_CHECK_WIDTH - 1;

  // A poisoned word is encoded as if its two lowest bits were flipped, so the
  // stored word always decodes as a double-bit error.
  localparam logic [WORD_WIDTH-1:0] POISON_FLIP = WORD_WIDTH'(2'b11);

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
    logic [      WORD_WIDTH-1:0] enc_word;
    logic [DATA_CHECK_WIDTH-1:0] stored_check;
    // The recomputed overall bit is not needed, the overall parity is taken
    // over the stored word directly
    /* verilator lint_off UNUSEDSIGNAL */
    logic [DATA_CHECK_WIDTH-1:0] recomputed_check;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [     PARITY_BITS-1:0] syndrome;
    logic                        overall;
    logic [DATA_CHECK_WIDTH-1:0] check_flip;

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

    // Correct the stored check bits
    // The corrected check bits equal the code of the corrected data, but they
    // are found from the syndrome in parallel with the decoder, so a scrub
    // rewrite needs no encoder behind the correction.
    assign stored_check = i_dec_check[word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH];

    gw_secded_enc #(
        .DATA_WIDTH(WORD_WIDTH)
    ) u_syndrome (
        .i_data (i_dec_data[word*WORD_WIDTH+:WORD_WIDTH]),
        .o_check(recomputed_check)
    );

    assign syndrome = recomputed_check[PARITY_BITS-1:0] ^ stored_check[PARITY_BITS-1:0];
    assign overall  = ^{i_dec_data[word*WORD_WIDTH+:WORD_WIDTH], stored_check};

    // Flip a Hamming bit named by a power-of-two syndrome, or the overall bit
    for (genvar p = 0; p < PARITY_BITS; p++) begin : g_flip
      assign check_flip[p] = overall && syndrome == PARITY_BITS'(1 << p);
    end
    assign check_flip[PARITY_BITS] = overall && syndrome == '0;

    assign o_dec_check[word*DATA_CHECK_WIDTH+:DATA_CHECK_WIDTH] = stored_check ^ check_flip;
  end

  // Check the package width against the code
  if (secded_check_bits(WORD_WIDTH) != DATA_CHECK_WIDTH) begin : g_width_check
    $error("DATA_CHECK_WIDTH does not match the SECDED code of a word");
  end

endmodule
