// Bank error report merge

module gw_bank_errors
  import gw_pkg::*;
#(
    parameter int SOURCES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic     [SOURCES-1:0] i_valid,
    input  err_evt_t [SOURCES-1:0] i_err,
    output logic     [SOURCES-1:0] o_ready,

    output logic     o_valid,
    output err_evt_t o_err
);

  // Each source holds one report until the output takes it. A source that
  // reports again while its report still waits loses the newer one, unless
  // it waits for o_ready as the timeout reports do.
  logic     [SOURCES-1:0] held_r;
  err_evt_t [SOURCES-1:0] held_err_r;
  logic     [SOURCES-1:0] above_r;
  logic     [SOURCES-1:0] pick;

  function automatic logic [SOURCES-1:0] lowest(logic [SOURCES-1:0] vec);
    return vec & (~vec + 1'b1);
  endfunction

  // Pick round-robin, from the source after the last one picked
  assign pick = ((held_r & above_r) != '0) ? lowest(held_r & above_r) : lowest(held_r);

  assign o_ready = ~held_r | pick;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      above_r <= '0;
      o_valid <= 1'b0;
    end else begin
      o_valid <= pick != '0;
      if (pick != '0) begin
        above_r <= ~((pick << 1) - 1'b1);
      end
      for (int s = 0; s < SOURCES; s++) begin
        if (pick[s]) begin
          o_err <= held_err_r[s];
        end
        // Load the report into a free holder whether or not it is valid, so
        // that the valid, which comes late from the tracker, sets only the flag
        if (o_ready[s]) begin
          held_err_r[s] <= i_err[s];
        end
        if (i_valid[s] && o_ready[s]) begin
          held_r[s] <= 1'b1;
        end else if (pick[s]) begin
          held_r[s] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Count the cycles each report has waited
  logic [SOURCES-1:0][7:0] wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else begin
      for (int s = 0; s < SOURCES; s++) begin
        wait_r[s] <= (held_r[s] && !pick[s]) ? wait_r[s] + 1'b1 : '0;
      end
    end
  end

  a_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));

  for (genvar s = 0; s < SOURCES; s++) begin : g_fair
    a_pick_within_sources :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(wait_r[s]) < SOURCES)
    else $error("error source %0d waited %0d cycles", s, wait_r[s]);
  end
`endif

endmodule
