// Tracker entry life probe

package gw_tb_life_pkg;
  import gw_pkg::*;

  // Bound in cycles that no entry's age may reach, checked at every act, 0 for none
  int bound;

  // Lives closed by the entry's next allocation
  longint lives;
  longint allocs;
  longint worst_seen;
  longint worst_reuse;
  int worst_bank;
  int worst_entry;
  int worst_source;
  string violations[$];

  // Allocations and acts per source kind (cores, then I/O, maintenance and prefetches)
  localparam int SOURCE_IO = NUM_CORES;
  localparam int SOURCE_MAINT = NUM_CORES + 1;
  localparam int SOURCE_PF = NUM_CORES + 2;
  localparam int SOURCES = NUM_CORES + 3;
  longint source_allocs[SOURCES];

  // Entries still allocated when a test ends, with their last act
  longint open_alloc[NUM_BANKS][TRK_ENTRIES];
  longint open_last[NUM_BANKS][TRK_ENTRIES];
  bit open_live[NUM_BANKS][TRK_ENTRIES];
  longint now;

  function automatic string source_name(int s);
    if (s == SOURCE_IO) return "I/O";
    if (s == SOURCE_MAINT) return "maintenance";
    if (s == SOURCE_PF) return "prefetch";
    return $sformatf("core %0d", s);
  endfunction

  function automatic void clear();
    lives = 0;
    allocs = 0;
    worst_seen = 0;
    worst_reuse = 0;
    worst_bank = -1;
    worst_entry = -1;
    worst_source = -1;
    violations.delete();
    foreach (source_allocs[s]) source_allocs[s] = 0;
  endfunction

  // Worst life seen so far, open entries included up to their last act
  function automatic longint worst_with_open();
    longint w;
    w = worst_seen;
    foreach (open_live[b, e])
      if (open_live[b][e] && open_last[b][e] - open_alloc[b][e] > w) w = open_last[b][e] - open_alloc[b][e];
    return w;
  endfunction
endpackage

// One probe per bank, bound to the tracker's ports. An entry's allocation is
// exact. Its free is not a port of the tracker, so its life is taken as lying
// between its last act seen at these ports and its next allocation.
module gw_tb_life_probe
  import gw_pkg::*;
#(
    parameter int BANK = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic       [NUM_CORES-1:0] adm_core_grant,
    input logic                       adm_io_grant,
    input logic                       adm_maint_grant,
    input logic                       adm_pf_take,
    input trk_id_t                    adm_entry,
    input logic                       rspup_valid,
    input rspup_msg_t                 rspup,
    input logic                       rspup_ready,
    input logic                       fwd_valid,
    input fwd_msg_t                   fwd,
    input logic                       fwd_ready,
    input logic                       nodata_valid,
    input rspdn_hdr_t                 nodata_hdr,
    input logic                       nodata_ready,
    input logic                       done_valid,
    input trk_id_t                    done_entry,
    input logic                       fill_take,
    input trk_id_t                    fill_entry,
    input logic                       putm_take,
    input trk_id_t                    putm_entry,
    input logic                       io_done_valid,
    input trk_id_t                    io_done_entry
);
  longint cycle;
  longint alloc_at[TRK_ENTRIES];
  longint last_at[TRK_ENTRIES];
  int source[TRK_ENTRIES];
  bit live[TRK_ENTRIES];
  bit flagged[TRK_ENTRIES];

  // Record an act of an entry and check its age against the bound
  function automatic void act(int e, string what);
    if (!live[e]) return;
    last_at[e] = cycle;
    gw_tb_life_pkg::open_last[BANK][e] = cycle;
    if (gw_tb_life_pkg::bound > 0 && !flagged[e] && cycle - alloc_at[e] >= gw_tb_life_pkg::bound) begin
      flagged[e] = 1;
      gw_tb_life_pkg::violations.push_back($sformatf(
          "bank %0d entry %0d of %s: %s at age %0d, not below the bound of %0d", BANK, e,
          gw_tb_life_pkg::source_name(source[e]), what, cycle - alloc_at[e], gw_tb_life_pkg::bound));
    end
  endfunction

  // Close the previous life of an entry at its next allocation
  function automatic void close(int e);
    longint seen, reuse;
    seen = last_at[e] - alloc_at[e];
    reuse = cycle - alloc_at[e];
    gw_tb_life_pkg::lives++;
    if (seen > gw_tb_life_pkg::worst_seen) begin
      gw_tb_life_pkg::worst_seen = seen;
      gw_tb_life_pkg::worst_bank = BANK;
      gw_tb_life_pkg::worst_entry = e;
      gw_tb_life_pkg::worst_source = source[e];
    end
    if (reuse > gw_tb_life_pkg::worst_reuse) gw_tb_life_pkg::worst_reuse = reuse;
  endfunction

  always @(posedge clk)
    if (rst_n !== 1'b1) begin
      cycle = 0;
      foreach (live[e]) begin
        live[e] = 0;
        gw_tb_life_pkg::open_live[BANK][e] = 0;
      end
    end else begin
      cycle++;
      if (BANK == 0) gw_tb_life_pkg::now = cycle;

      // Acts that name an entry
      if (rspup_valid && rspup_ready) act(int'(rspup.l2_txn.entry), rspup.op.name());
      if (fwd_valid && fwd_ready) act(int'(fwd.l2_txn.entry), fwd.op.name());
      if (nodata_valid && nodata_ready) act(int'(nodata_hdr.l2_txn.entry), nodata_hdr.op.name());
      if (done_valid) act(int'(done_entry), "data command done");
      if (fill_take) act(int'(fill_entry), "refill beat");
      if (putm_take) act(int'(putm_entry), "PutM beat");
      if (io_done_valid) act(int'(io_done_entry), "I/O line operation done");

      // Allocation, at most one per cycle
      if (|adm_core_grant || adm_io_grant || adm_maint_grant || adm_pf_take) begin
        int e, s;
        e = int'(adm_entry);
        s = adm_io_grant ? gw_tb_life_pkg::SOURCE_IO : adm_maint_grant ? gw_tb_life_pkg::SOURCE_MAINT
          : adm_pf_take ? gw_tb_life_pkg::SOURCE_PF : 0;
        for (int c = 0; c < NUM_CORES; c++) if (adm_core_grant[c]) s = c;
        if (live[e]) close(e);
        live[e] = 1;
        flagged[e] = 0;
        alloc_at[e] = cycle;
        last_at[e] = cycle;
        source[e] = s;
        gw_tb_life_pkg::allocs++;
        gw_tb_life_pkg::source_allocs[s]++;
        gw_tb_life_pkg::open_alloc[BANK][e] = cycle;
        gw_tb_life_pkg::open_last[BANK][e] = cycle;
        gw_tb_life_pkg::open_live[BANK][e] = 1;
      end
    end
endmodule
