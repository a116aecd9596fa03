// Tracker admission

module gw_trk_admit
  import gw_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES  = TRK_ENTRIES,
    parameter int RESERVED = TRK_RESERVED_PER_CORE,
    parameter int PF_FREE  = PF_FREE_AFTER
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // Configuration
    input part_t [NUM_CORES-1:0]                  i_core_part,
    input part_t                                  i_io_part,
    input part_t                                  i_mnt_part,
    input logic  [NUM_PARTS-1:0][QUOTA_WIDTH-1:0] i_slot_quota,

    // Sources
    input  logic     [NUM_CORES-1:0] i_adm_core_valid,
    input  adm_msg_t [NUM_CORES-1:0] i_adm_core,
    output logic     [NUM_CORES-1:0] o_adm_core_grant,
    input  logic                     i_adm_io_valid,
    input  adm_msg_t                 i_adm_io,
    output logic                     o_adm_io_grant,
    input  logic                     i_adm_maint_valid,
    input  adm_msg_t                 i_adm_maint,
    output logic                     o_adm_maint_grant,

    // Head of the prefetch queue, taken when granted or dropped
    input  logic    i_adm_pf_valid,
    input  pf_req_t i_adm_pf,
    output logic    o_adm_pf_take,

    // An operand slot is free for an atomic
    input logic i_at_free,

    // Pass started by the pipeline this cycle
    input logic i_pass_start,

    // Entries in use, and the entry that frees this cycle
    input logic  [ENTRIES-1:0] i_valid,
    input logic                i_free,
    input logic                i_free_quota,
    input part_t               i_free_part,
    input logic                i_free_io,
    input logic                i_free_maint,
    // verilator lint_off UNUSEDSIGNAL
    input logic  [ENTRIES-1:0] i_free_sel,
    // verilator lint_on UNUSEDSIGNAL

    // Allocation
    output logic                         o_go,
    output trk_id_t                      o_entry,
    output logic     [      ENTRIES-1:0] o_onehot,
    output logic     [ADM_SRC_WIDTH-1:0] o_src,
    output adm_msg_t                     o_msg,
    output part_t                        o_part,
    output logic                         o_quota,
    output logic                         o_atomic,

    // Prefetch outcome of this cycle, and whether another source was admissible
    output logic o_pf_go,
    output logic o_pf_drop,
    output logic o_pf_load_block,
    output logic o_req_any
);

  localparam int POOL_BASE = NUM_CORES * RESERVED;
  localparam int POOL_SIZE = ENTRIES - POOL_BASE;

  logic     [ADM_SOURCES-1:0]                  valid;
  adm_msg_t [ADM_SOURCES-1:0]                  msg;
  part_t    [ADM_SOURCES-1:0]                  part;
  logic     [ADM_SOURCES-1:0]                  ok;
  logic     [  NUM_CORES-1:0]                  at_ok;
  logic     [ADM_SOURCES-1:0]                  grant;
  logic     [  NUM_CORES-1:0]                  own_free;
  logic     [  NUM_CORES-1:0][    ENTRIES-1:0] own_pick;
  logic     [  POOL_SIZE-1:0]                  pool_free;
  logic     [  POOL_SIZE-1:0]                  pool_onehot;
  logic                                        pool_any;
  logic     [  NUM_PARTS-1:0][QUOTA_WIDTH-1:0] pool_count_r;
  logic     [QUOTA_WIDTH-1:0]                  io_count_r;
  logic     [  NUM_PARTS-1:0][QUOTA_WIDTH-1:0] pool_count_nxt;
  logic     [  NUM_PARTS-1:0]                  under_quota;
  logic     [ADM_SOURCES-1:0]                  quota_ok_r;
  logic     [QUOTA_WIDTH-1:0]                  io_count_nxt;
  logic     [  NUM_PARTS-1:0][QUOTA_WIDTH-1:0] pool_base;
  logic     [  NUM_PARTS-1:0]                  pool_inc;
  logic     [QUOTA_WIDTH-1:0]                  io_base;
  logic                                        io_none;
  logic                                        mnt_load;
  logic     [QUOTA_WIDTH-1:0]                  mnt_count_r;
  logic     [QUOTA_WIDTH-1:0]                  mnt_count_nxt;
  logic     [QUOTA_WIDTH-1:0]                  mnt_base;
  logic                                        mnt_none;
  logic     [  NUM_PARTS-1:0][QUOTA_WIDTH-1:0] count_left;
  logic     [  NUM_PARTS-1:0][QUOTA_WIDTH-1:0] count_more;

  // Arbiter grant
  logic                                        grant_go;
  logic                                        grant_pool;
  logic     [ADM_SRC_WIDTH-1:0]                grant_src;
  adm_msg_t                                    grant_msg;
  part_t                                       grant_part;
  logic     [      ENTRIES-1:0]                grant_onehot;
  logic                                        grant_quota;

  // Prefetch
  localparam int LOAD_WIDTH = $clog2(PF_LOAD_CYCLES + 1);
  localparam int FREE_WIDTH = $clog2(POOL_SIZE + PF_FREE + 3);

  logic                                        req_any;
  logic                                        pf_go;
  logic                                        pf_drop;
  logic     [  NUM_PARTS-1:0]                  pf_inc;
  adm_msg_t                                    pf_msg;
  logic     [  NUM_PARTS-1:0]                  pf_below_r;
  logic                                        pf_room_r;
  logic                                        pf_room_nxt;
  logic     [   FREE_WIDTH-1:0]                free_next;
  logic     [PF_LOAD_CYCLES-1:0]               start_hist_r;
  logic     [   LOAD_WIDTH-1:0]                start_count_r;
  logic     [   LOAD_WIDTH-1:0]                start_count_nxt;
  logic                                        load_low_r;

  logic                                        init_done_r;

  // Admit from the cycle after initialization ends
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
    end else begin
      init_done_r <= i_init_done;
    end
  end

  // Gather the sources
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      valid[c] = i_adm_core_valid[c];
      msg[c]   = i_adm_core[c];
      part[c]  = i_core_part[c];
    end
    valid[ADM_SRC_IO]    = i_adm_io_valid;
    msg[ADM_SRC_IO]      = i_adm_io;
    part[ADM_SRC_IO]     = i_io_part;
    valid[ADM_SRC_MAINT] = i_adm_maint_valid;
    msg[ADM_SRC_MAINT]   = i_adm_maint;
    part[ADM_SRC_MAINT]  = mnt_load ? i_mnt_part : '0;

    // Clear the way fields of the cores and the I/O port, which never send a
    // set and way operation, so that only the maintenance grant selects them.
    // Their full select was the slowest path from the admission ports.
    for (int s = 0; s < ADM_SRC_MAINT; s++) begin
      msg[s].by_way = 1'b0;
      msg[s].way    = '0;
    end
  end

  // A Load is admitted with the partition it loads, within its quota
  assign mnt_load = i_adm_maint.op == OP_MNT_LOAD;

  // Find the free reserved entry of each core, lowest first
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      own_free[c] = 1'b0;
      own_pick[c] = '0;
      for (int r = RESERVED - 1; r >= 0; r--) begin
        if (!i_valid[c*RESERVED+r]) begin
          own_free[c] = 1'b1;
          own_pick[c] = '0;
          own_pick[c][c*RESERVED+r] = 1'b1;
        end
      end
    end
  end

  // Find the lowest free shared entry
  always_comb begin
    pool_free   = ~i_valid[ENTRIES-1:POOL_BASE];
    pool_any    = pool_free != '0;
    pool_onehot = POOL_SIZE'(lowest(entry_vec_t'(pool_free)));
  end

  // Check that each source has an entry it may take, and an atomic an
  // operand slot as well
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      at_ok[c] = i_adm_core[c].op != OP_ATOMIC || i_at_free;
      ok[c]    = (own_free[c] || (pool_any && quota_ok_r[c])) && at_ok[c];
    end
    ok[ADM_SRC_IO]    = pool_any && quota_ok_r[ADM_SRC_IO];
    ok[ADM_SRC_MAINT] = pool_any && (quota_ok_r[ADM_SRC_MAINT] || !mnt_load);
  end

  gw_age_arbiter #(
      .N(ADM_SOURCES)
  ) u_arbiter (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_req   (valid & ok & {ADM_SOURCES{init_done_r}}),
      .i_update(1'b1),
      .o_grant (grant)
  );

  assign o_adm_core_grant  = grant[NUM_CORES-1:0];
  assign o_adm_io_grant    = grant[ADM_SRC_IO];
  assign o_adm_maint_grant = grant[ADM_SRC_MAINT];
  assign grant_go          = grant != '0;

  // Choose the entry of the granted source
  always_comb begin
    grant_src    = '0;
    grant_msg    = '0;
    grant_part   = '0;
    grant_onehot = '0;
    grant_quota  = 1'b0;
    grant_pool   = 1'b0;
    for (int s = 0; s < ADM_SOURCES; s++) begin
      if (grant[s]) begin
        grant_src  = ADM_SRC_WIDTH'(s);
        grant_msg  = msg[s];
        grant_part = part[s];
        if (s < NUM_CORES && own_free[s]) begin
          grant_onehot = own_pick[s];
        end else begin
          grant_onehot = ENTRIES'(pool_onehot) << POOL_BASE;
          grant_quota  = s != ADM_SRC_MAINT || mnt_load;
          grant_pool   = 1'b1;
        end
      end
    end
  end

  // Grant the prefetch head only in a cycle in which no other source asks
  // with an entry it may take. Its quota, free entry and load flags are all
  // registered, so the grant is known before the arbiter's.
  assign req_any = (valid & ok) != '0 && init_done_r;
  assign pf_go = i_adm_pf_valid && init_done_r && !req_any && pool_any &&
      pf_below_r[i_adm_pf.part] && pf_room_r && load_low_r;
  assign pf_drop = i_adm_pf_valid && init_done_r && !pf_below_r[i_adm_pf.part];

  assign o_adm_pf_take   = pf_go || pf_drop;
  assign o_pf_go         = pf_go;
  assign o_pf_drop       = pf_drop;
  assign o_pf_load_block = i_adm_pf_valid && init_done_r && !req_any && pool_any &&
      pf_below_r[i_adm_pf.part] && pf_room_r && !load_low_r;
  assign o_req_any       = req_any;

  always_comb begin
    pf_msg      = '0;
    pf_msg.op   = OP_PREFETCH;
    pf_msg.addr = i_adm_pf.addr;
  end

  // Merge the prefetch into the allocation. It is chosen only when the
  // arbiter grants nothing, so each field is an OR of the two.
  always_comb begin
    o_go     = grant_go || pf_go;
    o_src    = grant_src | (pf_go ? ADM_SRC_WIDTH'(ADM_SRC_PF) : '0);
    o_msg    = grant_msg | (pf_go ? pf_msg : '0);
    o_part   = grant_part | (pf_go ? i_adm_pf.part : '0);
    o_onehot = grant_onehot | (pf_go ? ENTRIES'(pool_onehot) << POOL_BASE : '0);
    o_quota  = grant_quota || pf_go;
    o_atomic = grant_go && grant_msg.op == OP_ATOMIC;
    o_entry  = encode(entry_vec_t'(grant_onehot)) |
        (pf_go ? encode(entry_vec_t'(ENTRIES'(pool_onehot) << POOL_BASE)) : '0);
  end

  // Count shared entries per partition and those of the I/O port and of
  // Loads. The
  // quota check of each source is registered, so a new quota or partition
  // applies to it from the second cycle after its write.
  // Compare both outcomes of this cycle's grant before it is known. A
  // prefetch grant is folded into the base count ahead of the arbiter's
  // grant, which then selects through the same mux as before.
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      count_left[p] = pool_count_r[p] - QUOTA_WIDTH'(i_free && i_free_quota && i_free_part == part_t'(p));
      count_more[p] = count_left[p] + 1'b1;
      pf_inc[p] = pf_go && i_adm_pf.part == part_t'(p);
      pool_base[p] = pf_inc[p] ? count_more[p] : count_left[p];
      pool_inc[p] = grant_go && grant_quota && grant_part == part_t'(p);
      pool_count_nxt[p] = pool_inc[p] ? count_more[p] : pool_base[p];
      under_quota[p] = pool_inc[p] ? count_more[p] < i_slot_quota[p] :
          pf_inc[p] ? count_more[p] < i_slot_quota[p] : count_left[p] < i_slot_quota[p];
    end
    io_base = io_count_r - QUOTA_WIDTH'(i_free && i_free_io);
    io_count_nxt = io_base + QUOTA_WIDTH'(grant[ADM_SRC_IO]);
    io_none = !grant[ADM_SRC_IO] && io_base == '0;
    mnt_base = mnt_count_r - QUOTA_WIDTH'(i_free && i_free_maint && i_free_quota);
    mnt_count_nxt = mnt_base + QUOTA_WIDTH'(grant[ADM_SRC_MAINT] && mnt_load);
    mnt_none = !(grant[ADM_SRC_MAINT] && mnt_load) && mnt_base == '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pool_count_r <= '0;
      io_count_r   <= '0;
      mnt_count_r  <= '0;
      quota_ok_r   <= '0;
    end else begin
      pool_count_r <= pool_count_nxt;
      io_count_r   <= io_count_nxt;
      mnt_count_r  <= mnt_count_nxt;
      for (int c = 0; c < NUM_CORES; c++) begin
        quota_ok_r[c] <= under_quota[i_core_part[c]];
      end
      quota_ok_r[ADM_SRC_IO]    <= under_quota[i_io_part] || io_none;
      quota_ok_r[ADM_SRC_MAINT] <= under_quota[i_mnt_part] || mnt_none;
    end
  end

  // Register the prefetch's flags for the next cycle: each partition below
  // its quota, and enough shared entries free after one more allocation
  always_comb begin
    free_next = FREE_WIDTH'(i_free_sel[ENTRIES-1:POOL_BASE] != '0);
    for (int e = 0; e < POOL_SIZE; e++) begin
      free_next = free_next + FREE_WIDTH'(pool_free[e]);
    end
    pf_room_nxt = grant_pool || pf_go ?
        free_next >= FREE_WIDTH'(PF_FREE + 2) : free_next >= FREE_WIDTH'(PF_FREE + 1);
  end

  // Count the passes started over the last PF_LOAD_CYCLES cycles
  assign start_count_nxt = start_count_r + LOAD_WIDTH'(i_pass_start) -
      LOAD_WIDTH'(start_hist_r[PF_LOAD_CYCLES-1]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_below_r    <= '0;
      pf_room_r     <= 1'b0;
      start_hist_r  <= '0;
      start_count_r <= '0;
      load_low_r    <= 1'b1;
    end else begin
      pf_below_r    <= under_quota;
      pf_room_r     <= pf_room_nxt;
      start_hist_r  <= {start_hist_r[PF_LOAD_CYCLES-2:0], i_pass_start};
      start_count_r <= start_count_nxt;
      load_low_r    <= start_count_nxt <= LOAD_WIDTH'(PF_LOAD_LIMIT);
    end
  end

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_pf_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pf_go |-> !grant_go && !pf_drop);

  a_load_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    int'(start_count_r) == $countones(start_hist_r));

  a_alloc_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> $onehot(o_onehot));

  a_alloc_free_entry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_go |-> (o_onehot & i_valid) == '0);

  a_no_admission_before_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_init_done |-> !o_go);

  a_pool_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free && i_free_quota |-> pool_count_r[i_free_part] != '0);

  a_mnt_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_free && i_free_maint && i_free_quota |-> mnt_count_r != '0);

  a_atomic_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_atomic |-> i_at_free);

  a_atomic_from_core :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_go && (o_msg.op == OP_ATOMIC || o_msg.op == OP_ATOMIC_BAD) |-> int'(o_src) < NUM_CORES);

  a_io_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free && i_free_io |-> io_count_r != '0);
`endif

endmodule
