// SECDED unit test

module tb;

  logic done_64;
  logic done_26;
  logic done_30;
  int   errors_64;
  int   errors_26;
  int   errors_30;

  secded_check #(
      .DATA_WIDTH(64)
  ) u_check_64 (
      .o_done  (done_64),
      .o_errors(errors_64)
  );

  secded_check #(
      .DATA_WIDTH(26)
  ) u_check_26 (
      .o_done  (done_26),
      .o_errors(errors_26)
  );

  secded_check #(
      .DATA_WIDTH(30)
  ) u_check_30 (
      .o_done  (done_30),
      .o_errors(errors_30)
  );

  initial begin
    wait (done_64 === 1'b1 && done_26 === 1'b1 && done_30 === 1'b1);
    if (errors_64 + errors_26 + errors_30 == 0) begin
      $display("secded: TEST PASSED");
    end else begin
      $error("secded: FAIL, %0d errors", errors_64 + errors_26 + errors_30);
    end
    $finish;
  end

endmodule
