// Bank side of the I/O port, one bank

interface io_bank_if
  import gw_pkg::*;
(
    input logic clk
);
  logic                        rst_n;
  logic                        adm_valid;
  adm_msg_t                    adm;
  logic                        grant;
  logic                        grant_ready;
  trk_id_t                     entry;
  logic                        rd_valid;
  trk_id_t                     rd_entry;
  logic                        rd_beat;
  beat_t                       rd_data;
  logic                        rd_err;
  logic                        wd_req_valid;
  trk_id_t                     wd_req_entry;
  logic                        wd_req_beat;
  beat_t                       wd_data;
  logic     [BEAT_WIDTH/8-1:0] wd_strb;
  logic                        done_valid;
  trk_id_t                     done_entry;
  logic                        done_err;
  int                          failures;

  // Grant in the cycle of the request, as the bank's arbiter does
  assign grant = adm_valid && grant_ready;

  a_adm_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(adm_valid))
  else begin
    failures++;
    $error("bank: X on the admission valid");
  end

  a_adm_payload_known :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid |-> !$isunknown(adm))
  else begin
    failures++;
    $error("bank: X in the admission message");
  end

  a_adm_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !adm_valid)
  else begin
    failures++;
    $error("bank: admission request in the cycle after reset was sampled low");
  end

  // An offer stays unchanged until granted
  a_adm_held :
  assert property (@(posedge clk) disable iff (!rst_n) adm_valid && !grant |=> adm_valid && $stable(
      adm
  ))
  else begin
    failures++;
    $error("bank: admission offer withdrawn or changed before its grant");
  end
endinterface
