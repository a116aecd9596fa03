// Bank error report merge

module gw_bank_errors
  import gw_pkg::*;
#(
    parameter int SOURCES = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic     [SOURCES-1:0] i_valid,
    input err_evt_t [SOURCES-1:0] i_err,

    output logic     o_valid,
    output err_evt_t o_err
);

  // Each source holds one report until the output takes it. A source that
  // reports again while its report still waits loses the newer one, which
  // only happens when several sources report in the same few cycles.
  logic     [SOURCES-1:0] held_r;
  err_evt_t [SOURCES-1:0] held_err_r;
  logic     [SOURCES-1:0] pick;

  // Pick the lowest waiting source
  always_comb begin
    pick = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (held_r[s]) begin
        pick = SOURCES'(1) << s;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r  <= '0;
      o_valid <= 1'b0;
    end else begin
      o_valid <= pick != '0;
      for (int s = 0; s < SOURCES; s++) begin
        if (pick[s]) begin
          o_err <= held_err_r[s];
        end
        // Load the report into a free holder whether or not it is valid, so
        // that the valid, which comes late from the tracker, sets only the flag
        if (!held_r[s] || pick[s]) begin
          held_err_r[s] <= i_err[s];
        end
        if (i_valid[s] && (!held_r[s] || pick[s])) begin
          held_r[s] <= 1'b1;
        end else if (pick[s]) begin
          held_r[s] <= 1'b0;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(pick));
`endif

endmodule
