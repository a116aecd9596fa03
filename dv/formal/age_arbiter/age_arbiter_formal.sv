// Formal harness of the age arbiter

module age_arbiter_formal #(
    parameter int N = 4
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic [N-1:0] i_req,
    input logic         i_update
);

  logic [N-1:0] grant;
  logic         granted;
  logic         started_r;
  logic [N-1:0] served_r  [N];

  gw_age_arbiter #(
      .N(N)
  ) u_dut (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (i_req),
      .i_update(i_update),
      .o_grant (grant)
  );

  assign granted = i_update && (grant != '0);

  // Start in reset
  // The harness alone relies on an initial value, to mark the first cycle.
  initial started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
  end

  // Record the sources granted while each source waits
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N; s++) begin
      if (!i_rst_n || !i_req[s] || (granted && grant[s])) begin
        served_r[s] <= '0;
      end else if (granted) begin
        served_r[s] <= served_r[s] | grant;
      end
    end
  end

  // Grant is one-hot or zero, to a requester, and never zero with requests
  always_comb begin
    if (started_r) begin
      assert ((grant & (grant - 1'b1)) == '0);
      assert ((grant & ~i_req) == '0);
      assert ((i_req == '0) || (grant != '0));
    end
  end

  // No source is granted twice while another waits
  always_comb begin
    for (int s = 0; s < N; s++) begin
      if (started_r && i_req[s] && granted) assert ((grant & served_r[s]) == '0);
    end
  end

  // Reach the bound, a source still waiting after every other was granted
  always_comb begin
    if (started_r) cover (i_req[0] && (served_r[0] == {{(N - 1) {1'b1}}, 1'b0}));
  end

endmodule
