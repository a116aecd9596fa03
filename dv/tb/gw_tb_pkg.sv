// Gromwell-L2 testbench classes

package gw_tb_pkg;
  import gw_pkg::*;

  typedef logic [LINE_WIDTH-1:0] line_data_t;
  typedef logic [63:0] word_t;
  localparam int WORDS_PER_LINE = LINE_WIDTH / 64;

  typedef enum int {
    L1_I,
    L1_S,
    L1_E,
    L1_M
  } l1_state_e;

  typedef enum int {
    OP_LOAD,
    OP_STORE,
    OP_EVICT,
    OP_EVICT_RELOAD,
    OP_FETCH,
    OP_IEVICT
  } tb_op_e;

  typedef struct {
    tb_op_e kind;
    line_addr_t addr;
    int word;
    bit measure;
  } tb_op_t;

  // What a snoop found at the core
  localparam int RECALL_I = 0;
  localparam int RECALL_S = 1;
  localparam int RECALL_E = 2;
  localparam int RECALL_M = 3;
  localparam int RECALL_PUTM = 4;
  localparam int RECALL_UPGRADE = 5;
  localparam int RECALL_KINDS = 6;

  // One message seen at a port, for the directed checks
  typedef struct {
    longint cycle;
    int op;
    line_addr_t addr;
    bit err;
  } tb_event_t;

  // Double-bit error injection into the data array macros
  localparam int INJECT_BIT_A = 5;
  localparam int INJECT_BIT_B = 41;
  logic [BEAT_WIDTH-1:0] inject_beat;
  int inject_word;
  int inject_request;
  int inject_rows;

  // Load outcomes that the testbench's checks classified, counted for the
  // cover points, which cannot tell them apart at the ports
  localparam int LOCK_COVER_IN_LOCKED = 0;
  localparam int LOCK_COVER_MOVE = 1;
  localparam int LOCK_COVER_REFILL = 2;
  localparam int LOCK_COVER_DISPLACE = 3;
  localparam int LOCK_COVER_SHORT = 4;
  localparam int LOCK_COVER_KINDS = 5;
  int unsigned lock_cover_events[LOCK_COVER_KINDS];

  virtual gw_tb_core_if core_vif[NUM_CORES];
  virtual gw_tb_mem_if mem_vif[NUM_MEM_PORTS];
  virtual gw_tb_sys_if sys_vif;
  virtual gw_tb_apb_if apb_vif;
  virtual gw_tb_io_if io_vif;

  // Address fields of a line address
  function automatic int line_bank(line_addr_t a);
    return int'(a[BANK_ID_WIDTH-1:0]);
  endfunction

  function automatic int line_set(line_addr_t a);
    return int'(a[BANK_ID_WIDTH+:MAX_SET_BITS]);
  endfunction

  function automatic line_addr_t make_line(longint unsigned tag, int set, int bank);
    line_addr_t a;
    a = '0;
    a[BANK_ID_WIDTH-1:0] = bank[BANK_ID_WIDTH-1:0];
    a[BANK_ID_WIDTH+:MAX_SET_BITS] = set[MAX_SET_BITS-1:0];
    a[LINE_ADDR_WIDTH-1:BANK_ID_WIDTH+MAX_SET_BITS] = tag[LINE_ADDR_WIDTH-BANK_ID_WIDTH-MAX_SET_BITS-1:0];
    return a;
  endfunction

  // Memory contents of a line never written
  function automatic word_t init_word(line_addr_t a, int w);
    return {4'hA, 2'b00, a, 3'(w), 21'h05A5A5};
  endfunction

  function automatic line_data_t init_line(line_addr_t a);
    line_data_t d;
    for (int w = 0; w < WORDS_PER_LINE; w++) d[w*64+:64] = init_word(a, w);
    return d;
  endfunction

  // Store value, unique per core and sequence
  function automatic word_t store_word(int core, int unsigned seq, line_addr_t a, int w);
    return {4'h5, 4'(core), 24'(seq), 29'(a), 3'(w)};
  endfunction

  function automatic string word_origin(word_t v);
    if (v[63:60] == 4'hA) return $sformatf("initial word %0d of line 0x%0h", v[23:21], v[57:24]);
    if (v[63:60] == 4'h5) return $sformatf("store %0d of core %0d", v[55:32], v[59:56]);
    return "unknown value";
  endfunction

  function automatic bit is_data_rspdn(rspdn_op_e op);
    return op == RSPDN_DATA_S || op == RSPDN_DATA_E || op == RSPDN_DATA_M;
  endfunction

  function automatic bit is_data_rspup(rspup_op_e op);
    return op == RSPUP_SNP_RESP_DATA_I || op == RSPUP_SNP_RESP_DATA_S;
  endfunction

  // Print a note in verbose runs only. The test stands outside the call so
  // that the message is not formatted on every call of a quiet run.
  `define GW_TB_NOTE(MODEL, MSG) if ((MODEL).cfg.verbose) (MODEL).note(MSG)

  `include "gw_tb_cfg.svh"
  `include "gw_tb_pf.svh"
  `include "gw_tb_lock_model.svh"
  `include "gw_tb_model.svh"
  `include "gw_tb_mem.svh"
  `include "gw_tb_l1.svh"
  `include "gw_tb_apb.svh"
  `include "gw_tb_io.svh"
  `include "gw_tb_stash.svh"
  `include "gw_tb_io_top.svh"
  `include "gw_tb_env.svh"

endpackage
