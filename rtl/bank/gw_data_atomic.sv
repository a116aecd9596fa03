// Atomic ALU stage

module gw_data_atomic
  import gw_pkg::*;
(
    input logic i_clk,

    // Location word and fields, taken when i_load is set
    input logic              i_load,
    input atomic_op_e        i_op,
    input logic       [ 1:0] i_size,
    input logic              i_high,
    input logic       [63:0] i_word,
    input logic       [63:0] i_operand,
    input logic       [63:0] i_compare,

    // New value, repeated in both halves of the word at size 4
    output logic [63:0] o_value
);

  atomic_op_e        op_r;
  logic              half_r;
  logic       [63:0] old_r;
  logic       [63:0] operand_r;
  logic       [63:0] compare_r;
  logic       [32:0] sum_low;
  logic       [31:0] sum_high;
  logic       [31:0] sum_high_carry;
  logic       [63:0] sum;
  logic       [ 3:0] part_less;
  logic       [ 3:1] part_equal;
  logic              top_less_signed;
  logic              below_less;
  logic              less_signed;
  logic              less_unsigned;
  logic              equal;
  logic       [63:0] result;

  // Register the inputs
  // A 4-byte value is moved to the upper half with zeros below it, so one
  // 64-bit adder and comparator serve both sizes and the carry out of the
  // upper half is dropped as arithmetic mod 2^32 needs.
  always_ff @(posedge i_clk) begin
    if (i_load) begin
      op_r   <= i_op;
      half_r <= i_size != AT_SIZE_8;
      if (i_size == AT_SIZE_8) begin
        old_r     <= i_word;
        operand_r <= i_operand;
        compare_r <= i_compare;
      end else begin
        old_r     <= {i_high ? i_word[63:32] : i_word[31:0], 32'h0};
        operand_r <= {i_operand[31:0], 32'h0};
        compare_r <= {i_compare[31:0], 32'h0};
      end
    end
  end

  // Add in halves and compare in quarters. The upper half's sum is formed
  // for either carry and each quarter's compares beside the others, since a
  // long carry chain through the op select was the slowest path of the design.
  assign sum_low = {1'b0, old_r[31:0]} + {1'b0, operand_r[31:0]};
  assign sum_high = old_r[63:32] + operand_r[63:32];
  assign sum_high_carry = old_r[63:32] + operand_r[63:32] + 32'd1;
  assign sum = {sum_low[32] ? sum_high_carry : sum_high, sum_low[31:0]};

  for (genvar q = 0; q < 4; q++) begin : g_quarter
    assign part_less[q] = old_r[16*q+:16] < operand_r[16*q+:16];
  end
  for (genvar q = 1; q < 4; q++) begin : g_equal
    assign part_equal[q] = old_r[16*q+:16] == operand_r[16*q+:16];
  end

  assign top_less_signed = $signed(old_r[63:48]) < $signed(operand_r[63:48]);
  assign below_less = part_less[2] ||
      (part_equal[2] && (part_less[1] || (part_equal[1] && part_less[0])));
  assign less_signed = top_less_signed || (part_equal[3] && below_less);
  assign less_unsigned = part_less[3] || (part_equal[3] && below_less);
  assign equal = old_r == compare_r;

  always_comb begin
    case (op_r)
      AT_ADD:  result = sum;
      AT_CLR:  result = old_r & ~operand_r;
      AT_EOR:  result = old_r ^ operand_r;
      AT_SET:  result = old_r | operand_r;
      AT_SMAX: result = less_signed ? operand_r : old_r;
      AT_SMIN: result = less_signed ? old_r : operand_r;
      AT_UMAX: result = less_unsigned ? operand_r : old_r;
      AT_UMIN: result = less_unsigned ? old_r : operand_r;
      AT_SWAP: result = operand_r;
      AT_CAS:  result = equal ? operand_r : old_r;
      default: result = old_r;
    endcase
  end

  // Register the result
  always_ff @(posedge i_clk) begin
    o_value <= half_r ? {result[63:32], result[63:32]} : result;
  end

endmodule
