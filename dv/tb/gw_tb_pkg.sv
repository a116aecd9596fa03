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
    OP_IEVICT,
    TB_ATOMIC
  } tb_op_e;

  typedef struct {
    tb_op_e kind;
    line_addr_t addr;
    int word;
    bit measure;
    atomic_t at;
  } tb_op_t;

  // One atomic as its core saw it end
  typedef struct {
    int core;
    line_addr_t addr;
    atomic_t at;
    int txn;
    bit malformed;
    bit held;
    bit after_evict;
    bit snooped;
    line_data_t line;
    logic [63:0] old;
    logic [63:0] result;
    bit err;
    longint queued;
    longint sent;
    longint answered;
  } tb_atomic_rec_t;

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

  // Atomic's fields
  function automatic atomic_t make_atomic(atomic_op_e op, int bytes, int offset, logic [63:0] operand,
                                          logic [63:0] compare = '0);
    atomic_t at;
    at.op = op;
    at.size = bytes == 4 ? AT_SIZE_4 : bytes == 8 ? AT_SIZE_8 : 2'(bytes);
    at.offset = LINE_OFFSET_BITS'(offset);
    at.operand = operand;
    at.compare = compare;
    return at;
  endfunction

  function automatic bit at_malformed(atomic_t at);
    if (int'(at.op) >= AT_OPS) return 1;
    if (at.size != AT_SIZE_4 && at.size != AT_SIZE_8) return 1;
    return at.size == AT_SIZE_8 ? at.offset[2:0] != 3'd0 : at.offset[1:0] != 2'd0;
  endfunction

  function automatic int at_bytes(atomic_t at);
    return at.size == AT_SIZE_8 ? 8 : 4;
  endfunction

  // Value of the location in a line, zero-extended at size 4
  function automatic logic [63:0] at_read(line_data_t d, atomic_t at);
    logic [63:0] v;
    v = '0;
    for (int i = 0; i < at_bytes(at) && int'(at.offset) + i < LINE_BYTES; i++) v[i*8+:8] = d[(int'(at.offset)+i)*8+:8];
    return v;
  endfunction

  // New value of the location from its old value
  function automatic logic [63:0] at_result(atomic_t at, logic [63:0] old);
    logic [63:0] a, b, c, r;
    bit wide;
    wide = at.size == AT_SIZE_8;
    a = wide ? old : {32'h0, old[31:0]};
    b = wide ? at.operand : {32'h0, at.operand[31:0]};
    c = wide ? at.compare : {32'h0, at.compare[31:0]};
    case (at.op)
      AT_ADD: r = a + b;
      AT_CLR: r = a & ~b;
      AT_EOR: r = a ^ b;
      AT_SET: r = a | b;
      AT_SMAX, AT_SMIN: begin
        logic [63:0] sa, sb;
        // Flip the sign bits so that an unsigned compare orders signed values
        sa = wide ? a ^ 64'h8000_0000_0000_0000 : a ^ 64'h8000_0000;
        sb = wide ? b ^ 64'h8000_0000_0000_0000 : b ^ 64'h8000_0000;
        r = (at.op == AT_SMAX) == (sa > sb) ? a : b;
      end
      AT_UMAX: r = a > b ? a : b;
      AT_UMIN: r = a < b ? a : b;
      AT_SWAP: r = b;
      AT_CAS: r = a == c ? b : a;
      default: r = a;
    endcase
    if (!wide) r[63:32] = '0;
    return r;
  endfunction

  // Line after the atomic, which changes only the location's bytes
  function automatic line_data_t at_apply(line_data_t d, atomic_t at);
    logic [63:0] r;
    r = at_result(at, at_read(d, at));
    for (int i = 0; i < at_bytes(at) && int'(at.offset) + i < LINE_BYTES; i++) d[(int'(at.offset)+i)*8+:8] = r[i*8+:8];
    return d;
  endfunction

  function automatic string at_describe(atomic_t at);
    string op;
    op = int'(at.op) < AT_OPS ? at.op.name() : $sformatf("op %0d", int'(at.op));
    return $sformatf("%s, %s, offset %0d, operand 0x%0h, compare 0x%0h", op,
                     at.size == AT_SIZE_4 || at.size == AT_SIZE_8 ? $sformatf("%0d bytes", at_bytes(at)) :
                     $sformatf("size code %0d", int'(at.size)), int'(at.offset), at.operand, at.compare);
  endfunction

  function automatic bit is_data_rspdn(rspdn_op_e op);
    return op == RSPDN_DATA_S || op == RSPDN_DATA_E || op == RSPDN_DATA_M;
  endfunction

  // Messages of two beats on the response channel
  function automatic bit is_two_beat_rspdn(rspdn_op_e op);
    return is_data_rspdn(op) || op == RSPDN_ATOMIC_DATA;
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
