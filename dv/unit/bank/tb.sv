// Bank testbench

module tb;

  import gw_pkg::*;

  parameter int SETS = 4;

  localparam int SET_BITS = $clog2(SETS);
  localparam int TAG_WIDTH = LINE_ADDR_WIDTH - BANK_ID_WIDTH - SET_BITS;
  localparam int TAG_DATA_WIDTH = TAG_WIDTH + PART_WIDTH;
  localparam int WAY_TAG_WIDTH = TAG_DATA_WIDTH + secded_check_bits(TAG_DATA_WIDTH);
  localparam int STATE_WIDTH = $bits(way_state_t);
  localparam int MEM_LATENCY = 24;
  localparam int WATCHDOG = 20000;

  typedef logic [LINE_WIDTH-1:0] line_t;

  typedef enum int {
    L_I,
    L_S,
    L_E,
    L_M
  } l1_e;

  // ---------------------------------------------------------------------
  // Clock, reset and the bank

  logic clk;
  logic rst_n;
  int   cyc;

  initial clk = 1'b0;
  always #5 clk = !clk;

  logic                                  init_done;
  part_t      [NUM_CORES-1:0]            core_part;
  way_mask_t  [NUM_PARTS-1:0]            way_mask;
  logic       [NUM_PARTS-1:0][QUOTA_WIDTH-1:0] slot_quota;
  logic       [31:0]                     trk_timeout;
  logic       [NUM_PARTS-1:0]            tok_avail;
  logic                                  tok_spend;
  part_t                                 tok_part;
  logic       [NUM_CORES-1:0]            adm_valid;
  adm_msg_t   [NUM_CORES-1:0]            adm_msg;
  logic       [NUM_CORES-1:0]            adm_grant;
  logic                                  adm_io_grant;
  logic                                  adm_maint_grant;
  logic                                  adm_maint_valid;
  adm_msg_t                              adm_maint;
  trk_id_t                               adm_entry;
  logic                                  putm_valid;
  trk_id_t                               putm_entry;
  logic                                  putm_beat;
  beat_t                                 putm_data;
  logic                                  putm_atomic;
  logic                                  putm_ready;
  logic                                  rspup_valid;
  logic       [CORE_ID_WIDTH-1:0]        rspup_core;
  rspup_msg_t                            rspup;
  logic                                  rspup_beat;
  logic                                  rspup_ready;
  logic                                  fwd_valid;
  logic       [CORE_ID_WIDTH-1:0]        fwd_core;
  fwd_msg_t                              fwd;
  logic                                  fwd_ready;
  logic       [NUM_CORES-1:0]            rsp_slot_avail;
  logic       [RSP_SLOT_WIDTH-1:0]       rsp_slot_id;
  logic                                  rsp_slot_alloc;
  logic       [CORE_ID_WIDTH-1:0]        rsp_slot_core;
  rspdn_hdr_t                            rsp_slot_hdr;
  logic                                  rsp_wr_valid;
  logic       [RSP_SLOT_WIDTH-1:0]       rsp_wr_slot;
  logic                                  rsp_wr_beat;
  beat_t                                 rsp_wr_data;
  logic                                  rsp_wr_err;
  logic                                  nodata_valid;
  logic       [CORE_ID_WIDTH-1:0]        nodata_core;
  rspdn_hdr_t                            nodata_hdr;
  logic                                  nodata_ready;
  logic                                  rd_valid;
  trk_id_t                               rd_entry;
  line_addr_t                            rd_addr;
  part_t                                 rd_part;
  logic                                  fill_valid;
  trk_id_t                               fill_entry;
  logic                                  fill_beat;
  beat_t                                 fill_data;
  logic                                  fill_err;
  logic                                  fill_ready;
  logic                                  wb_slot_avail;
  logic       [WB_SLOT_WIDTH-1:0]        wb_slot_id;
  logic                                  wb_slot_alloc;
  logic                                  wbd_valid;
  logic       [WB_SLOT_WIDTH-1:0]        wbd_slot;
  logic                                  wbd_beat;
  beat_t                                 wbd_data;
  logic                                  wb_commit_valid;
  logic       [WB_SLOT_WIDTH-1:0]        wb_commit_slot;
  logic                                  wb_commit_drop;
  line_addr_t                            wb_commit_addr;
  part_t                                 wb_commit_part;
  logic                                  wb_commit_paid;
  logic                                  err_valid;
  err_evt_t                              err;
  logic                                  occ_inc;
  part_t                                 occ_inc_part;
  logic                                  occ_dec;
  part_t                                 occ_dec_part;
  logic                                  miss;
  part_t                                 miss_part;
  part_t                                 io_part;
  logic                                  adm_io_valid;
  adm_msg_t                              adm_io;
  logic                                  io_rd_valid;
  trk_id_t                               io_rd_entry;
  logic                                  io_rd_beat;
  beat_t                                 io_rd_data;
  logic                                  io_rd_err;
  logic                                  io_wd_req_valid;
  trk_id_t                               io_wd_req_entry;
  logic                                  io_wd_req_beat;
  beat_t                                 io_wd_data;
  beat_strb_t                            io_wd_strb;
  logic                                  io_done_valid;
  trk_id_t                               io_done_entry;
  logic                                  io_done_err;
  way_mask_t                             way_lock;
  part_t                                 mnt_part;
  logic                                  mnt_done;
  logic                                  mnt_short;
  logic                                  lock_replaced;
  logic                                  adm_pf_valid;
  pf_req_t                               adm_pf;
  logic                                  adm_pf_take;
  logic                                  pf_event_valid;
  pf_event_t                             pf_event;

  gw_bank #(
    .SETS   (SETS),
    .BANK_ID(0)
  ) u_dut (
    .i_clk            (clk),
    .i_rst_n          (rst_n),
    .o_init_done      (init_done),
    .i_core_part      (core_part),
    .i_io_part        (io_part),
    .i_way_mask       (way_mask),
    .i_slot_quota     (slot_quota),
    .i_trk_timeout    (trk_timeout),
    .i_way_lock       (way_lock),
    .i_mnt_part       (mnt_part),
    .i_tok_avail      (tok_avail),
    .i_tok_own        (tok_avail),
    .o_tok_spend      (tok_spend),
    .o_tok_part       (tok_part),
    .i_adm_core_valid (adm_valid),
    .i_adm_core       (adm_msg),
    .o_adm_core_grant (adm_grant),
    .i_adm_io_valid   (adm_io_valid),
    .i_adm_io         (adm_io),
    .o_adm_io_grant   (adm_io_grant),
    .i_adm_maint_valid(adm_maint_valid),
    .i_adm_maint      (adm_maint),
    .o_adm_maint_grant(adm_maint_grant),
    .i_adm_pf_valid   (adm_pf_valid),
    .i_adm_pf         (adm_pf),
    .o_adm_pf_take    (adm_pf_take),
    .o_adm_entry      (adm_entry),
    .i_putm_valid     (putm_valid),
    .i_putm_entry     (putm_entry),
    .i_putm_beat      (putm_beat),
    .i_putm_data      (putm_data),
    .i_putm_atomic    (putm_atomic),
    .o_putm_ready     (putm_ready),
    .i_rspup_valid    (rspup_valid),
    .i_rspup_core     (rspup_core),
    .i_rspup          (rspup),
    .i_rspup_beat     (rspup_beat),
    .o_rspup_ready    (rspup_ready),
    .o_fwd_valid      (fwd_valid),
    .o_fwd_core       (fwd_core),
    .o_fwd            (fwd),
    .i_fwd_ready      (fwd_ready),
    .i_rsp_slot_avail (rsp_slot_avail),
    .i_rsp_slot_id    (rsp_slot_id),
    .o_rsp_slot_alloc (rsp_slot_alloc),
    .o_rsp_slot_core  (rsp_slot_core),
    .o_rsp_slot_hdr   (rsp_slot_hdr),
    .o_rsp_wr_valid   (rsp_wr_valid),
    .o_rsp_wr_slot    (rsp_wr_slot),
    .o_rsp_wr_beat    (rsp_wr_beat),
    .o_rsp_wr_data    (rsp_wr_data),
    .o_rsp_wr_err     (rsp_wr_err),
    .o_nodata_valid   (nodata_valid),
    .o_nodata_core    (nodata_core),
    .o_nodata_hdr     (nodata_hdr),
    .i_nodata_ready   (nodata_ready),
    .o_rd_valid       (rd_valid),
    .o_rd_entry       (rd_entry),
    .o_rd_addr        (rd_addr),
    .o_rd_part        (rd_part),
    .i_fill_valid     (fill_valid),
    .i_fill_entry     (fill_entry),
    .i_fill_beat      (fill_beat),
    .i_fill_data      (fill_data),
    .i_fill_err       (fill_err),
    .o_fill_ready     (fill_ready),
    .i_wb_slot_avail  (wb_slot_avail),
    .i_wb_slot_id     (wb_slot_id),
    .o_wb_slot_alloc  (wb_slot_alloc),
    .o_wbd_valid      (wbd_valid),
    .o_wbd_slot       (wbd_slot),
    .o_wbd_beat       (wbd_beat),
    .o_wbd_data       (wbd_data),
    .o_io_rd_valid    (io_rd_valid),
    .o_io_rd_entry    (io_rd_entry),
    .o_io_rd_beat     (io_rd_beat),
    .o_io_rd_data     (io_rd_data),
    .o_io_rd_err      (io_rd_err),
    .o_io_wd_req_valid(io_wd_req_valid),
    .o_io_wd_req_entry(io_wd_req_entry),
    .o_io_wd_req_beat (io_wd_req_beat),
    .i_io_wd_data     (io_wd_data),
    .i_io_wd_strb     (io_wd_strb),
    .o_io_done_valid  (io_done_valid),
    .o_io_done_entry  (io_done_entry),
    .o_io_done_err    (io_done_err),
    .o_wb_commit_valid(wb_commit_valid),
    .o_wb_commit_slot (wb_commit_slot),
    .o_wb_commit_drop (wb_commit_drop),
    .o_wb_commit_addr (wb_commit_addr),
    .o_wb_commit_part (wb_commit_part),
    .o_wb_commit_paid (wb_commit_paid),
    .o_err_valid      (err_valid),
    .o_err            (err),
    .o_occ_inc        (occ_inc),
    .o_occ_inc_part   (occ_inc_part),
    .o_occ_dec        (occ_dec),
    .o_occ_dec_part   (occ_dec_part),
    .o_miss           (miss),
    .o_miss_part      (miss_part),
    .o_tok_wait       (),
    .o_mnt_done       (mnt_done),
    .o_mnt_short      (mnt_short),
    .o_lock_replaced  (lock_replaced),
    .o_pf_event_valid (pf_event_valid),
    .o_pf_event       (pf_event)
  );

  // ---------------------------------------------------------------------
  // Model state

  // Memory and the latest stored value of each line
  line_t           memory  [line_addr_t];
  line_t           gold    [line_addr_t];
  bit              no_check[line_addr_t];

  // L1 of each core
  l1_e             l1_state [NUM_CORES][line_addr_t];
  line_t           l1_data  [NUM_CORES][line_addr_t];
  bit              pend     [NUM_CORES][line_addr_t];
  bit              putm_pend[NUM_CORES][line_addr_t];
  bit              upg_lost [NUM_CORES][line_addr_t];
  line_addr_t      txn_addr [NUM_CORES][16];
  req_op_e         txn_op   [NUM_CORES][16];
  int              txn_start[NUM_CORES][16];
  bit              txn_busy [NUM_CORES][16];
  bit              txn_putm [NUM_CORES][16];

  // Atomics in flight, and the answers the bank wrote, in its order
  typedef struct {
    int core;
    int txn;
    line_addr_t addr;
    atomic_t fields;
    line_t old;
    bit err;
    int cyc;
  } at_done_t;
  bit              txn_at     [NUM_CORES][16];
  bit              txn_at_bad [NUM_CORES][16];
  bit              txn_at_err [NUM_CORES][16];
  atomic_t         txn_at_f   [NUM_CORES][16];
  at_done_t        at_log[$];
  int              at_n;
  int              at_err_n;
  int              at_pct;
  int              detach_n;
  int              at_beat_delay;
  // Atomic of each entry: its core and txn, the line before its data
  // command, and whether a refill for it failed
  int              at_core    [TRK_ENTRIES];
  int              at_txn     [TRK_ENTRIES];
  line_t           at_pre     [TRK_ENTRIES];
  bit              at_cmd     [TRK_ENTRIES];
  bit              at_fill_err[TRK_ENTRIES];

  // Messages waiting for admission per core
  adm_msg_t        core_q   [NUM_CORES][$];
  line_t           core_val_q[NUM_CORES][$];
  int              present_cyc[NUM_CORES];

  typedef struct {
    trk_id_t entry;
    line_t value;
    line_addr_t addr;
    int due;
    bit atomic;
  } putm_t;
  putm_t putm_q[$];
  int    putm_beat_n;

  typedef struct {
    logic [CORE_ID_WIDTH-1:0] core;
    rspup_op_e op;
    l2_txn_t txn;
    line_t value;
    line_addr_t addr;
  } rspup_t;
  rspup_t rspup_q[$];
  int     rspup_beat_n;

  // Egress response slots
  bit                       slot_busy [RSP_BUF_LINES];
  logic [CORE_ID_WIDTH-1:0] slot_core [RSP_BUF_LINES];
  rspdn_hdr_t               slot_hdr  [RSP_BUF_LINES];
  int                       slot_beats[RSP_BUF_LINES];
  beat_t                    slot_data [RSP_BUF_LINES][2];
  bit                       slot_err  [RSP_BUF_LINES];
  int                       slot_first[RSP_BUF_LINES];
  int                       slot_block;
  bit                       slot_hold [NUM_CORES];
  int                       slot_let  [NUM_CORES];

  // Memory interface
  typedef struct {
    int due;
    trk_id_t entry;
    line_addr_t addr;
    bit err;
    line_t value;
  } fill_t;
  fill_t fill_q[$];
  int    fill_beat_n;
  bit    wbs_busy [WB_BUF_LINES];
  int    wbs_beats[WB_BUF_LINES];
  beat_t wbs_data [WB_BUF_LINES][2];
  bit    fill_err_next;

  // I/O port: line operations waiting for admission, and those in the bank
  typedef struct {
    bank_op_e op;
    line_addr_t addr;
    line_t data;
    logic [LINE_BYTES-1:0] strb;
  } io_op_t;
  io_op_t  io_q[$];
  io_op_t  io_live    [TRK_ENTRIES];
  bit      io_busy    [TRK_ENTRIES];
  int      io_beats   [TRK_ENTRIES];
  line_t   io_rd_line [TRK_ENTRIES];
  bit      io_rd_errs [TRK_ENTRIES];
  line_t   io_expect  [TRK_ENTRIES];
  bit      io_expect_v[TRK_ENTRIES];
  bit      io_wb_v    [TRK_ENTRIES];
  int      io_wb_slot [TRK_ENTRIES];
  bit      io_fetch_v [IO_WD_LATENCY];
  trk_id_t io_fetch_e [IO_WD_LATENCY];
  logic    io_fetch_b [IO_WD_LATENCY];
  int      io_done_n;
  int      miss_n     [NUM_PARTS];
  int      tok_n      [NUM_PARTS];
  int      io_err_n;
  int      paid_n;
  int      io_tok_wait_n;
  int      io_set_wait_n;
  int      stash_miss_n;
  int      stash_hit_n;
  int      rd_n;
  int      wbc_n;
  int      occ_n      [NUM_PARTS];
  bit      io_last_err;
  int      mnt_done_n;
  int      mnt_short_n;
  int      lock_rep_n;
  bit      mnt_auto;
  line_addr_t mnt_q[$];
  int      load_pct;
  line_t   io_last_data;

  // Prefetch heads offered to the bank, and the events it reports. A line
  // stays in pf_filled from its fill event until its first use.
  pf_req_t    pf_q[$];
  bit         pf_sent  [pf_req_t];
  part_t      pf_filled[line_addr_t];
  pf_event_t  pf_events[$];
  int         pf_ev_n  [3];
  int         pf_take_n;
  int         pf_pct;
  bit         rd_demand;
  line_addr_t rd_demand_addr;
  int         pf_drop_kind[gw_bank_pkg::res_e];
  int         pf_free_n;

  // Counters and settings
  int    errors;
  int    err_events[err_kind_e];
  int    first_err_cyc[err_kind_e];
  int    grants;
  int    snoops_seen;
  int    last_grant_op[NUM_CORES];
  int    last_grant_cyc[NUM_CORES];
  int    last_grant_err[NUM_CORES];
  int    last_activity;
  int    hit_latency;
  int    fwd_block;
  int    rspup_block;
  int    nodata_block;
  int    wb_block;
  int    io_pct_part;
  int    tok_block;
  bit    tok_metered;
  bit    tok_stock;
  int    random_evictions;
  longint unsigned value_seq;
  string test_name;

  // ---------------------------------------------------------------------
  // Data helpers

  function automatic beat_t make_beat(line_addr_t addr, longint unsigned value, int beat);
    beat_t data;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      data[w*64+:64] = value ^ (64'(addr) << 8) ^ 64'(beat * WORDS_PER_BEAT + w) * 64'h9e37;
    end
    return data;
  endfunction

  function automatic line_t make_line(line_addr_t addr, longint unsigned value);
    return {make_beat(addr, value, 1), make_beat(addr, value, 0)};
  endfunction

  function automatic line_t mem_value(line_addr_t addr);
    if (!memory.exists(addr)) begin
      memory[addr] = make_line(addr, {32'h6d656d00, 32'(addr)});
    end
    return memory[addr];
  endfunction

  function automatic line_t gold_value(line_addr_t addr);
    if (!gold.exists(addr)) begin
      gold[addr] = mem_value(addr);
    end
    return gold[addr];
  endfunction

  function automatic line_t merge_line(line_t base, line_t data, logic [LINE_BYTES-1:0] strb);
    line_t result;
    result = base;
    for (int b = 0; b < LINE_BYTES; b++) begin
      if (strb[b]) result[b*8+:8] = data[b*8+:8];
    end
    return result;
  endfunction

  function automatic line_addr_t line(int set, int tag);
    return line_addr_t'({34'(tag), SET_BITS'(set), 2'b00});
  endfunction

  function automatic void fail(string msg);
    errors++;
    $error("[%0d] %s: %s", cyc, test_name, msg);
  endfunction

  function automatic l1_e state_of(int c, line_addr_t addr);
    return l1_state[c].exists(addr) ? l1_state[c][addr] : L_I;
  endfunction

  // ---------------------------------------------------------------------
  // Core side: requests, PutM, CompAck and snoop answers

  function automatic int free_txn(int c);
    for (int t = 0; t < 16; t++) begin
      if (!txn_busy[c][t]) return t;
    end
    return -1;
  endfunction

  function automatic bit send_req(int c, req_op_e op, line_addr_t addr);
    adm_msg_t msg;
    int t;
    if (op != REQ_EVICT) begin
      t = free_txn(c);
      if (t < 0) return 0;
      txn_busy[c][t] = 1;
      txn_putm[c][t] = 0;
      txn_addr[c][t] = addr;
      txn_op[c][t]   = op;
      pend[c][addr]  = 1;
    end else begin
      t = 0;
      l1_state[c][addr] = L_I;
    end
    msg        = '0;
    msg.op     = bank_op_e'(op);
    msg.addr   = addr;
    msg.txn    = core_txn_t'(t);
    core_q[c].push_back(msg);
    core_val_q[c].push_back(0);
    return 1;
  endfunction

  function automatic void send_putm(int c, line_addr_t addr);
    adm_msg_t msg;
    int t;
    t = free_txn(c);
    if (t < 0) begin
      fail("no free transaction id for PutM");
      return;
    end
    txn_busy[c][t] = 1;
    txn_putm[c][t] = 1;
    txn_addr[c][t] = addr;
    msg      = '0;
    msg.op   = OP_PUTM;
    msg.addr = addr;
    msg.txn  = core_txn_t'(t);
    core_q[c].push_back(msg);
    core_val_q[c].push_back(l1_data[c][addr]);
    putm_pend[c][addr] = 1;
    l1_state[c][addr]  = L_I;
  endfunction

  function automatic void queue_rspup(int c, rspup_op_e op, l2_txn_t txn, line_t value,
                                      line_addr_t addr);
    rspup_t r;
    r.core  = CORE_ID_WIDTH'(c);
    r.op    = op;
    r.txn   = txn;
    r.value = value;
    r.addr  = addr;
    rspup_q.push_back(r);
  endfunction

  // Answer a snoop from the L1 state
  function automatic void take_snoop(int c, fwd_msg_t msg);
    l1_e st;
    line_addr_t addr;
    addr = msg.addr;
    st   = state_of(c, addr);
    snoops_seen++;
    if (putm_pend[c].exists(addr) && putm_pend[c][addr]) begin
      queue_rspup(c, RSPUP_SNP_RESP_DATA_I, msg.l2_txn, l1_data[c][addr], addr);
      return;
    end
    if (msg.op == FWD_SNP_INV) begin
      if (st == L_M) begin
        queue_rspup(c, RSPUP_SNP_RESP_DATA_I, msg.l2_txn, l1_data[c][addr], addr);
      end else begin
        queue_rspup(c, RSPUP_SNP_RESP_I, msg.l2_txn, 0, addr);
      end
      if (st == L_S && pend[c].exists(addr) && pend[c][addr]) begin
        upg_lost[c][addr] = 1;
      end
      l1_state[c][addr] = L_I;
    end else begin
      if (st == L_M) begin
        queue_rspup(c, RSPUP_SNP_RESP_DATA_S, msg.l2_txn, l1_data[c][addr], addr);
        l1_state[c][addr] = L_S;
      end else if (st == L_E || st == L_S) begin
        queue_rspup(c, RSPUP_SNP_RESP_S, msg.l2_txn, 0, addr);
        l1_state[c][addr] = L_S;
      end else begin
        queue_rspup(c, RSPUP_SNP_RESP_I, msg.l2_txn, 0, addr);
      end
    end
  endfunction

  // Store a new value while holding M
  function automatic void store(int c, line_addr_t addr);
    value_seq++;
    l1_data[c][addr] = make_line(addr, {8'(c), 56'(value_seq)});
    if (!no_check.exists(addr)) begin
      gold[addr] = l1_data[c][addr];
    end
  endfunction

  // Result of an atomic on a line, computed apart from the RTL
  function automatic line_t at_apply(line_t old, atomic_t a);
    int bytes;
    int bits;
    logic [63:0] mask;
    logic [63:0] value;
    logic [63:0] operand;
    logic [63:0] compare;
    logic [63:0] result;
    logic signed [63:0] sv;
    logic signed [63:0] so;
    line_t line;
    bytes = (a.size == AT_SIZE_8) ? 8 : 4;
    bits = bytes * 8;
    mask = (bytes == 8) ? '1 : 64'hffff_ffff;
    value = 64'(old >> (int'(a.offset) * 8)) & mask;
    operand = a.operand & mask;
    compare = a.compare & mask;
    sv = (bytes == 8) ? $signed(value) : 64'($signed(value[31:0]));
    so = (bytes == 8) ? $signed(operand) : 64'($signed(operand[31:0]));
    case (a.op)
      AT_ADD: result = value + operand;
      AT_CLR: result = value & ~operand;
      AT_EOR: result = value ^ operand;
      AT_SET: result = value | operand;
      AT_SMAX: result = (sv > so) ? value : operand;
      AT_SMIN: result = (sv < so) ? value : operand;
      AT_UMAX: result = (value > operand) ? value : operand;
      AT_UMIN: result = (value < operand) ? value : operand;
      AT_SWAP: result = operand;
      default: result = (value == compare) ? operand : value;
    endcase
    result &= mask;
    line = old;
    for (int b = 0; b < bytes; b++) line[(int'(a.offset) + b)*8+:8] = result[b*8+:8];
    return line;
  endfunction

  function automatic atomic_t at_fields(atomic_op_e op, int size_bytes, int offset,
                                        logic [63:0] operand, logic [63:0] compare = '0);
    atomic_t a;
    a.op      = op;
    a.size    = (size_bytes == 8) ? AT_SIZE_8 : AT_SIZE_4;
    a.offset  = LINE_OFFSET_BITS'(offset);
    a.operand = operand;
    a.compare = compare;
    return a;
  endfunction

  // Send an atomic. A malformed one is admitted as OP_ATOMIC_BAD with no
  // operand beat, as the ingress does.
  function automatic bit send_atomic(int c, line_addr_t addr, atomic_t a, bit bad = 0,
                                     bit expect_err = 0);
    adm_msg_t msg;
    int t;
    t = free_txn(c);
    if (t < 0) return 0;
    txn_busy[c][t]   = 1;
    txn_putm[c][t]   = 0;
    txn_addr[c][t]   = addr;
    txn_op[c][t]     = REQ_READ_UNIQUE;
    txn_at[c][t]     = 1;
    txn_at_bad[c][t] = bad;
    txn_at_err[c][t] = bad || expect_err;
    txn_at_f[c][t]   = a;
    pend[c][addr]    = 1;
    msg      = '0;
    msg.op   = bad ? OP_ATOMIC_BAD : OP_ATOMIC;
    msg.addr = addr;
    msg.txn  = core_txn_t'(t);
    core_q[c].push_back(msg);
    core_val_q[c].push_back(line_t'(a));
    return 1;
  endfunction

  // Apply an atomic to the expected line when its data command is committed,
  // which orders it against I/O writes as the data queue does
  function automatic void at_commit(data_cmd_t cmd);
    int e;
    line_addr_t addr;
    e = int'(cmd.entry);
    addr = txn_addr[at_core[e]][at_txn[e]];
    if (cmd.addr != addr) fail($sformatf("atomic command for %h names %h", addr, cmd.addr));
    at_pre[e] = gold_value(addr);
    at_cmd[e] = 1;
    gold[addr] = at_apply(at_pre[e], txn_at_f[at_core[e]][at_txn[e]]);
  endfunction

  // Undo the expected change of an atomic that was not performed
  function automatic void at_undo(int e);
    if (at_cmd[e]) gold[txn_addr[at_core[e]][at_txn[e]]] = at_pre[e];
    at_cmd[e] = 0;
  endfunction

  // Check an atomic's answer when the bank writes its second beat
  function automatic void at_answer(int s);
    at_done_t d;
    line_addr_t addr;
    int e;
    d.core = int'(slot_core[s]);
    d.txn  = int'(slot_hdr[s].txn);
    d.old  = {slot_data[s][1], slot_data[s][0]};
    d.err  = slot_err[s];
    d.cyc  = cyc;
    e = int'(slot_hdr[s].l2_txn.entry);
    if (!txn_busy[d.core][d.txn] || !txn_at[d.core][d.txn] || at_core[e] != d.core ||
        at_txn[e] != d.txn) begin
      fail($sformatf("core %0d AtomicData for txn %0d with no atomic", d.core, d.txn));
      return;
    end
    addr = txn_addr[d.core][d.txn];
    d.addr   = addr;
    d.fields = txn_at_f[d.core][d.txn];
    at_log.push_back(d);
    if (d.err) at_err_n++;
    else at_n++;
    if (d.err != (txn_at_err[d.core][d.txn] || at_fill_err[e])) begin
      fail($sformatf("core %0d atomic on %h answered with error %0b", d.core, addr, d.err));
    end
    if (txn_at_bad[d.core][d.txn] && d.old != '0) begin
      fail($sformatf("core %0d malformed atomic on %h answered with data %h", d.core, addr, d.old));
    end
    if (d.err) begin
      at_undo(e);
      return;
    end
    if (!at_cmd[e]) begin
      fail($sformatf("core %0d atomic on %h answered without its data command", d.core, addr));
    end else if (!no_check.exists(addr) && d.old != at_pre[e]) begin
      fail($sformatf("core %0d atomic %s on %h returned %h expected %h", d.core, d.fields.op.name(),
                     addr, d.old, at_pre[e]));
    end
    at_cmd[e] = 0;
  endfunction

  // Take a grant at the core
  function automatic void take_grant(int c, rspdn_hdr_t hdr, bit has_data, beat_t data0,
                                     beat_t data1);
    int t;
    line_addr_t addr;
    t = int'(hdr.txn);
    last_activity = cyc;
    if (hdr.op == RSPDN_WB_ACK) begin
      if (!txn_busy[c][t] || !txn_putm[c][t]) begin
        fail($sformatf("core %0d WbAck for txn %0d with no PutM", c, t));
        return;
      end
      putm_pend[c][txn_addr[c][t]] = 0;
      txn_busy[c][t] = 0;
      txn_putm[c][t] = 0;
      return;
    end
    if (!txn_busy[c][t] || txn_putm[c][t]) begin
      fail($sformatf("core %0d grant for idle txn %0d", c, t));
      return;
    end
    addr = txn_addr[c][t];
    grants++;

    // An atomic needs no CompAck, and its requester has lost any copy to the
    // bank's snoop
    if (txn_at[c][t] || hdr.op == RSPDN_ATOMIC_DATA) begin
      if (!txn_at[c][t] || hdr.op != RSPDN_ATOMIC_DATA) begin
        fail($sformatf("core %0d got op %0d for txn %0d", c, hdr.op, t));
      end
      if (!txn_at_bad[c][t] && state_of(c, addr) != L_I) begin
        fail($sformatf("core %0d still holds %h after its atomic", c, addr));
      end
      last_grant_op[c]  = int'(hdr.op);
      last_grant_cyc[c] = cyc;
      last_grant_err[c] = int'(hdr.err);
      txn_busy[c][t] = 0;
      txn_at[c][t]   = 0;
      pend[c][addr]  = 0;
      return;
    end
    last_grant_op[c]  = int'(hdr.op);
    last_grant_cyc[c] = cyc;
    last_grant_err[c] = int'(hdr.err);
    txn_busy[c][t] = 0;
    pend[c][addr]  = 0;
    queue_rspup(c, RSPUP_COMP_ACK, hdr.l2_txn, 0, addr);
    if (hdr.err) begin
      l1_state[c][addr] = L_I;
      upg_lost[c][addr] = 0;
      return;
    end
    if (has_data) begin
      if (!no_check.exists(addr) && {data1, data0} != gold_value(addr)) begin
        fail($sformatf("core %0d line %h got %h expected %h", c, addr, {data1, data0},
                       gold_value(addr)));
      end
      l1_data[c][addr] = {data1, data0};
    end else if (upg_lost[c].exists(addr) && upg_lost[c][addr]) begin
      fail($sformatf("core %0d GrantM after its copy of %h was invalidated", c, addr));
    end else if (state_of(c, addr) != L_S) begin
      fail($sformatf("core %0d GrantM without a shared copy of %h", c, addr));
    end
    upg_lost[c][addr] = 0;
    case (hdr.op)
      RSPDN_DATA_S: l1_state[c][addr] = L_S;
      RSPDN_DATA_E: l1_state[c][addr] = L_E;
      default: l1_state[c][addr] = L_M;
    endcase
    if (txn_op[c][t] != REQ_READ_SHARED) begin
      if (hdr.op != RSPDN_DATA_M && hdr.op != RSPDN_GRANT_M) begin
        fail($sformatf("core %0d store request got op %0d", c, hdr.op));
      end
      store(c, addr);
    end
  endfunction

  // ---------------------------------------------------------------------
  // I/O side: line operations, the value each one reads or writes

  task automatic io_op(bank_op_e op, line_addr_t addr, line_t data,
                       logic [LINE_BYTES-1:0] strb);
    io_q.push_back('{op, addr, data, strb});
  endtask

  function automatic line_t io_data();
    value_seq++;
    return {8{8'hd0, 56'(value_seq)}} ^ {LINE_WIDTH/32{32'(value_seq * 32'h9e3779b1)}};
  endfunction

  // Take the line's value when the pipeline commits the data command that
  // reads or writes it, since every earlier access to the line has ended
  function automatic void io_commit(data_cmd_t cmd);
    trk_id_t e;
    line_addr_t a;
    e = cmd.entry;
    if (!io_busy[e]) return;
    a = io_live[e].addr;
    case (cmd.kind)
      DC_READ_IO, DC_LB_IO, DC_WRITE_IO: begin
        io_expect[e]   = gold_value(a);
        io_expect_v[e] = !no_check.exists(a);
      end
      DC_IO_WRITE, DC_IO_WB: begin
        if (io_live[e].strb != '1) fail($sformatf("full-line write to %h with partial strobes", a));
        if (!no_check.exists(a)) gold[a] = io_live[e].data;
        if (cmd.kind == DC_IO_WB) begin
          io_wb_v[e]    = 1;
          io_wb_slot[e] = int'(cmd.wb_slot);
        end
      end
      DC_MERGE, DC_MERGE_LB: begin
        if (!no_check.exists(a)) gold[a] = merge_line(gold_value(a), io_live[e].data, io_live[e].strb);
      end
      default: begin
        if (cmd.kind != DC_READ_WB) fail($sformatf("I/O entry %0d commits data command %s", e,
                                                   cmd.kind.name()));
      end
    endcase
  endfunction

  function automatic void io_finish(trk_id_t e, bit err);
    last_activity = cyc;
    if (!io_busy[e]) begin
      fail($sformatf("I/O done for idle entry %0d", e));
      return;
    end
    io_busy[e] = 0;
    io_done_n++;
    if (io_wb_v[e]) begin
      fail($sformatf("full-line write miss of %h done before its writeback slot was committed",
                     io_live[e].addr));
    end
    io_last_err = err;
    if (err) io_err_n++;
    if (io_live[e].op != OP_IO_READ) return;
    io_last_data = io_rd_line[e];
    if (io_beats[e] != 2) begin
      fail($sformatf("I/O read of %h done after %0d beats", io_live[e].addr, io_beats[e]));
    end
    if (io_rd_errs[e] != err) begin
      fail($sformatf("I/O read of %h: beat error %0d, done error %0d", io_live[e].addr,
                     io_rd_errs[e], err));
    end
    if (!err && io_expect_v[e] && io_rd_line[e] != io_expect[e]) begin
      fail($sformatf("I/O read of %h got %h expected %h", io_live[e].addr, io_rd_line[e],
                     io_expect[e]));
    end
  endfunction

  // Count the atomics that leave their line at commit
  always @(posedge clk) begin
    if (rst_n && u_dut.u_tracker.detach_sel != '0) detach_n++;
  end

  // ---------------------------------------------------------------------
  // Drive the bank inputs between clock edges

  always @(negedge clk) begin
    for (int c = 0; c < NUM_CORES; c++) begin
      adm_valid[c] = init_done && core_q[c].size() != 0;
      adm_msg[c]   = (core_q[c].size() != 0) ? core_q[c][0] : '0;
    end
    // Walk the entry and beat fields while PutM data is not valid, so that a
    // beat taken without valid lands on a waiting PutM
    putm_valid = putm_q.size() != 0 && putm_q[0].due <= cyc;
    putm_entry = putm_valid ? putm_q[0].entry : trk_id_t'(cyc >> 1);
    putm_beat  = putm_valid ? 1'(putm_beat_n) : 1'(cyc);
    putm_data  = putm_valid ? putm_q[0].value[putm_beat_n*BEAT_WIDTH+:BEAT_WIDTH] : '0;
    putm_atomic = putm_valid && putm_q[0].atomic;
    rspup_valid = rspup_q.size() != 0 && rspup_block == 0;
    rspup       = '0;
    rspup_core  = '0;
    rspup_beat  = 1'(rspup_beat_n);
    if (rspup_valid) begin
      rspup_core    = rspup_q[0].core;
      rspup.op      = rspup_q[0].op;
      rspup.l2_txn  = rspup_q[0].txn;
      rspup.data    = rspup_q[0].value[rspup_beat_n*BEAT_WIDTH+:BEAT_WIDTH];
    end
    fill_valid = fill_q.size() != 0 && fill_q[0].due <= cyc;
    fill_entry = (fill_q.size() != 0) ? fill_q[0].entry : '0;
    fill_beat  = 1'(fill_beat_n);
    fill_data  = (fill_q.size() != 0) ?
        fill_q[0].value[fill_beat_n*BEAT_WIDTH+:BEAT_WIDTH] : '0;
    fill_err   = (fill_q.size() != 0) ? fill_q[0].err : 1'b0;
    tok_avail[io_part] = tok_metered ? tok_stock : tok_block == 0;
    adm_io_valid = init_done && io_q.size() != 0;
    adm_io       = '0;
    if (io_q.size() != 0) begin
      adm_io.op   = io_q[0].op;
      adm_io.addr = io_q[0].addr;
    end
    adm_pf_valid = init_done && pf_q.size() != 0;
    adm_pf       = (pf_q.size() != 0) ? pf_q[0] : '0;
    if (mnt_auto) begin
      adm_maint_valid = init_done && mnt_q.size() != 0;
      adm_maint       = '0;
      adm_maint.op    = OP_MNT_LOAD;
      adm_maint.addr  = (mnt_q.size() != 0) ? mnt_q[0] : '0;
    end
    io_wd_data = '0;
    io_wd_strb = '0;
    if (io_fetch_v[IO_WD_LATENCY-1]) begin
      trk_id_t e;
      int b;
      e = io_fetch_e[IO_WD_LATENCY-1];
      b = int'(io_fetch_b[IO_WD_LATENCY-1]);
      io_wd_data = io_live[e].data[b*BEAT_WIDTH+:BEAT_WIDTH];
      io_wd_strb = io_live[e].strb[b*BEAT_STRB_WIDTH+:BEAT_STRB_WIDTH];
    end
  end

  // Response slots and writeback slots as the egress and memory see them
  always @(negedge clk) begin
    int used;
    int per_core[NUM_CORES];
    used = 0;
    rsp_slot_id = '0;
    for (int c = 0; c < NUM_CORES; c++) per_core[c] = 0;
    for (int s = RSP_BUF_LINES - 1; s >= 0; s--) begin
      if (slot_busy[s]) begin
        used++;
        per_core[slot_core[s]]++;
      end else begin
        rsp_slot_id = RSP_SLOT_WIDTH'(s);
      end
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      rsp_slot_avail[c] = used < RSP_BUF_LINES && per_core[c] < RSP_LINES_PER_CORE &&
          slot_block == 0;
    end
    wb_slot_avail = 1'b0;
    wb_slot_id    = '0;
    for (int s = WB_BUF_LINES - 1; s >= 0; s--) begin
      if (!wbs_busy[s] && wb_block == 0) begin
        wb_slot_avail = 1'b1;
        wb_slot_id    = WB_SLOT_WIDTH'(s);
      end
    end
  end

  always @(negedge clk) begin
    fwd_ready    <= fwd_block == 0;
    nodata_ready <= nodata_block == 0;
  end

  // ---------------------------------------------------------------------
  // One clock of the environment

  always @(posedge clk) begin
    if (!rst_n) begin
      cyc <= 0;
    end else begin
      cyc <= cyc + 1;

      // Admission
      for (int c = 0; c < NUM_CORES; c++) begin
        if (adm_valid[c] && present_cyc[c] < 0) begin
          present_cyc[c] = cyc;
        end
        if (adm_valid[c] && adm_grant[c]) begin
          if (core_q[c][0].op == OP_PUTM) begin
            // Send the data up to 28 cycles after the grant
            putm_q.push_back('{adm_entry, core_val_q[c][0], core_q[c][0].addr,
                               cyc + 4 * (int'(adm_entry) % 8), 1'b0});
          end
          if (core_q[c][0].op == OP_ATOMIC || core_q[c][0].op == OP_ATOMIC_BAD) begin
            at_core[adm_entry]     = c;
            at_txn[adm_entry]      = int'(core_q[c][0].txn);
            at_cmd[adm_entry]      = 0;
            at_fill_err[adm_entry] = 0;
          end
          if (core_q[c][0].op == OP_ATOMIC) begin
            // Send the operand beat up to three cycles after the grant
            putm_q.push_back('{adm_entry, core_val_q[c][0], core_q[c][0].addr,
                               cyc + 1 + int'(adm_entry) % 3 + at_beat_delay, 1'b1});
          end
          if (core_q[c][0].op != OP_PUTM && core_q[c][0].op != OP_EVICT) begin
            txn_start[c][core_q[c][0].txn] = present_cyc[c];
          end
          void'(core_q[c].pop_front());
          void'(core_val_q[c].pop_front());
          present_cyc[c] = -1;
          last_activity = cyc;
        end
      end

      // PutM data
      if (putm_valid && putm_ready) begin
        if (putm_beat_n == 1 || putm_q[0].atomic) begin
          putm_beat_n = 0;
          void'(putm_q.pop_front());
        end else begin
          putm_beat_n = 1;
        end
      end

      // Responses up
      if (rspup_valid && rspup_ready) begin
        if ((rspup_q[0].op == RSPUP_SNP_RESP_DATA_I || rspup_q[0].op == RSPUP_SNP_RESP_DATA_S) &&
            rspup_beat_n == 0) begin
          rspup_beat_n = 1;
        end else begin
          rspup_beat_n = 0;
          void'(rspup_q.pop_front());
        end
      end

      // Snoops
      if (fwd_valid && fwd_ready) begin
        take_snoop(int'(fwd_core), fwd);
      end

      // Responses without data
      if (nodata_valid && nodata_ready) begin
        take_grant(int'(nodata_core), nodata_hdr, 0, '0, '0);
      end

      // Response slots fill and drain
      for (int s = 0; s < RSP_BUF_LINES; s++) begin
        if (slot_busy[s] && slot_beats[s] == 2 &&
            (!slot_hold[slot_core[s]] || slot_let[slot_core[s]] > 0)) begin
          if (slot_hold[slot_core[s]]) slot_let[slot_core[s]]--;
          take_grant(int'(slot_core[s]), slot_hdr[s] | rspdn_hdr_t'(slot_err[s]), 1,
                     slot_data[s][0], slot_data[s][1]);
          slot_busy[s] = 0;
        end
      end
      if (rsp_slot_alloc) begin
        if (slot_busy[rsp_slot_id] || !rsp_slot_avail[rsp_slot_core]) begin
          fail("response slot taken while unavailable");
        end
        slot_busy[rsp_slot_id]  = 1;
        slot_core[rsp_slot_id]  = rsp_slot_core;
        slot_hdr[rsp_slot_id]   = rsp_slot_hdr;
        slot_beats[rsp_slot_id] = 0;
        slot_err[rsp_slot_id]   = rsp_slot_hdr.err;
      end
      if (rsp_wr_valid) begin
        if (!slot_busy[rsp_wr_slot]) fail("response beat into a free slot");
        slot_data[rsp_wr_slot][rsp_wr_beat] = rsp_wr_data;
        slot_err[rsp_wr_slot] |= rsp_wr_err;
        slot_beats[rsp_wr_slot]++;
        if (slot_beats[rsp_wr_slot] == 2 && slot_hdr[rsp_wr_slot].op == RSPDN_ATOMIC_DATA) begin
          at_answer(rsp_wr_slot);
        end
        if (rsp_wr_beat == 1'b0) begin
          int c;
          int t;
          c = int'(slot_core[rsp_wr_slot]);
          t = int'(slot_hdr[rsp_wr_slot].txn);
          // The first beat leaves the egress one cycle after this write
          hit_latency = cyc + 1 - (txn_start[c][t] - 1);
        end
      end

      // Memory reads and refills
      if (rd_valid) begin
        rd_n++;
        if (io_busy[rd_entry] && io_live[rd_entry].op == OP_IO_STASH_FULL) begin
          fail($sformatf("stash write of %h read memory", io_live[rd_entry].addr));
        end
        fill_q.push_back('{cyc + MEM_LATENCY, rd_entry, rd_addr, fill_err_next, mem_value(rd_addr)});
        if (fill_err_next) at_fill_err[rd_entry] = 1;
        fill_err_next = 0;
      end
      if (fill_valid && fill_ready) begin
        if (fill_beat_n == 1) begin
          fill_beat_n = 0;
          void'(fill_q.pop_front());
        end else begin
          fill_beat_n = 1;
        end
      end

      // Writeback buffer
      if (wb_slot_alloc) begin
        if (wbs_busy[wb_slot_id]) fail("writeback slot taken twice");
        wbs_busy[wb_slot_id]  = 1;
        wbs_beats[wb_slot_id] = 0;
      end
      if (wbd_valid) begin
        if (!wbs_busy[wbd_slot]) fail("writeback beat into a free slot");
        wbs_data[wbd_slot][wbd_beat] = wbd_data;
        wbs_beats[wbd_slot]++;
      end
      if (wb_commit_valid) begin
        bit io_slot;
        if (!wbs_busy[wb_commit_slot]) fail("commit of a free writeback slot");

        // Check the paid flag against the slot's owner
        io_slot = 0;
        for (int e = 0; e < TRK_ENTRIES; e++) begin
          if (io_busy[e] && io_wb_v[e] && io_wb_slot[e] == int'(wb_commit_slot)) io_slot = 1;
        end
        if (wb_commit_paid != io_slot) begin
          fail($sformatf("writeback commit of %h paid %0d, full-line write miss %0d",
                         wb_commit_addr, wb_commit_paid, io_slot));
        end
        if (wb_commit_paid) paid_n++;
        if (!wb_commit_drop) wbc_n++;
        if (!wb_commit_drop) begin
          line_t v0;
          if (wbs_beats[wb_commit_slot] < 2) fail("writeback committed before its data");
          v0 = {wbs_data[wb_commit_slot][1], wbs_data[wb_commit_slot][0]};
          if (!no_check.exists(wb_commit_addr) && v0 != gold_value(wb_commit_addr)) begin
            fail($sformatf("writeback of %h has %h, latest is %h", wb_commit_addr, v0,
                           gold_value(wb_commit_addr)));
          end
          memory[wb_commit_addr] = v0;
        end
        wbs_busy[wb_commit_slot] = 0;
        for (int e = 0; e < TRK_ENTRIES; e++) begin
          if (io_busy[e] && io_wb_v[e] && io_wb_slot[e] == int'(wb_commit_slot)) io_wb_v[e] = 0;
        end
      end

      // Maintenance line operations and lock replacements
      if (mnt_auto && adm_maint_valid && adm_maint_grant) begin
        void'(mnt_q.pop_front());
        last_activity = cyc;
      end
      if (mnt_done) begin
        mnt_done_n++;
        last_activity = cyc;
      end
      if (mnt_short) mnt_short_n++;
      if (lock_replaced) lock_rep_n++;
      if (mnt_short && !mnt_done) fail("short report without a done");

      // Prefetch heads taken, and the events of the cycle after each pass.
      // A demand miss reports its event one cycle after its refill read.
      if (adm_pf_valid && adm_pf_take) begin
        pf_sent[pf_q[0]] = 1;
        void'(pf_q.pop_front());
        pf_take_n++;
        last_activity = cyc;
      end
      if (pf_event_valid) begin
        pf_events.push_back(pf_event);
        if (int'(pf_event.kind) < 3) pf_ev_n[int'(pf_event.kind)]++;
        check_pf_event(pf_event);
      end else if (rd_demand) begin
        fail($sformatf("demand miss of %h without a training event", rd_demand_addr));
      end
      // Atomics do not train the prefetcher
      rd_demand      = rd_valid && miss && !io_busy[rd_entry] &&
          u_dut.u_tracker.state[rd_entry].op != OP_ATOMIC;
      rd_demand_addr = rd_addr;
      if (rd_valid && miss && !io_busy[rd_entry] && !txn_pending(rd_addr)) begin
        fail($sformatf("refill of %h counted as a miss with no core reading it", rd_addr));
      end

      // Misses, tokens and occupancy per partition
      if (miss) miss_n[miss_part]++;
      if (tok_spend) tok_n[tok_part]++;
      if (occ_inc) occ_n[occ_inc_part]++;
      if (occ_dec) occ_n[occ_dec_part]--;
      if (u_dut.u_pipe.u_commit.s6_valid_r &&
          u_dut.u_pipe.u_commit.s6_op_r.op == OP_IO_STASH_FULL &&
          u_dut.u_pipe.u_commit.s6_res_r.kind == gw_bank_pkg::RES_WAIT_SET) begin
        io_set_wait_n++;
      end

      // Stash passes that commit their first pass
      if (u_dut.u_pipe.u_commit.s6_commit_r &&
          u_dut.u_pipe.u_commit.s6_op_r.op == OP_IO_STASH_FULL &&
          u_dut.u_pipe.u_commit.s6_op_r.pass == gw_bank_pkg::PASS_REQ &&
          !u_dut.u_pipe.u_commit.s6_res_r.err_grant) begin
        if (u_dut.u_pipe.u_commit.s6_res_r.next == gw_bank_pkg::NX_MISS) stash_miss_n++;
        else stash_hit_n++;
      end
      if (tok_metered && tok_spend && tok_part == io_part) tok_stock = 0;
      if (u_dut.u_pipe.u_commit.s6_valid_r &&
          u_dut.u_pipe.u_commit.s6_op_r.op == OP_IO_WRITE_FULL &&
          u_dut.u_pipe.u_commit.s6_res_r.kind == gw_bank_pkg::RES_WAIT_TOKEN) begin
        io_tok_wait_n++;
      end

      // I/O port
      if (adm_io_valid && adm_io_grant) begin
        if (io_busy[adm_entry]) fail($sformatf("I/O grant on entry %0d still in use", adm_entry));
        io_live[adm_entry]     = io_q[0];
        io_busy[adm_entry]     = 1;
        io_beats[adm_entry]    = 0;
        io_rd_errs[adm_entry]  = 0;
        io_expect_v[adm_entry] = 0;
        io_wb_v[adm_entry]     = 0;
        void'(io_q.pop_front());
        last_activity = cyc;
      end
      for (int d = IO_WD_LATENCY - 1; d > 0; d--) begin
        io_fetch_v[d] = io_fetch_v[d-1];
        io_fetch_e[d] = io_fetch_e[d-1];
        io_fetch_b[d] = io_fetch_b[d-1];
      end
      io_fetch_v[0] = io_wd_req_valid;
      io_fetch_e[0] = io_wd_req_entry;
      io_fetch_b[0] = io_wd_req_beat;
      if (io_wd_req_valid && (!io_busy[io_wd_req_entry] ||
                              io_live[io_wd_req_entry].op == OP_IO_READ)) begin
        fail($sformatf("write data fetch for entry %0d, which holds no write", io_wd_req_entry));
      end
      if (u_dut.u_pipe.o_cmd_valid) begin
        io_commit(u_dut.u_pipe.o_cmd);
        if (u_dut.u_pipe.o_cmd.kind == DC_ATOMIC || u_dut.u_pipe.o_cmd.kind == DC_ATOMIC_LB) begin
          at_commit(u_dut.u_pipe.o_cmd);
        end
      end

      // An atomic sent back as a miss has changed nothing yet
      if (u_dut.done_valid && u_dut.done_err && u_dut.done_kind == DC_ATOMIC) begin
        at_undo(int'(u_dut.done_entry));
      end
      if (io_rd_valid) begin
        if (!io_busy[io_rd_entry] || io_live[io_rd_entry].op != OP_IO_READ) begin
          fail($sformatf("read beat for entry %0d, which holds no read", io_rd_entry));
        end
        io_rd_line[io_rd_entry][io_rd_beat*BEAT_WIDTH+:BEAT_WIDTH] = io_rd_data;
        io_rd_errs[io_rd_entry] |= io_rd_err;
        io_beats[io_rd_entry]++;
      end
      if (io_done_valid) begin
        io_finish(io_done_entry, io_done_err);
      end

      // Error events
      if (err_valid) begin
        if (err_events.exists(err.kind)) err_events[err.kind]++;
        else begin
          err_events[err.kind] = 1;
          first_err_cyc[err.kind] = cyc;
        end
        $display("[%0d] error event %s addr %h info %h", cyc, err.kind.name(), err.addr, err.info);
      end

      if (slot_block > 0) slot_block--;
      if (wb_block > 0) wb_block--;
      if (tok_block > 0) tok_block--;
      if (fwd_block > 0) fwd_block--;
      if (rspup_block > 0) rspup_block--;
      if (nodata_block > 0) nodata_block--;
    end
  end

  // Trace pass results
  bit trace;
  initial trace = $test$plusargs("TRACE");

  always @(posedge clk) begin
    if (trace && rst_n && u_dut.u_pipe.u_commit.s6_valid_r) begin
      $display("[%0d] pass e%0d %s %s %h -> %s %s claim %0d way %0d set %0d busy %h", cyc,
               u_dut.u_pipe.u_commit.s6_res_r.entry, u_dut.u_pipe.u_commit.s6_op_r.pass.name(),
               u_dut.u_pipe.u_commit.s6_op_r.op.name(), u_dut.u_pipe.u_commit.s6_op_r.addr,
               u_dut.u_pipe.u_commit.s6_res_r.kind.name(),
               u_dut.u_pipe.u_commit.s6_res_r.next.name(),
               u_dut.u_pipe.u_commit.s6_res_r.claim, u_dut.u_pipe.u_commit.s6_res_r.way,
               u_dut.u_pipe.u_commit.s6_res_r.set, u_dut.u_pipe.u_commit.s5_busy_r);
    end
  end

  always @(posedge clk) begin
    if (trace && rst_n && u_dut.u_tracker.u_checks.steal_found) begin
      $display("[%0d] steal e%0d by e%0d line %h phase %0d fu %0d", cyc,
               u_dut.u_tracker.u_checks.steal_head, u_dut.u_tracker.i_res.entry,
               u_dut.u_tracker.u_checks.vic_reg_addr,
               u_dut.u_tracker.u_checks.phase_r[u_dut.u_tracker.u_checks.steal_head],
               u_dut.u_tracker.u_checks.fu_pend_r[u_dut.u_tracker.u_checks.steal_head]);
    end
  end

  always @(negedge clk) begin
    if (trace && rst_n && u_dut.u_tracker.u_checks.hand_found) begin
      $display("[%0d] hand e%0d (%h succ %0d/%0d) to e%0d (succ %0d/%0d)", cyc,
               u_dut.u_tracker.u_checks.free_pick,
               u_dut.u_tracker.u_checks.addr_r[u_dut.u_tracker.u_checks.free_pick],
               u_dut.u_tracker.u_checks.req_succ_v_r[u_dut.u_tracker.u_checks.free_pick],
               u_dut.u_tracker.u_checks.req_succ_r[u_dut.u_tracker.u_checks.free_pick],
               u_dut.u_tracker.u_checks.hand_holder,
               u_dut.u_tracker.u_checks.vic_succ_v_r[u_dut.u_tracker.u_checks.hand_holder],
               u_dut.u_tracker.u_checks.vic_succ_r[u_dut.u_tracker.u_checks.hand_holder]);
    end
    if (trace && rst_n && u_dut.u_tracker.u_checks.cam_valid) begin
      $display("[%0d] cam e%0d %h link %0d vic %0d tail e%0d head %0d tovic %0d", cyc,
               u_dut.u_tracker.u_checks.cam_entry, u_dut.u_tracker.u_checks.cam_line,
               u_dut.u_tracker.u_checks.cam_link, u_dut.u_tracker.u_checks.tail_vic,
               u_dut.u_tracker.u_checks.tail, u_dut.u_tracker.cam_head,
               u_dut.u_tracker.u_checks.cam_to_victim);
    end
  end

  // Single writer or many readers across the L1 models
  always @(negedge clk) begin
    if (rst_n && init_done) begin
      line_addr_t seen[$];
      seen.delete();
      for (int c = 0; c < NUM_CORES; c++) begin
        l1_e states[line_addr_t];
        states = l1_state[c];
        foreach (states[a]) begin
          if (states[a] != L_I) seen.push_back(a);
        end
      end
      foreach (seen[i]) begin
        int writers;
        int readers;
        writers = 0;
        readers = 0;
        for (int c = 0; c < NUM_CORES; c++) begin
          case (state_of(c, seen[i]))
            L_E, L_M: writers++;
            L_S: readers++;
            default: ;
          endcase
        end
        if (writers > 1 || (writers == 1 && readers > 0)) begin
          fail($sformatf("line %h has %0d writers and %0d readers", seen[i], writers, readers));
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Directory as stored in the arrays

  function automatic way_state_t dir_state(int set, int way);
    return u_dut.u_pipe.u_state_ram.g_flop.mem[set][way*STATE_WIDTH+:STATE_WIDTH];
  endfunction

  function automatic sharers_t dir_sharers(int set, int way);
    return u_dut.u_pipe.u_sharer_ram.g_flop.mem[set][way*NUM_CORES+:NUM_CORES];
  endfunction

  function automatic logic [TAG_WIDTH-1:0] dir_tag(int set, int way);
    return u_dut.u_pipe.u_tag_ram.g_flop.mem[set][way*WAY_TAG_WIDTH+:TAG_WIDTH];
  endfunction

  function automatic part_t dir_part(int set, int way);
    return u_dut.u_pipe.u_tag_ram.g_flop.mem[set][way*WAY_TAG_WIDTH+TAG_WIDTH+:PART_WIDTH];
  endfunction

  function automatic int find_way(line_addr_t addr);
    int set;
    set = int'(addr[2+:SET_BITS]);
    for (int w = 0; w < WAYS; w++) begin
      if (dir_state(set, w).valid && dir_tag(set, w) == addr[LINE_ADDR_WIDTH-1-:TAG_WIDTH]) begin
        return w;
      end
    end
    return -1;
  endfunction

  // Flip tag bits of a way in the tag RAM model
  task automatic inject_tag_error(line_addr_t addr, int bits);
    int set;
    int way;
    set = int'(addr[2+:SET_BITS]);
    way = find_way(addr);
    if (way < 0) begin
      fail($sformatf("no way holds %h for error injection", addr));
      return;
    end
    for (int b = 0; b < bits; b++) begin
      u_dut.u_pipe.u_tag_ram.g_flop.mem[set][way*WAY_TAG_WIDTH+3+b*5] =
          !u_dut.u_pipe.u_tag_ram.g_flop.mem[set][way*WAY_TAG_WIDTH+3+b*5];
    end
    $display("[%0d] injected %0d-bit tag error at set %0d way %0d (%h)", cyc, bits, set, way, addr);
  endtask

  // Flip two bits of one 64-bit word of a line in the data macro model. At
  // four sets the array is one macro of 128 rows and 64 bits per word.
  task automatic inject_data_error(line_addr_t addr, int beat, int word);
    int set;
    int way;
    int row;
    set = int'(addr[2+:SET_BITS]);
    way = find_way(addr);
    if (way < 0) begin
      fail($sformatf("no way holds %h for error injection", addr));
      return;
    end
    row = (set * WAYS + way) * 2 + beat;
    for (int b = 9; b < 30; b += 20) begin
      case (word)
        0: u_dut.u_data_array.g_tile[0].u_data.g_macro.g_depth[0].g_width[0].g_cell.u_macro.mem[row][b] ^= 1'b1;
        1: u_dut.u_data_array.g_tile[0].u_data.g_macro.g_depth[0].g_width[1].g_cell.u_macro.mem[row][b] ^= 1'b1;
        2: u_dut.u_data_array.g_tile[0].u_data.g_macro.g_depth[0].g_width[2].g_cell.u_macro.mem[row][b] ^= 1'b1;
        default: u_dut.u_data_array.g_tile[0].u_data.g_macro.g_depth[0].g_width[3].g_cell.u_macro.mem[row][b] ^= 1'b1;
      endcase
    end
    $display("[%0d] injected double-bit data error at set %0d way %0d beat %0d word %0d (%h)", cyc,
             set, way, beat, word, addr);
  endtask

  function automatic int fatal_count();
    return err_events.exists(ERR_TAG_FATAL) ? err_events[ERR_TAG_FATAL] : 0;
  endfunction

  function automatic bit dir_prefetched(int set, int way);
    return u_dut.u_pipe.u_state_ram.g_flop.mem[set][WAYS*STATE_WIDTH+WAYS-1+way];
  endfunction

  function automatic logic [WAYS-2:0] dir_plru(int set);
    return u_dut.u_pipe.u_state_ram.g_flop.mem[set][WAYS*STATE_WIDTH+:WAYS-1];
  endfunction

  function automatic bit txn_pending(line_addr_t addr);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (pend[c].exists(addr) && pend[c][addr]) return 1;
    end
    return 0;
  endfunction

  // Check one event against the requests and prefetches in flight
  function automatic void check_pf_event(pf_event_t ev);
    int c;
    c = int'(ev.core);
    case (ev.kind)
      PF_EV_MISS: begin
        if (!rd_demand || rd_demand_addr != ev.addr) begin
          fail($sformatf("miss event for %h without its refill read", ev.addr));
        end
        if (!(pend[c].exists(ev.addr) && pend[c][ev.addr])) begin
          fail($sformatf("miss event for %h names core %0d, which is not reading it", ev.addr, c));
        end else if (ev.part != core_part[c]) begin
          fail($sformatf("miss event of core %0d names partition %0d", c, ev.part));
        end
      end
      PF_EV_USE: begin
        if (rd_demand) fail($sformatf("demand miss of %h without a training event", rd_demand_addr));
        if (!pf_filled.exists(ev.addr)) begin
          fail($sformatf("first use of %h, which no prefetch filled since its last use", ev.addr));
        end else if (pf_filled[ev.addr] != ev.part) begin
          fail($sformatf("first use of %h names partition %0d, its prefetch %0d", ev.addr, ev.part,
                         pf_filled[ev.addr]));
        end
        if (!(pend[c].exists(ev.addr) && pend[c][ev.addr])) begin
          fail($sformatf("first use of %h names core %0d, which is not reading it", ev.addr, c));
        end
        pf_filled.delete(ev.addr);
      end
      PF_EV_FILL: begin
        if (rd_demand) fail($sformatf("demand miss of %h without a training event", rd_demand_addr));
        if (!pf_sent.exists(pf_req_t'{addr: ev.addr, part: ev.part})) begin
          fail($sformatf("prefetch fill of %h for partition %0d, which was never prefetched",
                         ev.addr, ev.part));
        end
        if (ev.core != '0) fail($sformatf("prefetch fill of %h names core %0d", ev.addr, c));
        pf_filled[ev.addr] = ev.part;
      end
      default: fail($sformatf("event of unknown kind %0d", ev.kind));
    endcase
  endfunction

  // Every way whose prefetched bit is set holds a clean line in directory
  // state I that a prefetch filled and no core has used
  task automatic check_prefetched();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        line_addr_t a;
        if (!dir_prefetched(s, w)) continue;
        a = line_addr_t'({dir_tag(s, w), SET_BITS'(s), 2'b00});
        if (!dir_state(s, w).valid || dir_state(s, w).dirty || dir_state(s, w).dir != DIR_I ||
            dir_sharers(s, w) != '0) begin
          fail($sformatf("set %0d way %0d prefetched with state %p sharers %b", s, w,
                         dir_state(s, w), dir_sharers(s, w)));
        end
        if (!pf_filled.exists(a)) begin
          fail($sformatf("set %0d way %0d (%h) prefetched, but no unused fill of it was reported",
                         s, w, a));
        end else if (dir_part(s, w) != pf_filled[a]) begin
          fail($sformatf("prefetched %h tagged %0d, its prefetch %0d", a, dir_part(s, w),
                         pf_filled[a]));
        end
      end
    end
  endtask

  // Take the next reported event and compare it
  task automatic expect_pf_event(pf_event_e kind, line_addr_t a, int c, part_t p, string what);
    if (pf_events.size() == 0) begin
      fail($sformatf("%s: no event, expected %s of %h", what, kind.name(), a));
      return;
    end
    if (pf_events[0].kind != kind || pf_events[0].addr != a || int'(pf_events[0].core) != c ||
        pf_events[0].part != p) begin
      fail($sformatf("%s: event %s of %h core %0d part %0d, expected %s of %h core %0d part %0d",
                     what, pf_events[0].kind.name(), pf_events[0].addr, pf_events[0].core,
                     pf_events[0].part, kind.name(), a, c, p));
    end
    void'(pf_events.pop_front());
  endtask

  task automatic expect_no_pf_event(string what);
    if (pf_events.size() != 0) begin
      fail($sformatf("%s: %0d unexpected events, the first %s of %h", what, pf_events.size(),
                     pf_events[0].kind.name(), pf_events[0].addr));
      pf_events.delete();
    end
  endtask

  // Compare the directory with the L1 models once the bank is idle
  task automatic check_directory();
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_e states[line_addr_t];
      states = l1_state[c];
      foreach (states[a]) begin
        int way;
        int set;
        if (l1_state[c][a] == L_I || no_check.exists(a)) continue;
        way = find_way(a);
        set = int'(a[2+:SET_BITS]);
        if (way < 0) begin
          fail($sformatf("core %0d holds %h, absent from the bank", c, a));
          continue;
        end
        if (!dir_sharers(set, way)[c]) begin
          fail($sformatf("core %0d holds %h, not listed", c, a));
        end
        if ((l1_state[c][a] == L_M || l1_state[c][a] == L_E) &&
            (dir_state(set, way).dir != DIR_X || dir_sharers(set, way) != sharers_t'(1 << c))) begin
          fail($sformatf("core %0d owns %h, directory state %0d sharers %b", c, a,
                         dir_state(set, way).dir, dir_sharers(set, way)));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Test steps

  task automatic reset_env();
    rst_n = 1'b0;
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_state[c].delete();
      l1_data[c].delete();
      pend[c].delete();
      putm_pend[c].delete();
      upg_lost[c].delete();
      core_q[c].delete();
      core_val_q[c].delete();
      present_cyc[c] = -1;
      for (int t = 0; t < 16; t++) begin
        txn_busy[c][t] = 0;
        txn_at[c][t] = 0;
      end
      core_part[c] = '0;
    end
    memory.delete();
    gold.delete();
    no_check.delete();
    at_log.delete();
    at_n = 0;
    at_err_n = 0;
    detach_n = 0;
    at_beat_delay = 0;
    putm_q.delete();
    rspup_q.delete();
    fill_q.delete();
    putm_beat_n  = 0;
    rspup_beat_n = 0;
    fill_beat_n  = 0;
    for (int s = 0; s < RSP_BUF_LINES; s++) slot_busy[s] = 0;
    for (int s = 0; s < WB_BUF_LINES; s++) wbs_busy[s] = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      way_mask[p]   = '1;
      slot_quota[p] = QUOTA_WIDTH'(16);
    end
    tok_avail       = '1;
    trk_timeout     = '0;
    way_lock        = '0;
    mnt_part        = '0;
    adm_maint_valid = 1'b0;
    adm_maint       = '0;
    slot_block      = 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      slot_hold[c] = 0;
      slot_let[c]  = 0;
    end
    wb_block        = 0;
    tok_block       = 0;
    tok_metered     = 0;
    tok_stock       = 0;
    fwd_block       = 0;
    rspup_block     = 0;
    nodata_block    = 0;
    fill_err_next   = 0;
    io_part         = '0;
    io_q.delete();
    for (int e = 0; e < TRK_ENTRIES; e++) io_busy[e] = 0;
    for (int d = 0; d < IO_WD_LATENCY; d++) io_fetch_v[d] = 0;
    io_done_n       = 0;
    mnt_done_n      = 0;
    mnt_short_n     = 0;
    lock_rep_n      = 0;
    mnt_auto        = 0;
    mnt_q.delete();
    pf_q.delete();
    pf_sent.delete();
    pf_filled.delete();
    pf_events.delete();
    pf_drop_kind.delete();
    pf_free_n       = 0;
    for (int k = 0; k < 3; k++) pf_ev_n[k] = 0;
    pf_take_n       = 0;
    rd_demand       = 0;
    adm_pf_valid    = 1'b0;
    adm_pf          = '0;
    io_err_n        = 0;
    paid_n          = 0;
    io_tok_wait_n   = 0;
    io_set_wait_n   = 0;
    stash_miss_n    = 0;
    stash_hit_n     = 0;
    rd_n            = 0;
    wbc_n           = 0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      miss_n[p] = 0;
      tok_n[p]  = 0;
      occ_n[p]  = 0;
    end
    err_events.delete();
    first_err_cyc.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (!init_done) @(posedge clk);
    $display("[%0d] %s: initialization done", cyc, test_name);
  endtask

  function automatic bit idle();
    if (putm_q.size() != 0 || rspup_q.size() != 0 || fill_q.size() != 0) return 0;
    if (io_q.size() != 0 || mnt_q.size() != 0 || pf_q.size() != 0) return 0;
    for (int e = 0; e < TRK_ENTRIES; e++) if (io_busy[e]) return 0;
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_q[c].size() != 0) return 0;
      for (int t = 0; t < 16; t++) if (txn_busy[c][t]) return 0;
    end
    for (int s = 0; s < RSP_BUF_LINES; s++) if (slot_busy[s]) return 0;
    if (u_dut.u_tracker.u_checks.valid_r != '0) return 0;
    return 1;
  endfunction

  task automatic wait_idle();
    int start;
    start = cyc;
    last_activity = cyc;
    while (!idle()) begin
      @(posedge clk);
      if (cyc - last_activity > WATCHDOG) begin
        fail("watchdog: no progress");
        $display("tracker valid %h putm_q %0d rspup_q %0d fill_q %0d",
                 u_dut.u_tracker.u_checks.valid_r, putm_q.size(), rspup_q.size(), fill_q.size());
        for (int c = 0; c < NUM_CORES; c++) begin
          for (int t = 0; t < 16; t++) begin
            if (txn_busy[c][t]) $display("core %0d txn %0d busy line %h putm %0d", c, t,
                                         txn_addr[c][t], txn_putm[c][t]);
          end
          if (core_q[c].size() != 0) $display("core %0d queue %0d", c, core_q[c].size());
        end
        $fatal(1, "%s: hung", test_name);
      end
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic req(int c, req_op_e op, line_addr_t addr);
    if (!send_req(c, op, addr)) fail("no free transaction id");
  endtask

  task automatic load(int c, line_addr_t addr);
    req(c, REQ_READ_SHARED, addr);
  endtask

  task automatic expect_grant(int c, rspdn_op_e op);
    if (last_grant_op[c] != int'(op)) begin
      fail($sformatf("core %0d expected %s, got %0d", c, op.name(), last_grant_op[c]));
    end
  endtask

  task automatic expect_state(int c, line_addr_t addr, l1_e st);
    if (state_of(c, addr) != st) begin
      fail($sformatf("core %0d line %h in %s, expected %s", c, addr, state_of(c, addr).name(),
                     st.name()));
    end
  endtask

  task automatic finish_test();
    wait_idle();
    check_directory();
    check_prefetched();
    $display("[%0d] %s: done, %0d grants, %0d snoops, %0d I/O line operations (%0d failed), %0d errors so far",
             cyc, test_name, grants, snoops_seen, io_done_n, io_err_n, errors);
  endtask

  // ---------------------------------------------------------------------
  // Directed tests

  task automatic t_read_miss_hit();
    line_addr_t a;
    test_name = "read_miss_hit";
    reset_env();
    a = line(1, 5);
    load(0, a);
    wait_idle();
    expect_grant(0, RSPDN_DATA_E);
    expect_state(0, a, L_E);
    $display("[%0d] %s: miss latency %0d cycles", cyc, test_name, hit_latency);
    void'(send_req(0, REQ_EVICT, a));
    wait_idle();
    load(1, a);
    wait_idle();
    expect_grant(1, RSPDN_DATA_E);
    $display("[%0d] %s: unloaded hit latency %0d cycles (limit 14)", cyc, test_name, hit_latency);
    if (hit_latency > 14) fail($sformatf("hit latency %0d over 14", hit_latency));
    load(2, a);
    wait_idle();
    expect_grant(2, RSPDN_DATA_S);
    expect_state(1, a, L_S);
    expect_state(2, a, L_S);
    finish_test();
  endtask

  task automatic t_read_unique_sharers();
    line_addr_t a;
    int snoops_before;
    test_name = "read_unique_sharers";
    reset_env();
    a = line(2, 9);
    load(0, a);
    wait_idle();
    load(1, a);
    load(2, a);
    wait_idle();
    snoops_before = snoops_seen;
    req(3, REQ_READ_UNIQUE, a);
    wait_idle();
    expect_grant(3, RSPDN_DATA_M);
    if (snoops_seen - snoops_before != 3) fail($sformatf("%0d SnpInv, expected 3", snoops_seen - snoops_before));
    for (int c = 0; c < 3; c++) expect_state(c, a, L_I);
    expect_state(3, a, L_M);
    load(0, a);
    wait_idle();
    expect_grant(0, RSPDN_DATA_S);
    finish_test();
  endtask

  task automatic t_upgrade();
    line_addr_t a;
    test_name = "upgrade";
    reset_env();
    a = line(0, 3);
    load(0, a);
    load(1, a);
    wait_idle();
    req(1, REQ_UPGRADE, a);
    wait_idle();
    expect_grant(1, RSPDN_GRANT_M);
    expect_state(1, a, L_M);
    expect_state(0, a, L_I);
    finish_test();
  endtask

  task automatic t_two_upgrades();
    line_addr_t a;
    test_name = "two_upgrades";
    reset_env();
    a = line(3, 4);
    load(0, a);
    load(1, a);
    wait_idle();
    req(0, REQ_UPGRADE, a);
    req(1, REQ_UPGRADE, a);
    wait_idle();
    if (!((last_grant_op[0] == int'(RSPDN_GRANT_M) && last_grant_op[1] == int'(RSPDN_DATA_M)) ||
          (last_grant_op[1] == int'(RSPDN_GRANT_M) && last_grant_op[0] == int'(RSPDN_DATA_M)))) begin
      fail($sformatf("grants %0d and %0d", last_grant_op[0], last_grant_op[1]));
    end
    finish_test();
  endtask

  task automatic t_putm_cross_snoop();
    line_addr_t a;
    test_name = "putm_cross_snoop";
    reset_env();
    a = line(1, 7);
    req(0, REQ_READ_UNIQUE, a);
    wait_idle();
    // Hold the snoop until the PutM is on its way
    fwd_block = 6;
    req(1, REQ_READ_UNIQUE, a);
    repeat (2) @(posedge clk);
    send_putm(0, a);
    wait_idle();
    expect_grant(1, RSPDN_DATA_M);
    expect_state(1, a, L_M);
    finish_test();
  endtask

  task automatic t_evict_cross_snoop();
    line_addr_t a;
    test_name = "evict_cross_snoop";
    reset_env();
    a = line(2, 11);
    load(0, a);
    load(1, a);
    wait_idle();
    fwd_block = 6;
    req(2, REQ_READ_UNIQUE, a);
    repeat (2) @(posedge clk);
    void'(send_req(0, REQ_EVICT, a));
    wait_idle();
    expect_grant(2, RSPDN_DATA_M);
    load(0, a);
    wait_idle();
    expect_grant(0, RSPDN_DATA_S);
    finish_test();
  endtask

  // Fill a set so the next miss in a two-way partition evicts
  task automatic t_victims();
    line_addr_t a0, a1, a2, a3;
    int snoops_before;
    test_name = "victims";
    reset_env();
    way_mask[0] = 16'h0003;
    a0 = line(1, 20);
    a1 = line(1, 21);
    a2 = line(1, 22);
    a3 = line(1, 23);
    req(0, REQ_READ_UNIQUE, a0);
    load(1, a1);
    load(2, a1);
    wait_idle();
    // Dirty victim with its owner in M, and shared victims: recalls
    snoops_before = snoops_seen;
    load(3, a2);
    wait_idle();
    load(3, a3);
    wait_idle();
    if (snoops_seen == snoops_before) fail("no recall snoops");
    for (int c = 0; c < 3; c++) begin
      expect_state(c, a0, L_I);
      expect_state(c, a1, L_I);
    end
    // Dirty victim with no L1 copy
    req(4, REQ_READ_UNIQUE, a0);
    wait_idle();
    send_putm(4, a0);
    wait_idle();
    load(5, a1);
    wait_idle();
    load(5, a2);
    wait_idle();
    load(6, a0);
    wait_idle();
    expect_grant(6, RSPDN_DATA_E);
    finish_test();
  endtask

  // A recall reaching a line whose owner has an Upgrade pending
  task automatic t_recall_upgrade();
    line_addr_t a0, a1, a2;
    test_name = "recall_upgrade";
    reset_env();
    way_mask[0] = 16'h0003;
    a0 = line(2, 30);
    a1 = line(2, 31);
    a2 = line(2, 32);
    load(0, a0);
    load(1, a0);
    wait_idle();
    load(2, a1);
    wait_idle();
    // The miss on a2 recalls a0 while core 0 upgrades it
    load(3, a2);
    @(posedge clk);
    req(0, REQ_UPGRADE, a0);
    wait_idle();
    expect_grant(0, RSPDN_DATA_M);
    expect_state(0, a0, L_M);
    finish_test();
  endtask

  // Design review 1 and the second review's first case
  task automatic t_hit_on_victim();
    line_addr_t a0, a1, a2;
    test_name = "hit_on_victim";
    reset_env();
    way_mask[0] = 16'h0003;
    for (int round = 0; round < 6; round++) begin
      a0 = line(3, 40 + 3 * round);
      a1 = line(3, 41 + 3 * round);
      a2 = line(3, 42 + 3 * round);
      load(0, a0);
      wait_idle();
      void'(send_req(0, REQ_EVICT, a0));
      load(1, a1);
      wait_idle();
      void'(send_req(1, REQ_EVICT, a1));
      wait_idle();
      // Miss on a2 and hits on a0 and a1 issued in consecutive cycles
      load(2, a2);
      load(3, a0);
      load(4, a1);
      wait_idle();
      check_directory();
      for (int c = 2; c < 5; c++) begin
        l1_e states[line_addr_t];
        states = l1_state[c];
        foreach (states[a]) begin
          if (states[a] == L_E || states[a] == L_S) void'(send_req(c, REQ_EVICT, a));
        end
      end
      wait_idle();
    end
    // Two misses to one set back to back
    load(5, line(3, 90));
    load(6, line(3, 91));
    load(7, line(3, 92));
    finish_test();
  endtask

  // Requests to the request line and the victim line of one miss
  task automatic t_chains();
    line_addr_t a0, a1, a2;
    test_name = "chains";
    reset_env();
    way_mask[0] = 16'h0001;
    a0 = line(0, 50);
    a1 = line(0, 51);
    load(0, a0);
    wait_idle();
    load(1, a1);
    @(posedge clk);
    load(2, a0);
    load(3, a1);
    @(posedge clk);
    load(4, a0);
    load(5, a1);
    wait_idle();
    // A request in the cycle its blocker frees
    a2 = line(0, 52);
    for (int d = 0; d < 12; d++) begin
      load(6, a2);
      repeat (d) @(posedge clk);
      load(7, a2);
      wait_idle();
      for (int c = 6; c < 8; c++) begin
        if (state_of(c, a2) != L_I) void'(send_req(c, REQ_EVICT, a2));
      end
      wait_idle();
    end
    finish_test();
  endtask

  // A set full of busy ways
  task automatic t_set_full();
    test_name = "set_full";
    reset_env();
    way_mask[0] = 16'h0003;
    slot_block = 200;
    for (int c = 0; c < 6; c++) load(c, line(1, 60 + c));
    wait_idle();
    finish_test();
  endtask

  // Two cores fill the response buffer, and hits of two other cores wait as
  // response slot holders. Each freed line must go to a holder.
  task automatic t_rsp_holders();
    line_addr_t hit[4];
    int         granted;
    int         full;
    test_name = "rsp_holders";
    reset_env();

    // Install four lines with no L1 copy
    for (int i = 0; i < 4; i++) begin
      hit[i] = line(2, 70 + i);
      load(5, hit[i]);
    end
    wait_idle();
    for (int i = 0; i < 4; i++) void'(send_req(5, REQ_EVICT, hit[i]));
    wait_idle();

    // Fill all sixteen lines, eight for core 0 and eight for core 1
    slot_hold[0] = 1;
    slot_hold[1] = 1;
    for (int i = 0; i < RSP_LINES_PER_CORE; i++) begin
      load(0, line(i % 4, 80 + i));
      load(1, line(i % 4, 90 + i));
    end
    full = 0;
    for (int t = 0; t < 5000 && full < RSP_BUF_LINES; t++) begin
      @(posedge clk);
      full = 0;
      for (int s = 0; s < RSP_BUF_LINES; s++) if (slot_busy[s] && slot_beats[s] == 2) full++;
    end
    if (full != RSP_BUF_LINES) fail($sformatf("only %0d response lines filled", full));
    $display("[%0d] %s: response buffer full with cores 0 and 1", cyc, test_name);

    // Hits of cores 2 and 3 are refused and take the reservations
    granted = grants;
    load(2, hit[0]);
    load(3, hit[1]);
    load(2, hit[2]);
    load(3, hit[3]);
    repeat (300) @(posedge clk);
    if ($countones(u_dut.u_tracker.u_wait.hold_rsp_r) != 2)
      fail($sformatf("%0d response slot holders, expected 2",
                     $countones(u_dut.u_tracker.u_wait.hold_rsp_r)));
    if (grants != granted) fail("a grant left a full response buffer");

    // One line of core 0 leaves, and the hits must follow through it
    slot_let[0] = 1;
    repeat (300) @(posedge clk);
    $display("[%0d] %s: %0d grants after one line left", cyc, test_name, grants - granted);
    if (grants != granted + 5)
      fail($sformatf("%0d grants after one line left, expected 5", grants - granted));

    slot_hold[0] = 0;
    slot_hold[1] = 0;
    finish_test();
    expect_state(2, hit[2], L_E);
    expect_state(3, hit[3], L_E);
  endtask

  // Double-bit tag errors
  task automatic t_tag_errors();
    line_addr_t a0, a1, a2, a3;
    int fatal;
    test_name = "tag_errors";
    reset_env();
    a0 = line(2, 70);
    a1 = line(2, 71);
    a2 = line(2, 72);
    a3 = line(2, 73);
    // Single-bit error is corrected
    load(0, a0);
    wait_idle();
    void'(send_req(0, REQ_EVICT, a0));
    wait_idle();
    inject_tag_error(a0, 1);
    load(1, a0);
    wait_idle();
    expect_grant(1, RSPDN_DATA_E);
    void'(send_req(1, REQ_EVICT, a0));
    wait_idle();
    // Clean way with no L1 copy: invalidated, later refilled
    inject_tag_error(a0, 2);
    load(2, a1);
    wait_idle();
    load(2, a0);
    wait_idle();
    expect_grant(2, RSPDN_DATA_E);
    if (last_grant_err[2] != 0) fail("clean invalidated way gave an error grant");
    // Dirty way owned by a core: retired, misses get error grants
    req(3, REQ_READ_UNIQUE, a2);
    wait_idle();
    no_check[a2] = 1;
    inject_tag_error(a2, 2);
    load(4, a3);
    wait_idle();
    if (last_grant_err[4] != 1) fail("miss in a set with a retired way got no error grant");
    expect_state(4, a3, L_I);
    send_putm(3, a2);
    wait_idle();
    fatal = err_events.exists(ERR_TAG_FATAL) ? err_events[ERR_TAG_FATAL] : 0;
    if (fatal < 2) fail($sformatf("%0d fatal tag errors logged", fatal));
    if (!err_events.exists(ERR_TAG_CORR)) fail("corrected tag error not logged");
    if (!err_events.exists(ERR_DATA_UNCORR)) fail("PutM lost to a retired way not logged");
    finish_test();
  endtask

  // Double-bit tag errors on ways that live entries hold
  task automatic t_tag_claimed();
    line_addr_t a, b, c, d, e, f, g, h;
    int way_a, way_d, way_g;
    test_name = "tag_claimed";
    reset_env();

    // A fill waiting for its CompAck. Another miss in the set runs while the
    // way is held, and the error must survive its row write.
    a = line(3, 90);
    b = line(3, 91);
    c = line(3, 92);
    rspup_block = 400;
    load(0, a);
    repeat (2 * MEM_LATENCY + 20) @(posedge clk);
    if (last_grant_err[0] != 0) fail("fill before the error got an error grant");
    way_a = find_way(a);
    inject_tag_error(a, 2);
    load(1, b);
    repeat (2 * MEM_LATENCY + 20) @(posedge clk);
    if (last_grant_err[1] != 0) fail("miss beside a held way got an error grant");
    if (fatal_count() != 0) fail("error on a held way logged before its release");
    rspup_block = 0;
    wait_idle();
    if (fatal_count() != 0) fail("error on a held way logged with no later lookup");
    // The next lookup retires the released way, which core 0 holds in E
    no_check[a] = 1;
    load(2, c);
    wait_idle();
    if (fatal_count() != 1) fail($sformatf("%0d fatal tag errors after the release", fatal_count()));
    if (last_grant_err[2] != 1) fail("miss in the set of the retired way got no error grant");
    expect_state(2, c, L_I);
    if (dir_state(3, way_a).valid || !dir_state(3, way_a).dirty) fail("released way not retired");

    // A hit waiting for its snoop. The snoop-done pass writes its own way,
    // and a miss of another core runs in the set meanwhile.
    d = line(1, 95);
    e = line(1, 96);
    f = line(1, 97);
    req(3, REQ_READ_UNIQUE, d);
    wait_idle();
    way_d = find_way(d);
    fwd_block = 60;
    load(4, d);
    repeat (12) @(posedge clk);
    inject_tag_error(d, 2);
    load(6, f);
    wait_idle();
    if (last_grant_err[4] != 0) fail("hit on a held way got an error grant");
    if (last_grant_err[6] != 0) fail("miss beside a held way got an error grant");
    if (fatal_count() != 1) fail("error on a way held for a snoop logged before its release");
    if (!dir_state(1, way_d).valid || dir_state(1, way_d).dir != DIR_S)
      fail("snoop-done pass did not write its own way");
    no_check[d] = 1;
    load(5, e);
    wait_idle();
    if (fatal_count() != 2) fail($sformatf("%0d fatal tag errors after the second release",
                                           fatal_count()));
    if (last_grant_err[5] != 1) fail("miss in the set of the second retired way got no error grant");
    if (dir_state(1, way_d).valid || !dir_state(1, way_d).dirty) fail("second way not retired");

    // An I/O read waiting for its snoop
    g = line(2, 98);
    h = line(2, 99);
    req(2, REQ_READ_UNIQUE, g);
    wait_idle();
    way_g = find_way(g);
    fwd_block = 60;
    io_op(OP_IO_READ, g, '0, '0);
    repeat (12) @(posedge clk);
    inject_tag_error(g, 2);
    wait_idle();
    expect_io(0, "I/O read of a held way");
    if (fatal_count() != 2) fail("error on a way held by an I/O read logged before its release");
    no_check[g] = 1;
    load(7, h);
    wait_idle();
    if (fatal_count() != 3) fail($sformatf("%0d fatal tag errors after the I/O release", fatal_count()));
    if (last_grant_err[7] != 1) fail("miss in the set of the way held by the I/O read got no error grant");
    if (dir_state(2, way_g).valid || !dir_state(2, way_g).dirty) fail("way held by the I/O read not retired");
    finish_test();
  endtask

  // Partial writes that keep a word read with a double-bit error
  task automatic t_io_merge_error();
    line_addr_t a, b;
    line_t kept;
    int uncorr;
    test_name = "io_merge_error";
    reset_env();

    // Clean line: the write is not performed and the line is dropped
    a = line(2, 130);
    load(0, a);
    wait_idle();
    void'(send_req(0, REQ_EVICT, a));
    wait_idle();
    kept = gold_value(a);
    inject_data_error(a, 1, 2);
    io_op(OP_IO_WRITE_PART, a, io_data(), 64'h0000_0000_0000_00ff);
    wait_idle();
    expect_io(1, "partial write over a clean line with a kept bad word");
    gold[a] = kept;
    if (find_way(a) >= 0) fail("clean line kept after a failed partial write");
    if (mem_value(a) != kept) fail("failed partial write reached memory");
    uncorr = err_events.exists(ERR_DATA_UNCORR) ? err_events[ERR_DATA_UNCORR] : 0;
    if (uncorr != 1) fail($sformatf("%0d uncorrectable data errors logged, expected 1", uncorr));
    io_op(OP_IO_READ, a, '0, '0);
    wait_idle();
    expect_io(0, "read after a failed partial write");
    load(1, a);
    wait_idle();
    expect_grant(1, RSPDN_DATA_E);
    if (last_grant_err[1] != 0) fail("read of memory's copy got an error grant");

    // The bad word fully overwritten: performed, the line is good again
    b = line(2, 131);
    load(2, b);
    wait_idle();
    void'(send_req(2, REQ_EVICT, b));
    wait_idle();
    inject_data_error(b, 0, 1);
    io_op(OP_IO_WRITE_PART, b, io_data(), 64'h0000_0000_0000_ff00);
    wait_idle();
    expect_io(0, "partial write that replaces the bad word");
    io_op(OP_IO_READ, b, '0, '0);
    wait_idle();
    expect_io(0, "read of a line whose bad word was replaced");

    // Dirty line: performed, and the word stays uncorrectable
    io_op(OP_IO_WRITE_FULL, b, io_data(), '1);
    wait_idle();
    inject_data_error(b, 1, 3);
    io_op(OP_IO_WRITE_PART, b, io_data(), 64'h0000_0000_0000_000f);
    wait_idle();
    expect_io(0, "partial write over a dirty line with a kept bad word");
    if (find_way(b) < 0 || !dir_state(2, find_way(b)).dirty) fail("dirty line not kept dirty");
    no_check[b] = 1;
    io_op(OP_IO_READ, b, '0, '0);
    wait_idle();
    expect_io(1, "read of the kept bad word");
    finish_test();
  endtask

  // Timeout reports under a flood of protocol errors
  task automatic t_timeout_flood();
    line_addr_t a;
    l2_txn_t stray;
    int start;
    int reported;
    test_name = "timeout_flood";
    reset_env();
    a = line(1, 140);
    trk_timeout = 32'd40;
    slot_block = 600;
    stray.bank = '0;
    stray.entry = trk_id_t'(TRK_ENTRIES - 1);
    for (int n = 0; n < 500; n++) queue_rspup(7, RSPUP_COMP_ACK, stray, '0, '0);
    repeat (20) @(posedge clk);
    start = cyc;
    load(0, a);
    wait_idle();
    trk_timeout = '0;
    if (!err_events.exists(ERR_PROTOCOL) || err_events[ERR_PROTOCOL] < 2)
      fail("stray CompAcks not logged as protocol errors");
    if (!err_events.exists(ERR_TRK_TIMEOUT)) begin
      fail("no timeout report during the protocol error flood");
    end else begin
      reported = first_err_cyc[ERR_TRK_TIMEOUT];
      $display("[%0d] timeout reported %0d cycles after the request, flood until cycle %0d", cyc,
               reported - start, start + 480);
      if (reported > start + 480) fail("timeout report came only after the flood");
      if (reported - start > 40 + 256 + 8) fail("timeout report later than its bound");
    end
    finish_test();
  endtask

  // Memory read error: error grant, nothing installed
  task automatic t_mem_error();
    line_addr_t a;
    test_name = "mem_error";
    reset_env();
    a = line(0, 80);
    fill_err_next = 1;
    load(0, a);
    wait_idle();
    if (last_grant_err[0] != 1) fail("memory read error gave a clean grant");
    if (find_way(a) >= 0) fail("line installed after a memory read error");
    load(0, a);
    wait_idle();
    expect_grant(0, RSPDN_DATA_E);
    finish_test();
  endtask

  task automatic expect_io(bit err, string what);
    if (io_last_err != err) fail($sformatf("%s: I/O done error %0d, expected %0d", what, io_last_err, err));
  endtask

  // I/O line operations on hits, misses and lines held in the L1s
  task automatic t_io_lines();
    line_addr_t a, b, c, d, e, f;
    line_t v;
    logic [LINE_BYTES-1:0] strb;
    int snoops_before;
    int wb_before;
    test_name = "io_lines";
    reset_env();
    io_part = 3;
    a = line(1, 200);
    b = line(1, 201);
    c = line(2, 202);
    d = line(2, 203);
    e = line(3, 204);
    f = line(3, 205);

    // Read miss: served from memory, nothing installed, counted for the I/O partition
    io_op(OP_IO_READ, a, '0, '0);
    wait_idle();
    expect_io(0, "read miss");
    if (io_last_data != mem_value(a)) fail("read miss returned other data than memory");
    if (find_way(a) >= 0) fail("read miss installed its line");
    io_op(OP_IO_READ, a, '0, '0);
    wait_idle();
    if (find_way(a) >= 0) fail("second read miss installed its line");
    if (miss_n[3] != 2 || tok_n[3] != 2) begin
      fail($sformatf("two read misses counted %0d misses and %0d tokens of the I/O partition",
                     miss_n[3], tok_n[3]));
    end

    // Read of a line an L1 holds in E: SnpShared, the owner keeps S
    load(0, a);
    wait_idle();
    snoops_before = snoops_seen;
    io_op(OP_IO_READ, a, '0, '0);
    wait_idle();
    expect_io(0, "read of an E line");
    if (snoops_seen - snoops_before != 1) fail("read of an E line sent no SnpShared");
    expect_state(0, a, L_S);

    // Read of a line in M: the snoop data goes to the port and into the line
    req(1, REQ_READ_UNIQUE, b);
    wait_idle();
    io_op(OP_IO_READ, b, '0, '0);
    wait_idle();
    expect_io(0, "read of an M line");
    if (io_last_data != l1_data[1][b]) fail("read of an M line missed the owner's data");
    if (!dir_state(1, find_way(b)).dirty) fail("snoop data of an I/O read left the line clean");

    // Read hit with sharers only
    load(2, b);
    wait_idle();
    io_op(OP_IO_READ, b, '0, '0);
    wait_idle();
    expect_io(0, "read hit");

    // Full-line write miss: straight to memory, nothing installed
    v = io_data();
    wb_before = 0;
    io_op(OP_IO_WRITE_FULL, c, v, '1);
    wait_idle();
    expect_io(0, "full-line write miss");
    if (find_way(c) >= 0) fail("full-line write miss installed its line");
    if (memory[c] != v) fail("full-line write miss did not reach memory");
    if (miss_n[3] != 2 || tok_n[3] != 3 || paid_n != 1) begin
      fail($sformatf("full-line write miss counted %0d misses, %0d tokens, %0d paid commits",
                     miss_n[3], tok_n[3], paid_n));
    end
    load(3, c);
    wait_idle();
    expect_grant(3, RSPDN_DATA_E);

    // Full-line write to a line shared by three cores
    load(4, c);
    load(5, c);
    wait_idle();
    snoops_before = snoops_seen;
    io_op(OP_IO_WRITE_FULL, c, io_data(), '1);
    wait_idle();
    expect_io(0, "full-line write to a shared line");
    if (snoops_seen - snoops_before != 3) fail("full-line write sent other than three SnpInv");
    for (int k = 3; k < 6; k++) expect_state(k, c, L_I);
    if (!dir_state(2, find_way(c)).dirty || dir_state(2, find_way(c)).dir != DIR_I) begin
      fail("full-line write hit left the line clean or listed");
    end
    load(6, c);
    wait_idle();
    expect_grant(6, RSPDN_DATA_E);

    // Full-line write to a line modified in an L1: its data is dropped
    req(7, REQ_READ_UNIQUE, d);
    wait_idle();
    store(7, d);
    io_op(OP_IO_WRITE_FULL, d, io_data(), '1);
    wait_idle();
    expect_state(7, d, L_I);
    load(0, d);
    wait_idle();

    // Partial write to a line modified in an L1: bytes merged over the owner's data
    req(1, REQ_READ_UNIQUE, e);
    wait_idle();
    store(1, e);
    strb = {LINE_BYTES/8{8'b0110_1001}};
    io_op(OP_IO_WRITE_PART, e, io_data(), strb);
    wait_idle();
    expect_io(0, "partial write to an M line");
    expect_state(1, e, L_I);
    load(2, e);
    wait_idle();

    // Partial write hit with no L1 copy, then one with sharers
    void'(send_req(2, REQ_EVICT, e));
    wait_idle();
    io_op(OP_IO_WRITE_PART, e, io_data(), {LINE_BYTES/4{4'b0011}});
    wait_idle();
    load(3, e);
    load(4, e);
    wait_idle();
    io_op(OP_IO_WRITE_PART, e, io_data(), LINE_BYTES'(1) << 17);
    wait_idle();
    expect_state(3, e, L_I);
    expect_state(4, e, L_I);
    load(3, e);
    wait_idle();

    // Partial write miss: refilled, merged and installed in the I/O partition
    io_op(OP_IO_WRITE_PART, f, io_data(), {LINE_BYTES/2{2'b10}});
    wait_idle();
    expect_io(0, "partial write miss");
    if (miss_n[3] != 3 || tok_n[3] != 4) begin
      fail("partial write miss not counted for the I/O partition");
    end
    if (find_way(f) < 0) begin
      fail("partial write miss did not install its line");
    end else if (!dir_state(3, find_way(f)).dirty) begin
      fail("partial write miss installed a clean line");
    end
    load(5, f);
    wait_idle();

    // Full-line write miss with a load of its line right behind it
    v = io_data();
    io_op(OP_IO_WRITE_FULL, line(0, 206), v, '1);
    @(posedge clk);
    load(6, line(0, 206));
    wait_idle();
    if (l1_data[6][line(0, 206)] != v) fail("load behind a full-line write miss missed the write");

    // PutM crossing the snoop of a partial write and of a read
    for (int k = 0; k < 2; k++) begin
      line_addr_t h;
      h = line(0, 207 + k);
      req(7, REQ_READ_UNIQUE, h);
      wait_idle();
      fwd_block = 24;
      if (k == 0) io_op(OP_IO_WRITE_PART, h, io_data(), {LINE_BYTES/8{8'hf0}});
      else io_op(OP_IO_READ, h, '0, '0);
      repeat (12) @(posedge clk);
      send_putm(7, h);
      wait_idle();
      expect_io(0, "I/O operation crossing a PutM");
      load(0, h);
      wait_idle();
    end
    finish_test();
  endtask

  // Check a line written by a full-line stash: dirty with directory I and no
  // sharers, and for a miss in a way of the I/O partition, tagged with it
  task automatic expect_stashed(line_addr_t addr, bit missed, string what);
    int set;
    int way;
    set = int'(addr[2+:SET_BITS]);
    way = find_way(addr);
    if (way < 0) begin
      fail($sformatf("%s: %h not in the bank", what, addr));
      return;
    end
    if (!dir_state(set, way).dirty || dir_state(set, way).dir != DIR_I ||
        dir_sharers(set, way) != '0) begin
      fail($sformatf("%s: %h left with dirty %0d, directory %s, sharers %b", what, addr,
                     dir_state(set, way).dirty, dir_state(set, way).dir.name(),
                     dir_sharers(set, way)));
    end
    if (missed && dir_part(set, way) != io_part) begin
      fail($sformatf("%s: %h tagged with partition %0d", what, addr, dir_part(set, way)));
    end
    if (missed && !way_mask[io_part][way]) begin
      fail($sformatf("%s: %h in way %0d, outside the I/O way mask", what, addr, way));
    end
  endtask

  // Run one full-line stash miss and check its counts: a token of the I/O
  // partition, no memory read, no miss counted, and the occupancy change
  task automatic stash_miss(line_addr_t addr, line_t value, int occ_change, string what);
    int reads;
    int misses;
    int tokens;
    int lines;
    reads  = rd_n;
    misses = miss_n[io_part];
    tokens = tok_n[io_part];
    lines  = occ_n[io_part];
    io_op(OP_IO_STASH_FULL, addr, value, '1);
    wait_idle();
    expect_io(0, what);
    if (rd_n != reads) fail($sformatf("%s: %0d memory reads", what, rd_n - reads));
    if (miss_n[io_part] != misses) fail($sformatf("%s: counted as a miss", what));
    if (tok_n[io_part] != tokens + 1) begin
      fail($sformatf("%s: %0d tokens spent, expected 1", what, tok_n[io_part] - tokens));
    end
    if (occ_n[io_part] != lines + occ_change) begin
      fail($sformatf("%s: occupancy changed by %0d, expected %0d", what, occ_n[io_part] - lines,
                     occ_change));
    end
    expect_stashed(addr, 1, what);
  endtask

  // Read a line from the I/O port and expect a hit with the given data
  task automatic expect_read_hit(line_addr_t addr, line_t value, string what);
    int reads;
    reads = rd_n;
    io_op(OP_IO_READ, addr, '0, '0);
    wait_idle();
    expect_io(0, what);
    if (rd_n != reads) fail($sformatf("%s: read of %h missed", what, addr));
    if (io_last_data != value) begin
      fail($sformatf("%s: read of %h got %h expected %h", what, addr, io_last_data, value));
    end
  endtask

  // Full-line stash writes: a hit is a full-line write, a miss allocates a
  // way of the I/O partition and writes the port's line without reading memory
  task automatic t_io_stash();
    line_addr_t a, b, x, y, c0, c1, d, e0, e1, e2, r, z;
    line_t va, vb, vx, vy, vd, ve, kept;
    int snoops_before;
    int holders;
    int reads;
    int tokens;
    int lines;
    int writebacks;
    test_name = "io_stash";
    reset_env();
    io_part      = 3;
    way_mask[3]  = 16'h0003;
    way_mask[0]  = 16'hfffc;
    core_part[5] = 3;

    // Misses into the two invalid ways of the I/O partition
    a  = line(1, 400);
    b  = line(1, 401);
    va = io_data();
    vb = io_data();
    stash_miss(a, va, 1, "stash miss into an invalid way");
    stash_miss(b, vb, 1, "stash miss into the second invalid way");

    // Dirty victim: the least recent of the two is written back
    x  = line(1, 402);
    vx = io_data();
    writebacks = wbc_n;
    stash_miss(x, vx, 0, "stash miss evicting a dirty victim");
    if (find_way(a) >= 0 || find_way(b) < 0) fail("stash miss evicted other than the older fill");
    if (wbc_n != writebacks + 1 || mem_value(a) != va) fail("dirty victim of a stash miss not written back");
    expect_read_hit(x, vx, "read after a stash miss");
    expect_read_hit(b, vb, "read of an older stashed line");

    // Victim held by an L1: core 1 owns b in M and core 0 holds x
    req(1, REQ_READ_UNIQUE, b);
    wait_idle();
    load(0, x);
    wait_idle();
    expect_grant(0, RSPDN_DATA_E);
    y  = line(1, 403);
    vy = io_data();
    snoops_before = snoops_seen;
    writebacks = wbc_n;
    stash_miss(y, vy, 0, "stash miss evicting a line held by an L1");
    if (snoops_seen - snoops_before != 1) fail("stash miss sent other than one recall");
    if (wbc_n != writebacks + 1) fail("victim of a stash miss not written back after its recall");
    if (find_way(b) < 0) begin
      expect_state(1, b, L_I);
      if (mem_value(b) != gold_value(b)) fail("recalled modified data of the victim lost");
    end else begin
      expect_state(0, x, L_I);
      if (mem_value(x) != vx) fail("dirty victim held in E not written back");
    end

    // Hit with no L1 copy: performed as a full-line write
    reads  = rd_n;
    tokens = tok_n[io_part];
    lines  = occ_n[io_part];
    snoops_before = snoops_seen;
    vy = io_data();
    io_op(OP_IO_STASH_FULL, y, vy, '1);
    wait_idle();
    expect_io(0, "stash hit");
    if (snoops_seen != snoops_before) fail("stash hit with no L1 copy sent a snoop");
    if (rd_n != reads || tok_n[io_part] != tokens || occ_n[io_part] != lines) begin
      fail("stash hit read memory, spent a token or changed the occupancy");
    end
    expect_stashed(y, 0, "stash hit");
    expect_read_hit(y, vy, "read after a stash hit");

    // Hit on a line that L1s hold: SnpInv to each, their data dropped
    load(2, y);
    load(3, y);
    wait_idle();
    holders = 0;
    for (int c = 2; c < 4; c++) if (state_of(c, y) != L_I) holders++;
    snoops_before = snoops_seen;
    vy = io_data();
    io_op(OP_IO_STASH_FULL, y, vy, '1);
    wait_idle();
    expect_io(0, "stash hit on a shared line");
    if (snoops_seen - snoops_before != holders) begin
      fail($sformatf("stash hit sent %0d snoops to %0d holders", snoops_seen - snoops_before, holders));
    end
    expect_state(2, y, L_I);
    expect_state(3, y, L_I);
    expect_stashed(y, 0, "stash hit on a shared line");
    load(4, y);
    wait_idle();
    expect_grant(4, RSPDN_DATA_E);

    // Clean victims whose data holds double-bit errors: nothing is read back,
    // logged or poisoned when the stash fills the way
    c0 = line(2, 410);
    c1 = line(2, 411);
    load(5, c0);
    wait_idle();
    load(5, c1);
    wait_idle();
    void'(send_req(5, REQ_EVICT, c0));
    void'(send_req(5, REQ_EVICT, c1));
    wait_idle();
    for (int k = 0; k < 2; k++) begin
      inject_data_error(k == 0 ? c0 : c1, 0, 1);
      inject_data_error(k == 0 ? c0 : c1, 1, 2);
    end
    no_check[c0] = 1;
    no_check[c1] = 1;
    d  = line(2, 412);
    vd = io_data();
    writebacks = wbc_n;
    stash_miss(d, vd, 0, "stash miss evicting a clean victim");
    if (find_way(c0) >= 0 && find_way(c1) >= 0) fail("stash miss evicted no clean line");
    if (wbc_n != writebacks) fail("clean victim of a stash miss written back");
    if (err_events.exists(ERR_DATA_CORR) || err_events.exists(ERR_DATA_UNCORR)) begin
      fail("stash fill logged a data error of the victim's way");
    end
    expect_read_hit(d, vd, "read of a line stashed over a bad way");

    // Every way of the I/O partition claimed: the miss waits on its set
    e0 = line(3, 420);
    e1 = line(3, 421);
    e2 = line(3, 422);
    stash_miss(e0, io_data(), 1, "stash miss into set 3");
    stash_miss(e1, io_data(), 1, "second stash miss into set 3");
    load(0, e0);
    load(1, e1);
    wait_idle();
    fwd_block = 400;
    load(2, e0);
    load(3, e1);
    repeat (40) @(posedge clk);
    ve = io_data();
    io_op(OP_IO_STASH_FULL, e2, ve, '1);
    wait_idle();
    expect_io(0, "stash miss in a set with every way claimed");
    $display("[%0d] %s: %0d set waits of the stash miss", cyc, test_name, io_set_wait_n);
    if (io_set_wait_n == 0) fail("stash miss in a claimed set did not wait on its set");
    expect_stashed(e2, 1, "stash miss after a set wait");
    expect_read_hit(e2, ve, "read after a set wait");

    // Retired way in the set: not performed, nothing installed
    r = line(0, 430);
    z = line(0, 431);
    req(1, REQ_READ_UNIQUE, r);
    wait_idle();
    no_check[r] = 1;
    inject_tag_error(r, 2);
    load(2, line(0, 432));
    wait_idle();
    kept   = gold_value(z);
    reads  = rd_n;
    tokens = tok_n[io_part];
    lines  = occ_n[io_part];
    io_op(OP_IO_STASH_FULL, z, io_data(), '1);
    wait_idle();
    expect_io(1, "stash miss in a set with a retired way");
    if (find_way(z) >= 0) fail("stash miss installed its line in a retired set");
    if (gold_value(z) != kept || mem_value(z) != kept) fail("failed stash changed the line");
    if (rd_n != reads || tok_n[io_part] != tokens || occ_n[io_part] != lines) begin
      fail("failed stash read memory, spent a token or changed the occupancy");
    end
    send_putm(1, r);
    wait_idle();
    finish_test();
  endtask

  // Full-line write misses wait for memory tokens of the I/O partition
  task automatic t_io_write_tokens();
    line_addr_t addrs[4];
    line_t vals[4];
    int start;
    int waits;
    test_name = "io_write_tokens";
    reset_env();
    io_part = 3;
    tok_metered = 1;
    tok_stock = 0;

    // Queue four misses with the stock empty
    for (int k = 0; k < 4; k++) begin
      addrs[k] = line(k + 4, 300 + k);
      vals[k]  = io_data();
      io_op(OP_IO_WRITE_FULL, addrs[k], vals[k], '1);
    end
    repeat (200) @(posedge clk);
    $display("[%0d] %s: %0d token waits with the stock empty", cyc, test_name, io_tok_wait_n);
    if (io_tok_wait_n < 4) fail($sformatf("only %0d token waits for four misses", io_tok_wait_n));
    if (tok_n[3] != 0 || paid_n != 0 || io_done_n != 0) begin
      fail($sformatf("misses went on without a token: %0d tokens, %0d paid commits, %0d done",
                     tok_n[3], paid_n, io_done_n));
    end
    for (int s = 0; s < WB_BUF_LINES; s++) begin
      if (wbs_busy[s]) fail($sformatf("writeback slot %0d held while waiting for a token", s));
    end

    // Hand out one token at a time
    for (int k = 1; k <= 4; k++) begin
      tok_stock = 1;
      start = cyc;
      while (paid_n < k && cyc - start < 500) @(posedge clk);
      repeat (50) @(posedge clk);
      $display("[%0d] %s: token %0d gave %0d paid commits, %0d tokens spent", cyc, test_name, k,
               paid_n, tok_n[3]);
      if (paid_n != k || tok_n[3] != k || io_done_n != k) begin
        fail($sformatf("after token %0d: %0d paid commits, %0d tokens, %0d done", k, paid_n,
                       tok_n[3], io_done_n));
      end
    end
    wait_idle();
    for (int k = 0; k < 4; k++) begin
      if (memory[addrs[k]] != vals[k]) begin
        fail($sformatf("write of %h did not reach memory", addrs[k]));
      end
      if (find_way(addrs[k]) >= 0) fail($sformatf("write miss of %h installed its line", addrs[k]));
    end

    // An unlimited partition always shows a token and never waits
    tok_metered = 0;
    waits = io_tok_wait_n;
    for (int k = 0; k < 4; k++) begin
      addrs[k] = line(k + 8, 310 + k);
      vals[k]  = io_data();
      io_op(OP_IO_WRITE_FULL, addrs[k], vals[k], '1);
    end
    wait_idle();
    if (io_tok_wait_n != waits) fail("full-line write miss waited with tokens always available");
    if (paid_n != 8) fail($sformatf("%0d paid commits for eight write misses", paid_n));
    for (int k = 0; k < 4; k++) begin
      if (memory[addrs[k]] != vals[k]) begin
        fail($sformatf("write of %h did not reach memory", addrs[k]));
      end
    end
    finish_test();
  endtask

  // I/O line operations that fail: refill errors and misses in a set with a retired way
  task automatic t_io_errors();
    line_addr_t a, b, r, x;
    line_t kept;
    test_name = "io_errors";
    reset_env();
    a = line(0, 210);
    b = line(0, 211);
    fill_err_next = 1;
    io_op(OP_IO_READ, a, '0, '0);
    wait_idle();
    expect_io(1, "read miss with a refill error");
    kept = gold_value(b);
    fill_err_next = 1;
    io_op(OP_IO_WRITE_PART, b, io_data(), '1 >> 3);
    wait_idle();
    expect_io(1, "partial write miss with a refill error");
    if (find_way(b) >= 0) fail("partial write installed its line after a refill error");
    load(0, b);
    wait_idle();
    if (gold_value(b) != kept) fail("failed partial write changed the line");

    // Retire a way that an L1 owns, then miss in its set
    r = line(2, 212);
    x = line(2, 213);
    req(1, REQ_READ_UNIQUE, r);
    wait_idle();
    no_check[r] = 1;
    inject_tag_error(r, 2);
    load(2, line(2, 214));
    wait_idle();
    io_op(OP_IO_READ, x, '0, '0);
    wait_idle();
    expect_io(1, "read miss in a retired set");
    kept = gold_value(x);
    io_op(OP_IO_WRITE_FULL, x, io_data(), '1);
    wait_idle();
    expect_io(1, "full-line write miss in a retired set");
    io_op(OP_IO_WRITE_PART, x, io_data(), '1 >> 9);
    wait_idle();
    expect_io(1, "partial write miss in a retired set");
    if (gold_value(x) != kept || mem_value(x) != kept) fail("failed write changed the line");
    send_putm(1, r);
    wait_idle();
    if (io_err_n != 5) fail($sformatf("%0d I/O errors, expected 5", io_err_n));
    finish_test();
  endtask

  // Offer one set and way operation from the maintenance source. Its address
  // is the set with bank 1's bits, as the engine builds it.
  task automatic mnt_by_way(bank_op_e op, int set, int way);
    @(negedge clk);
    adm_maint        = '0;
    adm_maint.op     = op;
    adm_maint.addr   = line_addr_t'({SET_BITS'(set), 2'b01});
    adm_maint.by_way = 1'b1;
    adm_maint.way    = WAY_ID_WIDTH'(way);
    adm_maint_valid  = 1'b1;
    do @(posedge clk); while (!adm_maint_grant);
    @(negedge clk);
    adm_maint_valid = 1'b0;
  endtask

  // Set and way Clean of lines that an L1 holds in M and in E: SnpShared to
  // the line in the way, modified data written back, line kept valid and clean
  task automatic t_set_way_clean();
    line_addr_t a;
    line_addr_t b;
    int set;
    int way_a;
    int way_b;
    int snoops_before;
    test_name = "set_way_clean";
    reset_env();
    set = 3;
    a = line(set, 20);
    b = line(set, 21);
    req(0, REQ_READ_UNIQUE, a);
    load(1, b);
    wait_idle();
    expect_state(0, a, L_M);
    expect_state(1, b, L_E);
    way_a = find_way(a);
    way_b = find_way(b);

    // Clean both ways
    snoops_before = snoops_seen;
    mnt_by_way(OP_MNT_CLEAN, set, way_a);
    mnt_by_way(OP_MNT_CLEAN, set, way_b);
    wait_idle();
    if (snoops_seen - snoops_before != 2)
      fail($sformatf("%0d snoops, expected 2", snoops_seen - snoops_before));
    expect_state(0, a, L_S);
    expect_state(1, b, L_S);
    if (memory[a] != gold_value(a)) fail($sformatf("modified data of %h not in memory", a));
    if (find_way(a) != way_a || find_way(b) != way_b) fail("cleaned line left its way");
    for (int i = 0; i < 2; i++) begin
      int w;
      w = (i == 0) ? way_a : way_b;
      if (dir_state(set, w).dirty || dir_state(set, w).dir != DIR_S ||
          dir_sharers(set, w) != sharers_t'(1 << i))
        fail($sformatf("way %0d after Clean: dirty %0b directory %0d sharers %b", w,
                       dir_state(set, w).dirty, dir_state(set, w).dir, dir_sharers(set, w)));
    end
    $display("[%0d] %s: both ways cleaned with %0d snoops", cyc, test_name, snoops_seen - snoops_before);

    // Reload both lines from another core as hits
    load(2, a);
    wait_idle();
    expect_grant(2, RSPDN_DATA_S);
    load(2, b);
    wait_idle();
    expect_grant(2, RSPDN_DATA_S);
    finish_test();
  endtask

  // Set and way Invalidate as the first lookup of a dirty way whose tag has a
  // double-bit error. The pass sees a valid way and no hit, so it leaves the
  // way to the pipeline's retire rule, and a later Invalidate clears it.
  task automatic t_set_way_tag_error();
    line_addr_t a;
    line_addr_t b;
    int set;
    int way;
    int fatal;
    test_name = "set_way_tag_error";
    reset_env();
    set = 1;
    a = line(set, 30);
    b = line(set, 31);

    // Make the line dirty in the bank with no L1 copy
    req(0, REQ_READ_UNIQUE, a);
    wait_idle();
    store(0, a);
    send_putm(0, a);
    wait_idle();
    way = find_way(a);
    if (way < 0 || !dir_state(set, way).dirty || dir_sharers(set, way) != '0) begin
      fail("line not dirty and unshared before the error");
      finish_test();
      return;
    end
    no_check[a] = 1;

    // Lose its address, then invalidate the way
    inject_tag_error(a, 2);
    mnt_by_way(OP_MNT_INVAL, set, way);
    wait_idle();
    fatal = err_events.exists(ERR_TAG_FATAL) ? err_events[ERR_TAG_FATAL] : 0;
    if (fatal != 1) fail($sformatf("%0d fatal tag errors logged, expected 1", fatal));
    if (dir_state(set, way).valid || !dir_state(set, way).dirty)
      fail($sformatf("way %0d not retired: valid %0b dirty %0b", way, dir_state(set, way).valid,
                     dir_state(set, way).dirty));
    load(1, b);
    wait_idle();
    if (last_grant_err[1] != 1) fail("miss in the set of the retired way got no error grant");
    expect_state(1, b, L_I);
    $display("[%0d] %s: way %0d retired by the Invalidate's own lookup", cyc, test_name, way);

    // Clear the retired way and miss again
    mnt_by_way(OP_MNT_INVAL, set, way);
    wait_idle();
    if (dir_state(set, way) != '0) fail($sformatf("way %0d not cleared by the second Invalidate", way));
    load(1, b);
    wait_idle();
    expect_grant(1, RSPDN_DATA_E);
    if (last_grant_err[1] != 0) fail("miss after the clear got an error grant");
    finish_test();
  endtask

  // Set and way Flush of a modified line that waits behind a hit, then for a
  // writeback slot. Newer hits on the line must not commit on its way.
  task automatic t_withheld_flush();
    line_addr_t a;
    int         way_a;
    int         granted;
    test_name = "withheld_flush";
    reset_env();
    a = line(1, 40);
    req(0, REQ_READ_UNIQUE, a);
    wait_idle();
    expect_state(0, a, L_M);
    way_a = find_way(a);

    // Hold the snoop of a hit, so that the hit keeps the way
    fwd_block = 150;
    load(1, a);
    repeat (20) @(posedge clk);
    wb_block = 900;
    mnt_by_way(OP_MNT_FLUSH, 1, way_a);
    repeat (10) @(posedge clk);
    for (int c = 2; c < 5; c++) load(c, a);

    // The hit ends, and the Flush waits for a writeback slot
    repeat (400) @(posedge clk);
    if (u_dut.u_tracker.u_wait.hold_wb_r == '0) fail("no writeback slot holder");
    granted = grants;
    while (wb_block > 1) @(posedge clk);
    if (grants != granted)
      fail($sformatf("%0d grants while the Flush waited for a writeback slot", grants - granted));
    $display("[%0d] %s: no hit on the withheld way in %0d cycles", cyc, test_name, 500);

    finish_test();
    if (memory[a] != gold_value(a)) fail("flushed data not in memory");
  endtask

  // A miss waits on the set of a one-way partition behind another miss, and
  // a newer miss is sent at each delay from 0 to 39 cycles after the first
  // grant, so that one of them reaches the commit stage just after the way
  // is released. The waiter holds the set, so the newer miss must never be
  // granted first.
  task automatic t_set_order();
    int overtaken;
    bit held;
    test_name = "set_order";
    reset_env();
    way_mask[0] = 16'h0001;
    overtaken = 0;
    held = 0;
    for (int d = 0; d < 40; d++) begin
      for (int c = 0; c < 3; c++) last_grant_cyc[c] = 0;
      load(0, line(1, 300 + 3 * d));
      repeat (3) @(posedge clk);
      load(1, line(1, 301 + 3 * d));
      while (last_grant_cyc[0] == 0) @(posedge clk);
      repeat (d) begin
        @(posedge clk);
        if (u_dut.u_tracker.u_wait.hold_set_r != '0) held = 1;
      end
      load(2, line(1, 302 + 3 * d));
      while (last_grant_cyc[1] == 0 || last_grant_cyc[2] == 0) begin
        @(posedge clk);
        if (u_dut.u_tracker.u_wait.hold_set_r != '0) held = 1;
      end
      if (last_grant_cyc[2] < last_grant_cyc[1]) overtaken++;
      wait_idle();
    end
    $display("[%0d] %s: waiting miss overtaken at %0d of 40 delays", cyc, test_name, overtaken);
    if (!held) fail("no set reservation was taken");
    if (overtaken != 0) fail($sformatf("a newer miss overtook the waiting miss %0d times", overtaken));
    finish_test();
  endtask

  // Hits in a reserved set. Both ways of partition 0 are claimed by hits
  // whose snoops are held, so a miss waits on the set and holds it, and a
  // newer miss waits behind it. Newer hits on lines of partition 1's ways
  // then take their claims until the set is closed to them, and the holder
  // still takes a way before the newer miss.
  task automatic t_reserved_hit();
    line_addr_t owned[2];
    line_addr_t other[3];
    line_addr_t held_miss, newer_miss;
    logic [TRK_ENTRIES-1:0] holder;
    int waiters;
    int start;
    int hold_start;
    int hold_end;
    int late_grant;
    test_name = "reserved_hit";
    reset_env();
    way_mask[0]  = 16'h0003;
    way_mask[1]  = 16'h001c;
    core_part[5] = 1;
    for (int i = 0; i < 2; i++) owned[i] = line(1, 600 + i);
    for (int i = 0; i < 3; i++) other[i] = line(1, 610 + i);
    held_miss  = line(1, 620);
    newer_miss = line(1, 621);

    // Install three lines of partition 1 with no L1 copy, and two lines of
    // partition 0 owned by core 0
    for (int i = 0; i < 3; i++) load(5, other[i]);
    wait_idle();
    for (int i = 0; i < 3; i++) void'(send_req(5, REQ_EVICT, other[i]));
    for (int i = 0; i < 2; i++) load(0, owned[i]);
    wait_idle();

    // Claim both ways of partition 0 with hits whose snoops are held
    for (int c = 0; c < NUM_CORES; c++) last_grant_cyc[c] = 0;
    fwd_block = 800;
    load(1, owned[0]);
    load(2, owned[1]);
    repeat (20) @(posedge clk);

    // Make the first miss the holder, then queue a newer one behind it
    load(3, held_miss);
    start = cyc;
    while (u_dut.u_tracker.u_wait.hold_set_r == '0 && cyc - start < 200) @(posedge clk);
    holder = u_dut.u_tracker.u_wait.hold_set_r;
    hold_start = cyc;
    if (holder == '0) fail("no set reservation was taken");
    load(4, newer_miss);
    repeat (40) @(posedge clk);

    // Newer hits take their claims one after the other while they may
    for (int i = 0; i < gw_bank_pkg::SET_NEWER_CLAIMS; i++) begin
      load(6 + i, other[i]);
      start = cyc;
      while (last_grant_cyc[6+i] == 0 && cyc - start < 200) @(posedge clk);
      waiters = $countones(u_dut.u_tracker.u_wait.set_wait & ~holder);
      $display("[%0d] %s: newer hit %0d granted at %0d, holder %s, %0d newer set waiters", cyc,
               test_name, i, last_grant_cyc[6+i],
               u_dut.u_tracker.u_wait.hold_set_r == holder ? "waiting" : "gone", waiters);
      if (last_grant_cyc[6+i] == 0) fail($sformatf("newer hit %0d not granted", i));
      if (u_dut.u_tracker.u_wait.hold_set_r != holder)
        fail("the reservation ended before a newer hit's grant");
      if (waiters == 0) fail("the newer miss was not waiting on the set");
      expect_grant(6 + i, RSPDN_DATA_E);
    end

    // The next newer hit is replayed until the holder takes a way
    load(5, other[gw_bank_pkg::SET_NEWER_CLAIMS]);
    repeat (150) @(posedge clk);
    if (last_grant_cyc[5] != 0) fail("a newer hit was granted after the set was closed");
    if (last_grant_cyc[3] != 0 || last_grant_cyc[4] != 0) fail("a miss was granted too early");

    // Release the snoops, and the holder must take a way before the newer miss
    while ((u_dut.u_tracker.u_wait.hold_set_r & holder) != '0 && cyc - hold_start < 3000)
      @(posedge clk);
    hold_end = cyc;
    while (last_grant_cyc[5] == 0 && cyc - hold_end < 200) @(posedge clk);
    late_grant = last_grant_cyc[5];
    finish_test();
    $display("[%0d] %s: set held %0d cycles, closed hit granted at %0d, holder at %0d, newer miss at %0d",
             cyc, test_name, hold_end - hold_start, late_grant, last_grant_cyc[3], last_grant_cyc[4]);
    if (late_grant != 0 && late_grant < hold_end) fail("the closed hit was granted before the holder moved on");
    if (last_grant_cyc[3] == 0 || last_grant_cyc[4] == 0) fail("a miss was not granted");
    else if (last_grant_cyc[4] < last_grant_cyc[3]) fail("the newer miss overtook the holder");
    expect_grant(3, RSPDN_DATA_E);
    expect_grant(4, RSPDN_DATA_E);
  endtask

  // ---------------------------------------------------------------------
  // Way locking

  // Offer a Load of one line from the maintenance source
  task automatic mnt_load(line_addr_t a);
    @(negedge clk);
    adm_maint       = '0;
    adm_maint.op    = OP_MNT_LOAD;
    adm_maint.addr  = a;
    adm_maint_valid = 1'b1;
    do @(posedge clk); while (!adm_maint_grant);
    @(negedge clk);
    adm_maint_valid = 1'b0;
  endtask

  // Lock ways and give partition 1 its mask, with Loads into partition 1
  task automatic lock_setup(way_mask_t lock, way_mask_t mask);
    way_lock    = lock;
    way_mask[1] = mask;
    mnt_part    = 1;
    repeat (3) @(posedge clk);
  endtask

  function automatic bit locked_way(int way);
    return way >= 0 && way_lock[way];
  endfunction

  // Compare the occupancy reports with the tags in the arrays
  task automatic check_occupancy();
    int count[NUM_PARTS];
    for (int p = 0; p < NUM_PARTS; p++) count[p] = 0;
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) begin
        if (dir_state(s, w).valid) count[dir_part(s, w)]++;
      end
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      if (count[p] != occ_n[p]) begin
        fail($sformatf("partition %0d holds %0d lines, occupancy reports %0d", p, count[p], occ_n[p]));
      end
    end
  endtask

  // Check a Load's outcome: the line in a locked way, tagged with partition 1
  task automatic expect_loaded(line_addr_t a, bit dirty, string what);
    int way;
    way = find_way(a);
    if (!locked_way(way)) begin
      fail($sformatf("%s: %h in way %0d, not in a locked way", what, a, way));
      return;
    end
    if (dir_part(int'(a[2+:SET_BITS]), way) != part_t'(1)) begin
      fail($sformatf("%s: %h tagged with partition %0d", what, a,
                     dir_part(int'(a[2+:SET_BITS]), way)));
    end
    if (dir_state(int'(a[2+:SET_BITS]), way).dirty != dirty) begin
      fail($sformatf("%s: %h dirty %0b, expected %0b", what, a,
                     dir_state(int'(a[2+:SET_BITS]), way).dirty, dirty));
    end
    $display("[%0d] %s: %s, %h in locked way %0d", cyc, test_name, what, a, way);
  endtask

  // Loads of an absent line, of lines in unlocked ways (clean, dirty in the
  // bank, modified in an L1) and of a line already in a locked way
  task automatic t_load_lines();
    line_addr_t a, b, c, d;
    int way;
    int old_way;
    int reads;
    int snoops;
    int tokens;
    int misses;
    test_name = "load_lines";
    reset_env();
    lock_setup(16'h000f, 16'h000f);
    a = line(1, 700);
    b = line(1, 701);
    c = line(1, 702);
    d = line(1, 703);

    // Absent: refilled into a locked way, clean, with no L1 copy
    reads  = rd_n;
    tokens = tok_n[1];
    misses = miss_n[0] + miss_n[1];
    mnt_load(a);
    wait_idle();
    expect_loaded(a, 0, "absent line refilled");
    way = find_way(a);
    if (way >= 0 && (dir_state(1, way).dir != DIR_I || dir_sharers(1, way) != '0))
      fail("refilled line not in directory state I");
    if (rd_n != reads + 1) fail($sformatf("%0d memory reads for the refill", rd_n - reads));
    if (tok_n[1] != tokens + 1) fail("refill spent no token of partition 1");
    if (miss_n[0] + miss_n[1] != misses) fail("the refill was counted as a miss");
    load(2, a);
    wait_idle();
    expect_grant(2, RSPDN_DATA_E);

    // Clean in an unlocked way: moved without memory traffic or snoops
    load(0, b);
    wait_idle();
    void'(send_req(0, REQ_EVICT, b));
    wait_idle();
    old_way = find_way(b);
    if (locked_way(old_way)) fail("core miss placed a line in a locked way");
    reads  = rd_n;
    snoops = snoops_seen;
    mnt_load(b);
    wait_idle();
    expect_loaded(b, 0, "clean line moved");
    if (dir_state(1, old_way).valid) fail($sformatf("source way %0d still valid", old_way));
    if (rd_n != reads || snoops_seen != snoops) fail("the move read memory or snooped");
    load(3, b);
    wait_idle();
    expect_grant(3, RSPDN_DATA_E);

    // Dirty in the bank: moved dirty, and read back from a core
    req(0, REQ_READ_UNIQUE, c);
    wait_idle();
    send_putm(0, c);
    wait_idle();
    old_way = find_way(c);
    mnt_load(c);
    wait_idle();
    expect_loaded(c, 1, "dirty line moved");
    if (dir_state(1, old_way).valid) fail($sformatf("source way %0d still valid", old_way));
    load(4, c);
    wait_idle();
    expect_grant(4, RSPDN_DATA_E);

    // Modified in an L1: moved with its owner, the L1 copy left valid
    req(1, REQ_READ_UNIQUE, d);
    wait_idle();
    expect_state(1, d, L_M);
    snoops = snoops_seen;
    mnt_load(d);
    wait_idle();
    expect_loaded(d, 0, "line owned by an L1 moved");
    way = find_way(d);
    if (way >= 0 && (dir_state(1, way).dir != DIR_X || dir_sharers(1, way) != sharers_t'(1 << 1)))
      fail("owner of the moved line lost");
    if (snoops_seen != snoops) fail("the move snooped the owner");
    expect_state(1, d, L_M);
    load(5, d);
    wait_idle();
    expect_state(1, d, L_S);

    // Already in a locked way: nothing changes
    way = find_way(a);
    reads = rd_n;
    mnt_load(a);
    wait_idle();
    if (find_way(a) != way || rd_n != reads) fail("Load of a locked line changed it");

    if (mnt_done_n != 5 || mnt_short_n != 0 || lock_rep_n != 0)
      fail($sformatf("%0d done, %0d short, %0d replaced", mnt_done_n, mnt_short_n, lock_rep_n));
    check_occupancy();
    finish_test();
  endtask

  // Loads past the locked capacity of a set: each displaces a loaded line,
  // one dirty in the bank and one modified in an L1, which are written back
  task automatic t_load_capacity();
    line_addr_t x[4];
    int ways[2];
    test_name = "load_capacity";
    reset_env();
    lock_setup(16'h0003, 16'h000f);
    for (int i = 0; i < 4; i++) x[i] = line(2, 720 + i);
    mnt_load(x[0]);
    mnt_load(x[1]);
    wait_idle();
    expect_loaded(x[0], 0, "first line");
    expect_loaded(x[1], 0, "second line");

    // Make x0 dirty in the bank and x1 modified in core 2
    req(0, REQ_READ_UNIQUE, x[0]);
    req(2, REQ_READ_UNIQUE, x[1]);
    wait_idle();
    send_putm(0, x[0]);
    wait_idle();

    // An absent line and a line in an unlocked way, dirty in the bank
    mnt_load(x[2]);
    wait_idle();
    expect_loaded(x[2], 0, "absent line past capacity");
    req(3, REQ_READ_UNIQUE, x[3]);
    wait_idle();
    send_putm(3, x[3]);
    wait_idle();
    mnt_load(x[3]);
    wait_idle();
    expect_loaded(x[3], 1, "dirty line past capacity");
    if (find_way(x[0]) >= 0 || find_way(x[1]) >= 0) fail("a displaced line is still in the bank");
    if (memory[x[0]] != gold_value(x[0])) fail("dirty displaced line not written back");
    if (memory[x[1]] != gold_value(x[1])) fail("modified displaced line not written back");
    expect_state(2, x[1], L_I);
    if (lock_rep_n != 2) fail($sformatf("%0d lock replacements, expected 2", lock_rep_n));
    if (mnt_short_n != 0) fail("a Load ended short");
    for (int i = 0; i < 4; i++) load(4, x[i]);
    wait_idle();
    check_occupancy();
    finish_test();
  endtask

  // Short outcomes: no locked way in the mask, a refill error, a retired
  // only locked way, and an absent line in a set with a retired way
  task automatic t_load_short();
    line_addr_t a, b, e, f, g;
    int old_way;
    int mem_errs;
    test_name = "load_short";
    reset_env();
    a = line(3, 740);
    b = line(3, 741);
    e = line(1, 742);
    f = line(1, 743);
    g = line(1, 744);

    // No locked way in partition 1's mask
    lock_setup(16'h0030, 16'h000f);
    load(0, a);
    wait_idle();
    old_way = find_way(a);
    mnt_load(a);
    wait_idle();
    if (mnt_short_n != 1) fail("Load without a locked way not short");
    if (find_way(a) != old_way) fail("short Load moved its line");

    // Refill error: logged, nothing installed
    lock_setup(16'h0003, 16'h000f);
    mem_errs = err_events.exists(ERR_MEM_READ) ? err_events[ERR_MEM_READ] : 0;
    fill_err_next = 1;
    mnt_load(b);
    wait_idle();
    if (mnt_short_n != 2) fail("Load with a refill error not short");
    if (find_way(b) >= 0) fail("failed refill installed the line");
    if (!err_events.exists(ERR_MEM_READ) || err_events[ERR_MEM_READ] != mem_errs + 1)
      fail("refill error not logged");
    if (dir_state(3, 1).valid) fail("locked way 1 valid after the error");

    // Retired only locked way
    lock_setup(16'h0001, 16'h000f);
    mnt_load(e);
    wait_idle();
    expect_loaded(e, 0, "line for the tag error");
    req(0, REQ_READ_UNIQUE, e);
    wait_idle();
    send_putm(0, e);
    wait_idle();
    no_check[e] = 1;
    load(1, f);
    wait_idle();
    old_way = find_way(f);
    inject_tag_error(e, 2);
    mnt_load(f);
    wait_idle();
    if (mnt_short_n != 3) fail("Load with a retired only locked way not short");
    if (dir_state(1, 0).valid || !dir_state(1, 0).dirty) fail("way 0 not retired");
    if (find_way(f) != old_way) fail("short Load moved its line");

    // Absent line in a set with a retired way
    mnt_load(g);
    wait_idle();
    if (mnt_short_n != 4) fail("Load of an absent line beside a retired way not short");
    if (find_way(g) >= 0) fail("short Load installed its line");

    // Clear the way, then the Load succeeds
    mnt_by_way(OP_MNT_INVAL, 1, 0);
    wait_idle();
    if (dir_state(1, 0) != '0) fail("way 0 not cleared");
    mnt_load(g);
    wait_idle();
    expect_loaded(g, 0, "line after the clear");
    if (mnt_short_n != 4) fail("Load after the clear ended short");
    load(2, g);
    wait_idle();
    finish_test();
  endtask

  // Point the pseudo-LRU tree of set s at way w by touching, from the leaf
  // up, one way of the sibling subtree at each level
  task automatic point_lru(line_addr_t lines[WAYS], int w);
    for (int level = 0; level < 4; level++) begin
      int sibling;
      sibling = ((w >> level) ^ 1) << level;
      load(7, lines[sibling]);
      wait_idle();
      void'(send_req(7, REQ_EVICT, lines[sibling]));
      wait_idle();
    end
  endtask

  // Fill set 1 with 16 lines in ways 0 to 15, line 5 modified in core 2
  // and, when asked, lines 0 and 1 in core 1, the tree at way 5, and ways 0
  // and 1 then locked
  task automatic full_set(output line_addr_t lines[WAYS], input int base, input bit owned);
    for (int w = 0; w < WAYS; w++) begin
      lines[w] = line(1, base + w);
      if (w == 5) req(2, REQ_READ_UNIQUE, lines[w]);
      else if (owned && w < 2) req(1, REQ_READ_UNIQUE, lines[w]);
      else load(0, lines[w]);
      wait_idle();
      if (w != 5 && !(owned && w < 2)) void'(send_req(0, REQ_EVICT, lines[w]));
      wait_idle();
    end
    for (int w = 0; w < WAYS; w++) begin
      if (find_way(lines[w]) != w) fail($sformatf("line %0d in way %0d", w, find_way(lines[w])));
    end
    point_lru(lines, 5);
    lock_setup(16'h0003, 16'h000f);
  endtask

  // A miss one pass behind a move in a full set, with the pseudo-LRU tree at
  // the move's source way. The miss is sent at each delay from 0 to 11 cycles
  // after the displacement that comes before the move, and must never take
  // the moved line from its old way (core 2 keeps it in M).
  task automatic t_load_move_race();
    line_addr_t lines[WAYS];
    line_addr_t m;
    int move_cyc;
    int miss_cyc;
    int behind[$];
    test_name = "load_move_race";
    for (int d = 0; d < 12; d++) begin
      reset_env();
      full_set(lines, 760, 0);
      m = line(1, 790 + d);
      move_cyc = 0;
      miss_cyc = 0;
      fork
        mnt_load(lines[5]);
        begin
          while (!(u_dut.u_pipe.u_commit.s6_commit_r &&
                   u_dut.u_pipe.u_commit.s6_op_r.op == OP_MNT_LOAD &&
                   u_dut.u_pipe.u_commit.s6_res_r.next == gw_bank_pkg::NX_DISP)) @(posedge clk);
          repeat (d) @(posedge clk);
          load(4, m);
        end
        begin
          int n;
          n = 0;
          while (n < 2 && cyc < 1000000) begin
            @(posedge clk);
            if (u_dut.u_pipe.u_commit.s6_valid_r && u_dut.u_pipe.u_commit.s6_op_r.pass ==
                gw_bank_pkg::PASS_REQ) begin
              if (u_dut.u_pipe.u_commit.s6_op_r.op == OP_MNT_LOAD &&
                  u_dut.u_pipe.u_commit.s6_commit_r && u_dut.u_pipe.u_commit.s6_res_r.next !=
                  gw_bank_pkg::NX_DISP && move_cyc == 0) begin
                move_cyc = cyc;
                n++;
              end
              if (u_dut.u_pipe.u_commit.s6_op_r.addr == m && miss_cyc == 0) begin
                miss_cyc = cyc;
                n++;
              end
            end
          end
        end
      join
      wait_idle();
      behind.push_back(miss_cyc - move_cyc);
      expect_loaded(lines[5], 0, $sformatf("moved line, miss %0d cycles behind", miss_cyc - move_cyc));
      expect_state(2, lines[5], L_M);
      if (find_way(m) < 0 || locked_way(find_way(m))) fail("the miss is not in an unlocked way");
      load(3, lines[5]);
      wait_idle();
      expect_state(2, lines[5], L_S);
      check_occupancy();
      finish_test();
    end
    if (!(1 inside {behind})) fail($sformatf("no miss one pass behind the move: %p", behind));
  endtask

  // A miss takes the Load's line as its victim while the Load displaces the
  // line of its locked way. The Load is taken over, and refills its line
  // into the locked way once the miss has evicted it.
  task automatic t_load_victim_steal();
    line_addr_t lines[WAYS];
    line_addr_t m;
    int steals;
    int reads;
    test_name = "load_victim_steal";
    reset_env();
    full_set(lines, 800, 1);
    m = line(1, 830);

    // Hold the recall of the displaced line in core 1 for a while
    fwd_block = 300;
    steals = 0;
    reads = rd_n;
    fork
      mnt_load(lines[5]);
      begin
        while (!(u_dut.u_pipe.u_commit.s6_commit_r &&
                 u_dut.u_pipe.u_commit.s6_op_r.op == OP_MNT_LOAD &&
                 u_dut.u_pipe.u_commit.s6_res_r.next == gw_bank_pkg::NX_DISP)) @(posedge clk);
        repeat (10) @(posedge clk);
        load(4, m);
        while (last_grant_cyc[4] == 0 || fwd_block > 0) begin
          @(posedge clk);
          if (u_dut.u_tracker.u_checks.steal_found) steals++;
        end
      end
    join
    wait_idle();
    if (steals == 0) fail("the miss did not take the Load over");
    if (find_way(m) != 5) fail($sformatf("miss in way %0d, not the Load's old way", find_way(m)));
    expect_loaded(lines[5], 0, "line refilled after the steal");
    if (memory[lines[5]] != gold_value(lines[5])) fail("the evicted line was not written back");
    if (rd_n != reads + 2) fail($sformatf("%0d memory reads, expected 2", rd_n - reads));
    if (lock_rep_n != 1 || mnt_short_n != 0)
      fail($sformatf("%0d lock replacements and %0d shorts", lock_rep_n, mnt_short_n));
    load(3, lines[5]);
    wait_idle();
    check_occupancy();
    finish_test();
  endtask

  // A Load of an absent line displaces core 0's modified line from locked
  // way 0 of set 2, whose recall is held. While it is held, each case
  // changes what the replay finds:
  // 0: WAY_LOCK cleared, so the replay ends short and leaves way 0 empty
  // 1: way 0 taken out of WAY_MASK[1], with the same outcome
  // 2: a double-bit tag error in the emptied way, which the replay fills
  // 3: no token until the displacement has waited, which then takes the
  //    Load's only token, so the replay needs none
  task automatic t_load_replay_lock();
    line_addr_t a;
    line_addr_t l;
    int         disp_cyc;
    test_name = "load_replay_lock";
    for (int c = 0; c < 4; c++) begin
      reset_env();
      a = line(2, 850 + 2 * c);
      l = line(2, 851 + 2 * c);

      // Put the modified line in way 0, then lock it
      req(0, REQ_READ_UNIQUE, a);
      wait_idle();
      if (find_way(a) != 0) fail($sformatf("case %0d: line in way %0d, not way 0", c, find_way(a)));
      lock_setup(16'h0001, 16'h000f);
      if (c == 3) tok_avail[1] = 1'b0;

      // Change the bank's view while the recall is held
      fwd_block = 300;
      disp_cyc  = 0;
      fork
        mnt_load(l);
        begin
          if (c == 3) begin
            repeat (100) @(posedge clk);
            if (lock_rep_n != 0 || tok_n[1] != 0) fail("displaced without a token");
            tok_avail[1] = 1'b1;
          end
          while (!(u_dut.u_pipe.u_commit.s6_commit_r &&
                   u_dut.u_pipe.u_commit.s6_op_r.op == OP_MNT_LOAD &&
                   u_dut.u_pipe.u_commit.s6_res_r.next == gw_bank_pkg::NX_DISP)) @(posedge clk);
          disp_cyc = cyc;
          repeat (5) @(posedge clk);
          if (c == 3 && tok_n[1] != 1) fail($sformatf("%0d tokens at the displacement", tok_n[1]));
          case (c)
            0: way_lock = '0;
            1: way_mask[1] = 16'h000e;
            2: begin
              for (int b = 0; b < 2; b++) begin
                u_dut.u_pipe.u_tag_ram.g_flop.mem[2][3+b*5] =
                    !u_dut.u_pipe.u_tag_ram.g_flop.mem[2][3+b*5];
              end
            end
            default: ;
          endcase
          $display("[%0d] %s: case %0d, displacement at %0d", cyc, test_name, c, disp_cyc);
        end
      join
      wait_idle();

      // The displaced line went to memory in every case
      if (lock_rep_n != 1) fail($sformatf("case %0d: %0d lock replacements", c, lock_rep_n));
      if (memory[a] != gold_value(a)) fail($sformatf("case %0d: displaced line not written back", c));
      if (c < 2) begin
        if (mnt_short_n != 1) fail($sformatf("case %0d: replay into a way no longer locked not short", c));
        if (find_way(l) >= 0) fail($sformatf("case %0d: short Load installed its line in way %0d", c, find_way(l)));
        if (dir_state(2, 0) != '0) fail($sformatf("case %0d: way 0 not left empty", c));
      end else begin
        if (mnt_short_n != 0) fail($sformatf("case %0d: Load ended short", c));
        expect_loaded(l, 0, $sformatf("case %0d", c));
        if (tok_n[1] != 1) fail($sformatf("case %0d: %0d tokens for one refill", c, tok_n[1]));
      end
      load(3, l);
      wait_idle();
      check_occupancy();
      finish_test();
    end
  endtask

  // ---------------------------------------------------------------------
  // Prefetches

  // Offer one prefetch head and wait until the bank takes it
  task automatic prefetch(line_addr_t a, part_t p);
    pf_req_t head;
    head.addr = a;
    head.part = p;
    pf_q.push_back(head);
    while (pf_q.size() != 0) @(posedge clk);
  endtask

  // Check a line that a prefetch filled and no core has used
  task automatic expect_prefetched(line_addr_t a, part_t p, string what);
    int set;
    int way;
    set = int'(a[2+:SET_BITS]);
    way = find_way(a);
    if (way < 0) begin
      fail($sformatf("%s: %h not installed", what, a));
      return;
    end
    if (!dir_prefetched(set, way)) fail($sformatf("%s: %h without its prefetched bit", what, a));
    if (dir_part(set, way) != p) fail($sformatf("%s: %h tagged %0d", what, a, dir_part(set, way)));
    if (dir_state(set, way).dirty || dir_state(set, way).dir != DIR_I || dir_sharers(set, way) != '0)
      fail($sformatf("%s: %h installed with state %p sharers %b", what, a, dir_state(set, way),
                     dir_sharers(set, way)));
    $display("[%0d] %s: %s, %h in way %0d", cyc, test_name, what, a, way);
  endtask

  // Count the request passes that dropped a prefetch, and those among them
  // that a refusal dropped, by refusal. A prefetch leaves the pipeline as a
  // commit in every case.
  always @(posedge clk) begin
    if (rst_n && u_dut.u_pipe.o_res_valid &&
        u_dut.u_pipe.u_commit.s6_op_r.op == OP_PREFETCH) begin
      if (u_dut.u_pipe.o_res.kind != gw_bank_pkg::RES_COMMIT) begin
        fail($sformatf("prefetch of %h got result %s", u_dut.u_pipe.u_commit.s6_op_r.addr,
                       u_dut.u_pipe.o_res.kind.name()));
      end
      if (u_dut.u_pipe.u_commit.s6_op_r.pass == gw_bank_pkg::PASS_REQ &&
          u_dut.u_pipe.o_res.next == gw_bank_pkg::NX_FREE) begin
        pf_free_n++;
      end
    end
    if (rst_n && u_dut.u_pipe.u_commit.s6_valid_r && u_dut.u_pipe.u_commit.s6_drop_r) begin
      gw_bank_pkg::res_e k;
      k = u_dut.u_pipe.u_commit.s6_res_r.kind;
      pf_drop_kind[k] = pf_drop_kind.exists(k) ? pf_drop_kind[k] + 1 : 1;
    end
  end

  function automatic int pf_drops(gw_bank_pkg::res_e k);
    return pf_drop_kind.exists(k) ? pf_drop_kind[k] : 0;
  endfunction

  function automatic int pf_refusals();
    int n;
    n = 0;
    foreach (pf_drop_kind[k]) n += pf_drop_kind[k];
    return n;
  endfunction

  // A prefetch installs a clean line with its prefetched bit for partition
  // 2, sends nothing to a core and counts no miss. A core's first read of it
  // is a first use, and a second read is not. An I/O read keeps the bit, and
  // a refill error installs nothing.
  task automatic t_pf_fill();
    line_addr_t a, b, c, e;
    int reads;
    int tokens;
    int misses;
    int grants_before;
    int way;
    int mem_errs;
    test_name = "pf_fill";
    reset_env();
    way_mask[2] = 16'h00f0;
    repeat (3) @(posedge clk);
    a = line(1, 900);
    b = line(2, 901);
    c = line(3, 902);
    e = line(0, 903);

    // Fill and ReadShared first use
    reads  = rd_n;
    tokens = tok_n[2];
    misses = miss_n[0] + miss_n[2];
    grants_before = grants;
    prefetch(a, 2);
    wait_idle();
    expect_prefetched(a, 2, "line prefetched");
    way = find_way(a);
    if (way >= 0 && !way_mask[2][way]) fail($sformatf("prefetch filled way %0d outside its mask", way));
    if (rd_n != reads + 1) fail($sformatf("%0d memory reads for one prefetch", rd_n - reads));
    if (tok_n[2] != tokens + 1) fail("the prefetch spent no token of partition 2");
    if (miss_n[0] + miss_n[2] != misses) fail("the prefetch was counted as a miss");
    if (grants != grants_before) fail("the prefetch sent a grant");
    expect_pf_event(PF_EV_FILL, a, 0, 2, "prefetch fill");
    expect_no_pf_event("prefetch fill");
    check_occupancy();
    load(0, a);
    wait_idle();
    expect_grant(0, RSPDN_DATA_E);
    if (rd_n != reads + 1) fail("the first use read memory");
    expect_pf_event(PF_EV_USE, a, 0, 2, "ReadShared first use");
    if (dir_prefetched(1, way)) fail("first use left the prefetched bit");
    load(1, a);
    wait_idle();
    expect_grant(1, RSPDN_DATA_S);
    expect_no_pf_event("second read");

    // ReadUnique first use by a core of another partition
    core_part[3] = 4;
    repeat (3) @(posedge clk);
    prefetch(b, 2);
    wait_idle();
    expect_prefetched(b, 2, "second line prefetched");
    expect_pf_event(PF_EV_FILL, b, 0, 2, "second prefetch fill");
    req(3, REQ_READ_UNIQUE, b);
    wait_idle();
    expect_grant(3, RSPDN_DATA_M);
    expect_pf_event(PF_EV_USE, b, 3, 2, "ReadUnique first use");
    expect_no_pf_event("ReadUnique first use");

    // An I/O read keeps the bit
    prefetch(c, 2);
    wait_idle();
    expect_pf_event(PF_EV_FILL, c, 0, 2, "third prefetch fill");
    io_op(OP_IO_READ, c, '0, '0);
    wait_idle();
    expect_prefetched(c, 2, "prefetched line after an I/O read");
    expect_no_pf_event("I/O read");
    load(5, c);
    wait_idle();
    expect_pf_event(PF_EV_USE, c, 5, 2, "first use after the I/O read");

    // Refill error: logged, nothing installed, no fill event
    mem_errs = err_events.exists(ERR_MEM_READ) ? err_events[ERR_MEM_READ] : 0;
    fill_err_next = 1;
    prefetch(e, 2);
    wait_idle();
    if (find_way(e) >= 0) fail("a prefetch with a refill error installed its line");
    if (!err_events.exists(ERR_MEM_READ) || err_events[ERR_MEM_READ] != mem_errs + 1)
      fail("the prefetch's refill error was not logged");
    expect_no_pf_event("prefetch refill error");
    load(2, e);
    wait_idle();
    expect_grant(2, RSPDN_DATA_E);
    expect_pf_event(PF_EV_MISS, e, 2, 0, "miss after the refill error");
    if (pf_ev_n[PF_EV_FILL] != 3 || pf_ev_n[PF_EV_USE] != 3)
      fail($sformatf("%0d fill and %0d use events", pf_ev_n[PF_EV_FILL], pf_ev_n[PF_EV_USE]));
    check_occupancy();
    finish_test();
  endtask

  // Prefetches dropped on a hit, on a line that a miss holds, without a
  // token, with the token stock kept for a waiting miss, with no victim
  // way, with no writeback slot and beside a retired way. None reads
  // memory or changes the set.
  task automatic t_pf_drops();
    line_addr_t a, b, d, f, g, h, i, j, k, x, y;
    int token_drops;
    int jw;
    logic [STATE_WIDTH*WAYS-1:0] states;
    logic [WAYS-2:0] plru;
    int reads;
    int tokens;
    int fatal;
    test_name = "pf_drops";
    reset_env();
    a = line(0, 920);
    b = line(0, 921);
    d = line(1, 922);
    f = line(2, 923);
    g = line(2, 924);
    h = line(3, 925);
    i = line(3, 926);
    j = line(1, 927);
    k = line(1, 928);
    x = line(0, 929);
    y = line(1, 930);

    // Hit: nothing changes
    load(0, a);
    wait_idle();
    void'(send_req(0, REQ_EVICT, a));
    wait_idle();
    expect_pf_event(PF_EV_MISS, a, 0, 0, "miss before the hit");
    states = u_dut.u_pipe.u_state_ram.g_flop.mem[0][STATE_WIDTH*WAYS-1:0];
    plru   = dir_plru(0);
    reads  = rd_n;
    tokens = tok_n[0];
    prefetch(a, 0);
    wait_idle();
    if (u_dut.u_pipe.u_state_ram.g_flop.mem[0][STATE_WIDTH*WAYS-1:0] != states || dir_plru(0) != plru)
      fail("a prefetch hit changed the set");
    if (rd_n != reads || tok_n[0] != tokens) fail("a prefetch hit read memory or spent a token");
    if (dir_prefetched(0, find_way(a))) fail("a prefetch hit set the prefetched bit");
    if (pf_free_n != 1 || pf_refusals() != 0) fail("the prefetch hit was not dropped by its pass");
    expect_no_pf_event("prefetch hit");

    // Held by a miss in flight: dropped at admission, one memory read
    reads = rd_n;
    load(1, b);
    while (core_q[1].size() != 0) @(posedge clk);
    prefetch(b, 0);
    wait_idle();
    if (rd_n != reads + 1) fail($sformatf("%0d memory reads for a line a miss held", rd_n - reads));
    expect_grant(1, RSPDN_DATA_E);
    expect_pf_event(PF_EV_MISS, b, 1, 0, "miss holding the line");
    expect_no_pf_event("prefetch of a held line");

    // No token of partition 3
    reads = rd_n;
    tok_avail[3] = 1'b0;
    prefetch(d, 3);
    wait_idle();
    if (rd_n != reads || tok_n[3] != 0 || find_way(d) >= 0) fail("prefetch without a token went ahead");
    if (pf_drops(gw_bank_pkg::RES_WAIT_TOKEN) != 1) fail("prefetch without a token not dropped for it");
    token_drops = pf_drops(gw_bank_pkg::RES_WAIT_TOKEN);

    // Token stock kept for a waiting miss of partition 3. The stock returns
    // in the cycle the prefetch is offered, so the woken miss and the
    // prefetch meet at the commit stage.
    core_part[4] = 3;
    repeat (3) @(posedge clk);
    last_grant_cyc[4] = 0;
    load(4, x);
    repeat (60) @(posedge clk);
    if (last_grant_cyc[4] != 0) fail("the miss did not wait for its token");
    begin
      pf_req_t head;
      head.addr = y;
      head.part = 3;
      @(negedge clk);
      tok_avail[3] = 1'b1;
      pf_q.push_back(head);
    end
    wait_idle();
    expect_grant(4, RSPDN_DATA_E);
    expect_pf_event(PF_EV_MISS, x, 4, 3, "miss that waited for its token");
    if (find_way(y) >= 0) fail("the prefetch took the token stock kept for the waiting miss");
    if (pf_drops(gw_bank_pkg::RES_WAIT_TOKEN) != token_drops + 1)
      fail("the prefetch beside the waiting miss was not dropped for its token");

    // No victim: the only way of partition 3 is claimed by a miss in flight
    way_mask[3] = 16'h0100;
    repeat (3) @(posedge clk);
    reads = rd_n;
    load(4, f);
    while (core_q[4].size() != 0) @(posedge clk);
    prefetch(g, 3);
    wait_idle();
    if (rd_n != reads + 1 || find_way(g) >= 0) fail("prefetch without a victim went ahead");
    if (find_way(f) != 8) fail($sformatf("miss of partition 3 in way %0d", find_way(f)));
    expect_pf_event(PF_EV_MISS, f, 4, 3, "miss claiming the only way");
    if (pf_drops(gw_bank_pkg::RES_WAIT_SET) < 1) fail("no prefetch dropped for its set");

    // Every way of the mask locked: no victim
    way_lock = 16'h0100;
    repeat (3) @(posedge clk);
    reads = rd_n;
    prefetch(k, 3);
    wait_idle();
    if (rd_n != reads || find_way(k) >= 0) fail("prefetch into a locked way went ahead");
    way_lock = '0;
    repeat (3) @(posedge clk);

    // No writeback slot for a victim owned in M
    way_mask[3] = 16'h0200;
    repeat (3) @(posedge clk);
    req(4, REQ_READ_UNIQUE, h);
    wait_idle();
    expect_pf_event(PF_EV_MISS, h, 4, 3, "miss of the owned victim");
    if (find_way(h) != 9) fail($sformatf("owned line in way %0d", find_way(h)));
    reads = rd_n;
    wb_block = 200;
    prefetch(i, 3);
    wait_idle();
    if (rd_n != reads || find_way(i) >= 0) fail("prefetch without a writeback slot went ahead");
    expect_state(4, h, L_M);
    if (pf_drops(gw_bank_pkg::RES_WAIT_WB) < 1) fail("no prefetch dropped for a writeback slot");
    while (wb_block > 0) @(posedge clk);

    check_occupancy();

    // Retired way in the set: dropped, and the pass retires the way
    req(0, REQ_READ_UNIQUE, j);
    wait_idle();
    expect_pf_event(PF_EV_MISS, j, 0, 0, "miss of the line to retire");
    send_putm(0, j);
    wait_idle();
    no_check[j] = 1;
    jw = find_way(j);
    fatal = fatal_count();
    inject_tag_error(j, 2);
    reads = rd_n;
    prefetch(k, 0);
    wait_idle();
    if (fatal_count() != fatal + 1) fail("the prefetch's pass did not retire the way");
    prefetch(k, 0);
    wait_idle();
    if (rd_n != reads || find_way(k) >= 0) fail("prefetch beside a retired way went ahead");
    if (pf_free_n - pf_refusals() != 3)
      fail($sformatf("%0d prefetches dropped on a hit or a retired way, expected 3",
                     pf_free_n - pf_refusals()));
    mnt_by_way(OP_MNT_INVAL, 1, jw);
    wait_idle();

    expect_no_pf_event("drops");
    if (pf_ev_n[PF_EV_FILL] != 0) fail("a fill event for a dropped prefetch");
    $display("[%0d] %s: drops by result: %p", cyc, test_name, pf_drop_kind);
    finish_test();
  endtask

  // A prefetch into a full set takes the way that pseudo-LRU points at and
  // leaves the order as it was, so the next miss in the set evicts it
  task automatic t_pf_lru_victim();
    line_addr_t lines[WAYS];
    line_addr_t p;
    line_addr_t m;
    logic [WAYS-2:0] plru;
    test_name = "pf_lru_victim";
    reset_env();
    for (int w = 0; w < WAYS; w++) begin
      lines[w] = line(1, 940 + w);
      load(0, lines[w]);
      wait_idle();
      void'(send_req(0, REQ_EVICT, lines[w]));
      wait_idle();
    end
    point_lru(lines, 6);
    pf_events.delete();
    p = line(1, 960);
    m = line(1, 961);
    plru = dir_plru(1);
    prefetch(p, 0);
    wait_idle();
    expect_prefetched(p, 0, "prefetch into the full set");
    if (find_way(p) != 6) fail($sformatf("prefetch took way %0d, not the LRU way 6", find_way(p)));
    if (find_way(lines[6]) >= 0) fail("the LRU line was not evicted");
    if (dir_plru(1) != plru) fail($sformatf("prefetch moved the order from %b to %b", plru, dir_plru(1)));
    expect_pf_event(PF_EV_FILL, p, 0, 0, "prefetch into the full set");
    load(2, m);
    wait_idle();
    expect_pf_event(PF_EV_MISS, m, 2, 0, "miss after the prefetch");
    if (find_way(m) != 6) fail($sformatf("the next miss took way %0d, not the prefetched way 6", find_way(m)));
    if (find_way(p) >= 0) fail("the prefetched line survived the next miss");
    expect_no_pf_event("LRU victim");
    finish_test();
  endtask

  // Prefetches whose victims L1s hold: the victim is recalled, and written
  // back when modified, before the fill installs the prefetched line. The
  // first prefetched line is used, which moves the order to the other way.
  task automatic t_pf_recall();
    line_addr_t x0, x1, p0, p1;
    int snoops;
    int wbs;
    test_name = "pf_recall";
    reset_env();
    way_mask[0] = 16'h0003;
    way_mask[2] = 16'h0003;
    repeat (3) @(posedge clk);
    x0 = line(2, 980);
    x1 = line(2, 981);
    p0 = line(2, 982);
    p1 = line(2, 983);
    req(0, REQ_READ_UNIQUE, x0);
    wait_idle();
    load(1, x1);
    wait_idle();
    load(2, x1);
    wait_idle();
    pf_events.delete();

    // Modified victim in core 0
    snoops = snoops_seen;
    wbs = wbc_n;
    fwd_block = 40;
    prefetch(p0, 2);
    wait_idle();
    expect_prefetched(p0, 2, "prefetch over a modified L1 copy");
    expect_pf_event(PF_EV_FILL, p0, 0, 2, "fill over a modified L1 copy");
    if (snoops_seen - snoops != 1) fail($sformatf("%0d recalls, expected 1", snoops_seen - snoops));
    if (wbc_n - wbs != 1) fail($sformatf("%0d writebacks, expected 1", wbc_n - wbs));
    if (memory[x0] != gold_value(x0)) fail("the modified victim was not written back");
    expect_state(0, x0, L_I);
    load(3, p0);
    wait_idle();
    expect_grant(3, RSPDN_DATA_E);
    expect_pf_event(PF_EV_USE, p0, 3, 2, "use of the first prefetched line");

    // Victim shared by cores 1 and 2
    snoops = snoops_seen;
    wbs = wbc_n;
    fwd_block = 40;
    prefetch(p1, 2);
    wait_idle();
    expect_prefetched(p1, 2, "prefetch over shared L1 copies");
    expect_pf_event(PF_EV_FILL, p1, 0, 2, "fill over shared L1 copies");
    if (snoops_seen - snoops != 2) fail($sformatf("%0d recalls, expected 2", snoops_seen - snoops));
    if (wbc_n != wbs) fail("a clean shared victim was written back");
    expect_state(1, x1, L_I);
    expect_state(2, x1, L_I);
    expect_state(3, p0, L_E);
    expect_no_pf_event("recalls");
    load(4, x0);
    wait_idle();
    expect_grant(4, RSPDN_DATA_E);
    finish_test();
  endtask

  // A prefetch of a line that a miss one pass ahead takes as its victim.
  // The prefetch is offered at each delay from 0 to 11 cycles after the
  // miss's request, and a pass that runs into the miss's claim or is taken
  // over must be dropped. The line stays out of the bank in every case.
  task automatic t_pf_replay();
    line_addr_t a;
    line_addr_t m;
    int replays;
    test_name = "pf_replay";
    replays = 0;
    for (int d = 0; d < 12; d++) begin
      reset_env();
      way_mask[0] = 16'h0001;
      repeat (3) @(posedge clk);
      a = line(3, 1000 + d);
      m = line(3, 1020 + d);
      load(0, a);
      wait_idle();
      void'(send_req(0, REQ_EVICT, a));
      wait_idle();
      pf_events.delete();
      load(1, m);
      while (core_q[1].size() != 0) @(posedge clk);
      repeat (d) @(posedge clk);
      prefetch(a, 0);
      wait_idle();
      replays += pf_drops(gw_bank_pkg::RES_RELINK) + pf_drops(gw_bank_pkg::RES_REPLAY);
      $display("[%0d] %s: delay %0d, drops by result %p", cyc, test_name, d, pf_drop_kind);
      if (find_way(m) != 0) fail($sformatf("delay %0d: miss in way %0d", d, find_way(m)));
      if (find_way(a) >= 0 && pf_events.size() < 2)
        fail($sformatf("delay %0d: the victim line is present without a fill", d));
      pf_events.delete();
      finish_test();
    end
    if (replays == 0) fail("no prefetch pass ran into the miss's claim");
  endtask

  // Maintenance operation by address
  task automatic mnt_addr(bank_op_e op, line_addr_t a);
    @(negedge clk);
    adm_maint       = '0;
    adm_maint.op    = op;
    adm_maint.addr  = a;
    adm_maint_valid = 1'b1;
    do @(posedge clk); while (!adm_maint_grant);
    @(negedge clk);
    adm_maint_valid = 1'b0;
  endtask

  // Other work that meets a prefetch on its line or on its victim line
  typedef enum int {
    MEET_READ_SHARED,
    MEET_READ_UNIQUE,
    MEET_EVICT,
    MEET_PUTM,
    MEET_IO_READ,
    MEET_IO_FULL,
    MEET_IO_PART,
    MEET_STASH,
    MEET_LOAD,
    MEET_CLEAN,
    MEET_INVAL,
    MEET_FLUSH,
    MEET_KINDS
  } meet_e;

  task automatic meet_op(meet_e k, line_addr_t a);
    case (k)
      MEET_READ_SHARED: load(1, a);
      MEET_READ_UNIQUE: req(1, REQ_READ_UNIQUE, a);
      MEET_EVICT: void'(send_req(1, REQ_EVICT, a));
      MEET_PUTM: send_putm(0, a);
      MEET_IO_READ: io_op(OP_IO_READ, a, '0, '0);
      MEET_IO_FULL: io_op(OP_IO_WRITE_FULL, a, io_data(), '1);
      MEET_IO_PART: io_op(OP_IO_WRITE_PART, a, io_data(), {LINE_BYTES / 16{16'h0ff0}});
      MEET_STASH: io_op(OP_IO_STASH_FULL, a, io_data(), '1);
      MEET_LOAD: mnt_load(a);
      MEET_CLEAN: mnt_addr(OP_MNT_CLEAN, a);
      MEET_INVAL: mnt_addr(OP_MNT_INVAL, a);
      default: mnt_addr(OP_MNT_FLUSH, a);
    endcase
  endtask

  // A prefetch of line L in set 3, whose only way of partition 0 holds line
  // V, modified in core 0, with the recall held for a while. Each kind of
  // work is sent on L, or on V, at each delay from 4 cycles before the
  // prefetch is taken to 70 cycles after, which covers its request pass,
  // the recall, the writeback, the refill, the fill pass and the cycles
  // between. The bank checks values, the directory, the prefetched bits and
  // the events. A core read of L is one demand miss or, after the fill, one
  // first use.
  task automatic t_pf_meet();
    line_addr_t l, v;
    int cases;
    int fills;
    int uses;
    test_name = "pf_meet";
    cases = 0;
    fills = 0;
    uses  = 0;
    for (int on_victim = 0; on_victim < 2; on_victim++) begin
      for (int k = 0; k < int'(MEET_KINDS); k++) begin
        meet_e kind;
        kind = meet_e'(k);
        // PutM needs the owner's line, so it meets the victim only, and an
        // Invalidate of the modified victim would discard its data
        if (kind == MEET_PUTM && on_victim == 0) continue;
        if (kind == MEET_INVAL && on_victim == 1) continue;
        for (int d = -4; d <= 70; d += (d < 12 ? 1 : 3)) begin
          pf_event_t ev;
          int core_events;
          int line_fills;
          reset_env();
          lock_setup(16'h0006, 16'h000e);
          way_mask[0] = 16'h0001;
          repeat (3) @(posedge clk);
          v = line(3, 1100 + cases % 7);
          l = line(3, 1200 + cases % 11);
          req(0, REQ_READ_UNIQUE, v);
          wait_idle();
          l1_state[0][v] = L_M;
          store(0, v);
          pf_events.delete();
          fwd_block = 20;
          if (d < 0) begin
            meet_op(kind, on_victim ? v : l);
            repeat (-d) @(posedge clk);
            prefetch(l, 0);
          end else begin
            prefetch(l, 0);
            repeat (d) @(posedge clk);
            meet_op(kind, on_victim ? v : l);
          end
          wait_idle();

          // Count the events of L
          core_events = 0;
          line_fills  = 0;
          foreach (pf_events[i]) begin
            ev = pf_events[i];
            if (ev.addr == l && ev.kind == PF_EV_FILL) line_fills++;
            if (ev.addr == l && ev.kind != PF_EV_FILL) begin
              core_events++;
              if (ev.kind == PF_EV_USE && line_fills == 0) fail("first use ahead of the fill");
              if (ev.kind == PF_EV_MISS && line_fills != 0) fail("demand miss after the fill");
            end
          end
          fills += line_fills;
          if (!on_victim && (kind == MEET_READ_SHARED || kind == MEET_READ_UNIQUE)) begin
            if (core_events != 1)
              fail($sformatf("%s on L, delay %0d: %0d core events for L", kind.name(), d, core_events));
            if (line_fills != 0) uses++;
          end
          if (line_fills > 1) fail($sformatf("%0d fills of one prefetch", line_fills));
          check_occupancy();
          finish_test();
          $display("[%0d] %s: %s on %s, delay %0d, %0d fills, events %0d", cyc, test_name, kind.name(),
                   on_victim ? "victim" : "line", d, line_fills, pf_events.size());
          pf_events.delete();
          cases++;
        end
      end
    end
    $display("[%0d] %s: %0d cases, %0d fills, %0d reads after a fill", cyc, test_name, cases, fills, uses);
    if (fills == 0 || uses == 0) fail("no fill or no read of a filled line");
  endtask

  // Shared entries held by a partition
  function automatic int pool_held(part_t p);
    int n;
    n = 0;
    for (int e = TRK_POOL_BASE; e < TRK_ENTRIES; e++) begin
      if (u_dut.u_tracker.state[e].valid && u_dut.u_tracker.state[e].quota &&
          u_dut.u_tracker.state[e].part == p) n++;
    end
    return n;
  endfunction

  function automatic int pool_free();
    int n;
    n = 0;
    for (int e = TRK_POOL_BASE; e < TRK_ENTRIES; e++) begin
      if (!u_dut.u_tracker.state[e].valid) n++;
    end
    return n;
  endfunction

  // Slot quotas and the free shared entries. A head of a partition at its
  // quota is dropped and the head behind it, of another partition, is
  // admitted. A quota of zero drops every head, and a raised quota admits
  // them again from its third cycle. A run of prefetches never leaves fewer
  // than four shared entries free, and never more than the quota allows.
  task automatic t_pf_admit();
    line_addr_t a[24];
    int reads;
    int most;
    int least;
    test_name = "pf_admit";
    reset_env();
    foreach (a[i]) a[i] = line(i % SETS, 1300 + i);

    // Quota zero for partition 1: dropped at the head, partition 2 behind it goes on
    slot_quota[1] = '0;
    repeat (3) @(posedge clk);
    reads = rd_n;
    pf_q.push_back(pf_req_t'{addr: a[0], part: 1});
    pf_q.push_back(pf_req_t'{addr: a[1], part: 2});
    wait_idle();
    if (find_way(a[0]) >= 0) fail("a prefetch of a partition with quota 0 was admitted");
    expect_prefetched(a[1], 2, "prefetch behind a dropped head");
    if (rd_n != reads + 1) fail($sformatf("%0d memory reads, expected 1", rd_n - reads));

    // Quota one: the second of two back-to-back heads of partition 1 is
    // dropped while the first is in flight
    slot_quota[1] = QUOTA_WIDTH'(1);
    repeat (3) @(posedge clk);
    pf_q.push_back(pf_req_t'{addr: a[2], part: 1});
    pf_q.push_back(pf_req_t'{addr: a[3], part: 1});
    pf_q.push_back(pf_req_t'{addr: a[4], part: 3});
    most = 0;
    while (pf_q.size() != 0) begin
      @(posedge clk);
      if (pool_held(1) > most) most = pool_held(1);
    end
    wait_idle();
    if (most > 1) fail($sformatf("partition 1 held %0d shared entries with a quota of 1", most));
    expect_prefetched(a[2], 1, "first head at quota 1");
    if (find_way(a[3]) >= 0) fail("second head of partition 1 admitted above its quota");
    expect_prefetched(a[4], 3, "head of partition 3 behind the dropped one");

    // A raised quota applies to heads taken from the third cycle after it
    slot_quota[1] = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    slot_quota[1] = QUOTA_WIDTH'(16);
    pf_q.push_back(pf_req_t'{addr: a[5], part: 1});
    wait_idle();
    if (find_way(a[5]) >= 0) fail("head taken one cycle after a raised quota used the new quota");
    pf_q.push_back(pf_req_t'{addr: a[6], part: 1});
    wait_idle();
    expect_prefetched(a[6], 1, "head after the quota was raised");

    // A run of prefetches against the free shared entries
    pf_events.delete();
    least = TRK_POOL_SIZE;
    most = 0;
    for (int i = 7; i < 24; i++) pf_q.push_back(pf_req_t'{addr: a[i], part: 0});
    while (pf_q.size() != 0 || u_dut.u_tracker.u_checks.valid_r != '0) begin
      @(posedge clk);
      if (pool_free() < least) least = pool_free();
      if (pool_held(0) > most) most = pool_held(0);
    end
    wait_idle();
    $display("[%0d] %s: a run of 17 prefetches held at most %0d shared entries, at least %0d stayed free",
             cyc, test_name, most, least);
    if (least < PF_FREE_AFTER) fail($sformatf("only %0d shared entries free during a prefetch run", least));
    if (most < 8) fail($sformatf("a run of prefetches held only %0d entries at once", most));
    pf_events.delete();
    check_occupancy();
    finish_test();
  endtask

  // A prefetch of partition 0 holds the partition's only slot of quota
  // while core 0 has both reserved entries in use. Core 0's third request
  // needs a shared entry and waits until the prefetch frees, as it would for
  // a core request of its partition.
  task automatic t_pf_quota_delay();
    line_addr_t r[3];
    line_addr_t p;
    int pf_cyc;
    int sent_cyc;
    int grant_cyc;
    int free_cyc;
    logic [TRK_ENTRIES-1:0] pf_entry;
    test_name = "pf_quota_delay";
    reset_env();
    slot_quota[0] = QUOTA_WIDTH'(1);
    repeat (3) @(posedge clk);
    foreach (r[i]) r[i] = line(i, 1700 + i);
    p = line(3, 1710);

    // Hold core 0's grants in the response buffer, so its two reserved
    // entries stay in use
    slot_hold[0] = 1;
    load(0, r[0]);
    load(0, r[1]);
    while (core_q[0].size() != 0) @(posedge clk);
    prefetch(p, 0);
    pf_cyc = cyc;
    pf_entry = '0;
    for (int e = TRK_POOL_BASE; e < TRK_ENTRIES; e++)
      if (u_dut.u_tracker.state[e].valid && u_dut.u_tracker.state[e].op == OP_PREFETCH) pf_entry[e] = 1'b1;
    if (pf_entry == '0) fail("the prefetch holds no shared entry");
    load(0, r[2]);
    sent_cyc = cyc;
    grant_cyc = 0;
    free_cyc = 0;
    while (grant_cyc == 0) begin
      @(posedge clk);
      if (free_cyc == 0 && (u_dut.u_tracker.entry_valid & pf_entry) == '0) free_cyc = cyc;
      if (core_q[0].size() == 0) grant_cyc = cyc;
      if (cyc - sent_cyc > 400) break;
    end
    slot_hold[0] = 0;
    wait_idle();
    $display("[%0d] %s: prefetch taken at %0d, third request offered at %0d, prefetch freed at %0d, request granted at %0d",
             cyc, test_name, pf_cyc, sent_cyc, free_cyc, grant_cyc);
    // The prefetch holds partition 0's only quota entry, so core 0 waits
    // for it as for a request of its own partition
    if (grant_cyc == 0)
      fail("core 0's third request was not granted within 400 cycles");
    else if (free_cyc == 0 || grant_cyc <= free_cyc)
      fail($sformatf("core 0's third request was granted at %0d, before the prefetch that holds the quota freed",
                     grant_cyc));
    finish_test();
  endtask

  // A miss waits on set 2, whose only way of partition 0 is held by a miss
  // whose recall is held, and takes the set reservation. A prefetch of
  // partition 2, whose ways of that set are free, is dropped while the
  // reservation stands, and fills once it is gone.
  task automatic t_pf_reserved();
    line_addr_t o, m1, m2, p1, p2;
    int waited;
    test_name = "pf_reserved";
    reset_env();
    way_mask[0] = 16'h0001;
    way_mask[2] = 16'h00f0;
    repeat (3) @(posedge clk);
    o  = line(2, 1400);
    m1 = line(2, 1401);
    m2 = line(2, 1402);
    p1 = line(2, 1403);
    p2 = line(2, 1404);
    req(3, REQ_READ_UNIQUE, o);
    wait_idle();
    pf_events.delete();

    // First miss evicts the owned line, and its recall is held
    fwd_block = 200;
    load(0, m1);
    repeat (10) @(posedge clk);
    load(1, m2);
    waited = 0;
    while (u_dut.u_tracker.u_wait.hold_set_r == '0 && waited < 100) begin
      @(posedge clk);
      waited++;
    end
    if (u_dut.u_tracker.u_wait.hold_set_r == '0) fail("the second miss took no set reservation");
    repeat (4) @(posedge clk);
    prefetch(p1, 2);
    repeat (20) @(posedge clk);
    if (u_dut.u_tracker.u_wait.hold_set_r == '0) fail("the reservation ended before the prefetch's pass");
    wait_idle();
    if (find_way(p1) >= 0) fail("a prefetch took a way of a set reserved for a waiting miss");
    if (pf_drops(gw_bank_pkg::RES_WAIT_SET) != 1)
      fail($sformatf("%0d prefetches dropped for their set, expected 1", pf_drops(gw_bank_pkg::RES_WAIT_SET)));
    prefetch(p2, 2);
    wait_idle();
    expect_prefetched(p2, 2, "prefetch after the reservation");
    pf_events.delete();
    check_occupancy();
    finish_test();
  endtask

  // Tag errors in the prefetch's set. A double-bit error on a clean way with
  // no L1 copy is invalidated by the prefetch's pass and the prefetch fills.
  // One on the prefetch's own line, clean, makes the line absent, and the
  // prefetch reads it again. A single-bit error is corrected and the
  // prefetch of a present line is dropped.
  task automatic t_pf_tag();
    line_addr_t c, p, q, r;
    int fatal;
    int reads;
    test_name = "pf_tag";
    reset_env();
    c = line(1, 1500);
    p = line(1, 1501);
    q = line(1, 1502);
    r = line(1, 1503);
    load(0, c);
    wait_idle();
    void'(send_req(0, REQ_EVICT, c));
    wait_idle();
    load(0, q);
    wait_idle();
    void'(send_req(0, REQ_EVICT, q));
    wait_idle();
    load(0, r);
    wait_idle();
    void'(send_req(0, REQ_EVICT, r));
    wait_idle();
    pf_events.delete();

    fatal = fatal_count();
    inject_tag_error(c, 2);
    prefetch(p, 0);
    wait_idle();
    if (fatal_count() != fatal + 1) fail("the prefetch's pass did not invalidate the clean way");
    if (find_way(c) >= 0) fail("the line with a double-bit tag error still hits");
    expect_prefetched(p, 0, "prefetch beside a double-bit tag error");
    expect_pf_event(PF_EV_FILL, p, 0, 0, "fill beside a tag error");

    reads = rd_n;
    inject_tag_error(q, 2);
    prefetch(q, 0);
    wait_idle();
    if (rd_n != reads + 1) fail("a prefetch of a line lost to a tag error did not read it");
    expect_prefetched(q, 0, "prefetch of the line lost to its tag error");
    expect_pf_event(PF_EV_FILL, q, 0, 0, "refill of the lost line");

    reads = rd_n;
    inject_tag_error(r, 1);
    prefetch(r, 0);
    wait_idle();
    if (rd_n != reads) fail("a prefetch of a line with a corrected tag read memory");
    if (find_way(r) < 0) fail("the line with a corrected tag error was lost");
    expect_no_pf_event("corrected tag");
    load(2, p);
    wait_idle();
    expect_pf_event(PF_EV_USE, p, 2, 0, "use after the tag errors");
    finish_test();
  endtask

  // Reset at each cycle of a prefetch's life, with its recall and refill in
  // flight. After the reset the bank starts empty, and a new prefetch of the
  // same line fills and is used.
  task automatic t_pf_reset();
    line_addr_t v, l;
    test_name = "pf_reset";
    for (int d = 0; d < 80; d += 3) begin
      reset_env();
      way_mask[0] = 16'h0001;
      repeat (3) @(posedge clk);
      v = line(3, 1600);
      l = line(3, 1601);
      req(0, REQ_READ_UNIQUE, v);
      wait_idle();
      fwd_block = 15;
      prefetch(l, 0);
      repeat (d) @(posedge clk);
      reset_env();
      if (find_way(l) >= 0 || find_way(v) >= 0) fail($sformatf("delay %0d: lines left after reset", d));
      if (pf_event_valid) fail($sformatf("delay %0d: event after reset", d));
      way_mask[0] = 16'h0001;
      repeat (3) @(posedge clk);
      prefetch(l, 0);
      wait_idle();
      expect_prefetched(l, 0, $sformatf("prefetch after a reset at delay %0d", d));
      expect_pf_event(PF_EV_FILL, l, 0, 0, "fill after reset");
      load(1, l);
      wait_idle();
      expect_pf_event(PF_EV_USE, l, 1, 0, "use after reset");
      expect_no_pf_event("after reset");
      check_occupancy();
      finish_test();
    end
  endtask

  // Random mix on a few lines
  task automatic t_random(int seed, int ops, int lines, int io_pct = 0, int stash_pct = 0);
    int done;
    int rng;
    test_name = $sformatf("random_%0d", seed);
    reset_env();
    // Give the I/O port a partition of its own with two ways
    if (io_pct_part != 0) begin
      io_part = 5;
      way_mask[5] = 16'h0300;
    end
    // Load lines of partition 1 into two locked ways beside the traffic
    if (load_pct != 0) begin
      lock_setup(16'h0006, 16'h000e);
      mnt_auto = 1;
    end
    // Prefetch for partitions 0 to 2, the last two with ways of their own
    if (pf_pct != 0) begin
      way_mask[1] = 16'h0ff0;
      way_mask[2] = 16'h000f;
      repeat (3) @(posedge clk);
    end
    rng = seed;
    done = 0;
    while (done < ops) begin
      @(posedge clk);
      if (load_pct != 0 && mnt_q.size() < 2 && $urandom(rng) % 100 < load_pct) begin
        mnt_q.push_back(line(($urandom(rng) >> 3) % SETS, 100 + ($urandom(rng) >> 5) % lines));
      end
      if (load_pct != 0 && $urandom(rng) % 512 == 7) begin
        way_lock = way_lock ^ 16'h0008;
      end
      for (int c = 0; c < NUM_CORES; c++) begin
        line_addr_t a;
        int r;
        r = $urandom(rng) % 100;
        rng = rng * 1103515245 + 12345;
        if (core_q[c].size() > 2 || r > 30) continue;
        // Send less, with quiet stretches, so that the bank admits prefetches
        if (pf_pct != 0 && (r > 4 || cyc % 512 < 160)) continue;
        a = line(($urandom(rng) >> 3) % SETS, 100 + ($urandom(rng) >> 5) % lines);
        rng = rng + c * 7 + 1;
        if ((pend[c].exists(a) && pend[c][a]) || (putm_pend[c].exists(a) && putm_pend[c][a])) begin
          continue;
        end
        done++;

        // Send an atomic from any L1 state, one in sixteen malformed
        if (at_pct != 0 && $urandom(rng) % 100 < at_pct) begin
          atomic_t f;
          int size;
          bit bad;
          size = ($urandom(rng) % 2 == 0) ? 4 : 8;
          f = at_fields(atomic_op_e'($urandom(rng) % AT_OPS), size,
                        ($urandom(rng) % (LINE_BYTES / size)) * size, {$urandom(rng), $urandom(rng)},
                        ($urandom(rng) % 2 == 0) ? 64'(gold_value(a) >> 64) : 64'($urandom(rng)));
          bad = $urandom(rng) % 16 == 0;
          void'(send_atomic(c, a, f, bad));
          continue;
        end
        case (state_of(c, a))
          L_I: begin
            if (r % 3 == 0) void'(send_req(c, REQ_READ_UNIQUE, a));
            else void'(send_req(c, REQ_READ_SHARED, a));
          end
          L_S: begin
            if (l1_data[c][a] != gold_value(a)) fail($sformatf("core %0d stale S copy of %h", c, a));
            if (r % 3 == 0) void'(send_req(c, REQ_UPGRADE, a));
            else if (r % 3 == 1) void'(send_req(c, REQ_EVICT, a));
          end
          L_E: begin
            if (r % 2 == 0) begin
              l1_state[c][a] = L_M;
              store(c, a);
            end else begin
              void'(send_req(c, REQ_EVICT, a));
            end
          end
          default: begin
            if (r % 2 == 0) store(c, a);
            else send_putm(c, a);
          end
        endcase
      end
      if (io_pct != 0 && io_q.size() < 4 && $urandom(rng) % 100 < io_pct) begin
        line_addr_t a;
        int r;
        logic [LINE_BYTES-1:0] strb;
        a = line(($urandom(rng) >> 3) % SETS, 100 + ($urandom(rng) >> 5) % lines);
        r = $urandom(rng) % 3;
        strb = {$urandom(rng), $urandom(rng)};
        if (r == 0) io_op(OP_IO_READ, a, '0, '0);
        else if (r == 1 && stash_pct != 0 && $urandom(rng) % 100 < stash_pct)
          io_op(OP_IO_STASH_FULL, a, io_data(), '1);
        else if (r == 1) io_op(OP_IO_WRITE_FULL, a, io_data(), '1);
        else io_op(OP_IO_WRITE_PART, a, io_data(), strb);
      end
      if (pf_pct != 0 && pf_q.size() < 4 && $urandom(rng) % 100 < pf_pct) begin
        pf_req_t head;
        head.addr = line(($urandom(rng) >> 3) % SETS, 100 + ($urandom(rng) >> 5) % lines);
        head.part = part_t'($urandom(rng) % 3);
        pf_q.push_back(head);
      end
      if (pf_pct != 0 && $urandom(rng) % 64 == 9) tok_avail[2] = !tok_avail[2];
      if (pf_pct != 0 && $urandom(rng) % 64 == 10) wb_block = 6;
      if (io_pct != 0 && $urandom(rng) % 32 == 3) wb_block = 4;
      if (io_pct != 0 && $urandom(rng) % 32 == 4) tok_block = 5;
      if (io_pct != 0 && $urandom(rng) % 128 == 5) fill_err_next = 1;
      if ($urandom(rng) % (pf_pct != 0 ? 128 : 16) == 0) slot_block = 3;
      if ($urandom(rng) % 16 == 1) fwd_block = 2;
      if ($urandom(rng) % 16 == 2) nodata_block = 2;
    end
    tok_avail[2] = 1'b1;
    finish_test();
    if (pf_pct != 0) begin
      $display("[%0d] %s: %0d prefetches taken, %0d dropped by their pass (%0d refused), events %0d miss %0d use %0d fill",
               cyc, test_name, pf_take_n, pf_free_n, pf_refusals(), pf_ev_n[PF_EV_MISS],
               pf_ev_n[PF_EV_USE], pf_ev_n[PF_EV_FILL]);
      if (pf_ev_n[PF_EV_FILL] == 0 || pf_ev_n[PF_EV_USE] == 0 || pf_free_n == 0)
        fail("no prefetch fill, first use or drop");
      if (io_pct == 0 && load_pct == 0) check_occupancy();
    end
    if (load_pct != 0) begin
      $display("[%0d] %s: %0d Loads done, %0d short, %0d lock replacements", cyc, test_name,
               mnt_done_n, mnt_short_n, lock_rep_n);
      if (mnt_done_n == 0 || lock_rep_n == 0) fail("no Load or no lock replacement ran");
      if (io_pct == 0) check_occupancy();
    end
    if (io_pct != 0 && io_done_n == 0) fail("no I/O line operation ran");
    if (at_pct != 0) begin
      $display("[%0d] %s: %0d atomics performed, %0d answered with an error, %0d left their line early",
               cyc, test_name, at_n, at_err_n, detach_n);
      if (at_n == 0 || at_err_n == 0 || detach_n == 0) fail("atomics, their errors or early releases not reached");
    end
    if (stash_pct != 0) begin
      $display("[%0d] %s: %0d stash misses, %0d stash hits", cyc, test_name, stash_miss_n,
               stash_hit_n);
      if (stash_miss_n == 0 || stash_hit_n == 0) fail("stash misses or hits not reached");
    end
  endtask


  // ---------------------------------------------------------------------
  // Atomics

  task automatic atomic(int c, line_addr_t a, atomic_t f, bit bad = 0, bit expect_err = 0);
    if (!send_atomic(c, a, f, bad, expect_err)) fail("no free transaction id for an atomic");
  endtask

  // Check that the last atomic left its line at its commit, or held it
  task automatic expect_early(int count_before, bit early, string what);
    if ((detach_n != count_before) != early) begin
      fail($sformatf("%s: %s its line until its data command was done", what,
                     early ? "held" : "did not hold"));
    end
  endtask

  // Check the last answer and the line the atomic left
  task automatic expect_atomic(line_addr_t a, bit err, string what);
    int way;
    way_state_t st;
    if (at_log.size() == 0 || at_log[$].addr != a) begin
      fail($sformatf("%s: no answer for %h", what, a));
      return;
    end
    if (at_log[$].err != err) fail($sformatf("%s: error flag %0b", what, at_log[$].err));
    if (err) return;
    way = find_way(a);
    if (way < 0) begin
      fail($sformatf("%s: line %h not in the bank", what, a));
      return;
    end
    st = dir_state(int'(a[2+:SET_BITS]), way);
    if (!st.valid || !st.dirty || st.dir != DIR_I || dir_sharers(int'(a[2+:SET_BITS]), way) != '0)
      fail($sformatf("%s: line %h left valid %0b dirty %0b dir %s", what, a, st.valid, st.dirty,
                     st.dir.name()));
  endtask

  function automatic int count_of(err_kind_e kind);
    return err_events.exists(kind) ? err_events[kind] : 0;
  endfunction

  task automatic t_atomic_paths();
    line_addr_t a, b, c, d;
    int snoops;
    int early;
    test_name = "atomic_paths";
    reset_env();
    a = line(1, 40);

    $display("[%0d] %s: miss, performed in the fill pass", cyc, test_name);
    early = detach_n;
    atomic(0, a, at_fields(AT_ADD, 8, 8, 64'd5));
    wait_idle();
    expect_atomic(a, 0, "miss");
    expect_early(early, 1, "miss");

    $display("[%0d] %s: dirty hit with no L1 copy", cyc, test_name);
    early = detach_n;
    atomic(1, a, at_fields(AT_EOR, 4, 60, 64'hdead_beef));
    wait_idle();
    expect_atomic(a, 0, "dirty hit");
    expect_early(early, 1, "dirty hit");

    $display("[%0d] %s: hit on a modified L1 copy of another core", cyc, test_name);
    req(2, REQ_READ_UNIQUE, a);
    wait_idle();
    expect_state(2, a, L_M);
    snoops = snoops_seen;
    early = detach_n;
    atomic(3, a, at_fields(AT_SET, 8, 0, 64'h8000_0000_0000_0001));
    wait_idle();
    expect_atomic(a, 0, "hit on a modified copy");
    expect_early(early, 1, "hit on a modified copy");
    expect_state(2, a, L_I);
    if (snoops_seen != snoops + 1) fail($sformatf("%0d snoops for one L1 copy", snoops_seen - snoops));

    $display("[%0d] %s: the requester's own exclusive copy", cyc, test_name);
    load(4, a);
    wait_idle();
    expect_state(4, a, L_E);
    atomic(4, a, at_fields(AT_UMAX, 4, 4, 64'hffff_fff0));
    wait_idle();
    expect_atomic(a, 0, "requester's own copy");

    $display("[%0d] %s: the requester's own modified copy", cyc, test_name);
    req(5, REQ_READ_UNIQUE, a);
    wait_idle();
    atomic(5, a, at_fields(AT_SWAP, 8, 56, 64'h0123_4567_89ab_cdef));
    wait_idle();
    expect_atomic(a, 0, "requester's own modified copy");

    $display("[%0d] %s: shared copies, the requester's among them", cyc, test_name);
    load(0, a);
    wait_idle();
    load(1, a);
    load(6, a);
    wait_idle();
    snoops = snoops_seen;
    atomic(6, a, at_fields(AT_CLR, 8, 16, 64'h00ff_00ff_00ff_00ff));
    wait_idle();
    expect_atomic(a, 0, "shared copies");
    expect_state(0, a, L_I);
    expect_state(1, a, L_I);
    if (snoops_seen != snoops + 3) fail($sformatf("%0d snoops for three L1 copies", snoops_seen - snoops));

    $display("[%0d] %s: clean hit with no L1 copy, then dirty", cyc, test_name);
    b = line(2, 41);
    load(0, b);
    wait_idle();
    void'(send_req(0, REQ_EVICT, b));
    wait_idle();
    early = detach_n;
    atomic(1, b, at_fields(AT_SMIN, 8, 24, 64'h8000_0000_0000_0000));
    wait_idle();
    expect_atomic(b, 0, "clean hit");
    expect_early(early, 0, "clean hit");
    atomic(2, b, at_fields(AT_SMAX, 4, 28, 64'h7fff_ffff));
    wait_idle();
    expect_atomic(b, 0, "dirty hit after a clean one");

    $display("[%0d] %s: every operation and size, eight cores in one round", cyc, test_name);
    c = line(3, 42);
    load(7, c);
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < NUM_CORES; k++) begin
        atomic_op_e op;
        int size;
        int offset;
        logic [63:0] compare;
        op = atomic_op_e'((round * NUM_CORES + k) % AT_OPS);
        size = ((round + k) % 2 == 0) ? 8 : 4;
        offset = ((k * 3 + round) % (LINE_BYTES / size)) * size;
        compare = (k % 2 == 0) ? 64'(gold_value(c) >> (offset * 8)) : 64'h1234;
        atomic(k, c, at_fields(op, size, offset, {$urandom, $urandom}, compare));
      end
      wait_idle();
    end
    load(7, c);
    wait_idle();
    expect_grant(7, RSPDN_DATA_E);

    $display("[%0d] %s: an atomic overtakes its core's Evict", cyc, test_name);
    load(2, c);
    wait_idle();
    atomic(2, c, at_fields(AT_ADD, 8, 0, 64'd3));
    void'(send_req(2, REQ_EVICT, c));
    wait_idle();
    expect_atomic(c, 0, "atomic ahead of its Evict");
    if (txn_pending(c)) fail("Evict behind an atomic left a transaction");

    $display("[%0d] %s: an atomic crosses another core's PutM", cyc, test_name);
    req(5, REQ_READ_UNIQUE, c);
    wait_idle();
    atomic(6, c, at_fields(AT_ADD, 8, 0, 64'd4));
    send_putm(5, c);
    wait_idle();
    expect_atomic(c, 0, "atomic crossing a PutM");
    load(7, c);
    wait_idle();
    expect_grant(7, RSPDN_DATA_E);

    $display("[%0d] %s: maintenance on the line of an atomic", cyc, test_name);
    for (int k = 0; k < 2; k++) begin
      atomic(k, c, at_fields(AT_ADD, 8, 8, 64'd1));
      mnt_addr(k == 0 ? OP_MNT_CLEAN : OP_MNT_FLUSH, c);
      atomic(k + 3, c, at_fields(AT_EOR, 4, 12, 64'h5a5a));
      wait_idle();
    end
    load(7, c);
    wait_idle();

    $display("[%0d] %s: install in the requester's partition", cyc, test_name);
    core_part[3] = 3;
    way_mask[3] = 16'h0f00;
    repeat (3) @(posedge clk);
    d = line(0, 43);
    atomic(3, d, at_fields(AT_ADD, 4, 32, 64'd1));
    wait_idle();
    expect_atomic(d, 0, "miss of partition 3");
    if (find_way(d) < 8 || find_way(d) > 11) fail($sformatf("installed in way %0d", find_way(d)));
    else if (dir_part(0, find_way(d)) != 3) fail("installed in the wrong partition");
    finish_test();
  endtask

  task automatic t_atomic_errors();
    line_addr_t a, b, c, d, e, r0, r1;
    int uncorr;
    int mem_errs;
    int snoops;
    atomic_t f;
    test_name = "atomic_errors";
    reset_env();

    $display("[%0d] %s: malformed atomic, answered with the error flag alone", cyc, test_name);
    a = line(1, 50);
    req(1, REQ_READ_UNIQUE, a);
    wait_idle();
    snoops = snoops_seen;
    f = at_fields(AT_ADD, 8, 8, 64'd1);
    f.op = atomic_op_e'(4'd11);
    atomic(0, a, f, 1);
    wait_idle();
    expect_atomic(a, 1, "malformed atomic");
    expect_state(1, a, L_M);
    if (snoops_seen != snoops) fail("malformed atomic snooped");

    $display("[%0d] %s: refill error", cyc, test_name);
    b = line(1, 51);
    mem_errs = count_of(ERR_MEM_READ);
    fill_err_next = 1;
    atomic(2, b, at_fields(AT_ADD, 8, 0, 64'd7), 0, 1);
    wait_idle();
    expect_atomic(b, 1, "refill error");
    if (count_of(ERR_MEM_READ) != mem_errs + 1) fail("refill error not logged");
    if (find_way(b) >= 0) fail("line installed after a refill error");
    load(2, b);
    wait_idle();
    expect_grant(2, RSPDN_DATA_E);

    $display("[%0d] %s: clean line with a double-bit error, redone from memory", cyc, test_name);
    c = line(2, 52);
    load(3, c);
    wait_idle();
    void'(send_req(3, REQ_EVICT, c));
    wait_idle();
    inject_data_error(c, 1, 3);
    uncorr = count_of(ERR_DATA_UNCORR);
    atomic(4, c, at_fields(AT_ADD, 8, 0, 64'd9));
    wait_idle();
    expect_atomic(c, 0, "clean line with a bad word");
    if (count_of(ERR_DATA_UNCORR) != uncorr + 1)
      fail($sformatf("%0d uncorrectable errors logged", count_of(ERR_DATA_UNCORR) - uncorr));
    if (at_log[$].old != mem_value(c)) fail("redone atomic did not use memory's copy");
    load(3, c);
    wait_idle();
    expect_grant(3, RSPDN_DATA_E);
    if (last_grant_err[3] != 0) fail("line after the redone atomic gave an error grant");

    $display("[%0d] %s: dirty line with a double-bit error in the location", cyc, test_name);
    d = line(2, 53);
    atomic(5, d, at_fields(AT_ADD, 8, 0, 64'd1));
    wait_idle();
    expect_atomic(d, 0, "dirty line set up");
    inject_data_error(d, 1, 1);
    uncorr = count_of(ERR_DATA_UNCORR);
    atomic(5, d, at_fields(AT_ADD, 8, 40, 64'd3), 0, 1);
    wait_idle();
    expect_atomic(d, 1, "bad word in the location");
    if (count_of(ERR_DATA_UNCORR) < uncorr + 1) fail("bad location not logged");
    if (find_way(d) < 0 || !dir_state(2, find_way(d)).dirty) fail("dirty line not kept");

    $display("[%0d] %s: dirty line with a double-bit error elsewhere", cyc, test_name);
    e = line(2, 54);
    atomic(6, e, at_fields(AT_ADD, 8, 0, 64'd1));
    wait_idle();
    inject_data_error(e, 1, 2);
    no_check[e] = 1;
    atomic(6, e, at_fields(AT_ADD, 8, 8, 64'd3));
    wait_idle();
    expect_atomic(e, 0, "bad word elsewhere");
    if (64'(at_log[$].old >> 64) != 64'(gold[e] >> 64) - 64'd3)
      fail("atomic beside a bad word used a wrong old value");

    $display("[%0d] %s: miss in a set with a retired way", cyc, test_name);
    r0 = line(3, 55);
    r1 = line(3, 56);
    req(7, REQ_READ_UNIQUE, r0);
    wait_idle();
    no_check[r0] = 1;
    inject_tag_error(r0, 2);
    at_beat_delay = 40;
    atomic(0, r1, at_fields(AT_ADD, 8, 0, 64'd1), 0, 1);
    wait_idle();
    at_beat_delay = 0;
    expect_atomic(r1, 1, "miss beside a retired way, its operand beat late");
    atomic(1, r1, at_fields(AT_ADD, 8, 0, 64'd1), 0, 1);
    wait_idle();
    expect_atomic(r1, 1, "second miss beside a retired way");
    if (find_way(r1) >= 0) fail("line installed in a set with a retired way");
    send_putm(7, r0);
    wait_idle();
    finish_test();
  endtask

  // Cores keep one atomic each outstanding on one line, with reads queued
  // between them, and then on lines spread over the bank
  task automatic t_atomic_stream(bit spread, int count, int reader_pct);
    int sent;
    int first;
    int last;
    int done_before;
    line_addr_t counter;
    test_name = spread ? "atomic_spread" : "atomic_counter";
    reset_env();
    counter = line(1, 60);
    sent = 0;
    done_before = at_n;
    first = -1;
    while (sent < count) begin
      @(posedge clk);
      for (int c = 0; c < NUM_CORES; c++) begin
        line_addr_t a;
        a = spread ? line((c + sent) % SETS, 60 + (sent * 5 + c) % 24) : counter;
        if (core_q[c].size() != 0 || (pend[c].exists(a) && pend[c][a])) continue;
        if (free_txn(c) < 0) continue;
        if (spread) begin
          bit busy;
          busy = 0;
          for (int t = 0; t < 16; t++) if (txn_busy[c][t]) busy = 1;
          if (busy) continue;
        end
        if (!spread && c >= NUM_CORES - 2 && $urandom % 100 < reader_pct) begin
          if (state_of(c, a) == L_I) load(c, a);
          else void'(send_req(c, REQ_EVICT, a));
          continue;
        end
        if (!spread && c >= NUM_CORES - 2 && reader_pct != 0 && state_of(c, a) != L_I) continue;
        atomic(c, a, at_fields(AT_ADD, 8, 8 * (c % 2), 64'd1));
        sent++;
        if (first < 0) first = cyc;
      end
    end
    wait_idle();
    last = at_log[$].cyc;
    $display("[%0d] %s: %0d atomics answered in %0d cycles, one every %0.2f cycles, %0d left their line early",
             cyc, test_name, at_n - done_before, last - first,
             real'(last - first) / real'(at_n - done_before), detach_n);
    if (detach_n == 0) fail("no atomic left its line at its commit");
    if (reader_pct == 0 && real'(last - first) / real'(at_n - done_before) > (spread ? 8.0 : 16.0))
      fail("atomic rate below its target");
    finish_test();
  endtask

  // ---------------------------------------------------------------------
  // Run

  initial begin
    string which;
    rst_n = 1'b0;
    errors = 0;
    io_pct_part = 0;
    load_pct = 0;
    pf_pct = 0;
    at_pct = 0;
    grants = 0;
    snoops_seen = 0;
    value_seq = 0;
    test_name = "reset";
    if (!$value$plusargs("TEST=%s", which)) which = "all";
    $display("bank testbench, SETS=%0d, test %s", SETS, which);
    if (which == "all" || which == "read_miss_hit") t_read_miss_hit();
    if (which == "all" || which == "read_unique_sharers") t_read_unique_sharers();
    if (which == "all" || which == "upgrade") t_upgrade();
    if (which == "all" || which == "two_upgrades") t_two_upgrades();
    if (which == "all" || which == "putm_cross_snoop") t_putm_cross_snoop();
    if (which == "all" || which == "evict_cross_snoop") t_evict_cross_snoop();
    if (which == "all" || which == "victims") t_victims();
    if (which == "all" || which == "recall_upgrade") t_recall_upgrade();
    if (which == "all" || which == "hit_on_victim") t_hit_on_victim();
    if (which == "all" || which == "chains") t_chains();
    if (which == "all" || which == "set_full") t_set_full();
    if (which == "all" || which == "rsp_holders") t_rsp_holders();
    if (which == "all" || which == "tag_errors") t_tag_errors();
    if (which == "all" || which == "tag_claimed") t_tag_claimed();
    if (which == "all" || which == "mem_error") t_mem_error();
    if (which == "all" || which == "io_lines") t_io_lines();
    if (which == "all" || which == "io_write_tokens") t_io_write_tokens();
    if (which == "all" || which == "io_errors") t_io_errors();
    if (which == "all" || which == "io_merge_error") t_io_merge_error();
    if (which == "all" || which == "io_stash") t_io_stash();
    if (which == "all" || which == "timeout_flood") t_timeout_flood();
    if (which == "all" || which == "set_way_clean") t_set_way_clean();
    if (which == "all" || which == "set_way_tag_error") t_set_way_tag_error();
    if (which == "all" || which == "withheld_flush") t_withheld_flush();
    if (which == "all" || which == "set_order") t_set_order();
    if (which == "all" || which == "reserved_hit") t_reserved_hit();
    if (which == "all" || which == "load_lines") t_load_lines();
    if (which == "all" || which == "load_capacity") t_load_capacity();
    if (which == "all" || which == "load_short") t_load_short();
    if (which == "all" || which == "load_move_race") t_load_move_race();
    if (which == "all" || which == "load_victim_steal") t_load_victim_steal();
    if (which == "all" || which == "load_replay_lock") t_load_replay_lock();
    if (which == "all" || which == "pf_fill") t_pf_fill();
    if (which == "all" || which == "pf_drops") t_pf_drops();
    if (which == "all" || which == "pf_lru_victim") t_pf_lru_victim();
    if (which == "all" || which == "pf_recall") t_pf_recall();
    if (which == "all" || which == "pf_replay") t_pf_replay();
    if (which == "all" || which == "pf_meet") t_pf_meet();
    if (which == "all" || which == "pf_admit") t_pf_admit();
    if (which == "pf_quota_delay") t_pf_quota_delay();
    if (which == "all" || which == "pf_reserved") t_pf_reserved();
    if (which == "all" || which == "pf_tag") t_pf_tag();
    if (which == "all" || which == "pf_reset") t_pf_reset();
    if (which == "atomic_paths") t_atomic_paths();
    if (which == "atomic_errors") t_atomic_errors();
    if (which == "atomic_counter") begin
      t_atomic_stream(0, 400, 0);
      t_atomic_stream(0, 300, 30);
    end
    if (which == "atomic_spread") t_atomic_stream(1, 400, 0);
    if (which == "atomic_random") begin
      int seed;
      if (!$value$plusargs("RSEED=%d", seed)) seed = 31;
      at_pct = 15;
      t_random(seed, 3000, 8);
      t_random(seed + 1, 3000, 24, 20);

      // Beside Loads, and beside stash writes
      load_pct = 10;
      t_random(seed + 2, 3000, 12);
      load_pct = 0;
      io_pct_part = 1;
      t_random(seed + 3, 3000, 40, 20, 50);
      io_pct_part = 0;
      at_pct = 0;
    end
    if (which == "seed") begin
      int seed;
      if (!$value$plusargs("RSEED=%d", seed)) seed = 4;
      t_random(seed, 4000, 4 + seed % 40);
    end
    if (which == "io_seed") begin
      int seed;
      if (!$value$plusargs("RSEED=%d", seed)) seed = 4;
      io_pct_part = seed % 2;
      t_random(seed, 4000, 4 + seed % 40, 5 + seed % 30);
    end
    if (which == "all" || which == "random") begin
      t_random(1, 3000, 6);
      t_random(2, 3000, 24);
      t_random(3, 3000, 64);
      t_random(19, 4000, 23);
    end
    if (which == "all" || which == "io_random") begin
      t_random(5, 3000, 6, 20);
      t_random(6, 3000, 24, 30);
      t_random(7, 3000, 40, 10);
      io_pct_part = 1;
      t_random(8, 3000, 12, 25);
      io_pct_part = 0;
    end
    if (which == "load_random") begin
      int seed;
      if (!$value$plusargs("RSEED=%d", seed)) seed = 11;
      load_pct = 10;
      t_random(seed, 3000, 12);
      t_random(seed + 1, 3000, 24, 20);
      load_pct = 0;
    end
    if (which == "pf_random") begin
      int seed;
      if (!$value$plusargs("RSEED=%d", seed)) seed = 21;
      pf_pct = 20;
      t_random(seed, 3000, 48);
      t_random(seed + 1, 3000, 64, 5);
      pf_pct = 0;
    end
    if (which == "io_stash_random") begin
      io_pct_part = 1;
      t_random(9, 3000, 12, 25, 50);
      io_pct_part = 0;
      t_random(10, 3000, 40, 20, 50);
    end
    if (errors == 0) $display("bank: %s, %0d grants, TEST PASSED", which, grants);
    else $display("FAIL: bank tests (%s), %0d errors", which, errors);
    $finish;
  end

  // Global cycle limit
  initial begin
    #20000000;
    $fatal(1, "global cycle limit reached");
  end

endmodule
