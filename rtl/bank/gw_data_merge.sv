// I/O write data merge

module gw_data_merge
  import gw_pkg::*;
(
    // Base beat, corrected, with its uncorrectable words
    input beat_t                      i_base_data,
    input logic  [WORDS_PER_BEAT-1:0] i_base_double,

    // Port beat and strobes
    input beat_t      i_port_data,
    input beat_strb_t i_port_strb,

    // Merged beat with new check bits, and whether it keeps a bad word
    output beat_t                        o_data,
    output logic  [BEAT_CHECK_WIDTH-1:0] o_check,
    output logic                         o_poisoned
);

  localparam int WORD_BYTES = BEAT_STRB_WIDTH / WORDS_PER_BEAT;

  logic [WORDS_PER_BEAT-1:0] poison;

  // Take strobed bytes from the port
  for (genvar byte_index = 0; byte_index < BEAT_STRB_WIDTH; byte_index++) begin : g_byte
    assign o_data[byte_index*8+:8] = i_port_strb[byte_index] ?
        i_port_data[byte_index*8+:8] : i_base_data[byte_index*8+:8];
  end

  // Poison uncorrectable words that keep a base byte
  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_word
    assign poison[word] = i_base_double[word] && !(&i_port_strb[word*WORD_BYTES+:WORD_BYTES]);
  end

  assign o_poisoned = poison != '0;

  // Encode the merged beat
  // The decoder of the shared SECDED block has no use here
  /* verilator lint_off UNUSEDSIGNAL */
  beat_t                        unused_dec_data;
  logic  [BEAT_CHECK_WIDTH-1:0] unused_dec_check;
  logic  [  WORDS_PER_BEAT-1:0] unused_dec_single;
  logic  [  WORDS_PER_BEAT-1:0] unused_dec_double;
  /* verilator lint_on UNUSEDSIGNAL */

  gw_data_ecc u_ecc (
      .i_enc_data  (o_data),
      .i_enc_poison(poison),
      .o_enc_check (o_check),
      .i_dec_data  ('0),
      .i_dec_check ('0),
      .o_dec_data  (unused_dec_data),
      .o_dec_check (unused_dec_check),
      .o_dec_single(unused_dec_single),
      .o_dec_double(unused_dec_double)
  );

endmodule
