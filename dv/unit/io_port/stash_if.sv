// Stash side of the I/O port

interface io_stash_if
  import gw_pkg::*;
(
    input logic clk
);
  logic                                              rst_n;
  logic       [IO_USER_WIDTH-1:0]                    awuser;
  logic       [    NUM_CORES-1:0]                    stash_ctrl;
  logic       [    NUM_BANKS-1:0]                    hint_valid;
  logic       [    NUM_BANKS-1:0][CORE_ID_WIDTH-1:0] hint_core;
  line_addr_t [    NUM_BANKS-1:0]                    hint_addr;
  int                                                failures;

  a_hint_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(hint_valid))
  else begin
    failures++;
    $error("stash: X on a hint valid");
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_hint_known :
    assert property (@(posedge clk) disable iff (!rst_n) hint_valid[b] |-> !$isunknown(
        {hint_core[b], hint_addr[b]}
    ))
    else begin
      failures++;
      $error("stash: X on the hint of bank %0d", b);
    end
  end

  a_hint_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> hint_valid == '0)
  else begin
    failures++;
    $error("stash: hint in the cycle after reset was sampled low");
  end
endinterface
