// Tracker issue pick and register

module gw_trk_issue
  import gw_pkg::*;
  import gw_bank_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES = TRK_ENTRIES
) (
    input logic i_clk,
    input logic i_rst_n,

    // Entries and their reservations
    // verilator lint_off UNUSEDSIGNAL
    input entry_t      [ENTRIES-1:0] i_state,
    input entry_cond_t [ENTRIES-1:0] i_cond,
    // verilator lint_on UNUSEDSIGNAL
    input logic        [ENTRIES-1:0] i_hold_rsp,
    input logic        [ENTRIES-1:0] i_hold_tok,
    input logic        [ENTRIES-1:0] i_hold_wb,

    // Head decided by the line CAM
    input trk_id_t                      i_cam_id,
    input logic     [      ENTRIES-1:0] i_cam_onehot,
    input logic                         i_cam_head,
    // verilator lint_off UNUSEDSIGNAL
    input adm_msg_t                     i_cam_msg,
    // verilator lint_on UNUSEDSIGNAL
    input logic     [ADM_SRC_WIDTH-1:0] i_cam_src,
    input part_t                        i_cam_part,
    input logic     [AT_SLOT_WIDTH-1:0] i_cam_at_slot,

    // Pipeline issue, and the entry it loads
    output logic                 o_issue_valid,
    output issue_t               o_issue,
    input  logic                 i_issue_take,
    output logic   [ENTRIES-1:0] o_issue_load
);

  logic    [          ENTRIES-1:0] fu_ready;
  logic    [          ENTRIES-1:0] fu_above_r;
  logic    [          ENTRIES-1:0] fu_pick;
  logic                            fu_any;
  logic                            new_head;
  logic                            issue_free;
  logic                            load_fu;
  logic                            load_queue;
  logic                            load_cam;
  logic    [          ENTRIES-1:0] load_sel;
  issue_t  [          ENTRIES-1:0] entry_issue;
  issue_t                          load_issue;
  issue_t                          cam_issue;
  logic                            issue_valid_r;
  issue_t                          issue_r;
  logic                            queue_push;
  logic                            queue_full;
  logic                            queue_empty;
  trk_id_t                         queue_head;
  // The queue holds every entry at most once, so its count is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic    [$clog2(ENTRIES+1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  // Build the issue of each entry and of a new head
  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      entry_issue[e]            = '0;
      entry_issue[e].entry      = trk_id_t'(e);
      entry_issue[e].pass       = i_state[e].pass;
      entry_issue[e].op         = i_state[e].op;
      entry_issue[e].addr       = i_state[e].addr;
      entry_issue[e].src        = i_state[e].src;
      entry_issue[e].txn        = i_state[e].txn;
      entry_issue[e].part       = i_state[e].part;
      entry_issue[e].by_way     = i_state[e].by_way;
      entry_issue[e].claimed    = i_state[e].op == OP_MNT_LOAD && i_state[e].claim;
      entry_issue[e].way        = (i_state[e].pass != PASS_REQ || entry_issue[e].claimed) ?
          i_state[e].way : i_state[e].mway;
      entry_issue[e].tok_taken  = i_state[e].tok_taken;
      entry_issue[e].snoop_data = i_state[e].snp_data;
      entry_issue[e].owner_kept = i_state[e].owner_kept;
      entry_issue[e].fill_err   = i_state[e].fill_err;
      entry_issue[e].err_grant  = i_state[e].err_grant;
      entry_issue[e].resv_rsp   = i_hold_rsp[e];
      entry_issue[e].resv_tok   = i_hold_tok[e];
      entry_issue[e].resv_wb    = i_hold_wb[e];
      entry_issue[e].at_slot    = i_state[e].at_slot;
      entry_issue[e].rsp_held   = i_state[e].rsp_held;
      entry_issue[e].rsp_slot   = i_state[e].rsp_slot;
      fu_ready[e]               = i_cond[e].fu_ready;
    end
    cam_issue        = '0;
    cam_issue.entry  = i_cam_id;
    cam_issue.pass   = PASS_REQ;
    cam_issue.op     = i_cam_msg.op;
    cam_issue.addr   = i_cam_msg.addr;
    cam_issue.src    = i_cam_src;
    cam_issue.txn    = i_cam_msg.txn;
    cam_issue.part   = i_cam_part;
    cam_issue.by_way = i_cam_msg.by_way;
    cam_issue.way     = i_cam_msg.way;
    cam_issue.at_slot = i_cam_at_slot;
  end

  // Choose what the register loads
  always_comb begin
    fu_any = fu_ready != '0;
    fu_pick = ENTRIES'(round_robin(entry_vec_t'(fu_ready), entry_vec_t'(fu_above_r)));
    new_head = i_cam_head && i_cam_msg.op != OP_PUTM;
    issue_free = !issue_valid_r || i_issue_take;
    load_fu = issue_free && fu_any;
    load_queue = issue_free && !fu_any && !queue_empty;
    load_cam = issue_free && !fu_any && queue_empty && new_head;
    queue_push = new_head && !load_cam;
    load_sel = load_fu ? fu_pick : load_queue ? ENTRIES'(decode(queue_head)) : '0;
    o_issue_load = load_cam ? i_cam_onehot : load_sel;
    load_issue = (load_cam ? cam_issue : '0) |
        select_issue(entry_vec_t'(load_sel), issues_t'(entry_issue));
  end

  gw_fifo #(
      .WIDTH(TRK_ID_WIDTH),
      .DEPTH(ENTRIES)
  ) u_new_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (queue_push),
      .i_data (i_cam_id),
      .o_full (queue_full),
      .i_pop  (load_queue),
      .o_data (queue_head),
      .o_empty(queue_empty),
      .o_count(queue_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue_valid_r <= 1'b0;
      issue_r       <= '0;
      fu_above_r    <= '0;
    end else begin
      if (issue_free) begin
        issue_valid_r <= load_fu || load_queue || load_cam;
        issue_r       <= load_issue;
      end
      if (load_fu) begin
        fu_above_r <= ~((fu_pick << 1) - 1'b1);
      end
    end
  end

  assign o_issue_valid = issue_valid_r;
  assign o_issue       = issue_r;

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_push |-> !queue_full);

  a_issue_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_issue_take |-> o_issue_valid);

  a_issue_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_issue_valid && !i_issue_take |=> o_issue_valid && $stable(
      o_issue
  ));

  a_issue_pick_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_issue_load));
`endif

endmodule
