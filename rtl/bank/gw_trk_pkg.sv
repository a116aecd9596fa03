// Tracker types

package gw_trk_pkg;

  import gw_pkg::*;
  import gw_bank_pkg::*;

  typedef enum logic [2:0] {
    PH_CHAIN = 3'd0,
    PH_READY = 3'd1,
    PH_WAIT  = 3'd2,
    PH_SNOOP = 3'd3,
    PH_MISS  = 3'd4,
    PH_ACK   = 3'd5,
    PH_DONE  = 3'd6,
    PH_DISP  = 3'd7
  } phase_e;

  typedef enum logic [1:0] {
    W_TOKEN = 2'd0,
    W_SET = 2'd1,
    W_RSP = 2'd2,
    W_WB = 2'd3
  } wait_e;

  // State of one entry
  typedef struct packed {
    logic valid;
    phase_e phase;
    pass_e pass;
    wait_e wait_kind;
    logic fu_pend;
    logic stolen;
    logic in_chain;
    logic req_succ_v;
    trk_id_t req_succ;
    logic vic_succ_v;
    trk_id_t vic_succ;
    logic hand_v;
    trk_id_t hand;
    logic vic_hold;
    logic evicting;
    line_addr_t vic_addr;
    part_t vic_part;
    logic vic_wb;
    logic [WB_SLOT_WIDTH-1:0] wb_slot;
    logic vic_read;
    logic vic_data;
    logic wbc_pend;
    logic claim;
    logic [MAX_SET_BITS-1:0] set;
    logic [WAY_ID_WIDTH-1:0] way;
    logic [NUM_CORES-1:0] snp_pend;
    logic [NUM_CORES-1:0] snp_wait;
    fwd_op_e snp_op;
    logic snp_recall;
    logic snp_data;
    logic owner_kept;
    logic refill;
    logic [1:0] fill_beats;
    logic fill_err;
    logic [1:0] putm_beats;
    logic [1:0] dc_pend;
    logic data_err;
    logic err_grant;
    logic load_short;
    logic tok_taken;
    logic nodata_pend;
    rspdn_op_e nodata_op;
    logic seen;
    logic [ADM_SRC_WIDTH-1:0] src;
    logic quota;
    part_t part;
    bank_op_e op;
    line_addr_t addr;
    core_txn_t txn;
    logic by_way;
    logic [WAY_ID_WIDTH-1:0] mway;
    logic [AT_SLOT_WIDTH-1:0] at_slot;
    logic early;
    logic rsp_held;
    logic [RSP_SLOT_WIDTH-1:0] rsp_slot;
    logic withhold;
    logic [31:0] age;
  } entry_t;

  // Conditions an entry derives from its own state
  typedef struct packed {
    logic req_tail;
    logic vic_tail;
    logic open_head;
    logic head;
    logic owns_req;
    logic fu_ready;
    logic fwd_ready;
    logic nodata_ready;
    logic wbc_ready;
    logic free_ready;
    logic detach_ready;
    logic vic_release;
    logic wait_token;
    logic wait_rsp;
    logic wait_wb;
  } entry_cond_t;

  // Events for one entry, one bit each
  typedef struct packed {
    logic alloc;
    logic cam_chain;
    logic cam_head;
    logic cam_drop;
    logic link_req;
    logic link_vic_cam;
    logic link_vic_steal;
    logic link_vic_hand;
    logic hand_rec;
    logic steal;
    logic issue_load;
    logic res;
    logic done;
    logic fill;
    logic putm;
    logic snp_resp;
    logic ack;
    logic fwd_sent;
    logic nodata_sent;
    logic wbc_sent;
    logic wake_level;
    logic wake_req;
    logic wake_vic;
    logic free;
    logic detach;
    logic seen;
  } entry_evt_t;

  // Event fields shared by every entry
  typedef struct packed {
    logic [ADM_SRC_WIDTH-1:0] adm_src;
    logic adm_quota;
    part_t adm_part;
    adm_msg_t adm_msg;
    logic [AT_SLOT_WIDTH-1:0] adm_at_slot;
    logic [AT_SLOTS-1:0] at_ready;
    trk_id_t cam_id;
    trk_id_t steal_id;
    trk_id_t holder_id;
    trk_id_t hand_succ;
    result_t res;
    logic res_set_now;
    data_cmd_e done_kind;
    logic done_err;
    logic fill_beat;
    logic fill_err;
    logic putm_beat;
    logic [NUM_CORES-1:0] rsp_core;
    logic rsp_data;
    logic rsp_keeps;
    logic [NUM_CORES-1:0] fwd_core;
    logic release_valid;
    logic [MAX_SET_BITS-1:0] release_set;
  } entry_bus_t;

  // Helpers over entry vectors. A package function cannot take the tracker's
  // ENTRIES, so these work at the full TRK_ENTRIES, and a caller casts its
  // vectors to and from that width. ENTRIES must not exceed it.
  typedef logic [TRK_ENTRIES-1:0] entry_vec_t;
  typedef entry_t [TRK_ENTRIES-1:0] entries_t;
  typedef issue_t [TRK_ENTRIES-1:0] issues_t;

  // Keep the lowest set bit
  function automatic entry_vec_t lowest(entry_vec_t vec);
    return vec & (~vec + 1'b1);
  endfunction

  // Keep the lowest set bit at or above the mask, or else the lowest of all
  function automatic entry_vec_t round_robin(entry_vec_t vec, entry_vec_t above);
    return ((vec & above) != '0) ? lowest(vec & above) : lowest(vec);
  endfunction

  // Turn a one-hot vector into its entry id
  function automatic trk_id_t encode(entry_vec_t onehot);
    trk_id_t id;
    id = '0;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      if (onehot[e]) begin
        id = id | TRK_ID_WIDTH'(e);
      end
    end
    return id;
  endfunction

  // Turn an entry id into a one-hot vector
  function automatic entry_vec_t decode(trk_id_t id);
    return TRK_ENTRIES'(1) << id;
  endfunction

  // Read the state of the entry that a one-hot vector names
  function automatic entry_t select_entry(entry_vec_t onehot, entries_t states);
    entry_t state;
    state = '0;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      if (onehot[e]) begin
        state = state | states[e];
      end
    end
    return state;
  endfunction

  // Read the issue of the entry that a one-hot vector names
  function automatic issue_t select_issue(entry_vec_t onehot, issues_t issues);
    issue_t issue;
    issue = '0;
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      if (onehot[e]) begin
        issue = issue | issues[e];
      end
    end
    return issue;
  endfunction

endpackage
