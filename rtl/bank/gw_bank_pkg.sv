// Bank internal types

package gw_bank_pkg;

  import gw_pkg::*;

  localparam int CMD_FREE_WIDTH = 4;

  // Claims that entries newer than the set holder may take in its set
  localparam int SET_NEWER_CLAIMS = 2;

  // Pipeline pass of a tracker entry
  typedef enum logic [1:0] {
    PASS_REQ = 2'd0,
    PASS_SNOOP_DONE = 2'd1,
    PASS_FILL = 2'd2,
    PASS_UNLIST = 2'd3
  } pass_e;

  // Operation handed to the pipeline at issue
  typedef struct packed {
    trk_id_t entry;
    pass_e pass;
    bank_op_e op;
    line_addr_t addr;
    logic [ADM_SRC_WIDTH-1:0] src;
    core_txn_t txn;
    part_t part;
    logic by_way;
    logic [WAY_ID_WIDTH-1:0] way;
    logic claimed;
    logic tok_taken;
    logic snoop_data;
    logic owner_kept;
    logic fill_err;
    logic err_grant;
    logic resv_rsp;
    logic resv_tok;
    logic resv_wb;
    logic [AT_SLOT_WIDTH-1:0] at_slot;
    logic rsp_held;
    logic [RSP_SLOT_WIDTH-1:0] rsp_slot;
  } issue_t;

  // Outcome of a pass, returned to the tracker
  typedef enum logic [2:0] {
    RES_COMMIT = 3'd0,
    RES_RELINK = 3'd1,
    RES_WAIT_TOKEN = 3'd2,
    RES_WAIT_SET = 3'd3,
    RES_WAIT_RSP = 3'd4,
    RES_WAIT_WB = 3'd5,
    RES_REPLAY = 3'd6
  } res_e;

  // Phase an entry enters after a committed pass
  typedef enum logic [2:0] {
    NX_FREE = 3'd0,
    NX_ACK = 3'd1,
    NX_SNOOP = 3'd2,
    NX_MISS = 3'd3,
    NX_EVICT = 3'd4,
    NX_REPLAY = 3'd5,
    NX_DISP = 3'd6
  } next_e;

  typedef struct packed {
    trk_id_t entry;
    res_e kind;
    next_e next;
    logic [MAX_SET_BITS-1:0] set;
    logic set_released;
    logic claim;
    logic [WAY_ID_WIDTH-1:0] way;
    logic data_cmd;
    logic nodata;
    rspdn_op_e nodata_op;
    logic [NUM_CORES-1:0] snoop_mask;
    fwd_op_e snoop_op;
    logic vic_valid;
    logic vic_hold;
    line_addr_t vic_addr;
    part_t vic_part;
    logic vic_read;
    logic vic_wb;
    logic [WB_SLOT_WIDTH-1:0] wb_slot;
    logic [NUM_CORES-1:0] recall_mask;
    logic refill;
    logic no_fetch;
    logic err_grant;
    logic load_short;
    logic tok_taken;
    logic early;
    logic [RSP_SLOT_WIDTH-1:0] rsp_slot;
  } result_t;

  // Decision of the protocol engine for one pass
  typedef struct packed {
    logic uses_way;
    logic claim;
    logic miss;
    logic no_fetch;
    logic refill_only;
    logic wb_only;
    logic evict;
    logic evict_inval;
    logic evict_data;
    logic rsp;
    rspdn_op_e rsp_op;
    logic rsp_err;
    logic nodata;
    rspdn_op_e nodata_op;
    logic dc;
    data_cmd_e dc_kind;
    logic io_err;
    logic clean_base;
    logic drop;
    logic upd;
    way_state_t upd_state;
    sharers_t upd_sharers;
    logic install;
    logic prefetched;
    logic touch;
    logic [NUM_CORES-1:0] snoop_mask;
    fwd_op_e snoop_op;
    next_e next;
    logic err_grant;
    logic proto_err;
    logic putm_lost;
    logic mem_err;
    logic load;
    logic load_short;
    logic early;
  } action_t;

  // Protocol error info fields
  localparam logic [1:0] PROTO_CHANNEL_REQ = 2'd0;
  localparam logic [1:0] PROTO_CHANNEL_RSPUP = 2'd2;
  localparam logic [1:0] PROTO_CAUSE_NO_TXN = 2'd1;
  localparam logic [1:0] PROTO_CAUSE_OWNER = 2'd2;

  // Pack core, channel, opcode and cause into their info bits
  function automatic logic [15:0] proto_info(logic [CORE_ID_WIDTH-1:0] core, logic [1:0] channel,
                                             logic [2:0] opcode, logic [1:0] cause);
    return {2'b00, cause, 1'b0, opcode, 2'b00, channel, 1'b0, core};
  endfunction

  // Line address fields for a bank of a given set count
  function automatic logic [MAX_SET_BITS-1:0] line_set(line_addr_t addr, int set_bits);
    logic [MAX_SET_BITS-1:0] set;
    set = '0;
    for (int b = 0; b < MAX_SET_BITS; b++) begin
      if (b < set_bits) begin
        set[b] = addr[BANK_ID_WIDTH+b];
      end
    end
    return set;
  endfunction

  // Lowest set way of a mask
  function automatic logic [WAY_ID_WIDTH-1:0] way_index(way_mask_t mask);
    logic [WAY_ID_WIDTH-1:0] idx;
    idx = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (mask[w]) begin
        idx = WAY_ID_WIDTH'(w);
      end
    end
    return idx;
  endfunction

endpackage
