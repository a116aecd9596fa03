// Age arbiter unit test

module tb;

  localparam int N = 10;
  localparam int CYCLES = 50000;
  localparam int WATCHDOG_CYCLES = 100000;

  logic         clk;
  logic         rst_n;
  logic [N-1:0] req;
  logic         update;
  logic [N-1:0] grant;

  gw_age_arbiter #(
      .N(N)
  ) u_dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_req   (req),
      .i_update(update),
      .o_grant (grant)
  );

  // Reference order, oldest first
  int order[$];
  int waited[N];
  logic [N-1:0] passed_by[N];
  int errors;
  int grants;
  int max_wait;
  int hold_percent;
  int request_percent;

  function automatic logic [N-1:0] ref_grant(logic [N-1:0] requests);
    foreach (order[k]) begin
      if (requests[order[k]]) return N'(1) << order[k];
    end
    return '0;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors < 10) $error("age_arbiter: %s", what);
  endtask

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    logic [N-1:0] expect_grant;
    errors = 0;
    grants = 0;
    max_wait = 0;
    req = '0;
    update = 1'b0;
    rst_n = 1'b0;
    for (int s = 0; s < N; s++) begin
      order.push_back(s);
      waited[s] = 0;
      passed_by[s] = '0;
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    $display("age_arbiter: N=%0d, %0d cycles", N, CYCLES);

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Change the load every few hundred cycles
      if (cycle % 500 == 0) begin
        case ($urandom_range(
            2
        ))
          0: request_percent = 100;
          1: request_percent = 50;
          default: request_percent = 10;
        endcase
        hold_percent = ($urandom_range(1) == 0) ? 100 : 90;
      end

      // A waiting source mostly keeps its request up
      for (int s = 0; s < N; s++) begin
        if (req[s]) begin
          req[s] = $urandom_range(99) < hold_percent;
        end else begin
          req[s] = $urandom_range(99) < request_percent;
        end
      end
      update = $urandom_range(9) != 0;
      #1;

      // Compare with the reference
      expect_grant = ref_grant(req);
      if (grant !== expect_grant) begin
        fail($sformatf("cycle %0d: req %b grant %b, expected %b", cycle, req, grant, expect_grant));
      end

      // Wait bound
      for (int s = 0; s < N; s++) begin
        if (req[s] && update && grant != '0 && !grant[s]) begin
          if ((grant & passed_by[s]) != '0) begin
            fail($sformatf("cycle %0d: source %0d passed twice by %b", cycle, s, grant));
          end
        end
      end

      @(posedge clk);

      // Advance the reference and the wait counts
      for (int s = 0; s < N; s++) begin
        if (!req[s] || (update && grant[s])) begin
          waited[s] = 0;
          passed_by[s] = '0;
        end else if (update && grant != '0) begin
          waited[s]++;
          passed_by[s] |= grant;
          if (waited[s] > max_wait) max_wait = waited[s];
          if (waited[s] > N - 1) fail($sformatf("source %0d waited %0d grants", s, waited[s]));
        end
      end
      if (update && grant != '0) begin
        grants++;
        foreach (order[k]) begin
          if (grant[order[k]]) begin
            order.delete(k);
            break;
          end
        end
        order.push_back($clog2(grant));
      end
      @(negedge clk);
    end

    $display("age_arbiter: %0d grants, longest wait %0d grants (bound %0d), %0d errors", grants,
             max_wait, N - 1, errors);
    if (max_wait != N - 1) fail("the wait bound was never reached");
    if (errors == 0) begin
      $display("age_arbiter: TEST PASSED");
    end else begin
      $error("age_arbiter: FAIL, %0d errors", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "age_arbiter: FAIL, watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

endmodule
