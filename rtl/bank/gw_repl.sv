// Victim choice and tree pseudo-LRU

module gw_repl
  import gw_pkg::*;
#(
    localparam int NODES  = WAYS - 1,
    localparam int LEVELS = WAY_ID_WIDTH
) (
    // Victim choice
    input  way_mask_t                    i_cand,
    input  way_mask_t                    i_invalid,
    input  logic      [       NODES-1:0] i_plru,
    output logic                         o_found,
    output logic      [WAY_ID_WIDTH-1:0] o_way,
    output way_mask_t                    o_onehot,

    // Recency update
    input  logic                    i_touch,
    input  logic [WAY_ID_WIDTH-1:0] i_touch_way,
    input  logic [       NODES-1:0] i_touch_plru,
    output logic [       NODES-1:0] o_touch_plru
);

  // Node n has children 2n+1 and 2n+2; leaves follow the last node
  logic [2*WAYS-2:0] has;
  logic [WAYS-1:0] free_cand;
  logic [WAY_ID_WIDTH-1:0] free_way;
  logic [WAY_ID_WIDTH-1:0] lru_way;
  logic [NODES-1:0] turn_right;
  way_mask_t lru_onehot;

  // Mark subtrees that hold a candidate
  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      has[NODES+w] = i_cand[w];
    end
    for (int n = NODES - 1; n >= 0; n--) begin
      has[n] = has[2*n+1] || has[2*n+2];
    end
  end

  // Take an invalid candidate first
  assign free_cand = i_cand & i_invalid;

  always_comb begin
    free_way = '0;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (free_cand[w]) begin
        free_way = WAY_ID_WIDTH'(w);
      end
    end
  end

  // Walk towards the least recent side that holds a candidate
  always_comb begin
    int node;
    int left;
    int right;
    node = 0;
    for (int level = 0; level < LEVELS; level++) begin
      left  = 2 * node + 1;
      right = 2 * node + 2;
      if (i_plru[node]) begin
        node = has[right] ? right : left;
      end else begin
        node = has[left] ? left : right;
      end
    end
    lru_way = WAY_ID_WIDTH'(node - NODES);
  end

  assign o_found = i_cand != '0;
  assign o_way   = (free_cand != '0) ? free_way : lru_way;

  // Give the same victim as a one-hot mask. Each leaf checks the turn of
  // every node above it at once, so the mask does not wait for the walk.
  always_comb begin
    int node;
    for (int n = 0; n < NODES; n++) begin
      turn_right[n] = i_plru[n] ? has[2*n+2] : !has[2*n+1];
    end
    for (int w = 0; w < WAYS; w++) begin
      lru_onehot[w] = 1'b1;
      node = 0;
      for (int level = 0; level < LEVELS; level++) begin
        lru_onehot[w] = lru_onehot[w] && turn_right[node] == w[LEVELS-1-level];
        node = w[LEVELS-1-level] ? 2 * node + 2 : 2 * node + 1;
      end
    end
  end

  assign o_onehot = (free_cand != '0) ? free_cand & (~free_cand + 1'b1) : lru_onehot;

  // Point every node on the path away from the touched way
  always_comb begin
    int   node;
    logic go_right;
    o_touch_plru = i_touch_plru;
    node = 0;
    for (int level = 0; level < LEVELS; level++) begin
      go_right = i_touch_way[LEVELS-1-level];
      if (i_touch) begin
        o_touch_plru[node] = !go_right;
      end
      node = go_right ? 2 * node + 2 : 2 * node + 1;
    end
  end

endmodule
