// AXI4 I/O master, reference memory and checks

typedef logic [IO_DATA_WIDTH-1:0] gw_io_data_t;
typedef logic [IO_STRB_WIDTH-1:0] gw_io_strb_t;
typedef logic [LINE_WIDTH/8-1:0] gw_io_line_strb_t;
typedef logic [LINE_WIDTH-1:0] gw_io_line_t;

localparam int GW_IO_BUS_BYTES = IO_DATA_WIDTH / 8;
localparam int GW_IO_LINE_BYTES = LINE_WIDTH / 8;
localparam longint unsigned GW_IO_PAGE_BYTES = 4096;

function automatic line_addr_t gw_io_line_of(longint unsigned a);
  return line_addr_t'(a >> LINE_OFFSET_BITS);
endfunction

// One AXI burst with its expected line operations
class gw_tb_io_burst;
  int serial;
  bit write;
  logic [IO_ID_WIDTH-1:0] id;
  longint unsigned addr;
  int len;
  int size;
  logic [1:0] kind;
  bit lock;
  logic [3:0] cache;
  logic [2:0] prot;
  logic [IO_USER_WIDTH-1:0] user;
  gw_io_data_t data[$];
  gw_io_strb_t strb[$];

  // Lines in the order first touched, pieces and strobes per line
  line_addr_t lines[$];
  int pieces[line_addr_t];
  gw_io_line_strb_t mask[line_addr_t];
  gw_io_line_strb_t first_mask[line_addr_t];
  logic [7:0] bytes[longint unsigned];

  // Progress
  bit accepted;
  bit answered;
  longint accept_cycle;
  longint answer_cycle;
  int beats_seen;
  bit w_done;
  int ops_done[line_addr_t];
  gw_io_line_strb_t done_mask[line_addr_t];
  logic [7:0] snap[longint unsigned];

  // Cycle of the last W beat of each piece of a line
  longint piece_end[line_addr_t][$];

  function int beat_bytes();
    return 1 << size;
  endfunction

  function bit is_fixed();
    return kind == AXI_BURST_FIXED;
  endfunction

  // Address of beat n by the AXI rules
  function longint unsigned beat_addr(int n);
    longint unsigned nb;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned lower;
    longint unsigned a;
    nb = longint'(beat_bytes());
    aligned = addr & ~(nb - 1);
    if (n == 0 || kind == AXI_BURST_FIXED) return addr;
    a = aligned + longint'(n) * nb;
    if (kind == AXI_BURST_WRAP) begin
      total = nb * longint'(len + 1);
      lower = addr & ~(total - 1);
      if (a >= lower + total) a -= total;
    end
    return a;
  endfunction

  // Last byte address of beat n
  function longint unsigned beat_end(int n);
    longint unsigned nb;
    nb = longint'(beat_bytes());
    return (beat_addr(n) & ~(nb - 1)) + nb - 1;
  endfunction

  // Fill the line layout from the address and strobes
  function void build();
    line_addr_t prev;
    bit have_prev;
    lines.delete();
    pieces.delete();
    mask.delete();
    first_mask.delete();
    bytes.delete();
    have_prev = 0;
    if (is_fixed()) return;
    for (int n = 0; n <= len; n++) begin
      longint unsigned lo;
      longint unsigned hi;
      line_addr_t l;
      lo = beat_addr(n);
      hi = beat_end(n);
      l  = gw_io_line_of(lo);
      if (!have_prev || l != prev) begin
        if (!pieces.exists(l)) begin
          pieces[l] = 0;
          mask[l] = '0;
          first_mask[l] = '0;
          lines.push_back(l);
        end
        pieces[l]++;
      end
      prev = l;
      have_prev = 1;
      if (write)
        for (longint unsigned a = lo; a <= hi; a++) begin
          int lane;
          int offset;
          lane   = int'(a % GW_IO_BUS_BYTES);
          offset = int'(a % GW_IO_LINE_BYTES);
          if (strb[n][lane]) begin
            mask[l][offset] = 1'b1;
            if (pieces[l] == 1) first_mask[l][offset] = 1'b1;
            bytes[a] = data[n][lane*8+:8];
          end
        end
    end
  endfunction

  function bit complete();
    foreach (lines[i]) if (ops_done[lines[i]] < pieces[lines[i]]) return 0;
    return 1;
  endfunction

  function string describe();
    string k;
    k = kind == AXI_BURST_FIXED ? "FIXED" : kind == AXI_BURST_WRAP ? "WRAP" : "INCR";
    return $sformatf(
        "%s #%0d id %0d addr 0x%0h len %0d size %0d %s%s%s",
        write ? "write" : "read",
        serial,
        id,
        addr,
        len,
        size,
        k,
        lock ? " excl" : "",
        user[IO_USER_WIDTH-1] ? $sformatf(" stash to core %0d", user[IO_USER_WIDTH-2:0]) : ""
    );
  endfunction

  // Note the last beat of a piece
  function void beat_taken(int n, longint cycle);
    line_addr_t l;
    if (is_fixed()) return;
    l = gw_io_line_of(beat_addr(n));
    if (n == len || gw_io_line_of(beat_addr(n + 1)) != l) piece_end[l].push_back(cycle);
  endfunction
endclass

// Byte memory by the specification, and the checks of every response
class gw_tb_io_ref;
  longint cycle;
  int errors;
  int max_errors = 30;
  logic [7:0] mem[longint unsigned];
  bit bad_read[line_addr_t];
  bit bad_write[line_addr_t];
  gw_tb_io_burst writes_open[$];
  gw_tb_io_burst recent[$];
  int read_ops_allowed[line_addr_t];

  // Counts
  longint beats_checked;
  longint race_bytes;
  longint read_ops;
  longint write_ops_full;
  longint write_ops_part;
  longint write_ops_merged;
  longint rd_slverr;
  longint wr_slverr;

  virtual function void fail(string what);
    errors++;
    if (errors <= max_errors) $error("[%0d] io ref: %s", cycle, what);
  endfunction

  // Contents of a byte never written
  virtual function logic [7:0] init_byte(longint unsigned a);
    logic [31:0] h;
    h = a[31:0] * 32'h9e37_79b1 ^ {a[39:32], 24'h5a_c3_96};
    return h[31:24] ^ h[7:0];
  endfunction

  function logic [7:0] byte_of(longint unsigned a);
    return mem.exists(a) ? mem[a] : init_byte(a);
  endfunction

  function gw_io_line_t line_of(line_addr_t l);
    gw_io_line_t d;
    for (int i = 0; i < GW_IO_LINE_BYTES; i++) d[i*8+:8] = byte_of({l, 6'(i)});
    return d;
  endfunction

  // Drop everything in flight and take the memory as it stands
  virtual function void restart();
    writes_open.delete();
    recent.delete();
    read_ops_allowed.delete();
  endfunction

  virtual function void accept_read(gw_tb_io_burst b);
    b.accepted = 1;
    b.accept_cycle = cycle;
    if (b.is_fixed()) return;
    for (int n = 0; n <= b.len; n++)
    for (longint unsigned a = b.beat_addr(n); a <= b.beat_end(n); a++) b.snap[a] = byte_of(a);
    foreach (b.lines[i]) begin
      if (!read_ops_allowed.exists(b.lines[i])) read_ops_allowed[b.lines[i]] = 0;
      read_ops_allowed[b.lines[i]] += b.pieces[b.lines[i]];
    end
  endfunction

  virtual function void accept_write(gw_tb_io_burst b);
    b.accepted = 1;
    b.accept_cycle = cycle;
    foreach (b.lines[i]) begin
      b.ops_done[b.lines[i]]  = 0;
      b.done_mask[b.lines[i]] = '0;
    end
    writes_open.push_back(b);
    recent.push_back(b);
  endfunction

  // A byte value that a write in flight during the read could have left
  function bit seen_by_race(longint unsigned a, logic [7:0] seen, longint since);
    foreach (recent[i]) begin
      gw_tb_io_burst w;
      w = recent[i];
      if (w.answered && w.answer_cycle < since) continue;
      if (w.accept_cycle > cycle) continue;
      if (bad_write.exists(gw_io_line_of(a))) continue;
      if (w.bytes.exists(a) && w.bytes[a] === seen) return 1;
    end
    return 0;
  endfunction

  virtual function void check_r_beat(gw_tb_io_burst b, int n, gw_io_data_t data, logic [1:0] resp);
    logic [1:0] expected;
    line_addr_t l;
    l = gw_io_line_of(b.beat_addr(n));
    expected = AXI_RESP_OKAY;
    if (b.is_fixed() || bad_read.exists(l)) expected = AXI_RESP_SLVERR;
    if (resp !== expected) begin
      fail($sformatf("%s beat %0d: RRESP %0d, expected %0d", b.describe(), n, resp, expected));
      return;
    end
    if (expected != AXI_RESP_OKAY) begin
      rd_slverr++;
      return;
    end
    beats_checked++;
    for (longint unsigned a = b.beat_addr(n); a <= b.beat_end(n); a++) begin
      logic [7:0] seen;
      seen = data[(a%GW_IO_BUS_BYTES)*8+:8];
      if (seen === b.snap[a]) continue;
      if (seen_by_race(a, seen, b.accept_cycle)) begin
        race_bytes++;
        continue;
      end
      fail($sformatf(
           "%s beat %0d: byte 0x%0h reads 0x%02h, expected 0x%02h",
           b.describe(),
           n,
           a,
           seen,
           b.snap[a]
           ));
      break;
    end
  endfunction

  // A line operation granted by a bank
  function void op_admitted(int bank, bank_op_e op, line_addr_t l);
    if (int'(l[BANK_ID_WIDTH-1:0]) != bank) fail($sformatf("line 0x%0h sent to bank %0d", l, bank));
    case (op)
      OP_IO_READ: begin
        read_ops++;
        if (!read_ops_allowed.exists(l) || read_ops_allowed[l] == 0)
          fail($sformatf("read line operation on line 0x%0h that no accepted read needs", l));
        else read_ops_allowed[l]--;
      end
      OP_IO_WRITE_FULL, OP_IO_WRITE_PART: begin
        bit found;
        found = 0;
        foreach (writes_open[i]) if (writes_open[i].pieces.exists(l)) found = 1;
        if (!found)
          fail($sformatf("write line operation on line 0x%0h that no accepted write needs", l));
      end
      default: fail($sformatf("bank %0d admitted op %0d, not an I/O operation", bank, op));
    endcase
  endfunction

  // A write line operation performed by a bank
  function void write_performed(int bank, bank_op_e op, line_addr_t l, gw_io_line_strb_t strb,
                                gw_io_line_t data, bit err, bit fetched);
    gw_tb_io_burst b;
    int k;
    int step;
    b = null;
    k = -1;
    foreach (writes_open[i])
    if (b == null && writes_open[i].pieces.exists(l))
      if (writes_open[i].ops_done[l] < writes_open[i].pieces[l]) begin
        b = writes_open[i];
        k = i;
      end
    if (b == null) begin
      fail($sformatf(
           "bank %0d performed a write of line 0x%0h that no open write burst needs", bank, l));
      return;
    end
    if (op == OP_IO_WRITE_FULL) write_ops_full++;
    else write_ops_part++;
    if (err != bad_write.exists(l))
      fail($sformatf("line 0x%0h: bank error flag %0d disagrees with the error table", l, err));

    // A failed operation that fetched nothing ends every piece of its line
    if (err && !fetched) begin
      b.ops_done[l] = b.pieces[l];
      return;
    end

    // Same-id writes in acceptance order
    for (int i = 0; i < k; i++)
    if (writes_open[i].id == b.id && !writes_open[i].complete())
      fail($sformatf(
           "line 0x%0h of %s performed before %s was", l, b.describe(), writes_open[i].describe()));

    // Full-line only with every strobe set
    if ((op == OP_IO_WRITE_FULL) != (strb == '1))
      fail($sformatf(
           "line 0x%0h of %s: op %s with strobes 0x%0h",
           l,
           b.describe(),
           op == OP_IO_WRITE_FULL ? "WRITE_FULL" : "WRITE_PART",
           strb
           ));

    // Strobes of the whole line or of one piece of it
    step = 0;
    if (strb == b.mask[l]) step = b.pieces[l];
    else if (b.pieces[l] > 1 && strb == b.first_mask[l]) step = 1;
    else if (b.pieces[l] > 1 && strb == (b.mask[l] ^ b.first_mask[l])) step = 1;
    if (step == 0) begin
      fail($sformatf(
           "line 0x%0h of %s: strobes 0x%0h, expected 0x%0h", l, b.describe(), strb, b.mask[l]));
      step = 1;
    end
    if (step > 1) write_ops_merged++;
    if ((strb & b.done_mask[l]) != '0)
      fail($sformatf(
           "line 0x%0h of %s: bytes 0x%0h written twice", l, b.describe(), strb & b.done_mask[l]));
    b.ops_done[l] += step;
    b.done_mask[l] |= strb;

    // Data on every strobed byte
    for (int i = 0; i < GW_IO_LINE_BYTES; i++)
    if (strb[i]) begin
      longint unsigned a;
      a = {l, 6'(i)};
      if (!b.bytes.exists(a) || data[i*8+:8] !== b.bytes[a]) begin
        fail($sformatf(
             "line 0x%0h of %s: byte 0x%0h written 0x%02h, expected 0x%02h",
             l,
             b.describe(),
             a,
             data[i*8+:8],
             b.bytes.exists(
                 a
             ) ? b.bytes[a] : 8'hxx
             ));
        break;
      end
    end
  endfunction

  virtual function void answer_write(gw_tb_io_burst b, logic [1:0] resp);
    logic [1:0] expected;
    expected = AXI_RESP_OKAY;
    if (b.is_fixed()) expected = AXI_RESP_SLVERR;
    foreach (b.lines[i]) if (bad_write.exists(b.lines[i])) expected = AXI_RESP_SLVERR;
    if (resp !== expected)
      fail($sformatf("%s: BRESP %0d, expected %0d", b.describe(), resp, expected));
    if (expected != AXI_RESP_OKAY) wr_slverr++;
    if (!b.complete())
      foreach (b.lines[i])
      if (b.ops_done[b.lines[i]] < b.pieces[b.lines[i]]) begin
        fail($sformatf("%s answered before line 0x%0h was performed", b.describe(), b.lines[i]));
        break;
      end

    // Commit the performed bytes
    foreach (b.bytes[a]) if (!bad_write.exists(gw_io_line_of(a))) mem[a] = b.bytes[a];
    b.answered = 1;
    b.answer_cycle = cycle;
    foreach (writes_open[i])
    if (writes_open[i] == b) begin
      writes_open.delete(i);
      break;
    end
  endfunction

  // Forget writes no read in flight can still see
  virtual function void prune(longint oldest_read);
    while (recent.size() > 0 && recent[0].answered && recent[0].answer_cycle < oldest_read)
    void'(recent.pop_front());
  endfunction
endclass

// AXI4 master with random timing, per-id ordering and burst checks
class gw_tb_io_master;
  virtual gw_tb_io_if vif;
  gw_tb_io_ref ref_model;

  // Stimulus settings
  longint unsigned region_base = 40'h00_0012_0000;
  int region_pages = 2;
  int region_bytes = 0;
  int id_count = 6;
  int valid_pct = 70;
  int rready_pct = 70;
  int bready_pct = 70;
  int fixed_pct = 6;
  int wrap_pct = 15;
  int wrap_inside_pct = 0;
  int stray_pct = 0;
  int narrow_pct = 30;
  int unaligned_pct = 30;
  int lock_pct = 5;
  int long_pct = 5;

  // Stash share of the writes, and the target or -1 for any core
  int stash_pct = 0;
  int stash_target = -1;
  bit hold_ar;
  bit hold_aw;
  bit hold_w;

  // Queues and outstanding bursts
  int serial;
  gw_tb_io_burst ar_q[$];
  gw_tb_io_burst aw_q[$];
  gw_tb_io_burst w_q[$];
  gw_tb_io_burst rd_open[int][$];
  gw_tb_io_burst wr_open[int][$];
  int rd_outstanding;
  int wr_outstanding;
  int wr_line_id[line_addr_t];
  int wr_line_count[line_addr_t];
  bit ar_shown;
  bit aw_shown;
  bit w_shown;
  int w_beat;

  // Counts
  longint reads_done;
  longint writes_done;
  longint rd_bytes;
  longint wr_bytes;
  longint first_cycle;
  longint last_cycle;
  longint last_progress;
  int max_rd_outstanding;
  int max_wr_outstanding;
  longint ar_held_full;
  longint aw_held_full;

  function new(virtual gw_tb_io_if vif, gw_tb_io_ref ref_model);
    this.vif = vif;
    this.ref_model = ref_model;
    first_cycle = -1;
  endfunction

  function void fail(string what);
    ref_model.fail($sformatf("master: %s", what));
  endfunction

  function bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && rd_outstanding == 0 &&
      wr_outstanding == 0;
  endfunction

  function int queued();
    return ar_q.size() + aw_q.size() + rd_outstanding + wr_outstanding;
  endfunction

  // Drop everything in flight, as the master does with the slave's reset
  function void reset();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    rd_open.delete();
    wr_open.delete();
    wr_line_id.delete();
    wr_line_count.delete();
    rd_outstanding = 0;
    wr_outstanding = 0;
    ar_shown = 0;
    aw_shown = 0;
    w_shown = 0;
    w_beat = 0;
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.awuser  <= '0;
  endfunction

  function void clear_counts();
    rd_bytes = 0;
    wr_bytes = 0;
    first_cycle = -1;
    last_cycle = 0;
  endfunction

  // Random payload of one beat
  function void fill_beat(gw_tb_io_burst b, int n, int strobe_mode);
    gw_io_data_t d;
    gw_io_strb_t s;
    for (int i = 0; i < IO_DATA_WIDTH / 32; i++) d[i*32+:32] = $urandom;

    // Mode 3 sets stray strobes outside the beat's lanes as well
    s = strobe_mode == 3 ? gw_io_strb_t'($urandom) : '0;
    for (longint unsigned a = b.beat_addr(n); a <= b.beat_end(n); a++) begin
      int lane;
      lane = int'(a % GW_IO_BUS_BYTES);
      case (strobe_mode)
        0, 3: s[lane] = 1'b1;
        1: s[lane] = $urandom_range(1);
        default: s[lane] = $urandom_range(7) == 0;
      endcase
    end
    b.data.push_back(d);
    b.strb.push_back(s);
  endfunction

  // Lines of a write may be shared only with open writes of the same id
  function bit write_conflicts(gw_tb_io_burst b);
    foreach (b.lines[i])
    if (wr_line_count.exists(
            b.lines[i]
        ) && wr_line_count[b.lines[i]] > 0 && wr_line_id[b.lines[i]] != int'(b.id))
      return 1;
    return 0;
  endfunction

  function gw_tb_io_burst make(bit write, logic [IO_ID_WIDTH-1:0] id, longint unsigned addr,
                               int len, int size, logic [1:0] kind, int strobe_mode = 0,
                               bit lock = 0);
    gw_tb_io_burst b;
    b = new();
    b.serial = serial++;
    b.write = write;
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.kind = kind;
    b.lock = lock;
    b.cache = 4'($urandom);
    b.prot = 3'($urandom);
    b.user = '0;
    if (write) for (int n = 0; n <= len; n++) fill_beat(b, n, strobe_mode);
    b.build();
    return b;
  endfunction

  // Mark a write as a stash to a core
  function void stash(gw_tb_io_burst b, int core);
    b.user = core < 0 ? '0 : {1'b1, 3'(core)};
  endfunction

  // Pick AWUSER of a random write. A plain write carries random target
  // bits, which the port must ignore.
  function void random_user(gw_tb_io_burst b);
    if (!b.write || stash_pct <= 0) return;
    if ($urandom_range(99) < stash_pct) stash(b, stash_target >= 0 ? stash_target : $urandom_range(NUM_CORES - 1));
    else b.user = {1'b0, 3'($urandom)};
  endfunction

  // Queue a burst; a write that would race an open write of another id is refused
  function bit push(gw_tb_io_burst b);
    if (b.write) begin
      if (write_conflicts(b)) return 0;
      foreach (b.lines[i]) begin
        if (!wr_line_count.exists(b.lines[i])) wr_line_count[b.lines[i]] = 0;
        wr_line_count[b.lines[i]]++;
        wr_line_id[b.lines[i]] = int'(b.id);
      end
      aw_q.push_back(b);
      w_q.push_back(b);
    end else ar_q.push_back(b);
    return 1;
  endfunction

  function logic [IO_ID_WIDTH-1:0] random_id();
    return IO_ID_WIDTH'($urandom_range(id_count - 1) * 37 + 3);
  endfunction

  function gw_tb_io_burst random_burst(bit write);
    gw_tb_io_burst b;
    int size;
    int len;
    int pick;
    int nb;
    int strobe_mode;
    longint unsigned addr;
    longint unsigned page_left;
    logic [1:0] kind;
    size = $urandom_range(99) < narrow_pct ? $urandom_range(3) : 4;
    nb = 1 << size;
    pick = $urandom_range(99);
    kind = pick < fixed_pct ? AXI_BURST_FIXED : pick < fixed_pct + wrap_pct ? AXI_BURST_WRAP :
        AXI_BURST_INCR;
    addr = region_base + $urandom_range((region_bytes > 0 ? region_bytes : region_pages * GW_IO_PAGE_BYTES) - 1);
    if (kind == AXI_BURST_WRAP) begin
      int total;
      len   = (2 << $urandom_range(3)) - 1;
      total = nb * (len + 1);
      addr &= ~longint'(nb - 1);

      // Wraps over several lines start on a line unless asked otherwise, so
      // each line is one piece
      if (total > GW_IO_LINE_BYTES && $urandom_range(99) >= wrap_inside_pct)
        addr &= ~longint'(GW_IO_LINE_BYTES - 1);
    end else begin
      if ($urandom_range(99) >= unaligned_pct) addr &= ~longint'(nb - 1);
      pick = $urandom_range(99);
      len = pick < long_pct ? $urandom_range(255) :
          pick < 40 ? $urandom_range(15, 4) : $urandom_range(3);
      if (kind == AXI_BURST_INCR) begin
        page_left = GW_IO_PAGE_BYTES - ((addr & ~longint'(nb - 1)) % GW_IO_PAGE_BYTES);
        if (longint'(len + 1) * nb > page_left) len = int'(page_left / nb) - 1;
      end
    end
    pick = $urandom_range(9);
    strobe_mode = pick < 6 ? 0 : pick < 9 ? 1 : 2;
    if (strobe_mode == 0 && $urandom_range(99) < stray_pct) strobe_mode = 3;
    b = make(write, random_id(), addr, len, size, kind, strobe_mode, $urandom_range(99) < lock_pct);
    random_user(b);
    return b;
  endfunction

  // Queue a random burst, retrying a few times around open writes
  function bit push_random(bit write);
    for (int tries = 0; tries < 8; tries++) begin
      gw_tb_io_burst b;
      b = random_burst(write);
      if (push(b)) return 1;
      serial--;
    end
    return 0;
  endfunction

  function longint oldest_read();
    longint oldest;
    oldest = ref_model.cycle;
    foreach (rd_open[id, i])
    if (rd_open[id][i].accept_cycle < oldest) oldest = rd_open[id][i].accept_cycle;
    return oldest;
  endfunction

  // Bytes moved, timed from the first address to the last data or response
  function void note_transfer(int bytes, bit write);
    last_progress = ref_model.cycle;
    if (first_cycle < 0) first_cycle = ref_model.cycle;
    last_cycle = ref_model.cycle;
    if (write) wr_bytes += bytes;
    else rd_bytes += bytes;
  endfunction

  // Sample the handshakes of the cycle that just ended
  function void sample ();
    if (vif.rst_n !== 1'b1) return;

    // Read data
    if (vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
      int id;
      id = int'(vif.rid);
      if (!rd_open.exists(id) || rd_open[id].size() == 0)
        fail($sformatf("R beat with id %0d and no read of that id outstanding", id));
      else begin
        gw_tb_io_burst b;
        int n;
        b = rd_open[id][0];
        n = b.beats_seen;
        if (vif.rlast !== (n == b.len))
          fail($sformatf("%s beat %0d: RLAST %0b", b.describe(), n, vif.rlast));
        ref_model.check_r_beat(b, n, vif.rdata, vif.rresp);
        note_transfer(int'(b.beat_end(n) - b.beat_addr(n)) + 1, 0);
        b.beats_seen++;
        if (n == b.len) begin
          void'(rd_open[id].pop_front());
          rd_outstanding--;
          reads_done++;
        end
      end
    end

    // Write response
    if (vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
      int id;
      id = int'(vif.bid);
      if (!wr_open.exists(id) || wr_open[id].size() == 0)
        fail($sformatf("B with id %0d and no write of that id outstanding", id));
      else begin
        gw_tb_io_burst b;
        b = wr_open[id].pop_front();
        last_progress = ref_model.cycle;
        last_cycle = ref_model.cycle;
        if (!b.w_done) fail($sformatf("%s answered before its last W beat", b.describe()));
        ref_model.answer_write(b, vif.bresp);
        foreach (b.lines[i]) wr_line_count[b.lines[i]]--;
        wr_outstanding--;
        writes_done++;
      end
    end

    // Write data
    if (vif.wvalid === 1'b1 && vif.wready === 1'b1) begin
      gw_tb_io_burst b;
      b = w_q[0];
      if (!b.accepted && !(vif.awvalid === 1'b1 && vif.awready === 1'b1 && aw_q.size() > 0 && aw_q[0] == b))
        fail($sformatf("%s: W beat %0d taken before the burst's AW handshake", b.describe(), w_beat));
      note_transfer(int'(b.beat_end(w_beat) - b.beat_addr(w_beat)) + 1, 1);
      b.beat_taken(w_beat, ref_model.cycle);
      w_shown = 0;
      w_beat++;
      if (w_beat > b.len) begin
        b.w_done = 1;
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end

    // Ready held low while 16 are open
    if (vif.arready === 1'b1 && rd_outstanding >= IO_MAX_READS)
      fail($sformatf("ARREADY high with %0d reads open", rd_outstanding));
    if (vif.awready === 1'b1 && wr_outstanding >= IO_MAX_WRITES)
      fail($sformatf("AWREADY high with %0d writes open", wr_outstanding));

    // Addresses
    if (vif.arvalid === 1'b1 && vif.arready === 1'b1) begin
      gw_tb_io_burst b;
      b = ar_q.pop_front();
      ar_shown = 0;
      last_progress = ref_model.cycle;
      if (first_cycle < 0) first_cycle = ref_model.cycle;
      rd_open[int'(b.id)].push_back(b);
      rd_outstanding++;
      ref_model.accept_read(b);
      if (rd_outstanding > IO_MAX_READS)
        fail($sformatf("%0d reads outstanding, at most %0d allowed", rd_outstanding, IO_MAX_READS));
    end else if (vif.arvalid === 1'b1 && rd_outstanding == IO_MAX_READS) ar_held_full++;
    if (vif.awvalid === 1'b1 && vif.awready === 1'b1) begin
      gw_tb_io_burst b;
      b = aw_q.pop_front();
      aw_shown = 0;
      last_progress = ref_model.cycle;
      if (first_cycle < 0) first_cycle = ref_model.cycle;
      wr_open[int'(b.id)].push_back(b);
      wr_outstanding++;
      ref_model.accept_write(b);
      if (wr_outstanding > IO_MAX_WRITES)
        fail($sformatf("%0d writes outstanding, at most %0d allowed", wr_outstanding, IO_MAX_WRITES
             ));
    end else if (vif.awvalid === 1'b1 && wr_outstanding == IO_MAX_WRITES) aw_held_full++;
    if (rd_outstanding > max_rd_outstanding) max_rd_outstanding = rd_outstanding;
    if (wr_outstanding > max_wr_outstanding) max_wr_outstanding = wr_outstanding;
    ref_model.prune(oldest_read());
  endfunction

  // Drive the next cycle
  function void drive();
    if (vif.rst_n !== 1'b1) return;

    // Read address
    if (!ar_shown) begin
      if (ar_q.size() > 0 && !hold_ar && $urandom_range(99) < valid_pct) begin
        gw_tb_io_burst b;
        b = ar_q[0];
        vif.arvalid <= 1'b1;
        vif.arid <= b.id;
        vif.araddr <= PA_WIDTH'(b.addr);
        vif.arlen <= 8'(b.len);
        vif.arsize <= 3'(b.size);
        vif.arburst <= b.kind;
        vif.arlock <= b.lock;
        vif.arcache <= b.cache;
        vif.arprot <= b.prot;
        ar_shown = 1;
      end else begin
        vif.arvalid <= 1'b0;
        vif.araddr <= {$urandom, $urandom};
        vif.arid <= 8'($urandom);
      end
    end

    // Write address
    if (!aw_shown) begin
      if (aw_q.size() > 0 && !hold_aw && $urandom_range(99) < valid_pct) begin
        gw_tb_io_burst b;
        b = aw_q[0];
        vif.awvalid <= 1'b1;
        vif.awid <= b.id;
        vif.awaddr <= PA_WIDTH'(b.addr);
        vif.awlen <= 8'(b.len);
        vif.awsize <= 3'(b.size);
        vif.awburst <= b.kind;
        vif.awlock <= b.lock;
        vif.awcache <= b.cache;
        vif.awprot <= b.prot;
        vif.awuser <= b.user;
        aw_shown = 1;
      end else begin
        vif.awvalid <= 1'b0;
        vif.awaddr <= {$urandom, $urandom};
        vif.awid <= 8'($urandom);
        if (stash_pct > 0) vif.awuser <= IO_USER_WIDTH'($urandom);
      end
    end

    // Write data, which may run ahead of its address
    if (!w_shown) begin
      if (w_q.size() > 0 && !hold_w && $urandom_range(99) < valid_pct) begin
        gw_tb_io_burst b;
        b = w_q[0];
        vif.wvalid <= 1'b1;
        vif.wdata  <= b.data[w_beat];
        vif.wstrb  <= b.strb[w_beat];
        vif.wlast  <= (w_beat == b.len);
        w_shown = 1;
      end else begin
        vif.wvalid <= 1'b0;
        vif.wstrb  <= 16'($urandom);
        vif.wlast  <= 1'($urandom);
      end
    end

    vif.rready <= $urandom_range(99) < rready_pct;
    vif.bready <= $urandom_range(99) < bready_pct;
  endfunction

  function void summary();
    $display("io master: %0d reads and %0d writes answered, at most %0d and %0d outstanding",
             reads_done, writes_done, max_rd_outstanding, max_wr_outstanding);
  endfunction
endclass
