// L2 prefetcher

module gw_prefetch
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration from the control block. i_ctrl_write pulses in the cycle
    // a write of PF_CTRLp reaches i_ctrl.
    input part_t    [NUM_CORES-1:0]                        i_core_part,
    input pf_ctrl_t [NUM_PARTS-1:0]                        i_ctrl,
    input logic     [NUM_PARTS-1:0]                        i_ctrl_write,
    output logic    [NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0] o_cur_distance,

    // Training and counting events, one per bank
    input logic      [NUM_BANKS-1:0] i_event_valid,
    input pf_event_t [NUM_BANKS-1:0] i_event,

    // Prefetch queue heads, one per bank
    output logic    [NUM_BANKS-1:0] o_pf_valid,
    output pf_req_t [NUM_BANKS-1:0] o_pf,
    input  logic    [NUM_BANKS-1:0] i_pf_take
);

  assign o_cur_distance = '0;
  assign o_pf_valid     = '0;
  assign o_pf           = '0;

endmodule
