// Prefetch checks

typedef class gw_tb_model;
typedef class gw_tb_apb;

// Registers of the prefetcher and of the counters checked beside it
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_CTRL = 12'h180;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_FILLS = 12'h360;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_USEFUL = 12'h380;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_MISS = 12'h320;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_IRQ_STATUS = 12'h010;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_OVERFLOW = 12'h43C;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_MEM_READ_LO = 12'h41C;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_CORE_PART = 12'h020;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_IO_PART = 12'h024;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_MNT_CTRL = 12'h200;
localparam logic [APB_ADDR_WIDTH-1:0] PF_REG_MNT_STATUS = 12'h220;
localparam int PF_IRQ_MEM_READ = 4;
localparam int PF_IRQ_MNT_DONE = 8;

// Numbers of the interface specification, Prefetching
localparam int PF_PAGE_LINES = 64;
localparam int PF_TB_STREAMS = 2;
localparam int PF_TB_WINDOW = 256;
localparam int PF_TB_LOW = 64;
localparam int PF_TB_HIGH = 192;

// Counter kinds
localparam int PF_K_MISS = 0;
localparam int PF_K_FILLS = 1;
localparam int PF_K_USEFUL = 2;
localparam int PF_KINDS = 3;

// PF_CTRLp fields
function automatic logic [APB_DATA_WIDTH-1:0] pf_ctrl_word(bit en, bit adapt, int degree, int distance);
  return {18'b0, 6'(distance), 1'b0, 3'(degree), 2'b0, adapt, en};
endfunction

function automatic bit pf_ctrl_ok(logic [APB_DATA_WIDTH-1:0] value);
  int degree, distance;
  degree = int'(value[6:4]);
  distance = int'(value[13:8]);
  return !value[0] || (degree >= 1 && degree <= 4 && distance >= 1 && distance <= 32);
endfunction

function automatic string pf_ctrl_name(logic [APB_DATA_WIDTH-1:0] value);
  return $sformatf("EN %0d ADAPT %0d DEGREE %0d DISTANCE %0d", value[0], value[1], value[6:4], value[13:8]);
endfunction

function automatic logic [27:0] pf_page_of(line_addr_t a);
  return a[LINE_ADDR_WIDTH-1:6];
endfunction

function automatic int pf_index_of(line_addr_t a);
  return int'(a[5:0]);
endfunction

// Streams of the specification, fed with the training events a directed
// case expects, in order. Each event returns the lines it asks for.
class gw_tb_pf_streams;
  typedef struct {
    bit used;
    logic [27:0] page;
    int last;
    int dir;
    bit confirmed;
    int next;
    longint stamp;
  } stream_t;

  stream_t s[NUM_CORES][PF_TB_STREAMS];
  longint stamp;
  int degree[NUM_PARTS];
  int distance[NUM_PARTS];
  int part_of[NUM_CORES];

  function new();
    foreach (s[c, k]) s[c][k].used = 0;
    foreach (degree[p]) begin
      degree[p] = 1;
      distance[p] = 1;
    end
    foreach (part_of[c]) part_of[c] = 0;
  endfunction

  function void set_ctrl(int part, int deg, int reach);
    degree[part] = deg;
    distance[part] = reach;
  endfunction

  function void event_at(int core, line_addr_t a, ref line_addr_t asked[$]);
    logic [27:0] page;
    int i, k, part;
    page = pf_page_of(a);
    i = pf_index_of(a);
    part = part_of[core];
    asked.delete();

    // Find the stream of the page, or replace the older one
    k = -1;
    for (int n = 0; n < PF_TB_STREAMS; n++) if (s[core][n].used && s[core][n].page == page) k = n;
    if (k < 0) begin
      k = 0;
      for (int n = 0; n < PF_TB_STREAMS; n++)
        if (!s[core][n].used) begin
          k = n;
          break;
        end else if (s[core][n].stamp < s[core][k].stamp) k = n;
      if (s[core][k].used && !s[core][0].used) k = 0;
      s[core][k].used = 1;
      s[core][k].page = page;
      s[core][k].last = i;
      s[core][k].confirmed = 0;
      s[core][k].dir = 0;
      s[core][k].next = i;
    end else if (!s[core][k].confirmed) begin
      if (i == s[core][k].last + 1 || i == s[core][k].last - 1) begin
        s[core][k].dir = i > s[core][k].last ? 1 : -1;
        s[core][k].confirmed = 1;
        s[core][k].next = i + s[core][k].dir;
      end
      s[core][k].last = i;
    end else if ((s[core][k].dir > 0 && i >= s[core][k].last) || (s[core][k].dir < 0 && i <= s[core][k].last))
      s[core][k].last = i;
    stamp++;
    s[core][k].stamp = stamp;
    if (!s[core][k].confirmed) return;

    // Ask from next onwards, within the distance and the page
    if (s[core][k].dir > 0 && s[core][k].next <= s[core][k].last) s[core][k].next = s[core][k].last + 1;
    if (s[core][k].dir < 0 && s[core][k].next >= s[core][k].last) s[core][k].next = s[core][k].last - 1;
    while (asked.size() < degree[part] && s[core][k].next >= 0 && s[core][k].next < PF_PAGE_LINES
           && (s[core][k].next - s[core][k].last) * s[core][k].dir <= distance[part]) begin
      line_addr_t x;
      x = a;
      x[5:0] = 6'(s[core][k].next);
      asked.push_back(x);
      s[core][k].next += s[core][k].dir;
    end
  endfunction
endclass

// Port monitor, PF_CTRL register model and counter bookkeeping
class gw_tb_pf;
  gw_tb_model model;

  // One memory read as the ports showed it
  typedef struct {
    line_addr_t addr;
    longint ar;
    longint done;
    bit err;
    bit by_core;
    bit by_io;
    bit by_load;
    bit pf;
    bit [NUM_PARTS-1:0] miss_parts;
    bit [NUM_PARTS-1:0] pf_parts;
    bit used;
    bit reread;
    longint use_cycle;
  } pf_read_t;

  // A core read granted from the L2 without a read of its line, on a line
  // that a prefetch may have installed
  typedef struct {
    line_addr_t addr;
    longint lo;
    longint hi;
    bit [NUM_PARTS-1:0] parts;
    bit sure;
  } pf_use_t;

  typedef struct {
    bit open;
    line_addr_t addr;
    int op;
    longint sent;
  } pf_core_req_t;

  typedef struct {
    line_addr_t first;
    int count;
    longint start;
  } pf_burst_t;

  typedef struct {
    longint cycle;
    logic [APB_DATA_WIDTH-1:0] value;
  } pf_reg_write_t;

  typedef struct {
    line_addr_t addr;
    longint cycle;
    bit pf;
  } pf_error_t;

  // One outcome of a unit for the counters: increments and their partitions
  typedef struct {
    int d[PF_KINDS];
    bit [NUM_PARTS-1:0] parts;
  } pf_option_t;

  // Memory reads by serial, and the latest serials of each line
  pf_read_t reads[int];
  int read_serial;
  int line_reads[line_addr_t][$];
  int open_reads;
  longint last_ar;
  pf_use_t uses[$];

  // Core requests by core and transaction, and read requests per page
  pf_core_req_t reqs[NUM_CORES][1 << CORE_TXN_WIDTH];
  int core_reads_open[line_addr_t];
  bit dn_second[NUM_CORES];
  logic [63:0] page_reqs[NUM_CORES][logic [27:0]];

  // I/O bursts by id, in the order of their responses
  pf_burst_t io_rd[int][$];
  pf_burst_t io_wr[int][$];
  int io_lines[line_addr_t];
  int io_write_lines[line_addr_t];

  // Partition registers as written
  pf_reg_write_t core_part_log[$];
  pf_reg_write_t io_part_log[$];
  bit [NUM_PARTS-1:0] parts_ever[NUM_CORES];

  // Maintenance commands and the Load range
  logic [APB_DATA_WIDTH-1:0] mnt_regs[4];
  bit mnt_open;
  bit load_open;
  line_addr_t load_first;
  line_addr_t load_last;

  // PF_CTRLp as taken, and the distances it may have in use
  logic [APB_DATA_WIDTH-1:0] ctrl[NUM_PARTS];
  longint ctrl_cycle[NUM_PARTS];
  int fills_since_ctrl[NUM_PARTS];
  bit [NUM_PARTS-1:0] en_ever;
  int dmax[NUM_PARTS];
  longint ctrl_taken;
  longint ctrl_refused;

  // Prefetched bit per line: 1 set, 2 possibly set
  byte pf_bit[line_addr_t];
  bit [NUM_PARTS-1:0] pf_line_parts[line_addr_t];

  // Lines whose possible prefetch met a read error, with the cycle of its
  // last beat; the next grant of the line needs a memory read after it
  longint err_lines[line_addr_t];
  longint last_ar_of[line_addr_t];

  // Last clear of each counter register, and the MEM_READ events since its
  // status bit was last cleared
  longint cleared[PF_KINDS][NUM_PARTS];
  longint mem_read_clear;
  pf_error_t mem_read_errors[$];

  // Counts
  longint unexplained;
  longint prefetch_reads;
  longint ambiguous_reads;
  longint prefetch_errors;
  longint first_uses;
  longint counter_checks;

  function new(gw_tb_model model);
    this.model = model;
    reset(0);
  endfunction

  function void reset(longint cycle);
    reads.delete();
    line_reads.delete();
    open_reads = 0;
    last_ar = cycle;
    uses.delete();
    foreach (reqs[c, t]) reqs[c][t].open = 0;
    core_reads_open.delete();
    foreach (dn_second[c]) dn_second[c] = 0;
    foreach (page_reqs[c]) page_reqs[c].delete();
    io_rd.delete();
    io_wr.delete();
    io_lines.delete();
    io_write_lines.delete();
    core_part_log.delete();
    io_part_log.delete();
    begin
      pf_reg_write_t w;
      w.cycle = cycle;
      w.value = '0;
      core_part_log.push_back(w);
      io_part_log.push_back(w);
    end
    foreach (parts_ever[c]) parts_ever[c] = 1;
    foreach (mnt_regs[i]) mnt_regs[i] = '0;
    mnt_open = 0;
    load_open = 0;
    foreach (ctrl[p]) begin
      ctrl[p] = '0;
      ctrl_cycle[p] = cycle;
      fills_since_ctrl[p] = 0;
      dmax[p] = 0;
    end
    en_ever = '0;
    pf_bit.delete();
    pf_line_parts.delete();
    err_lines.delete();
    last_ar_of.delete();
    foreach (cleared[k, p]) cleared[k][p] = cycle;
    mem_read_clear = cycle;
    mem_read_errors.delete();
  endfunction

  function bit enabled();
    return en_ever != '0;
  endfunction

  // Partition register values that work admitted between two cycles can
  // have taken, with a margin for the three cycles a write takes to apply
  function bit [NUM_PARTS-1:0] parts_in(ref pf_reg_write_t log[$], input int field, longint from,
                                        longint till);
    bit [NUM_PARTS-1:0] m;
    int base;
    m = '0;
    base = 0;
    foreach (log[i]) if (log[i].cycle < from - 4) base = i;
    for (int i = base; i < log.size(); i++)
      if (i == base || log[i].cycle <= till) m[log[i].value[4*field+:3]] = 1'b1;
    return m;
  endfunction

  // Partitions whose prefetch of a line the requests seen so far allow: a
  // stream of core c in the line's page needs two of its read requests at
  // adjacent indices to be confirmed, and then asks only for lines ahead of
  // the index of a later request in its direction, within the distance
  function bit stream_allows(logic [63:0] m, int j, int reach);
    int top, bottom;
    top = -1;
    for (int k = 0; k < PF_PAGE_LINES - 1; k++)
      if (m[k] && m[k+1]) begin
        top = k + 1;
        break;
      end
    if (top >= 0)
      for (int l = (j - reach > top ? j - reach : top); l < j; l++) if (l >= 0 && m[l]) return 1;
    bottom = -1;
    for (int k = PF_PAGE_LINES - 1; k > 0; k--)
      if (m[k] && m[k-1]) begin
        bottom = k - 1;
        break;
      end
    if (bottom >= 0)
      for (int l = j + 1; l <= (j + reach < bottom ? j + reach : bottom); l++) if (m[l]) return 1;
    return 0;
  endfunction

  function bit [NUM_PARTS-1:0] prefetch_parts(line_addr_t a);
    bit [NUM_PARTS-1:0] parts;
    logic [27:0] page;
    page = pf_page_of(a);
    parts = '0;
    if (en_ever == '0) return parts;
    for (int c = 0; c < NUM_CORES; c++) begin
      bit [NUM_PARTS-1:0] cand;
      if (!page_reqs[c].exists(page)) continue;
      cand = parts_ever[c] & en_ever;
      for (int p = 0; p < NUM_PARTS; p++)
        if (cand[p] && !parts[p] && stream_allows(page_reqs[c][page], pf_index_of(a), dmax[p])) parts[p] = 1'b1;
    end
    return parts;
  endfunction

  // A read address handshake: classify the read, and fail a read that
  // nothing explains
  function int read_start(line_addr_t a, int port);
    pf_read_t r;
    int serial;
    r.addr = a;
    r.ar = model.cycle;
    r.done = -1;
    r.err = 0;
    r.by_core = core_reads_open.exists(a);
    r.by_io = io_lines.exists(a);
    r.by_load = load_open && a >= load_first && a <= load_last;
    r.miss_parts = '0;
    if (r.by_core)
      foreach (reqs[c, t])
        if (reqs[c][t].open && reqs[c][t].addr == a)
          r.miss_parts |= parts_in(core_part_log, c, reqs[c][t].sent, model.cycle);
    if (r.by_io) begin
      longint since;
      since = model.cycle;
      foreach (io_rd[id]) foreach (io_rd[id][i]) if (covers(io_rd[id][i], a) && io_rd[id][i].start < since) since = io_rd[id][i].start;
      foreach (io_wr[id]) foreach (io_wr[id][i]) if (covers(io_wr[id][i], a) && io_wr[id][i].start < since) since = io_wr[id][i].start;
      r.miss_parts |= parts_in(io_part_log, 0, since, model.cycle);
    end
    r.pf_parts = prefetch_parts(a);
    r.pf = r.pf_parts != '0;
    r.used = 0;
    r.reread = 0;
    r.use_cycle = -1;
    if (r.pf && !(r.by_core || r.by_io || r.by_load)) prefetch_reads++;
    else if (r.pf) ambiguous_reads++;
    if (!(r.by_core || r.by_io || r.by_load || r.pf)) begin
      unexplained++;
      model.fail($sformatf("memory port %0d: read of line 0x%0h that no open core request, I/O burst or Load asks for and no prefetch may fetch%s",
                           port, a, en_ever == '0 ? " (prefetching has been off since reset)" :
                           $sformatf(" (prefetching on for partitions 0x%02h)", en_ever)));
    end
    serial = read_serial++;
    if (serial % 4096 == 4095) prune();
    reads[serial] = r;
    line_reads[a].push_back(serial);
    if (line_reads[a].size() > 4) void'(line_reads[a].pop_front());
    open_reads++;
    last_ar = model.cycle;
    last_ar_of[a] = model.cycle;
    return serial;
  endfunction

  // Drop reads and uses that every counter register was cleared after
  function void prune();
    longint c_min;
    int old[$];
    c_min = cleared[0][0];
    foreach (cleared[k, p]) if (cleared[k][p] < c_min) c_min = cleared[k][p];
    foreach (reads[s])
      if (reads[s].done >= 0 && !(reads[s].by_core && !reads[s].used)
          && (reads[s].done > reads[s].use_cycle ? reads[s].done : reads[s].use_cycle) + 24 < c_min)
        old.push_back(s);
    foreach (old[i]) reads.delete(old[i]);
    while (uses.size() > 0 && uses[0].hi < c_min) void'(uses.pop_front());
  endfunction

  // The last beat of a read
  function void read_end(int serial, bit err);
    line_addr_t a;
    if (!reads.exists(serial)) return;
    a = reads[serial].addr;
    reads[serial].done = model.cycle;
    reads[serial].err = err;
    open_reads--;
    if (err) begin
      pf_error_t e;
      pf_bit.delete(a);
      e.addr = a;
      e.cycle = model.cycle;
      e.pf = reads[serial].pf;
      mem_read_errors.push_back(e);
      if (reads[serial].pf) begin
        err_lines[a] = model.cycle;
        prefetch_errors++;
      end
      return;
    end
    err_lines.delete(a);
    if (reads[serial].pf) begin
      for (int p = 0; p < NUM_PARTS; p++) if (reads[serial].pf_parts[p]) fills_since_ctrl[p]++;
      pf_bit[a] = (reads[serial].by_core || reads[serial].by_io || reads[serial].by_load) ? 2 : 1;
      pf_line_parts[a] = reads[serial].pf_parts;
    end else pf_bit.delete(a);
  endfunction

  // Whether a read error must be answered by an error grant or SLVERR, and
  // whether it may also be a prefetch's, which nothing answers
  function bit error_owed(int serial);
    if (!reads.exists(serial)) return 1;
    return !reads[serial].pf || reads[serial].by_core || reads[serial].by_io || reads[serial].by_load;
  endfunction

  function bit error_maybe_prefetch(int serial);
    return reads.exists(serial) && reads[serial].pf;
  endfunction

  // A data grant without the error flag: the line cannot have come from a
  // prefetch that met a read error
  function void grant_data(int core, line_addr_t a);
    if (!err_lines.exists(a)) return;
    if (last_ar_of.exists(a) && last_ar_of[a] > err_lines[a]) begin
      err_lines.delete(a);
      return;
    end
    model.fail($sformatf("core %0d: line 0x%0h granted from the L2 with no memory read since its prefetch met a read error at cycle %0d (nothing may be installed)",
                         core, a, err_lines[a]));
    err_lines.delete(a);
  endfunction

  function bit covers(pf_burst_t b, line_addr_t a);
    return a >= b.first && a < b.first + line_addr_t'(b.count);
  endfunction

  function pf_burst_t burst_of(logic [PA_WIDTH-1:0] addr, logic [7:0] len, logic [2:0] size,
                               logic [1:0] burst);
    pf_burst_t b;
    longint unsigned bytes, start, last;
    bytes = longint'(len + 1) << size;
    start = longint'(addr);
    if (burst == AXI_BURST_WRAP) start = (start / bytes) * bytes;
    else start = (start >> size) << size;
    last = start + bytes - 1;
    b.first = line_addr_t'(start >> LINE_OFFSET_BITS);
    b.count = int'((last >> LINE_OFFSET_BITS) - (start >> LINE_OFFSET_BITS)) + 1;
    if (b.count > 64) b.count = 64;
    b.start = model.cycle;
    return b;
  endfunction

  function void burst_open(pf_burst_t b, bit write);
    for (int i = 0; i < b.count; i++) begin
      line_addr_t a;
      a = b.first + line_addr_t'(i);
      if (!io_lines.exists(a)) io_lines[a] = 0;
      io_lines[a]++;
      if (write) begin
        if (!io_write_lines.exists(a)) io_write_lines[a] = 0;
        io_write_lines[a]++;

        // The write can clear the prefetched bit, and a stash write can
        // install the line without a memory read
        if (pf_bit.exists(a)) pf_bit[a] = 2;
        err_lines.delete(a);
      end
    end
  endfunction

  function void count_down(ref int counts[line_addr_t], input line_addr_t a);
    if (!counts.exists(a)) return;
    counts[a] = counts[a] - 1;
    if (counts[a] <= 0) counts.delete(a);
  endfunction

  function void burst_close(pf_burst_t b, bit write);
    for (int i = 0; i < b.count; i++) begin
      line_addr_t a;
      a = b.first + line_addr_t'(i);
      count_down(io_lines, a);
      if (write) count_down(io_write_lines, a);
    end
  endfunction

  // A core read request granted
  function void core_granted(int core, int txn, bit err);
    pf_core_req_t q;
    line_addr_t a;
    int in_window[$];
    q = reqs[core][txn];
    reqs[core][txn].open = 0;
    a = q.addr;
    count_down(core_reads_open, a);
    if (line_reads.exists(a))
      foreach (line_reads[a][i])
        if (reads.exists(line_reads[a][i]) && reads[line_reads[a][i]].ar >= q.sent) in_window.push_back(line_reads[a][i]);
    if (in_window.size() == 0) begin
      if (pf_bit.exists(a)) begin
        pf_use_t u;
        u.addr = a;
        u.lo = q.sent;
        u.hi = model.cycle + 8;
        u.parts = pf_line_parts.exists(a) ? pf_line_parts[a] : '1;
        u.sure = pf_bit[a] == 1 && !err && !io_write_lines.exists(a) && !mnt_open;
        uses.push_back(u);
        if (u.sure) first_uses++;
      end
    end else begin
      int last;
      last = in_window[$];
      if (in_window.size() > 1 || err) foreach (in_window[i]) reads[in_window[i]].reread = 1;
      if (!reads[last].used) begin
        reads[last].used = 1;
        reads[last].use_cycle = model.cycle;
      end
    end
    pf_bit.delete(a);
  endfunction

  // Watch the ports once per cycle, right after the edge
  function void sample();
    sample_cores();
    sample_io();
    sample_apb();
  endfunction

  function void sample_cores();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (core_vif[c].req_valid === 1'b1) begin
        req_msg_t m;
        m = core_vif[c].req;
        if (m.op == REQ_READ_SHARED || m.op == REQ_READ_UNIQUE || m.op == REQ_UPGRADE) begin
          int t;
          logic [27:0] page;
          t = int'(m.txn);
          if (reqs[c][t].open) count_down(core_reads_open, reqs[c][t].addr);
          reqs[c][t].open = 1;
          reqs[c][t].addr = m.addr;
          reqs[c][t].op = int'(m.op);
          reqs[c][t].sent = model.cycle;
          if (!core_reads_open.exists(m.addr)) core_reads_open[m.addr] = 0;
          core_reads_open[m.addr]++;
          page = pf_page_of(m.addr);
          if (!page_reqs[c].exists(page)) page_reqs[c][page] = '0;
          page_reqs[c][page][pf_index_of(m.addr)] = 1'b1;
        end
      end
      if (core_vif[c].rspdn_valid === 1'b1) begin
        rspdn_msg_t m;
        m = core_vif[c].rspdn;
        if (dn_second[c]) dn_second[c] = 0;
        else begin
          if (is_data_rspdn(m.hdr.op)) dn_second[c] = 1;
          if (m.hdr.op != RSPDN_WB_ACK && reqs[c][int'(m.hdr.txn)].open) core_granted(c, int'(m.hdr.txn), m.hdr.err);
        end
      end
    end
  endfunction

  function void sample_io();
    if (io_vif.arvalid === 1'b1 && io_vif.arready === 1'b1) begin
      pf_burst_t b;
      b = burst_of(io_vif.araddr, io_vif.arlen, io_vif.arsize, io_vif.arburst);
      io_rd[int'(io_vif.arid)].push_back(b);
      burst_open(b, 0);
    end
    if (io_vif.awvalid === 1'b1 && io_vif.awready === 1'b1) begin
      pf_burst_t b;
      b = burst_of(io_vif.awaddr, io_vif.awlen, io_vif.awsize, io_vif.awburst);
      io_wr[int'(io_vif.awid)].push_back(b);
      burst_open(b, 1);
    end
    if (io_vif.rvalid === 1'b1 && io_vif.rready === 1'b1 && io_vif.rlast === 1'b1
        && io_rd.exists(int'(io_vif.rid)) && io_rd[int'(io_vif.rid)].size() > 0)
      burst_close(io_rd[int'(io_vif.rid)].pop_front(), 0);
    if (io_vif.bvalid === 1'b1 && io_vif.bready === 1'b1 && io_wr.exists(int'(io_vif.bid))
        && io_wr[int'(io_vif.bid)].size() > 0)
      burst_close(io_wr[int'(io_vif.bid)].pop_front(), 1);
  endfunction

  function void sample_apb();
    logic [APB_ADDR_WIDTH-1:0] addr;
    logic [APB_DATA_WIDTH-1:0] v;
    if (apb_vif.psel !== 1'b1 || apb_vif.penable !== 1'b1 || apb_vif.pready !== 1'b1) return;
    addr = apb_vif.paddr;

    // Reads that show a maintenance command ended
    if (apb_vif.pwrite !== 1'b1) begin
      if (apb_vif.pslverr === 1'b1) return;
      v = apb_vif.prdata;
      if ((addr == PF_REG_MNT_STATUS && !v[0]) || (addr == PF_REG_IRQ_STATUS && v[PF_IRQ_MNT_DONE])) begin
        mnt_open = 0;
        load_open = 0;
      end
      return;
    end
    v = apb_vif.pwdata;
    if (addr >= PF_REG_CTRL && addr < PF_REG_CTRL + 12'(4 * NUM_PARTS) && addr[1:0] == 2'b00) begin
      int p;
      p = int'(addr[4:2]);
      if (apb_vif.pslverr === 1'b1) begin
        ctrl_refused++;
        return;
      end
      ctrl_taken++;
      ctrl[p] = v & 32'h0000_3F73;
      ctrl_cycle[p] = model.cycle;
      fills_since_ctrl[p] = 0;
      if (v[0]) begin
        en_ever[p] = 1'b1;
        if (int'(v[13:8]) > dmax[p]) dmax[p] = int'(v[13:8]);
      end
      `GW_TB_NOTE(model, $sformatf("pf: PF_CTRL%0d written, %s", p, pf_ctrl_name(v)));
      return;
    end
    if (apb_vif.pslverr === 1'b1 || apb_vif.pstrb !== 4'hF) return;
    for (int k = 0; k < PF_KINDS; k++) begin
      logic [APB_ADDR_WIDTH-1:0] base;
      base = k == PF_K_MISS ? PF_REG_MISS : k == PF_K_FILLS ? PF_REG_FILLS : PF_REG_USEFUL;
      if (addr >= base && addr < base + 12'(4 * NUM_PARTS)) cleared[k][int'(addr[4:2])] = model.cycle;
    end
    case (addr)
      PF_REG_CORE_PART: begin
        pf_reg_write_t w;
        w.cycle = model.cycle;
        w.value = v;
        core_part_log.push_back(w);
        for (int c = 0; c < NUM_CORES; c++) parts_ever[c][v[4*c+:3]] = 1'b1;
      end
      PF_REG_IO_PART: begin
        pf_reg_write_t w;
        w.cycle = model.cycle;
        w.value = v;
        io_part_log.push_back(w);
      end
      PF_REG_IRQ_STATUS:
      if (v[PF_IRQ_MEM_READ]) begin
        pf_error_t keep[$];

        // Keep the errors of the last cycles, which the L2 can log after
        // the clear
        mem_read_clear = model.cycle;
        foreach (mem_read_errors[i]) if (mem_read_errors[i].cycle > model.cycle - 64) keep.push_back(mem_read_errors[i]);
        mem_read_errors = keep;
      end
      12'h204, 12'h208, 12'h20C, 12'h210: mnt_regs[(int'(addr) - 'h204) / 4] = v;
      PF_REG_MNT_CTRL:
      if (v[31]) mnt_started(v);
      default: ;
    endcase
  endfunction

  // A maintenance command can clear the prefetched bit of every line it
  // reaches, and a Load reads lines of its range
  function void mnt_started(logic [APB_DATA_WIDTH-1:0] v);
    line_addr_t first, last;
    first = {mnt_regs[1][7:0], mnt_regs[0][31:6]};
    last = {mnt_regs[3][7:0], mnt_regs[2][31:6]};
    mnt_open = 1;
    load_open = 0;
    foreach (pf_bit[a]) if (v[5:4] != 2'd0 || (a >= first && a <= last)) pf_bit[a] = 2;
    if (v[2:0] == 3'd4 && v[5:4] == 2'd0) begin
      load_open = 1;
      load_first = first;
      load_last = last;
    end
  endfunction

  // Values CUR_DISTANCE can reach from DISTANCE by halving and doubling
  function bit cur_reachable(int distance, int cur);
    bit seen[int];
    int todo[$];
    todo.push_back(distance);
    while (todo.size() > 0) begin
      int x;
      x = todo.pop_front();
      if (seen.exists(x)) continue;
      seen[x] = 1;
      todo.push_back(x / 2 > 1 ? x / 2 : 1);
      todo.push_back(2 * x < distance ? 2 * x : distance);
    end
    return seen.exists(cur);
  endfunction

  // The value PF_CTRLp must read: the fields as taken, reserved bits zero,
  // and CUR_DISTANCE at DISTANCE until a window of ADAPT can have ended
  function bit ctrl_read_ok(int p, logic [APB_DATA_WIDTH-1:0] seen, output string expected);
    int distance, cur;
    distance = int'(ctrl[p][13:8]);
    cur = int'(seen[21:16]);
    expected = $sformatf("0x%08h", ctrl[p] | (32'(distance) << 16));
    if ((seen & ~32'h003F_0000) !== ctrl[p]) return 0;
    if (cur == distance) return 1;
    if (!ctrl[p][1] || fills_since_ctrl[p] < PF_TB_WINDOW) return 0;
    expected = {expected, " or a CUR_DISTANCE that halving and doubling reach from DISTANCE"};
    return cur_reachable(distance, cur);
  endfunction

  // Write PF_CTRLp and check PSLVERR against the refusal rule and the value
  // read back
  task automatic ctrl_write(gw_tb_apb apb, int p, logic [APB_DATA_WIDTH-1:0] value, output bit taken,
                            input string why = "");
    logic [APB_DATA_WIDTH-1:0] rdata, previous;
    logic [APB_ADDR_WIDTH-1:0] addr;
    bit ready, slverr, expect_ok;
    string what;
    addr = PF_REG_CTRL + 12'(4 * p);
    expect_ok = pf_ctrl_ok(value);
    apb.transfer(0, addr, '0, previous, ready, slverr);
    apb.transfer(1, addr, value, rdata, ready, slverr);
    taken = ready && !slverr;
    if (!ready) model.fail($sformatf("APB write of PF_CTRL%0d: no PREADY", p));
    else if (slverr == expect_ok)
      model.fail($sformatf("PF_CTRL%0d write of 0x%08h (%s) %s, expected %s%s", p, value, pf_ctrl_name(value),
                           slverr ? "refused" : "taken", expect_ok ? "taken" : "PSLVERR",
                           why == "" ? "" : {", ", why}));
    // Pass a named string to the waiting task. The coverage build's simulator
    // frees a string expression passed to a task that waits on the clock.
    what = why == "" ? "after a write" : why;
    ctrl_check(apb, p, what);
    if (slverr) begin
      apb.transfer(0, addr, '0, rdata, ready, slverr);
      if (rdata[15:0] !== previous[15:0])
        model.fail($sformatf("PF_CTRL%0d reads 0x%08h after a refused write of 0x%08h over 0x%08h", p, rdata,
                             value, previous));
    end
  endtask

  task automatic ctrl_check(gw_tb_apb apb, int p, string what);
    logic [APB_DATA_WIDTH-1:0] rdata;
    bit ready, slverr;
    string expected;

    // Let the monitor take the last write first
    @(posedge apb_vif.clk);
    @(posedge apb_vif.clk);
    apb.transfer(0, PF_REG_CTRL + 12'(4 * p), '0, rdata, ready, slverr);
    if (!ready || slverr) model.fail($sformatf("PF_CTRL%0d read failed (%s)", p, what));
    else if (!ctrl_read_ok(p, rdata, expected))
      model.fail($sformatf("PF_CTRL%0d reads 0x%08h, expected %s (%s)", p, rdata, expected, what));
  endtask

  // Clear every counter the checks compare, with nothing in flight, so
  // that the sums of two counters can be checked
  task automatic counters_clear(gw_tb_apb apb);
    logic [APB_DATA_WIDTH-1:0] rdata;
    bit ready, slverr;
    wait_quiet(100);
    for (int k = 0; k < PF_KINDS; k++)
      for (int p = 0; p < NUM_PARTS; p++) begin
        apb.transfer(1, counter_reg(k, p), 32'h0, rdata, ready, slverr);
        if (!ready || slverr) model.fail($sformatf("clearing %s failed", counter_name(k, p)));
      end
  endtask

  function logic [APB_ADDR_WIDTH-1:0] counter_reg(int k, int p);
    logic [APB_ADDR_WIDTH-1:0] base;
    base = k == PF_K_MISS ? PF_REG_MISS : k == PF_K_FILLS ? PF_REG_FILLS : PF_REG_USEFUL;
    return base + 12'(4 * p);
  endfunction

  function string counter_name(int k, int p);
    return $sformatf("%s%0d", k == PF_K_MISS ? "MISS_COUNT" : k == PF_K_FILLS ? "PF_FILLS" : "PF_USEFUL", p);
  endfunction

  // Outcomes of a read for the counters: a miss of the requester, a fill
  // of the prefetch (with the first use of a core request that waited for
  // it), or nothing for a Load or a prefetch that met an error
  function void read_options(pf_read_t r, ref pf_option_t opts[$]);
    pf_option_t o;
    opts.delete();
    if (r.by_core || r.by_io) begin
      o.d = '{1, 0, 0};
      o.parts = r.miss_parts;
      opts.push_back(o);
    end
    if (r.pf && !r.err) begin
      o.parts = r.pf_parts;
      if (r.used) begin
        o.d = '{0, 1, 1};
        opts.push_back(o);
      end
      if (!(r.by_core && r.used) || r.reread) begin
        o.d = '{0, 1, 0};
        opts.push_back(o);
      end
    end
    if ((r.pf && r.err) || r.by_load) begin
      o.d = '{0, 0, 0};
      o.parts = '0;
      opts.push_back(o);
    end
  endfunction

  function void use_options(pf_use_t u, ref pf_option_t opts[$]);
    pf_option_t o;
    opts.delete();
    o.d = '{0, 0, 1};
    o.parts = u.parts;
    opts.push_back(o);
    if (!u.sure) begin
      o.d = '{0, 0, 0};
      o.parts = '0;
      opts.push_back(o);
    end
  endfunction

  // Bounds of a weighted sum of one partition's counters (part < 0: all
  // partitions) over a unit's options, where a unit that straddles a clear
  // may or may not be counted
  function void option_bounds(ref pf_option_t opts[$], input int part, int w[PF_KINDS], bit straddles[PF_KINDS],
                              output int lo, output int hi);
    lo = 1 << 30;
    hi = -(1 << 30);
    foreach (opts[i]) begin
      int v[$];
      int base;
      bit mine, others;
      mine = part < 0 || opts[i].parts[part];
      others = part >= 0 && (opts[i].parts & ~(NUM_PARTS'(1) << part)) != '0;
      base = 0;
      if (mine) for (int k = 0; k < PF_KINDS; k++) base += w[k] * opts[i].d[k];
      v.push_back(base);
      if (others) v.push_back(0);
      for (int k = 0; k < PF_KINDS; k++)
        if (mine && straddles[k] && w[k] * opts[i].d[k] != 0) begin
          int n;
          n = v.size();
          for (int j = 0; j < n; j++) v.push_back(v[j] - w[k] * opts[i].d[k]);
        end
      foreach (v[j]) begin
        if (v[j] < lo) lo = v[j];
        if (v[j] > hi) hi = v[j];
      end
    end
    if (opts.size() == 0) begin
      lo = 0;
      hi = 0;
    end
  endfunction

  // Check a weighted sum of counters against the units the ports showed.
  // Returns 0 when the windows of the registers involved differ so much
  // that a unit may lie in one and not the other.
  function bit form_check(string what, string form, int part, int w[PF_KINDS], longint seen);
    longint lo, hi, c_min, c_max;
    bit straddles[PF_KINDS];
    int n_units, kinds;
    kinds = 0;
    foreach (w[k]) if (w[k] != 0) kinds++;
    c_min = -1;
    c_max = -1;
    for (int k = 0; k < PF_KINDS; k++)
      if (w[k] != 0)
        for (int p = 0; p < NUM_PARTS; p++)
          if (part < 0 || p == part) begin
            if (c_min < 0 || cleared[k][p] < c_min) c_min = cleared[k][p];
            if (cleared[k][p] > c_max) c_max = cleared[k][p];
          end
    lo = 0;
    hi = 0;
    n_units = 0;
    foreach (reads[s]) begin
      pf_option_t opts[$];
      longint u_lo, u_hi;
      int a, b;
      u_lo = reads[s].ar - 48;
      u_hi = (reads[s].done > reads[s].use_cycle ? reads[s].done : reads[s].use_cycle) + 24;
      if (u_hi <= c_min) continue;
      read_options(reads[s], opts);
      foreach (straddles[k]) straddles[k] = 0;
      if (u_lo <= c_max) begin
        if (c_min != c_max && kinds > 1) return 0;
        for (int k = 0; k < PF_KINDS; k++) straddles[k] = w[k] != 0;
      end
      option_bounds(opts, part, w, straddles, a, b);
      lo += a;
      hi += b;
      n_units++;
    end
    foreach (uses[i]) begin
      pf_option_t opts[$];
      int a, b;
      if (uses[i].hi <= c_min) continue;
      use_options(uses[i], opts);
      foreach (straddles[k]) straddles[k] = 0;
      if (uses[i].lo <= c_max) begin
        if (c_min != c_max && kinds > 1) return 0;
        for (int k = 0; k < PF_KINDS; k++) straddles[k] = w[k] != 0;
      end
      option_bounds(opts, part, w, straddles, a, b);
      lo += a;
      hi += b;
      n_units++;
    end
    if (seen < lo || seen > hi)
      model.fail($sformatf("%s: %s reads %0d, the ports allow %0d to %0d (%0d reads and first uses since its clear)",
                           what, form, seen, lo, hi, n_units));
    else if (lo != hi || seen != 0)
      `GW_TB_NOTE(model, $sformatf("pf: %s: %s %0d within %0d to %0d", what, form, seen, lo, hi));
    return 1;
  endfunction

  // Wait until no memory read is open and none has started for a while, so
  // that queued prefetches have been issued and filled
  task automatic wait_quiet(int quiet = 200, int limit = 100000);
    longint t0;
    t0 = model.cycle;
    while (model.cycle - t0 < limit && (open_reads > 0 || model.cycle - last_ar < quiet))
      @(posedge apb_vif.clk);
    if (open_reads > 0 || model.cycle - last_ar < quiet)
      model.fail($sformatf("prefetch checks: memory reads still starting %0d cycles after the traffic drained", limit));
  endtask

  // The counter check a test calls at its end, once its traffic has drained
  task automatic counters_check(gw_tb_apb apb, string what);
    logic [APB_DATA_WIDTH-1:0] v[PF_KINDS][NUM_PARTS];
    bit ready, slverr;
    int w[PF_KINDS];
    string s;
    wait_quiet();
    foreach (reqs[c, t])
      if (reqs[c][t].open)
        model.fail($sformatf("%s: counters checked while core %0d still waits for line 0x%0h", what, c, reqs[c][t].addr));
    for (int k = 0; k < PF_KINDS; k++)
      for (int p = 0; p < NUM_PARTS; p++) begin
        apb.transfer(0, counter_reg(k, p), '0, v[k][p], ready, slverr);
        if (!ready || slverr) model.fail($sformatf("%s: read of %s failed", what, counter_name(k, p)));
      end
    counter_checks++;

    // Each register, then the sums that tie a read's outcomes together
    for (int p = 0; p < NUM_PARTS; p++) begin
      for (int k = 0; k < PF_KINDS; k++) begin
        w = '{0, 0, 0};
        w[k] = 1;
        void'(form_check(what, counter_name(k, p), p, w, longint'(v[k][p])));
      end
      w = '{1, 1, 0};
      if (!form_check(what, $sformatf("MISS_COUNT%0d + PF_FILLS%0d", p, p), p, w, longint'(v[0][p]) + longint'(v[1][p])))
        $display("pf: %s: MISS_COUNT%0d + PF_FILLS%0d not checked, the two were cleared apart with reads in between", what, p, p);
      w = '{0, 1, -1};
      if (!form_check(what, $sformatf("PF_FILLS%0d - PF_USEFUL%0d", p, p), p, w, longint'(v[1][p]) - longint'(v[2][p])))
        $display("pf: %s: PF_FILLS%0d - PF_USEFUL%0d not checked, the two were cleared apart with reads in between", what, p, p);
    end
    begin
      longint total[PF_KINDS];
      foreach (total[k]) begin
        total[k] = 0;
        for (int p = 0; p < NUM_PARTS; p++) total[k] += longint'(v[k][p]);
      end
      w = '{1, 1, 0};
      if (!form_check(what, "the sum of MISS_COUNT and PF_FILLS", -1, w, total[0] + total[1]))
        $display("pf: %s: sum of all MISS_COUNT and PF_FILLS not checked, their clears lie apart with reads in between", what);
      w = '{0, 1, -1};
      if (!form_check(what, "the sum of PF_FILLS less PF_USEFUL", -1, w, total[1] - total[2]))
        $display("pf: %s: sum of PF_FILLS less PF_USEFUL not checked, their clears lie apart with reads in between", what);
    end
    s = "";
    for (int p = 0; p < NUM_PARTS; p++)
      if (v[0][p] != 0 || v[1][p] != 0 || v[2][p] != 0)
        s = {s, $sformatf(" partition %0d: MISS_COUNT %0d, PF_FILLS %0d, PF_USEFUL %0d;", p, v[0][p], v[1][p], v[2][p])};
    $display("tb: [%0d] %s: counters%s", model.cycle, what, s == "" ? " all zero" : s);
    $display("tb: %s: memory reads as prefetches only %0d, as demand or prefetch %0d, prefetch read errors %0d, sure first uses %0d",
             what, prefetch_reads, ambiguous_reads, prefetch_errors, first_uses);
    for (int p = 0; p < NUM_PARTS; p++) ctrl_check(apb, p, what);
    mem_read_check(apb, what);
  endtask

  // A memory read error that may be a prefetch's is answered by no grant, so
  // it must be logged: MEM_READ set, the first error's line in the log and
  // ERR_OVERFLOW set once a second error came
  task automatic mem_read_check(gw_tb_apb apb, string what);
    logic [APB_DATA_WIDTH-1:0] status, over, lo, hi;
    bit ready, slverr, any_pf, clean;
    line_addr_t logged;
    int late;
    any_pf = 0;
    late = 0;
    foreach (mem_read_errors[i]) begin
      if (mem_read_errors[i].pf) any_pf = 1;
      if (mem_read_errors[i].cycle > mem_read_clear + 64) late++;
    end
    if (!any_pf) return;
    apb.transfer(0, PF_REG_IRQ_STATUS, '0, status, ready, slverr);
    apb.transfer(0, PF_REG_OVERFLOW, '0, over, ready, slverr);
    apb.transfer(0, PF_REG_MEM_READ_LO, '0, lo, ready, slverr);
    apb.transfer(0, PF_REG_MEM_READ_LO + 12'h4, '0, hi, ready, slverr);
    logged = {hi[7:0], lo[31:6]};
    clean = late == mem_read_errors.size();
    if (late > 0 && !status[PF_IRQ_MEM_READ])
      model.fail($sformatf("%s: %0d memory read errors, some of a prefetch, and IRQ_STATUS 0x%08h has MEM_READ clear",
                           what, mem_read_errors.size(), status));
    if (late > 1 && !over[PF_IRQ_MEM_READ])
      model.fail($sformatf("%s: %0d memory read errors since MEM_READ was cleared and ERR_OVERFLOW 0x%08h has bit 4 clear",
                           what, mem_read_errors.size(), over));
    if (clean && mem_read_errors.size() == 1 && over[PF_IRQ_MEM_READ])
      model.fail($sformatf("%s: one memory read error since MEM_READ was cleared and ERR_OVERFLOW 0x%08h has bit 4 set",
                           what, over));
    if (late > 0) begin
      bit found;
      found = 0;
      foreach (mem_read_errors[i])
        if (mem_read_errors[i].addr == logged && (!clean || mem_read_errors[i].cycle <= mem_read_errors[0].cycle + 16))
          found = 1;
      if (!found)
        model.fail($sformatf("%s: ERR_MEM_READ holds line 0x%0h, expected the first memory read error since the clear, line 0x%0h",
                             what, logged, mem_read_errors[0].addr));
    end
  endtask

  function void summary();
    $display("pf: PF_CTRL writes taken %0d, refused %0d, memory reads only a prefetch can explain %0d, reads a prefetch or a request can explain %0d, prefetch read errors %0d, sure first uses %0d, counter checks %0d",
             ctrl_taken, ctrl_refused, prefetch_reads, ambiguous_reads, prefetch_errors, first_uses, counter_checks);
  endfunction
endclass
