// L2 prefetcher

module gw_prefetch
  import gw_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Configuration from the control block. i_ctrl_write pulses in the cycle
    // a write of PF_CTRLp reaches i_ctrl.
    input  part_t    [NUM_CORES-1:0]                        i_core_part,
    input  pf_ctrl_t [NUM_PARTS-1:0]                        i_ctrl,
    input  logic     [NUM_PARTS-1:0]                        i_ctrl_write,
    output logic     [NUM_PARTS-1:0][PF_DISTANCE_WIDTH-1:0] o_cur_distance,

    // Training and counting events, one per bank
    input logic      [NUM_BANKS-1:0] i_event_valid,
    input pf_event_t [NUM_BANKS-1:0] i_event,

    // Prefetch queue heads, one per bank
    output logic    [NUM_BANKS-1:0] o_pf_valid,
    output pf_req_t [NUM_BANKS-1:0] o_pf,
    input  logic    [NUM_BANKS-1:0] i_pf_take
);

  localparam int INDEX_BITS = 6;
  localparam int PAGE_WIDTH = LINE_ADDR_WIDTH - INDEX_BITS;
  localparam int SLOT_BITS = $clog2(PF_STREAMS_PER_CORE);
  localparam int FILL_WIDTH = $clog2(PF_WINDOW_FILLS);
  localparam int USE_WIDTH = $clog2(PF_WINDOW_HIGH + 1);
  localparam int EVENT_COUNT_WIDTH = $clog2(NUM_BANKS + 1);

  typedef logic [PAGE_WIDTH-1:0] page_t;
  typedef logic [INDEX_BITS-1:0] index_t;
  typedef logic [BANK_ID_WIDTH-1:0] bank_id_t;
  typedef logic [CORE_ID_WIDTH-1:0] core_id_t;
  typedef logic [SLOT_BITS-1:0] slot_t;
  typedef logic [PF_DISTANCE_WIDTH-1:0] distance_t;
  typedef logic [2:0] degree_t;
  typedef logic [FILL_WIDTH-1:0] fills_t;
  typedef logic [USE_WIDTH-1:0] uses_t;
  typedef logic [EVENT_COUNT_WIDTH-1:0] event_count_t;

  // A position in a page, signed so that the next line of a stream can stand
  // one past either end (-1 or 64) and the distance arithmetic cannot wrap
  typedef logic signed [7:0] pos_t;

  localparam pos_t POS_ONE = 8'sd1;
  localparam pos_t PAGE_LINES = 8'sd64;
  localparam pos_t DEGREE_MAX = pos_t'(PF_DEGREE_MAX);

  typedef struct packed {
    line_addr_t addr;
    core_id_t   core;
  } train_t;

  typedef struct packed {
    logic   valid;
    page_t  page;
    index_t last;
    logic   down;
    logic   confirmed;
    pos_t   next;
  } stream_t;

  function automatic pos_t to_pos(logic [INDEX_BITS-1:0] value);
    return pos_t'({2'b00, value});
  endfunction

  // ---------------------------------------------------------------------
  // Training queues

  // Each queue shifts towards entry 0, which is its head, and held_r marks
  // the entries in use from entry 0 upwards. A queue counts as full for the
  // whole cycle in which its last entry is held, even if it pops.
  train_t [NUM_BANKS-1:0][PF_TRAIN_DEPTH-1:0] train_r;
  train_t [NUM_BANKS-1:0][PF_TRAIN_DEPTH-1:0] train_nxt;
  logic   [NUM_BANKS-1:0][PF_TRAIN_DEPTH-1:0] train_held_r;
  logic   [NUM_BANKS-1:0][PF_TRAIN_DEPTH-1:0] train_held_nxt;
  logic   [NUM_BANKS-1:0]                     train_event;
  logic   [NUM_BANKS-1:0]                     train_push;
  logic   [NUM_BANKS-1:0]                     train_pop;

  // Keep misses and first uses that find room
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      train_event[b] = i_event_valid[b] &&
          (i_event[b].kind == PF_EV_MISS || i_event[b].kind == PF_EV_USE);
      train_push[b] = train_event[b] && !train_held_r[b][PF_TRAIN_DEPTH-1];
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [PF_TRAIN_DEPTH-1:0] held;

      // Shift out the head
      train_nxt[b] = train_r[b];
      held = train_held_r[b];
      if (train_pop[b]) begin
        for (int k = 0; k < PF_TRAIN_DEPTH - 1; k++) begin
          train_nxt[b][k] = train_r[b][k+1];
        end
        train_nxt[b][PF_TRAIN_DEPTH-1] = '0;
        held = held >> 1;
      end

      // Append after the last held entry
      train_held_nxt[b] = held;
      for (int k = 0; k < PF_TRAIN_DEPTH; k++) begin
        if (train_push[b] && !held[k] && (k == 0 || held[k-1])) begin
          train_nxt[b][k] = '{addr: i_event[b].addr, core: i_event[b].core};
          train_held_nxt[b][k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      train_r      <= '0;
      train_held_r <= '0;
    end else begin
      train_r      <= train_nxt;
      train_held_r <= train_held_nxt;
    end
  end

  // ---------------------------------------------------------------------
  // Stream table

  stream_t   [NUM_CORES-1:0][PF_STREAMS_PER_CORE-1:0] streams_r;
  slot_t     [NUM_CORES-1:0]                          older_r;

  // Distance in use of each partition
  distance_t [NUM_PARTS-1:0]                          distance_r;

  // ---------------------------------------------------------------------
  // Take stage

  bank_id_t                                           take_ptr_r;
  bank_id_t                                           take_bank;
  logic                                               take_any;
  train_t                                             take_event;
  page_t                                              take_page;
  part_t                                              take_part;
  logic                                               take_en;
  degree_t                                            take_degree;
  slot_t                                              take_slot;
  logic                                               take_hit;

  // Stage 2 of the previous event, which writes its stream at the end of
  // this cycle
  logic                                               update_valid_r;
  core_id_t                                           update_core_r;
  slot_t                                              update_slot_r;
  logic                                               update_hit_r;
  page_t                                              update_page_r;
  index_t                                             update_index_r;
  part_t                                              update_part_r;
  degree_t                                            update_degree_r;
  distance_t                                          update_distance_r;

  // Pick the first queue with an event at or after the pointer
  always_comb begin
    take_any  = 1'b0;
    take_bank = '0;
    for (int step = NUM_BANKS - 1; step >= 0; step--) begin
      if (train_held_r[BANK_ID_WIDTH'(32'(take_ptr_r)+step)][0]) begin
        take_any  = 1'b1;
        take_bank = BANK_ID_WIDTH'(32'(take_ptr_r) + step);
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      train_pop[b] = take_any && take_bank == bank_id_t'(b);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_ptr_r <= '0;
    end else if (take_any) begin
      take_ptr_r <= take_bank + 1'b1;
    end
  end

  assign take_event  = train_r[take_bank][0];
  assign take_page   = take_event.addr[LINE_ADDR_WIDTH-1:INDEX_BITS];
  assign take_part   = i_core_part[take_event.core];
  assign take_en     = i_ctrl[take_part].en;
  assign take_degree = i_ctrl[take_part].degree;

  // Match the page against the core's streams as they stand after the
  // stream update of this cycle. Only the page, valid and age of that update
  // are forwarded, and they come straight from its registers.
  always_comb begin
    logic [PF_STREAMS_PER_CORE-1:0] used;
    logic [PF_STREAMS_PER_CORE-1:0] hit;
    slot_t older;
    logic same_core;

    same_core = update_valid_r && update_core_r == take_event.core;
    older     = same_core ? ~update_slot_r : older_r[take_event.core];
    for (int k = 0; k < PF_STREAMS_PER_CORE; k++) begin
      if (same_core && update_slot_r == slot_t'(k)) begin
        used[k] = 1'b1;
        hit[k]  = update_page_r == take_page;
      end else begin
        used[k] = streams_r[take_event.core][k].valid;
        hit[k]  = used[k] && streams_r[take_event.core][k].page == take_page;
      end
    end

    // Choose the covering stream, else an unused one, else the older
    take_hit = hit != '0;
    if (hit[0]) begin
      take_slot = 1'b0;
    end else if (hit[1]) begin
      take_slot = 1'b1;
    end else if (!used[0]) begin
      take_slot = 1'b0;
    end else if (!used[1]) begin
      take_slot = 1'b1;
    end else begin
      take_slot = older;
    end
  end

  // Sample the partition's controls and distance as the event is taken. In
  // the cycle a write reaches i_ctrl its distance is taken from it, so that
  // every field of the write applies from that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      update_valid_r    <= 1'b0;
      update_core_r     <= '0;
      update_slot_r     <= '0;
      update_hit_r      <= 1'b0;
      update_page_r     <= '0;
      update_index_r    <= '0;
      update_part_r     <= '0;
      update_degree_r   <= '0;
      update_distance_r <= '0;
    end else begin
      update_valid_r    <= take_any && take_en;
      update_core_r     <= take_event.core;
      update_slot_r     <= take_slot;
      update_hit_r      <= take_hit;
      update_page_r     <= take_page;
      update_index_r    <= take_event.addr[INDEX_BITS-1:0];
      update_part_r     <= take_part;
      update_degree_r   <= take_degree;
      update_distance_r <= i_ctrl_write[take_part] ? i_ctrl[take_part].distance :
          distance_r[take_part];
    end
  end

  // ---------------------------------------------------------------------
  // Stream update stage

  stream_t stream_old;
  stream_t stream_new;
  stream_t stream_store;
  logic    confirm_up;
  logic    confirm_down;
  pos_t    ask_start;
  pos_t    ask_count;
  pos_t    room_dist;
  pos_t    room_page;
  pos_t    degree;
  logic    page_stop;

  assign stream_old = streams_r[update_core_r][update_slot_r];

  // Apply the event to its stream
  always_comb begin
    pos_t index;
    pos_t last;

    index        = to_pos(update_index_r);
    last         = to_pos(stream_old.last);
    stream_new   = stream_old;
    confirm_up   = 1'b0;
    confirm_down = 1'b0;

    if (!update_hit_r) begin
      stream_new = '{
          valid: 1'b1,
          page: update_page_r,
          last: update_index_r,
          down: 1'b0,
          confirmed: 1'b0,
          next: '0
      };
    end else if (!stream_old.confirmed) begin
      confirm_up = index == last + POS_ONE;
      confirm_down = index == last - POS_ONE;
      stream_new.last = update_index_r;
      if (confirm_up || confirm_down) begin
        stream_new.confirmed = 1'b1;
        stream_new.down      = confirm_down;
        stream_new.next      = confirm_down ? index - POS_ONE : index + POS_ONE;
      end
    end else if (stream_old.down ? index <= last : index >= last) begin
      stream_new.last = update_index_r;
    end
  end

  // Bound the lines asked for by the degree, the distance and the page end
  always_comb begin
    pos_t last;
    pos_t distance;

    last     = to_pos(stream_new.last);
    distance = pos_t'({2'b00, update_distance_r});
    degree   = pos_t'({5'b00000, update_degree_r});
    if (degree > DEGREE_MAX) begin
      degree = DEGREE_MAX;
    end

    if (!stream_new.down) begin
      ask_start = stream_new.next <= last ? last + POS_ONE : stream_new.next;
      room_dist = last + distance - ask_start + POS_ONE;
      room_page = PAGE_LINES - ask_start;
    end else begin
      ask_start = stream_new.next >= last ? last - POS_ONE : stream_new.next;
      room_dist = ask_start - last + distance + POS_ONE;
      room_page = ask_start + POS_ONE;
    end

    ask_count = degree;
    if (room_dist < ask_count) begin
      ask_count = room_dist;
    end
    if (room_page < ask_count) begin
      ask_count = room_page;
    end
    if (ask_count < 0 || !stream_new.confirmed) begin
      ask_count = '0;
    end
    page_stop = stream_new.confirmed && room_page < degree && room_page < room_dist;
  end

  // Move the next line past the lines asked for
  always_comb begin
    stream_store = stream_new;
    if (stream_new.confirmed) begin
      stream_store.next = stream_new.down ? ask_start - ask_count : ask_start + ask_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      streams_r <= '0;
      older_r   <= '0;
    end else if (update_valid_r) begin
      streams_r[update_core_r][update_slot_r] <= stream_store;
      older_r[update_core_r] <= ~update_slot_r;
    end
  end

  // Spread the lines over the banks. Consecutive lines fall in different
  // banks, so each bank gets at most one line of an event.
  logic    [NUM_BANKS-1:0] line_ask;
  pf_req_t [NUM_BANKS-1:0] line_req;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_id_t step;
      index_t   index;

      step = stream_new.down ? ask_start[BANK_ID_WIDTH-1:0] - bank_id_t'(b)
                             : bank_id_t'(b) - ask_start[BANK_ID_WIDTH-1:0];
      index = stream_new.down ? ask_start[INDEX_BITS-1:0] - index_t'(step)
                              : ask_start[INDEX_BITS-1:0] + index_t'(step);
      line_ask[b] = update_valid_r && pos_t'({6'b000000, step}) < ask_count;
      line_req[b] = '{addr: {update_page_r, index}, part: update_part_r};
    end
  end

  // ---------------------------------------------------------------------
  // Prefetch queues

  pf_req_t [NUM_BANKS-1:0][PF_QUEUE_DEPTH-1:0] pf_r;
  pf_req_t [NUM_BANKS-1:0][PF_QUEUE_DEPTH-1:0] pf_nxt;
  logic    [NUM_BANKS-1:0][PF_QUEUE_DEPTH-1:0] pf_held_r;
  logic    [NUM_BANKS-1:0][PF_QUEUE_DEPTH-1:0] pf_held_nxt;
  logic    [NUM_BANKS-1:0]                     pf_push;
  logic    [NUM_BANKS-1:0]                     pf_pop;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      logic [PF_QUEUE_DEPTH-1:0] held;

      pf_push[b] = line_ask[b] && !pf_held_r[b][PF_QUEUE_DEPTH-1];
      pf_pop[b] = i_pf_take[b] && pf_held_r[b][0];

      // Shift out the head
      pf_nxt[b] = pf_r[b];
      held = pf_held_r[b];
      if (pf_pop[b]) begin
        for (int k = 0; k < PF_QUEUE_DEPTH - 1; k++) begin
          pf_nxt[b][k] = pf_r[b][k+1];
        end
        pf_nxt[b][PF_QUEUE_DEPTH-1] = '0;
        held = held >> 1;
      end

      // Append after the last held entry
      pf_held_nxt[b] = held;
      for (int k = 0; k < PF_QUEUE_DEPTH; k++) begin
        if (pf_push[b] && !held[k] && (k == 0 || held[k-1])) begin
          pf_nxt[b][k] = line_req[b];
          pf_held_nxt[b][k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pf_r      <= '0;
      pf_held_r <= '0;
    end else begin
      pf_r      <= pf_nxt;
      pf_held_r <= pf_held_nxt;
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_head
    assign o_pf_valid[b] = pf_held_r[b][0];
    assign o_pf[b]       = pf_r[b][0];
  end

  // ---------------------------------------------------------------------
  // Accuracy throttle

  distance_t [NUM_PARTS-1:0] distance_nxt;
  fills_t    [NUM_PARTS-1:0] fills_r;
  fills_t    [NUM_PARTS-1:0] fills_nxt;
  uses_t     [NUM_PARTS-1:0] uses_r;
  uses_t     [NUM_PARTS-1:0] uses_nxt;
  logic      [NUM_PARTS-1:0] window_end;
  logic      [NUM_PARTS-1:0] window_few;
  logic      [NUM_PARTS-1:0] window_many;

  // Count the events of the cycle in bank order, so that the fills after a
  // window's last one open the next window. Counts over the banks find the
  // use events ahead of that fill, which keeps the bank chain to three-bit
  // adders. A write clears the counts before its own cycle's events count.
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      fills_t                      fills;
      uses_t                       uses;
      event_count_t                fills_needed;
      event_count_t                fills_seen;
      event_count_t                uses_seen;
      event_count_t                uses_ahead;
      logic         [FILL_WIDTH:0] fill_sum;
      logic         [ USE_WIDTH:0] use_sum;
      logic         [ USE_WIDTH:0] window_uses;

      fills = i_ctrl_write[p] ? '0 : fills_r[p];
      uses  = i_ctrl_write[p] ? '0 : uses_r[p];

      // Find the fill that would end the window, counting in bank order
      fills_needed = event_count_t'(PF_WINDOW_FILLS - int'(fills));
      fills_seen   = '0;
      uses_seen    = '0;
      uses_ahead   = '0;
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (i_event_valid[b] && i_event[b].part == part_t'(p)) begin
          if (i_event[b].kind == PF_EV_FILL) begin
            fills_seen = fills_seen + 1'b1;
            if (fills_seen == fills_needed) begin
              uses_ahead = uses_seen;
            end
          end else if (i_event[b].kind == PF_EV_USE) begin
            uses_seen = uses_seen + 1'b1;
          end
        end
      end

      // Judge the window and open the next with the events after its end
      fill_sum       = {1'b0, fills} + (FILL_WIDTH + 1)'(fills_seen);
      window_uses    = {1'b0, uses} + (USE_WIDTH + 1)'(uses_ahead);
      window_end[p]  = fill_sum[FILL_WIDTH];
      window_few[p]  = window_end[p] && window_uses < (USE_WIDTH + 1)'(PF_WINDOW_LOW);
      window_many[p] = window_end[p] && window_uses >= (USE_WIDTH + 1)'(PF_WINDOW_HIGH);
      use_sum        = {1'b0, uses} + (USE_WIDTH + 1)'(uses_seen);
      if (window_end[p]) begin
        use_sum = (USE_WIDTH + 1)'(uses_seen - uses_ahead);
      end else if (use_sum > (USE_WIDTH + 1)'(PF_WINDOW_HIGH)) begin
        use_sum = (USE_WIDTH + 1)'(PF_WINDOW_HIGH);
      end

      // Count only under the throttle
      fills_nxt[p] = i_ctrl[p].adapt ? fill_sum[FILL_WIDTH-1:0] : '0;
      uses_nxt[p]  = i_ctrl[p].adapt ? use_sum[USE_WIDTH-1:0] : '0;
    end
  end

  // Halve or double the distance at the end of a window
  always_comb begin
    for (int p = 0; p < NUM_PARTS; p++) begin
      logic [PF_DISTANCE_WIDTH:0] doubled;

      doubled = {distance_r[p], 1'b0};
      distance_nxt[p] = distance_r[p];
      if (i_ctrl_write[p]) begin
        distance_nxt[p] = i_ctrl[p].distance;
      end else if (i_ctrl[p].adapt && window_few[p]) begin
        distance_nxt[p] = distance_r[p] > distance_t'(1) ? distance_r[p] >> 1 : distance_t'(1);
      end else if (i_ctrl[p].adapt && window_many[p]) begin
        distance_nxt[p] = doubled < {1'b0, i_ctrl[p].distance} ?
            doubled[PF_DISTANCE_WIDTH-1:0] : i_ctrl[p].distance;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      distance_r <= '0;
      fills_r    <= '0;
      uses_r     <= '0;
    end else begin
      distance_r <= distance_nxt;
      fills_r    <= fills_nxt;
      uses_r     <= uses_nxt;
    end
  end

  assign o_cur_distance = distance_r;

  // ---------------------------------------------------------------------
  // Assertions and cover points

`ifndef SYNTHESIS
  logic [NUM_BANKS-1:0] train_drop;
  logic [NUM_BANKS-1:0] pf_drop;
  logic [NUM_PARTS-1:0] distance_halved;
  logic [NUM_PARTS-1:0] distance_doubled;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      train_drop[b] = train_event[b] && !train_push[b];
      pf_drop[b]    = line_ask[b] && !pf_push[b];
    end
    for (int p = 0; p < NUM_PARTS; p++) begin
      distance_halved[p]  = window_end[p] && !i_ctrl_write[p] && distance_nxt[p] < distance_r[p];
      distance_doubled[p] = window_end[p] && !i_ctrl_write[p] && distance_nxt[p] > distance_r[p];
    end
  end

  c_pf_confirm_up :
  cover property (@(posedge i_clk) i_rst_n && update_valid_r && confirm_up);

  c_pf_confirm_down :
  cover property (@(posedge i_clk) i_rst_n && update_valid_r && confirm_down);

  c_pf_page_end :
  cover property (@(posedge i_clk) i_rst_n && update_valid_r && page_stop);

  c_pf_train_drop :
  cover property (@(posedge i_clk) i_rst_n && train_drop != '0);

  c_pf_queue_drop :
  cover property (@(posedge i_clk) i_rst_n && pf_drop != '0);

  c_pf_distance_halved :
  cover property (@(posedge i_clk) i_rst_n && distance_halved != '0);

  c_pf_distance_doubled :
  cover property (@(posedge i_clk) i_rst_n && distance_doubled != '0);

  // Track the farthest line each stream asked for since it took its page
  logic [NUM_CORES-1:0][PF_STREAMS_PER_CORE-1:0] asked_any_r;
  pos_t [NUM_CORES-1:0][PF_STREAMS_PER_CORE-1:0] asked_edge_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      asked_any_r <= '0;
    end else if (update_valid_r) begin
      if (!update_hit_r) begin
        asked_any_r[update_core_r][update_slot_r] <= 1'b0;
      end
      if (ask_count != '0) begin
        asked_any_r[update_core_r][update_slot_r] <= 1'b1;
        asked_edge_r[update_core_r][update_slot_r] <=
            stream_new.down ? ask_start - ask_count + POS_ONE : ask_start + ask_count - POS_ONE;
      end
    end
  end

  a_no_line_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      update_valid_r && update_hit_r && ask_count != '0 &&
          asked_any_r[update_core_r][update_slot_r] |->
          (stream_new.down ? ask_start < asked_edge_r[update_core_r][update_slot_r]
                           : ask_start > asked_edge_r[update_core_r][update_slot_r]))
  else
    $error(
        "stream %0d of core %0d asked for line %0d again", update_slot_r, update_core_r, ask_start
    );

  a_lines_in_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ask_count != '0 |-> ask_start >= 0 && ask_start < PAGE_LINES &&
          (stream_new.down ? ask_start - ask_count + POS_ONE >= 0
                           : ask_start + ask_count - POS_ONE < PAGE_LINES))
  else $error("lines asked past the page end");

  for (genvar c = 0; c < NUM_CORES; c++) begin : g_core_check
    a_one_stream_per_page :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(streams_r[c][0].valid && streams_r[c][1].valid &&
          streams_r[c][0].page == streams_r[c][1].page))
    else $error("two streams of core %0d cover one page", c);
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    a_train_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (train_held_r[b] & (train_held_r[b] + 1'b1)) == '0)
    else $error("training queue %0d holds entries out of order", b);

    a_pf_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (pf_held_r[b] & (pf_held_r[b] + 1'b1)) == '0)
    else $error("prefetch queue %0d holds entries out of order", b);

    a_take_has_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pf_take[b] |-> o_pf_valid[b])
    else $error("bank %0d took from an empty prefetch queue", b);
  end

  // The distance in use lags a write of PF_CTRLp by a cycle
  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_part_check
    a_distance_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_ctrl[p].en && i_ctrl[p].adapt && !i_ctrl_write[p] |->
            distance_r[p] >= distance_t'(1) && distance_r[p] <= i_ctrl[p].distance)
    else
      $error(
          "distance in use %0d of partition %0d outside 1 to %0d",
          distance_r[p],
          p,
          i_ctrl[p].distance
      );
  end
`endif

  // The slot logic is written for two streams per core
  if (PF_STREAMS_PER_CORE != 2) begin : g_streams_check
    $error("gw_prefetch is built for two streams per core");
  end

endmodule
