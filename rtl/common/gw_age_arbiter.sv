// Age-matrix arbiter

module gw_age_arbiter #(
    parameter int N = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_req,
    input  logic         i_update,
    output logic [N-1:0] o_grant
);

  localparam int PAIRS = N * (N - 1) / 2;

  // One bit per pair i < j, set while source i is older than source j
  function automatic int pair(int i, int j);
    return i * (2 * N - i - 1) / 2 + j - i - 1;
  endfunction

  logic [PAIRS-1:0] age_r;
  logic [PAIRS-1:0] age_nxt;
  logic [    N-1:0] older   [N];
  logic             update;

  // Expand the full matrix
  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        if (i < j) begin
          older[i][j] = age_r[pair(i, j)];
        end else if (i > j) begin
          older[i][j] = !age_r[pair(j, i)];
        end else begin
          older[i][j] = 1'b1;
        end
      end
    end
  end

  // Grant the oldest requester
  always_comb begin
    for (int i = 0; i < N; i++) begin
      o_grant[i] = i_req[i] && ((older[i] | ~i_req) == '1);
    end
  end

  assign update = i_update && (o_grant != '0);

  // Move the granted source behind every other
  always_comb begin
    age_nxt = age_r;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        if (update && o_grant[i]) begin
          age_nxt[pair(i, j)] = 1'b0;
        end else if (update && o_grant[j]) begin
          age_nxt[pair(i, j)] = 1'b1;
        end
      end
    end
  end

  // Reset with index 0 oldest
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '1;
    end else begin
      age_r <= age_nxt;
    end
  end

`ifndef SYNTHESIS
  // Record the sources granted while each source waits
  logic [N-1:0] served_r[N];

  always_ff @(posedge i_clk) begin
    for (int s = 0; s < N; s++) begin
      if (!i_rst_n || !i_req[s] || (update && o_grant[s])) begin
        served_r[s] <= '0;
      end else if (update) begin
        served_r[s] <= served_r[s] | o_grant;
      end
    end
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requester :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_when_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0));

  for (genvar s = 0; s < N; s++) begin : g_wait_bound
    a_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req[s] && update |-> (o_grant & served_r[s]) == '0)
    else $error("source %0d passed over by a source granted twice", s);
  end
`endif

endmodule
