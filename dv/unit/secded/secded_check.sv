// SECDED check for one data width

module secded_check #(
    parameter int DATA_WIDTH = 64,
    parameter int WORDS = 4,
    parameter int DOUBLE_SAMPLES = 4000,
    parameter int TRIPLE_SAMPLES = 3000
) (
    output logic o_done,
    output int   o_errors
);

  localparam int CHECK_WIDTH = gw_pkg::secded_check_bits(DATA_WIDTH);
  localparam int PARITY_BITS = CHECK_WIDTH - 1;
  localparam int CODE_BITS = DATA_WIDTH + PARITY_BITS;
  localparam int TOTAL_BITS = DATA_WIDTH + CHECK_WIDTH;

  logic [DATA_WIDTH-1:0] data;
  logic [CHECK_WIDTH-1:0] check;
  logic [CHECK_WIDTH-1:0] enc_check;
  logic [DATA_WIDTH-1:0] dec_data;
  logic dec_single;
  logic dec_double;

  gw_secded_enc #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_enc (
      .i_data (data),
      .o_check(enc_check)
  );

  gw_secded_dec #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_dec (
      .i_data  (data),
      .i_check (check),
      .o_data  (dec_data),
      .o_single(dec_single),
      .o_double(dec_double)
  );

  // Reference encoder built on the textbook codeword
  // Positions 1 to CODE_BITS hold the word, the powers of two are Hamming
  // bits, and check bit PARITY_BITS is the parity of the whole codeword.
  function automatic logic [CHECK_WIDTH-1:0] ref_encode(logic [DATA_WIDTH-1:0] value);
    logic codeword[CODE_BITS+1];
    logic [CHECK_WIDTH-1:0] result;
    int next;
    next = 0;
    for (int position = 1; position <= CODE_BITS; position++) begin
      if ((position & (position - 1)) == 0) begin
        codeword[position] = 1'b0;
      end else begin
        codeword[position] = value[next];
        next++;
      end
    end
    for (int p = 0; p < PARITY_BITS; p++) begin
      logic parity;
      parity = 1'b0;
      for (int position = 1; position <= CODE_BITS; position++) begin
        if (((position >> p) & 1) == 1) parity ^= codeword[position];
      end
      codeword[1<<p] = parity;
      result[p] = parity;
    end
    result[PARITY_BITS] = 1'b0;
    for (int position = 1; position <= CODE_BITS; position++) begin
      result[PARITY_BITS] ^= codeword[position];
    end
    return result;
  endfunction

  function automatic logic [DATA_WIDTH-1:0] random_word();
    logic [DATA_WIDTH-1:0] value;
    value = '0;
    for (int i = 0; i < DATA_WIDTH; i += 32) begin
      value = DATA_WIDTH'({value, $urandom()});
    end
    return value;
  endfunction

  // Code position of a bit of {check, data}, zero for the overall parity bit
  function automatic int code_position(int flat_index);
    int next;
    if (flat_index >= DATA_WIDTH + PARITY_BITS) return 0;
    if (flat_index >= DATA_WIDTH) return 1 << (flat_index - DATA_WIDTH);
    next = 0;
    for (int position = 1; position <= CODE_BITS; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (next == flat_index) return position;
        next++;
      end
    end
    return -1;
  endfunction

  int errors;
  int singles;
  int doubles;
  int triples;

  assign o_errors = errors;

  // Apply one word with error bits and compare
  task automatic apply(input logic [DATA_WIDTH-1:0] golden, input logic [TOTAL_BITS-1:0] flips,
                       input int expect_kind);
    logic [CHECK_WIDTH-1:0] golden_check;
    golden_check  = ref_encode(golden);
    {check, data} = {golden_check, golden} ^ flips;
    #1;
    if (expect_kind == 0 || expect_kind == 1) begin
      if (dec_data !== golden || dec_single !== (expect_kind == 1) || dec_double !== 1'b0) begin
        errors++;
        if (errors < 10) begin
          $error("W%0d: word %h flips %h: data %h single %b double %b", DATA_WIDTH, golden, flips,
                 dec_data, dec_single, dec_double);
        end
      end
    end else begin
      if (dec_single !== 1'b0 || dec_double !== 1'b1) begin
        errors++;
        if (errors < 10) begin
          $error("W%0d: word %h flips %h: double not flagged (single %b double %b)", DATA_WIDTH,
                 golden, flips, dec_single, dec_double);
        end
      end
    end
  endtask

  initial begin
    logic [DATA_WIDTH-1:0] word;
    o_done  = 1'b0;
    errors  = 0;
    singles = 0;
    doubles = 0;
    triples = 0;

    // Encoder against the reference
    for (int n = 0; n < 2000; n++) begin
      word = (n < 2) ? {DATA_WIDTH{n[0]}} : random_word();
      data = word;
      #1;
      if (enc_check !== ref_encode(word)) begin
        errors++;
        $error("W%0d: encoder gives %h for %h, reference %h", DATA_WIDTH, enc_check, word,
               ref_encode(word));
      end
    end
    $display("secded W%0d: encoder checked on 2000 words", DATA_WIDTH);

    for (int w = 0; w < WORDS; w++) begin
      word = (w == 0) ? '0 : (w == 1) ? '1 : random_word();

      // Clean word
      apply(word, '0, 0);

      // Every single flip in data and check bits
      for (int i = 0; i < TOTAL_BITS; i++) begin
        apply(word, TOTAL_BITS'(1) << i, 1);
        singles++;
      end

      // Every pair of flips
      for (int i = 0; i < TOTAL_BITS; i++) begin
        for (int j = i + 1; j < TOTAL_BITS; j++) begin
          apply(word, (TOTAL_BITS'(1) << i) | (TOTAL_BITS'(1) << j), 2);
          doubles++;
        end
      end
    end
    $display("secded W%0d: %0d single and %0d double flips on %0d words", DATA_WIDTH, singles,
             doubles, WORDS);

    // Random pairs on random words
    for (int n = 0; n < DOUBLE_SAMPLES; n++) begin
      int i;
      int j;
      i = $urandom_range(TOTAL_BITS - 1);
      do j = $urandom_range(TOTAL_BITS - 1); while (j == i);
      apply(random_word(), (TOTAL_BITS'(1) << i) | (TOTAL_BITS'(1) << j), 2);
      doubles++;
    end
    $display("secded W%0d: %0d random double flips, %0d errors", DATA_WIDTH, DOUBLE_SAMPLES,
             errors);
    // Random triples, which are uncorrectable when the syndrome names no position
    for (int n = 0; n < TRIPLE_SAMPLES; n++) begin
      int i;
      int j;
      int k;
      int syndrome;
      i = $urandom_range(TOTAL_BITS - 1);
      do j = $urandom_range(TOTAL_BITS - 1); while (j == i);
      do k = $urandom_range(TOTAL_BITS - 1); while (k == i || k == j);
      syndrome = code_position(i) ^ code_position(j) ^ code_position(k);
      if (syndrome > CODE_BITS) begin
        apply(random_word(), (TOTAL_BITS'(1) << i) | (TOTAL_BITS'(1) << j) | (TOTAL_BITS'(1) << k),
              2);
        triples++;
      end
    end
    $display("secded W%0d: %0d detectable triple flips, %0d errors", DATA_WIDTH, triples, errors);
    o_done = 1'b1;
  end

endmodule
