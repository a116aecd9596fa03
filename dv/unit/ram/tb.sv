// RAM wrapper unit test

module tb;

  localparam int CHECKS = 7;
  localparam int WATCHDOG_CYCLES = 400000;

  logic              clk;
  logic [CHECKS-1:0] done;
  int                errors[CHECKS];

  // Flops
  ram_1p_check #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_1p_flop (
      .i_clk   (clk),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  ram_2p_check #(
      .DEPTH(16),
      .WIDTH(64)
  ) u_2p_flop (
      .i_clk   (clk),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  // Macros, tiled in depth and width with padded columns
  ram_1p_check #(
      .DEPTH(1024),
      .WIDTH(70)
  ) u_1p_tiled (
      .i_clk   (clk),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  ram_1p_check #(
      .DEPTH(4096),
      .WIDTH(32)
  ) u_1p_check_bits (
      .i_clk   (clk),
      .o_done  (done[3]),
      .o_errors(errors[3])
  );

  ram_2p_check #(
      .DEPTH(256),
      .WIDTH(100)
  ) u_2p_tiled (
      .i_clk   (clk),
      .o_done  (done[4]),
      .o_errors(errors[4])
  );

  ram_2p_check #(
      .DEPTH(32),
      .WIDTH(256)
  ) u_2p_buffer (
      .i_clk   (clk),
      .o_done  (done[5]),
      .o_errors(errors[5])
  );

  ram_2p_check #(
      .DEPTH(64),
      .WIDTH(79)
  ) u_2p_state (
      .i_clk   (clk),
      .o_done  (done[6]),
      .o_errors(errors[6])
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    int total;
    $display("ram: %0d wrapper shapes", CHECKS);
    wait (done == '1);
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total == 0) begin
      $display("ram: TEST PASSED");
    end else begin
      $error("ram: FAIL, %0d errors", total);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "ram: FAIL, watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
