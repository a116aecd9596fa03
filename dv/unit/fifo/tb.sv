// FIFO unit test

module tb;

  localparam int DEPTHS = 4;
  localparam int WATCHDOG_CYCLES = 200000;

  logic              clk;
  logic              rst_n;
  logic [DEPTHS-1:0] done;
  int                errors[DEPTHS];

  fifo_check #(
      .DEPTH(1)
  ) u_depth_1 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  fifo_check #(
      .DEPTH(2)
  ) u_depth_2 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  fifo_check #(
      .DEPTH(5)
  ) u_depth_5 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  fifo_check #(
      .DEPTH(8)
  ) u_depth_8 (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
  end

  initial begin
    int total;
    $display("fifo: depths 1, 2, 5 and 8");
    wait (done == '1);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("fifo: TEST PASSED");
    end else begin
      $error("fifo: FAIL, %0d errors", total);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "fifo: FAIL, watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
