// Partition, stash and prefetch counters

module gw_ctrl_counters
  import gw_pkg::*;
#(
    parameter int SETS = DEFAULT_SETS
) (
    input logic i_clk,
    input logic i_rst_n,

    // Partition events of each bank
    input logic  [NUM_BANKS-1:0] i_occ_inc,
    input part_t [NUM_BANKS-1:0] i_occ_inc_part,
    input logic  [NUM_BANKS-1:0] i_occ_dec,
    input part_t [NUM_BANKS-1:0] i_occ_dec_part,
    input logic  [NUM_BANKS-1:0] i_miss,
    input part_t [NUM_BANKS-1:0] i_miss_part,

    // Stash hints of each bank put into a fwd queue or dropped
    input logic [NUM_BANKS-1:0] i_stash_sent,
    input logic [NUM_BANKS-1:0] i_stash_dropped,

    // Lines displaced from a locked way by a Load in each bank
    input logic [NUM_BANKS-1:0] i_lock_replaced,

    // Prefetch events of each bank
    input logic      [NUM_BANKS-1:0] i_pf_event_valid,
    input pf_event_t [NUM_BANKS-1:0] i_pf_event,

    // Writes to the counter registers
    input logic [NUM_PARTS-1:0] i_miss_clear,
    input logic                 i_stash_sent_clear,
    input logic                 i_stash_dropped_clear,
    input logic                 i_lock_replaced_clear,
    input logic [NUM_PARTS-1:0] i_pf_fills_clear,
    input logic [NUM_PARTS-1:0] i_pf_useful_clear,

    // Register views
    output logic [NUM_PARTS-1:0][APB_DATA_WIDTH-1:0] o_occupancy,
    output logic [NUM_PARTS-1:0][APB_DATA_WIDTH-1:0] o_miss_count,
    output logic [APB_DATA_WIDTH-1:0]                o_stash_sent,
    output logic [APB_DATA_WIDTH-1:0]                o_stash_dropped,
    output logic [APB_DATA_WIDTH-1:0]                o_lock_replaced,
    output logic [NUM_PARTS-1:0][APB_DATA_WIDTH-1:0] o_pf_fills,
    output logic [NUM_PARTS-1:0][APB_DATA_WIDTH-1:0] o_pf_useful
);

  localparam int DATA_WIDTH = APB_DATA_WIDTH;
  localparam int OCC_WIDTH = $clog2(NUM_BANKS * SETS * WAYS + 1);
  localparam int BANK_COUNT_WIDTH = $clog2(NUM_BANKS + 1);

  logic [NUM_PARTS-1:0][OCC_WIDTH-1:0] occupancy_r;
  logic [NUM_PARTS-1:0][DATA_WIDTH-1:0] miss_count_r;

  logic [NUM_BANKS-1:0] occ_inc_r;
  part_t [NUM_BANKS-1:0] occ_inc_part_r;
  logic [NUM_BANKS-1:0] occ_dec_r;
  part_t [NUM_BANKS-1:0] occ_dec_part_r;
  logic [NUM_BANKS-1:0] miss_r;
  part_t [NUM_BANKS-1:0] miss_part_r;

  // Register the bank events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occ_inc_r <= '0;
      occ_dec_r <= '0;
      miss_r    <= '0;
    end else begin
      occ_inc_r <= i_occ_inc;
      occ_dec_r <= i_occ_dec;
      miss_r    <= i_miss;
    end
    occ_inc_part_r <= i_occ_inc_part;
    occ_dec_part_r <= i_occ_dec_part;
    miss_part_r    <= i_miss_part;
  end

  logic [NUM_PARTS-1:0][BANK_COUNT_WIDTH-1:0] occ_up;
  logic [NUM_PARTS-1:0][BANK_COUNT_WIDTH-1:0] occ_down;
  logic [NUM_PARTS-1:0][BANK_COUNT_WIDTH-1:0] miss_add;

  // Count the events of each partition
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      occ_up[p]   = '0;
      occ_down[p] = '0;
      miss_add[p] = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        occ_up[p] = occ_up[p] + BANK_COUNT_WIDTH'(occ_inc_r[b] && occ_inc_part_r[b] == part_t'(p));
        occ_down[p] = occ_down[p] +
            BANK_COUNT_WIDTH'(occ_dec_r[b] && occ_dec_part_r[b] == part_t'(p));
        miss_add[p] = miss_add[p] + BANK_COUNT_WIDTH'(miss_r[b] && miss_part_r[b] == part_t'(p));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      occupancy_r  <= '0;
      miss_count_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        occupancy_r[p]  <= occupancy_r[p] + OCC_WIDTH'(occ_up[p]) - OCC_WIDTH'(occ_down[p]);
        miss_count_r[p] <= (i_miss_clear[p] ? '0 : miss_count_r[p]) + DATA_WIDTH'(miss_add[p]);
      end
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_view
    assign o_occupancy[p]  = DATA_WIDTH'(occupancy_r[p]);
    assign o_miss_count[p] = miss_count_r[p];
  end

  // ---------------------------------------------------------------------
  // Stash hint and lock replacement counters

  logic [NUM_BANKS-1:0] stash_sent_r;
  logic [NUM_BANKS-1:0] stash_dropped_r;
  logic [NUM_BANKS-1:0] lock_replaced_r;
  logic [DATA_WIDTH-1:0] stash_sent_count_r;
  logic [DATA_WIDTH-1:0] stash_dropped_count_r;
  logic [DATA_WIDTH-1:0] lock_replaced_count_r;

  // Number of banks reporting an event
  function automatic logic [DATA_WIDTH-1:0] bank_events(logic [NUM_BANKS-1:0] events);
    logic [DATA_WIDTH-1:0] count;
    count = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      count = count + DATA_WIDTH'(events[b]);
    end
    return count;
  endfunction

  // Register the outcomes, then count them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stash_sent_r          <= '0;
      stash_dropped_r       <= '0;
      lock_replaced_r       <= '0;
      stash_sent_count_r    <= '0;
      stash_dropped_count_r <= '0;
      lock_replaced_count_r <= '0;
    end else begin
      stash_sent_r          <= i_stash_sent;
      stash_dropped_r       <= i_stash_dropped;
      lock_replaced_r       <= i_lock_replaced;
      stash_sent_count_r    <= count_saturate(
          stash_sent_count_r, i_stash_sent_clear, bank_events(stash_sent_r)
      );
      stash_dropped_count_r <= count_saturate(
          stash_dropped_count_r, i_stash_dropped_clear, bank_events(stash_dropped_r)
      );
      lock_replaced_count_r <= count_saturate(
          lock_replaced_count_r, i_lock_replaced_clear, bank_events(lock_replaced_r)
      );
    end
  end

  assign o_stash_sent    = stash_sent_count_r;
  assign o_stash_dropped = stash_dropped_count_r;
  assign o_lock_replaced = lock_replaced_count_r;

  // ---------------------------------------------------------------------
  // Prefetch fill and first use counters

  // The counters need only the kind and partition of an event
  /* verilator lint_off UNUSEDSIGNAL */
  pf_event_t [NUM_BANKS-1:0] pf_event_unused;
  assign pf_event_unused = i_pf_event;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [NUM_PARTS-1:0][NUM_BANKS-1:0] pf_fill_r;
  logic [NUM_PARTS-1:0][NUM_BANKS-1:0] pf_use_r;
  logic [NUM_PARTS-1:0][DATA_WIDTH-1:0] pf_fills_count_r;
  logic [NUM_PARTS-1:0][DATA_WIDTH-1:0] pf_useful_count_r;

  // Sort the events by partition and kind on the way into the register,
  // which leaves the counter adds the depth of the stash counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_fill_r <= '0;
      pf_use_r  <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        for (int b = 0; b < NUM_BANKS; b++) begin
          pf_fill_r[p][b] <= i_pf_event_valid[b] && i_pf_event[b].kind == PF_EV_FILL &&
              i_pf_event[b].part == part_t'(p);
          pf_use_r[p][b] <= i_pf_event_valid[b] && i_pf_event[b].kind == PF_EV_USE &&
              i_pf_event[b].part == part_t'(p);
        end
      end
    end
  end

  // Add each partition's events after a clear of the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_fills_count_r  <= '0;
      pf_useful_count_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTS; p++) begin
        pf_fills_count_r[p] <= count_saturate(
            pf_fills_count_r[p], i_pf_fills_clear[p], bank_events(pf_fill_r[p])
        );
        pf_useful_count_r[p] <= count_saturate(
            pf_useful_count_r[p], i_pf_useful_clear[p], bank_events(pf_use_r[p])
        );
      end
    end
  end

  assign o_pf_fills  = pf_fills_count_r;
  assign o_pf_useful = pf_useful_count_r;

  // Assertions

`ifndef SYNTHESIS
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_occ_check
    a_occupancy_no_underflow :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (OCC_WIDTH + 1)'(occupancy_r[p]) + (OCC_WIDTH + 1)'(occ_up[p]) >=
            (OCC_WIDTH + 1)'(occ_down[p]))
    else $error("occupancy of partition %0d below zero", p);

    a_occupancy_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(occupancy_r[p]) <= NUM_BANKS * SETS * WAYS)
    else $error("occupancy of partition %0d above the cache size", p);
  end
`endif

endmodule
