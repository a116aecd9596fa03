// Tracker admission

module gw_trk_admit
  import gw_pkg::*;
  import gw_trk_pkg::*;
#(
    parameter int ENTRIES  = TRK_ENTRIES,
    parameter int RESERVED = TRK_RESERVED_PER_CORE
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

    // Entries in use, and the entry that frees this cycle
    input logic  [ENTRIES-1:0] i_valid,
    input logic                i_free,
    input logic                i_free_quota,
    input part_t               i_free_part,
    input logic                i_free_io,
    input logic                i_free_maint,

    // Allocation
    output logic                         o_go,
    output trk_id_t                      o_entry,
    output logic     [      ENTRIES-1:0] o_onehot,
    output logic     [ADM_SRC_WIDTH-1:0] o_src,
    output adm_msg_t                     o_msg,
    output part_t                        o_part,
    output logic                         o_quota
);

  localparam int POOL_BASE = NUM_CORES * RESERVED;
  localparam int POOL_SIZE = ENTRIES - POOL_BASE;

  logic     [ADM_SOURCES-1:0]                  valid;
  adm_msg_t [ADM_SOURCES-1:0]                  msg;
  part_t    [ADM_SOURCES-1:0]                  part;
  logic     [ADM_SOURCES-1:0]                  ok;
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

  // Check that each source has an entry it may take
  always_comb begin
    for (int c = 0; c < NUM_CORES; c++) begin
      ok[c] = own_free[c] || (pool_any && quota_ok_r[c]);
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
  assign o_go              = grant != '0;

  // Choose the entry of the granted source
  always_comb begin
    o_src    = '0;
    o_msg    = '0;
    o_part   = '0;
    o_onehot = '0;
    o_quota  = 1'b0;
    for (int s = 0; s < ADM_SOURCES; s++) begin
      if (grant[s]) begin
        o_src  = ADM_SRC_WIDTH'(s);
        o_msg  = msg[s];
        o_part = part[s];
        if (s < NUM_CORES && own_free[s]) begin
          o_onehot = own_pick[s];
        end else begin
          o_onehot = ENTRIES'(pool_onehot) << POOL_BASE;
          o_quota  = s != ADM_SRC_MAINT || mnt_load;
        end
      end
    end
    o_entry = encode(entry_vec_t'(o_onehot));
  end

  // Count shared entries per partition and those of the I/O port and of
  // Loads. The
  // quota check of each source is registered, so a new quota or partition
  // applies to it from the second cycle after its write.
  // Compare both outcomes of this cycle's grant before it is known
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      pool_base[p] = pool_count_r[p] - QUOTA_WIDTH'(i_free && i_free_quota && i_free_part == part_t'(p));
      pool_inc[p] = o_go && o_quota && o_part == part_t'(p);
      pool_count_nxt[p] = pool_base[p] + QUOTA_WIDTH'(pool_inc[p]);
      under_quota[p] = pool_inc[p] ? pool_base[p] + 1'b1 < i_slot_quota[p] :
          pool_base[p] < i_slot_quota[p];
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

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_grant_one_hot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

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

  a_io_count_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free && i_free_io |-> io_count_r != '0);
`endif

endmodule
