// Atomic operand store

module gw_atomic_store
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Slot offered to the admission, taken by a granted atomic
    output logic                     o_free_any,
    output logic [AT_SLOT_WIDTH-1:0] o_alloc_slot,
    input  logic                     i_alloc,
    input  trk_id_t                  i_alloc_entry,

    // Operand beat of an entry
    input logic    i_write,
    input trk_id_t i_write_entry,
    input atomic_t i_write_fields,

    // Entry that frees this cycle
    input logic    i_free,
    input trk_id_t i_free_entry,

    output atomic_t [AT_SLOTS-1:0] o_fields,
    output logic    [AT_SLOTS-1:0] o_ready
);

  logic    [AT_SLOTS-1:0] busy_r;
  logic    [AT_SLOTS-1:0] ready_r;
  trk_id_t [AT_SLOTS-1:0] owner_r;
  atomic_t [AT_SLOTS-1:0] fields_r;
  logic    [AT_SLOTS-1:0] alloc_onehot;
  logic    [AT_SLOTS-1:0] write_hit;
  logic    [AT_SLOTS-1:0] free_hit;

  // Pick the lowest free slot
  always_comb begin
    o_alloc_slot = '0;
    alloc_onehot = '0;
    for (int s = AT_SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        o_alloc_slot = AT_SLOT_WIDTH'(s);
        alloc_onehot = AT_SLOTS'(1) << s;
      end
    end
  end

  assign o_free_any = busy_r != '1;

  // Match the slot of an entry
  always_comb begin
    for (int s = 0; s < AT_SLOTS; s++) begin
      write_hit[s] = i_write && busy_r[s] && owner_r[s] == i_write_entry;
      free_hit[s]  = i_free && busy_r[s] && owner_r[s] == i_free_entry;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      ready_r <= '0;
    end else begin
      for (int s = 0; s < AT_SLOTS; s++) begin
        if (i_alloc && alloc_onehot[s]) begin
          busy_r[s]  <= 1'b1;
          ready_r[s] <= 1'b0;
        end else if (free_hit[s]) begin
          busy_r[s]  <= 1'b0;
          ready_r[s] <= 1'b0;
        end else if (write_hit[s]) begin
          ready_r[s] <= 1'b1;
        end
      end
    end
    for (int s = 0; s < AT_SLOTS; s++) begin
      if (i_alloc && alloc_onehot[s]) begin
        owner_r[s] <= i_alloc_entry;
      end
      if (write_hit[s]) begin
        fields_r[s] <= i_write_fields;
      end
    end
  end

  assign o_fields = fields_r;
  assign o_ready  = ready_r;

  // ---------------------------------------------------------------------
  // Assertions

`ifndef SYNTHESIS
  a_alloc_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> o_free_any);

  a_write_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> $onehot(write_hit));

  a_write_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_write |-> (write_hit & ready_r) == '0);

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(free_hit));
`endif

endmodule
