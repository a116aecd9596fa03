// Prefetcher reference model

localparam int PAGE_LINES = 64;
localparam int PAGE_WIDTH = LINE_ADDR_WIDTH - 6;

typedef logic [PAGE_WIDTH-1:0] page_t;

typedef struct {
  bit     valid;
  page_t  page;
  int     last;
  int     dir;
  bit     confirmed;
  int     next;
  longint stamp;
} stream_t;

// Expected queue entry. Where the tag of a line is open to two readings,
// lenient accepts alt_part as well.
typedef struct {
  line_addr_t addr;
  part_t      part;
  part_t      alt_part;
  bit         lenient;
} expect_t;

function automatic line_addr_t line_of(page_t page, int index);
  return {page, 6'(index)};
endfunction

function automatic int bank_of(line_addr_t addr);
  return int'(addr[1:0]);
endfunction

class pf_model;
  pf_ctrl_t ctrl      [NUM_PARTS];
  part_t    core_part [NUM_CORES];
  stream_t  streams   [NUM_CORES] [PF_STREAMS_PER_CORE];
  longint   uses_made;

  // Throttle of each partition
  int       cur       [NUM_PARTS];
  int       fills     [NUM_PARTS];
  int       uses      [NUM_PARTS];
  int       cur_changes[NUM_PARTS][$];
  int       halvings  [NUM_PARTS];
  int       doublings [NUM_PARTS];

  // Queue entries still to be taken, and lines asked for by the last event
  expect_t  expected  [NUM_BANKS] [$];
  int       asked     [$];
  int       dropped;
  bit       lenient_tag;
  bit       no_drop;

  // Events behind last that asked for lines, kept across resets
  longint   behind_asks;

  function new();
    behind_asks = 0;
    reset();
  endfunction

  function void reset();
    uses_made = 0;
    dropped = 0;
    asked.delete();
    for (int p = 0; p < NUM_PARTS; p++) begin
      ctrl[p] = '0;
      cur[p] = 0;
      fills[p] = 0;
      uses[p] = 0;
      halvings[p] = 0;
      doublings[p] = 0;
      cur_changes[p].delete();
    end
    for (int c = 0; c < NUM_CORES; c++) begin
      core_part[c] = '0;
      for (int s = 0; s < PF_STREAMS_PER_CORE; s++) streams[c][s] = '{default: 0};
    end
    for (int b = 0; b < NUM_BANKS; b++) expected[b].delete();
  endfunction

  function void set_cur(int p, int value);
    if (value != cur[p]) cur_changes[p].push_back(value);
    cur[p] = value;
  endfunction

  function void write_ctrl(int p, pf_ctrl_t value);
    ctrl[p] = value;
    set_cur(p, int'(value.distance));
    fills[p] = 0;
    uses[p]  = 0;
  endfunction

  // Throttle counts of one event
  function void count(pf_event_t ev);
    int p;
    p = int'(ev.part);
    if (!ctrl[p].adapt) return;
    if (ev.kind == PF_EV_USE) uses[p]++;
    if (ev.kind != PF_EV_FILL) return;
    fills[p]++;
    if (fills[p] < PF_WINDOW_FILLS) return;
    if (uses[p] < PF_WINDOW_LOW) begin
      set_cur(p, cur[p] / 2 < 1 ? 1 : cur[p] / 2);
      halvings[p]++;
    end else if (uses[p] >= PF_WINDOW_HIGH) begin
      set_cur(p, cur[p] * 2 > int'(ctrl[p].distance) ? int'(ctrl[p].distance) : cur[p] * 2);
      doublings[p]++;
    end
    fills[p] = 0;
    uses[p]  = 0;
  endfunction

  // Put one asked line in its bank's queue unless four wait there
  function void ask(page_t page, int index, part_t part, part_t event_part);
    expect_t entry;
    int b;
    entry.addr = line_of(page, index);
    entry.part = part;
    entry.alt_part = event_part;
    entry.lenient = lenient_tag;
    b = bank_of(entry.addr);
    asked.push_back(index);
    if (expected[b].size() >= PF_QUEUE_DEPTH && !no_drop) dropped++;
    else expected[b].push_back(entry);
  endfunction

  // Training by one event, in the order the prefetcher takes events
  function void train(pf_event_t ev);
    int c, p, s, index;
    bit behind;
    page_t page;
    asked.delete();
    if (ev.kind == PF_EV_FILL) return;
    c = int'(ev.core);
    p = int'(core_part[c]);
    if (!ctrl[p].en) return;
    page  = ev.addr[LINE_ADDR_WIDTH-1:6];
    index = int'(ev.addr[5:0]);

    // Find the stream of the page
    s = -1;
    for (int k = 0; k < PF_STREAMS_PER_CORE; k++) begin
      if (streams[c][k].valid && streams[c][k].page == page) s = k;
    end

    // Replace an unused stream, else the older one
    if (s < 0) begin
      s = 0;
      for (int k = PF_STREAMS_PER_CORE - 1; k >= 0; k--) begin
        if (!streams[c][k].valid) s = k;
      end
      if (streams[c][0].valid && streams[c][1].valid) begin
        s = streams[c][0].stamp < streams[c][1].stamp ? 0 : 1;
      end
      streams[c][s] = '{valid: 1, page: page, last: index, dir: 1, confirmed: 0, next: 0,
                        stamp: ++uses_made};
      return;
    end
    streams[c][s].stamp = ++uses_made;

    // Confirm, or move last unless the event is behind it
    behind = streams[c][s].confirmed && (index - streams[c][s].last) * streams[c][s].dir < 0;
    if (!streams[c][s].confirmed) begin
      if (index == streams[c][s].last + 1 || index == streams[c][s].last - 1) begin
        streams[c][s].confirmed = 1;
        streams[c][s].dir = index - streams[c][s].last;
        streams[c][s].next = index + streams[c][s].dir;
      end
      streams[c][s].last = index;
    end else if ((index - streams[c][s].last) * streams[c][s].dir >= 0) begin
      streams[c][s].last = index;
    end
    if (!streams[c][s].confirmed) return;

    // Ask for lines ahead of last
    if ((streams[c][s].next - streams[c][s].last) * streams[c][s].dir <= 0) begin
      streams[c][s].next = streams[c][s].last + streams[c][s].dir;
    end
    for (int k = 0; k < int'(ctrl[p].degree); k++) begin
      int line;
      line = streams[c][s].next;
      if (line < 0 || line >= PAGE_LINES) break;
      if ((line - streams[c][s].last) * streams[c][s].dir > cur[p]) break;
      ask(page, line, part_t'(p), ev.part);
      streams[c][s].next = line + streams[c][s].dir;
    end
    if (behind && asked.size() != 0) behind_asks++;
  endfunction

  function int pending();
    int n;
    n = 0;
    for (int b = 0; b < NUM_BANKS; b++) n += expected[b].size();
    return n;
  endfunction

  function int cur_pending();
    int n;
    n = 0;
    for (int p = 0; p < NUM_PARTS; p++) n += cur_changes[p].size();
    return n;
  endfunction
endclass
