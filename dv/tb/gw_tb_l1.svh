// L1 agent, one coherent L1 per core port, or an instruction and a data L1

typedef enum int {
  PEND_NONE,
  PEND_READ,
  PEND_UPGRADE,
  PEND_PUTM,
  PEND_ATOMIC
} gw_pend_e;

typedef struct {
  gw_pend_e kind;
  req_op_e op;
  line_addr_t addr;
  int slot;
  bit lost_copy;
  bit snooped;
  bit has_op;
  tb_op_t op_rec;
  line_data_t data;
  longint accept_cycle;
  bit measure;
  bit hint;
  int hint_rec;
  int at_serial;
  tb_atomic_rec_t at_rec;
} gw_pend_t;

// One stash hint as the core took it
typedef struct {
  line_addr_t addr;
  longint arrived;
  bit read;
  string reason;
  longint grant_cycle;
  rspdn_op_e grant_op;
  bit grant_err;
} gw_hint_rec_t;

// First access of a core to a line
localparam int ACCESS_HIT = 1;
localparam int ACCESS_MISS = 2;

typedef struct {
  rspdn_hdr_t hdr;
  line_data_t data;
  longint first_beat;
} gw_rspdn_item_t;

typedef struct {
  rspup_op_e op;
  l2_txn_t l2_txn;
  line_data_t data;
  line_addr_t addr;
} gw_rspup_item_t;

typedef struct {
  req_msg_t msg;
  int txn;
} gw_req_item_t;

class gw_tb_l1;
  gw_tb_cfg cfg;
  gw_tb_model model;
  virtual gw_tb_core_if vif;
  int core;

  // L1 ways, flattened as set * ways + way; with split caches the
  // instruction L1 follows the data L1. Both copies of a line held by both
  // caches always have the same state and data.
  int side_ways;
  l1_state_e st[];
  line_addr_t tag[];
  line_data_t data[];
  bit reserved[];

  // Outstanding work by core transaction id
  gw_pend_t pend[1 << CORE_TXN_WIDTH];
  int line_txn[line_addr_t];
  int outstanding;

  // Operations queued by a directed test, and the random stream
  tb_op_t directed[$];
  bit random_on;
  line_addr_t pool[$];
  bit stream_on;
  line_addr_t stream_base;
  int unsigned stream_count;
  int stream_set = -1;
  int stream_bank;
  longint stream_tag;
  int store_pct_override = -1;
  int ops_done;

  // Reads in line order through 4 KiB pages, beside the random accesses
  bit page_on;
  int page_pct;
  int page_depth;
  int page_top;
  line_addr_t page_list[$];
  line_addr_t page_base;
  int page_index;
  int page_step;
  int page_left;
  int page_txns[$];
  line_addr_t page_lines[$];
  longint n_page_reads, n_page_runs, n_page_ends;
  int unsigned store_seq;

  // Credits held for the channels into the L2
  int req_credits;
  int wb_credits;
  int rspup_credits;

  // Credits handed to the L2 for the channels into the core
  int fwd_given;
  int rspdn_given;
  longint fwd_ret[$];
  longint rspdn_ret[$];

  // Receive buffers and send queues
  fwd_msg_t fwd_buf[$];
  int snoop_open[line_addr_t];
  int ack_open[line_addr_t];
  gw_rspdn_item_t rspdn_buf[$];
  bit dn_beat1;
  gw_rspdn_item_t dn_cur;
  gw_req_item_t req_q[$];
  wb_msg_t wb_q[$];
  line_data_t wb_data_q[$];
  int wb_beat;
  gw_rspup_item_t rspup_q[$];
  int up_beat;

  // Grants and snoops seen at the port, kept when log_events is set
  tb_event_t dn_log[$];
  tb_event_t fwd_log[$];

  // Rsp down credits and snoop handling kept back by a directed test
  bit hold_rspdn;
  bit hold_fwd;
  bit hold_fwd_credit;

  // Stash hints and the core's use of each line
  line_addr_t hint_buf[$];
  gw_hint_rec_t hint_log[$];
  int line_reqs[line_addr_t];
  int first_access[line_addr_t];

  // Cycle of the last Upgrade sent per line
  longint upgrade_sent[line_addr_t];

  // Atomics ended, in the order their AtomicData arrived, and lines
  // whose Evict was queued last, for the random atomics that follow one
  tb_atomic_rec_t at_log[$];
  line_addr_t at_pool[$];
  longint evict_queued[line_addr_t];

  // First request after reset
  longint first_credit;
  longint first_send;

  // Latency samples
  longint lat_samples[$];
  longint lat_all_sum;
  longint lat_all_count;
  longint lat_max;
  longint beats_in;

  // Counts
  longint n_hits, n_reqs, n_evicts, n_putms, n_snoops, n_grants;
  longint n_snp_putm, n_snp_upgrade, n_snp_stale, n_snp_shared_keep, n_error_grants;
  longint n_evict_reload, n_blocked;
  longint n_fetches, n_inner_fills, n_silent_drops;
  longint n_hints, n_hint_reads, n_hint_drops, n_hint_grants;
  longint n_hint_held, n_hint_busy, n_hint_full, n_hint_skipped;
  longint n_atomics, n_at_errors, n_at_held, n_at_after_evict, n_at_snooped, n_at_malformed;

  function new(gw_tb_cfg cfg, gw_tb_model model, int core);
    this.cfg = cfg;
    this.model = model;
    this.core = core;
    vif = core_vif[core];
    reset();
  endfunction

  // Back to reset state; credits are handed out again after reset
  function void reset();
    int n;
    side_ways = cfg.l1_sets * cfg.l1_ways;
    n = cfg.split_l1 ? 2 * side_ways : side_ways;
    st = new[n];
    tag = new[n];
    data = new[n];
    reserved = new[n];
    foreach (st[i]) begin
      st[i] = L1_I;
      reserved[i] = 0;
    end
    foreach (pend[t]) pend[t].kind = PEND_NONE;
    hold_rspdn = 0;
    hold_fwd = 0;
    hold_fwd_credit = 0;
    hint_buf.delete();
    line_txn.delete();
    evict_queued.delete();
    outstanding = 0;
    directed.delete();
    req_credits = 0;
    first_credit = -1;
    first_send = -1;
    wb_credits = 0;
    rspup_credits = 0;
    fwd_given = 0;
    rspdn_given = 0;
    fwd_ret.delete();
    rspdn_ret.delete();
    fwd_buf.delete();
    snoop_open.delete();
    ack_open.delete();
    rspdn_buf.delete();
    dn_beat1 = 0;
    req_q.delete();
    wb_q.delete();
    wb_data_q.delete();
    wb_beat = 0;
    rspup_q.delete();
    up_beat = 0;
    vif.req_valid <= 1'b0;
    vif.wb_valid <= 1'b0;
    vif.rspup_valid <= 1'b0;
    vif.fwd_credit <= 1'b0;
    vif.rspdn_credit <= 1'b0;
    vif.req <= '0;
    vif.wb <= '0;
    vif.rspup <= '0;
  endfunction

  // Hand the full buffer depths to the L2 once out of reset
  function void start_credits(longint from);
    for (int i = 0; i < cfg.rspdn_depth; i++) rspdn_ret.push_back(from + longint'(i));
    for (int i = 0; i < cfg.fwd_depth; i++) fwd_ret.push_back(from + longint'(i));
  endfunction

  // Stream through the pages given, each run starting at a random line and
  // going up or down, with at most depth reads of the stream outstanding.
  // Every read stays at or below line index top of its page.
  function void page_start(line_addr_t pages[$], int pct, int depth, int top = 63);
    page_list = pages;
    page_pct = pct;
    page_depth = depth;
    page_top = top;
    page_txns.delete();
    page_lines.delete();
    page_next_run();
    page_on = 1;
  endfunction

  function void page_next_run();
    int first;
    page_base = page_list[$urandom_range(page_list.size() - 1)];
    page_step = $urandom_range(1) ? 1 : -1;
    first = $urandom_range(page_top);
    if ($urandom_range(3) == 0) page_left = $urandom_range(4, 16);
    else page_left = page_step > 0 ? page_top + 1 - first : first + 1;
    page_index = first;
    n_page_runs++;
  endfunction

  // Stream reads still waiting for their grant
  function int page_open();
    int n;
    n = 0;
    for (int i = page_txns.size() - 1; i >= 0; i--)
      if (pend[page_txns[i]].kind == PEND_READ && pend[page_txns[i]].addr == page_lines[i]) n++;
      else begin
        page_txns.delete(i);
        page_lines.delete(i);
      end
    return n;
  endfunction

  // Issue the next read of the stream; 0 when it must wait
  function bit page_read();
    tb_op_t o;
    longint reqs_before;
    o.addr = page_base + line_addr_t'(page_index);
    o.word = $urandom_range(WORDS_PER_LINE - 1);
    o.kind = cfg.split_l1 && $urandom_range(99) < cfg.fetch_pct ? OP_FETCH : OP_LOAD;
    o.measure = 0;
    reqs_before = n_reqs;
    if (!try_access(o)) return 0;
    if (n_reqs != reqs_before) begin
      page_txns.push_back(line_txn[o.addr]);
      page_lines.push_back(o.addr);
    end
    n_page_reads++;
    page_index += page_step;
    page_left--;
    if (page_index < 0 || page_index > page_top) n_page_ends++;
    if (page_left <= 0 || page_index < 0 || page_index > page_top) page_next_run();
    return 1;
  endfunction

  function bit outputs_low();
    return vif.fwd_valid === 1'b0 && vif.rspdn_valid === 1'b0 && vif.req_credit === 1'b0
      && vif.wb_credit === 1'b0 && vif.rspup_credit === 1'b0;
  endfunction

  function bit idle();
    return outstanding == 0 && directed.size() == 0 && req_q.size() == 0 && wb_q.size() == 0
      && wb_beat == 0 && rspup_q.size() == 0 && up_beat == 0 && fwd_buf.size() == 0
      && rspdn_buf.size() == 0 && !dn_beat1 && hint_buf.size() == 0;
  endfunction

  function string status();
    string s;
    s = $sformatf("core %0d: outstanding %0d, directed %0d, req queue %0d, credits req %0d wb %0d rspup %0d",
                  core, outstanding, directed.size(), req_q.size(), req_credits, wb_credits,
                  rspup_credits);
    foreach (pend[t])
      if (pend[t].kind != PEND_NONE)
        s = {s, $sformatf(", txn %0d %s line 0x%0h", t,
                          pend[t].kind == PEND_PUTM ? "PutM" : pend[t].kind == PEND_ATOMIC ? "atomic" :
                          pend[t].op.name(), pend[t].addr)};
    return s;
  endfunction

  function int set_base(line_addr_t a, int side = 0);
    return side * side_ways + (int'(a[15:0]) % cfg.l1_sets) * cfg.l1_ways;
  endfunction

  function int find_way(line_addr_t a, int side = 0);
    int base;
    base = set_base(a, side);
    for (int w = 0; w < cfg.l1_ways; w++)
      if (st[base+w] != L1_I && tag[base+w] == a) return base + w;
    return -1;
  endfunction

  // The copy of a way's line in the other L1 of a split core
  function int twin(int idx);
    if (!cfg.split_l1) return -1;
    return find_way(tag[idx], idx >= side_ways ? 0 : 1);
  endfunction

  function int alloc_txn();
    for (int t = 0; t < (1 << CORE_TXN_WIDTH); t++) if (pend[t].kind == PEND_NONE) return t;
    return -1;
  endfunction

  // Change the core's state for a way's line, in both L1s
  function void set_way(int idx, l1_state_e s);
    int j;
    j = twin(idx);
    st[idx] = s;
    if (j >= 0) begin
      st[j] = s;
      data[j] = data[idx];
    end
    model.set_state(core, tag[idx], s);
  endfunction

  // Drop one L1's copy while the other L1 keeps the line, which the L2 never sees
  function void drop_way(int idx);
    st[idx] = L1_I;
    n_silent_drops++;
  endfunction

  function void schedule_credit(ref longint q[$]);
    q.push_back(model.cycle + longint'($urandom_range(cfg.credit_delay_max)));
  endfunction

  // Notify the eviction of a way; false if no transaction id is free
  function bit evict_way(int idx);
    line_addr_t a;
    a = tag[idx];
    if (st[idx] == L1_M) begin
      int t;
      wb_msg_t m;
      t = alloc_txn();
      if (t < 0) return 0;
      pend[t].kind = PEND_PUTM;
      pend[t].addr = a;
      pend[t].data = data[idx];
      pend[t].snooped = 0;
      pend[t].measure = 0;
      pend[t].hint = 0;
      line_txn[a] = t;
      outstanding++;
      m.op = WB_PUTM;
      m.addr = a;
      m.txn = core_txn_t'(t);
      m.data = '0;
      wb_q.push_back(m);
      wb_data_q.push_back(data[idx]);
      model.note_putm(core, a, 1);
      n_putms++;
    end else begin
      gw_req_item_t r;
      r.msg.op = REQ_EVICT;
      r.msg.addr = a;
      r.msg.txn = '0;
      r.txn = -1;
      req_q.push_back(r);
      model.note_evict(core, a);
      evict_queued[a] = model.cycle;
      n_evicts++;
    end
    set_way(idx, L1_I);
    return 1;
  endfunction

  // Send a request for a line, reserving the way given
  function void send_req(req_op_e op, line_addr_t a, int idx, int t, tb_op_t o, gw_pend_e kind);
    gw_req_item_t r;
    pend[t].kind = kind;
    pend[t].op = op;
    pend[t].addr = a;
    pend[t].slot = idx;
    pend[t].lost_copy = 0;
    pend[t].has_op = 1;
    pend[t].op_rec = o;
    pend[t].measure = o.measure;
    pend[t].accept_cycle = -1;
    pend[t].hint = 0;
    pend[t].hint_rec = -1;
    if (!line_reqs.exists(a)) line_reqs[a] = 0;
    line_reqs[a]++;
    line_txn[a] = t;
    outstanding++;
    reserved[idx] = 1;
    tag[idx] = a;
    r.msg.op = op;
    r.msg.addr = a;
    r.msg.txn = core_txn_t'(t);
    r.txn = t;
    req_q.push_back(r);
    n_reqs++;
  endfunction

  // A way whose line has an atomic outstanding, which the core may not evict
  function bit pinned(int idx);
    return st[idx] != L1_I && line_txn.exists(tag[idx]) && pend[line_txn[tag[idx]]].kind == PEND_ATOMIC;
  endfunction

  // Queue an atomic on the writeback channel once the caller has checked
  // that nothing else is outstanding for the line
  function bit send_atomic(tb_op_t o);
    int t;
    wb_msg_t m;
    line_data_t beat;
    tb_atomic_rec_t r;
    t = alloc_txn();
    if (t < 0 || outstanding >= cfg.max_outstanding) return 0;
    r.core = core;
    r.addr = o.addr;
    r.at = o.at;
    r.txn = t;
    r.malformed = at_malformed(o.at);
    r.held = find_way(o.addr) >= 0 || (cfg.split_l1 && find_way(o.addr, 1) >= 0);
    r.after_evict = evict_queued.exists(o.addr) && model.cycle - evict_queued[o.addr] <= 32;
    r.snooped = 0;
    r.line = '0;
    r.old = '0;
    r.result = '0;
    r.err = 0;
    r.queued = model.cycle;
    r.sent = -1;
    r.answered = -1;
    pend[t].kind = PEND_ATOMIC;
    pend[t].addr = o.addr;
    pend[t].slot = -1;
    pend[t].lost_copy = 0;
    pend[t].snooped = 0;
    pend[t].has_op = 1;
    pend[t].op_rec = o;
    pend[t].measure = o.measure;
    pend[t].accept_cycle = -1;
    pend[t].hint = 0;
    pend[t].hint_rec = -1;
    pend[t].at_serial = model.atomic_sent(core, o.addr, o.at);
    pend[t].at_rec = r;
    line_txn[o.addr] = t;
    outstanding++;

    // One beat, the fields in the low bits and zero above
    m.op = WB_ATOMIC;
    m.addr = o.addr;
    m.txn = core_txn_t'(t);
    m.data = '0;
    beat = '0;
    beat[AT_FIELD_WIDTH-1:0] = o.at;
    wb_q.push_back(m);
    wb_data_q.push_back(beat);
    if (r.held) n_at_held++;
    if (r.after_evict) n_at_after_evict++;
    if (r.malformed) n_at_malformed++;
    `GW_TB_NOTE(model, $sformatf("core %0d: atomic line 0x%0h txn %0d queued, %s%s%s", core, o.addr, t,
                                 at_describe(o.at), r.held ? ", line held" : "",
                                 r.after_evict ? ", Evict on its way" : ""));
    return 1;
  endfunction

  // The prefetch checks explain memory reads by the open requests they see
  // on the request channel, and an atomic that misses reads memory too, so
  // open it there as a ReadUnique when the L2 samples it. Its AtomicData
  // closes it as a grant would.
  function void pf_open_atomic(int t, line_addr_t a);
    logic [27:0] page;
    if (model.pf.reqs[core][t].open) model.pf.count_down(model.pf.core_reads_open, model.pf.reqs[core][t].addr);
    model.pf.reqs[core][t].open = 1;
    model.pf.reqs[core][t].addr = a;
    model.pf.reqs[core][t].op = int'(REQ_READ_UNIQUE);
    model.pf.reqs[core][t].sent = model.cycle;
    if (!model.pf.core_reads_open.exists(a)) model.pf.core_reads_open[a] = 0;
    model.pf.core_reads_open[a]++;
    page = pf_page_of(a);
    if (!model.pf.page_reqs[core].exists(page)) model.pf.page_reqs[core][page] = '0;
    model.pf.page_reqs[core][page][pf_index_of(a)] = 1'b1;
  endfunction

  // Random fields of a well-formed atomic
  function atomic_t random_atomic(line_addr_t a);
    atomic_t at;
    int bytes;
    bytes = $urandom_range(1) ? 8 : 4;
    at.op = atomic_op_e'($urandom_range(AT_OPS - 1));
    at.size = bytes == 8 ? AT_SIZE_8 : AT_SIZE_4;
    at.offset = LINE_OFFSET_BITS'($urandom_range(LINE_BYTES / bytes - 1) * bytes);
    at.operand = {$urandom, $urandom};
    at.compare = {$urandom, $urandom};

    // Small values and values next to the sign change reach the compares' edges
    case ($urandom_range(3))
      0: at.operand = 64'($urandom_range(255));
      1: at.operand = ~64'($urandom_range(255));
      default: ;
    endcase
    if ($urandom_range(99) < cfg.at_cas_hit_pct) at.compare = at_read(model.value_of(a), at);
    return at;
  endfunction

  function bit at_line_ok(line_addr_t a);
    if (at_pool.size() == 0) return 1;
    foreach (at_pool[i]) if (at_pool[i] == a) return 1;
    return 0;
  endfunction

  function void do_store(int idx, tb_op_t o);
    word_t v;
    if (st[idx] == L1_E) set_way(idx, L1_M);
    store_seq++;
    v = store_word(core, store_seq, o.addr, o.word);
    data[idx][o.word*64+:64] = v;
    if (twin(idx) >= 0) data[twin(idx)] = data[idx];
    model.store(core, o.addr, o.word, v);
  endfunction

  // Make room in one L1 of a split core; a line the other L1 keeps goes silently
  function int split_victim(line_addr_t a, int side);
    int base, victim;
    int cand[$];
    base = set_base(a, side);
    victim = -1;
    for (int w = 0; w < cfg.l1_ways; w++)
      if (st[base+w] == L1_I && !reserved[base+w]) victim = base + w;
    if (victim >= 0) return victim;
    for (int w = 0; w < cfg.l1_ways; w++)
      if (!reserved[base+w] && !line_txn.exists(tag[base+w])) cand.push_back(base + w);
    if (cand.size() == 0) return -1;
    victim = cand[$urandom_range(cand.size() - 1)];
    if (twin(victim) >= 0) drop_way(victim);
    else if (!evict_way(victim)) return -1;
    return victim;
  endfunction

  // One operation of a core with an instruction and a data L1
  function bit try_op_split(tb_op_t o);
    int side, idx, jdx, t, victim;
    line_addr_t a;
    a = o.addr;
    side = (o.kind == OP_FETCH || o.kind == OP_IEVICT) ? 1 : 0;
    idx = find_way(a, side);
    jdx = find_way(a, 1 - side);

    // Reads hit their own L1, even with an Upgrade pending
    if ((o.kind == OP_LOAD || o.kind == OP_FETCH) && idx >= 0) begin
      model.check_load(core, a, o.word, data[idx][o.word*64+:64]);
      n_hits++;
      ops_done++;
      if (o.kind == OP_FETCH) n_fetches++;
      return 1;
    end
    if (line_txn.exists(a)) return 0;
    if (o.kind == TB_ATOMIC) return send_atomic(o);

    // Evictions from one L1 are notified only when the other keeps nothing
    if (o.kind == OP_EVICT || o.kind == OP_EVICT_RELOAD || o.kind == OP_IEVICT) begin
      if (idx < 0) return 1;
      if (jdx >= 0) begin
        drop_way(idx);
        return 1;
      end
      return evict_way(idx);
    end

    // A miss on a line the other L1 holds is filled inside the core
    if (idx < 0 && jdx >= 0) begin
      victim = split_victim(a, side);
      if (victim < 0) return 0;
      jdx = find_way(a, 1 - side);
      if (jdx < 0) return 0;
      tag[victim] = a;
      st[victim] = st[jdx];
      data[victim] = data[jdx];
      n_inner_fills++;
      idx = victim;
      if (o.kind != OP_STORE) begin
        model.check_load(core, a, o.word, data[idx][o.word*64+:64]);
        n_hits++;
        ops_done++;
        if (o.kind == OP_FETCH) n_fetches++;
        return 1;
      end
    end

    // Store hits, or an Upgrade from S
    if (idx >= 0) begin
      if (st[idx] == L1_M || st[idx] == L1_E) begin
        do_store(idx, o);
        n_hits++;
        ops_done++;
        return 1;
      end
      t = alloc_txn();
      if (t < 0 || outstanding >= cfg.max_outstanding) return 0;
      send_req(REQ_UPGRADE, a, idx, t, o, PEND_UPGRADE);
      return 1;
    end

    // Miss in both L1s
    t = alloc_txn();
    if (t < 0 || outstanding >= cfg.max_outstanding) return 0;
    victim = split_victim(a, side);
    if (victim < 0) return 0;
    t = alloc_txn();
    if (t < 0) return 0;
    if (o.kind == OP_FETCH) n_fetches++;
    send_req(o.kind == OP_STORE ? REQ_READ_UNIQUE : REQ_READ_SHARED, a, victim, t, o, PEND_READ);
    return 1;
  endfunction

  // Try one operation; 1 when done or issued, 0 when it must wait
  function bit try_op(tb_op_t o);
    int idx, t, base, victim;
    int cand[$];
    line_addr_t a;
    a = o.addr;
    if ($isunknown(a)) $fatal(1, "core %0d: operation on an unknown address (testbench error)", core);
    if (cfg.split_l1) return try_op_split(o);
    idx = find_way(a);

    // Loads hit any valid copy, even with an Upgrade pending
    if (o.kind == OP_LOAD && idx >= 0) begin
      model.check_load(core, a, o.word, data[idx][o.word*64+:64]);
      n_hits++;
      ops_done++;
      return 1;
    end
    if (line_txn.exists(a)) return 0;
    if (o.kind == TB_ATOMIC) return send_atomic(o);

    // Voluntary evictions
    if (o.kind == OP_EVICT || o.kind == OP_EVICT_RELOAD) begin
      if (idx < 0) return 1;
      if (o.kind == OP_EVICT_RELOAD && st[idx] == L1_M) return evict_way(idx);
      if (!evict_way(idx)) return 0;
      if (o.kind == OP_EVICT_RELOAD) begin
        tb_op_t l;
        l = o;
        l.kind = OP_LOAD;
        l.measure = 0;
        n_evict_reload++;
        void'(try_op(l));
      end
      return 1;
    end

    // Store hits
    if (idx >= 0) begin
      if (st[idx] == L1_M || st[idx] == L1_E) begin
        do_store(idx, o);
        n_hits++;
        ops_done++;
        return 1;
      end
      t = alloc_txn();
      if (t < 0 || outstanding >= cfg.max_outstanding) return 0;
      send_req(REQ_UPGRADE, a, idx, t, o, PEND_UPGRADE);
      return 1;
    end

    // Miss: take a free way or evict one that nothing is waiting on
    t = alloc_txn();
    if (t < 0 || outstanding >= cfg.max_outstanding) return 0;
    base = (int'(a[15:0]) % cfg.l1_sets) * cfg.l1_ways;
    victim = -1;
    for (int w = 0; w < cfg.l1_ways; w++)
      if (st[base+w] == L1_I && !reserved[base+w]) victim = base + w;
    if (victim < 0) begin
      for (int w = 0; w < cfg.l1_ways; w++) if (!reserved[base+w] && !pinned(base + w)) cand.push_back(base + w);
      if (cand.size() == 0) return 0;
      victim = cand[$urandom_range(cand.size() - 1)];
      if (!evict_way(victim)) return 0;
      t = alloc_txn();
      if (t < 0) return 0;
    end
    send_req(o.kind == OP_STORE ? REQ_READ_UNIQUE : REQ_READ_SHARED, a, victim, t, o, PEND_READ);
    return 1;
  endfunction

  // Sample the L2 outputs of the cycle that just ended
  function void sample();
    if (vif.wb_valid === 1'b1 && vif.wb.op == WB_ATOMIC) pf_open_atomic(int'(vif.wb.txn), vif.wb.addr);
    if (vif.req_credit === 1'b1) begin
      if (first_credit < 0) first_credit = model.cycle;
      req_credits++;
      if (req_credits > REQ_CREDITS)
        model.fail($sformatf("core %0d: L2 returned more than %0d request credits", core, REQ_CREDITS));
    end
    if (vif.wb_credit === 1'b1) begin
      wb_credits++;
      if (wb_credits > WB_CREDITS)
        model.fail($sformatf("core %0d: L2 returned more than %0d writeback credits", core, WB_CREDITS));
    end
    if (vif.rspup_credit === 1'b1) begin
      rspup_credits++;
      if (rspup_credits > RSPUP_CREDITS)
        model.fail($sformatf("core %0d: L2 returned more than %0d rsp up credits", core,
                             RSPUP_CREDITS));
    end

    // Response channel, data in two consecutive beats
    if (vif.rspdn_valid === 1'b1) begin
      rspdn_hdr_t h;
      h = vif.rspdn.hdr;
      if (dn_beat1) begin
        if (h !== dn_cur.hdr)
          model.fail($sformatf("core %0d: rsp down header changed between beats", core));
        dn_cur.data[BEAT_WIDTH+:BEAT_WIDTH] = vif.rspdn.data;
        dn_beat1 = 0;
        beats_in++;
        rspdn_buf.push_back(dn_cur);
      end else begin
        if (rspdn_given == 0)
          model.fail($sformatf("core %0d: rsp down message sent without a credit", core));
        else rspdn_given--;
        if (h.op > RSPDN_ATOMIC_DATA)
          model.fail($sformatf("core %0d: rsp down opcode %0d is not defined", core, h.op));
        if (!is_two_beat_rspdn(h.op) && h.err)
          model.fail($sformatf("core %0d: error flag on %s", core, h.op.name()));
        if (cfg.log_events) begin
          tb_event_t e;
          e.cycle = model.cycle;
          e.op = int'(h.op);
          e.addr = pend[h.txn].addr;
          e.err = h.err;
          dn_log.push_back(e);
        end
        dn_cur.hdr = h;
        dn_cur.data = '0;
        dn_cur.first_beat = model.cycle;
        if (h.op != RSPDN_WB_ACK && pend[h.txn].kind != PEND_NONE && pend[h.txn].kind != PEND_PUTM) begin
          if (pend[h.txn].kind != PEND_ATOMIC) ack_open[pend[h.txn].addr] = 1;
          model.note_grant(h.l2_txn, pend[h.txn].addr);
        end
        if (is_two_beat_rspdn(h.op)) begin
          dn_cur.data[0+:BEAT_WIDTH] = vif.rspdn.data;
          dn_beat1 = 1;
          beats_in++;
        end else rspdn_buf.push_back(dn_cur);
      end
    end else if (dn_beat1) begin
      model.fail($sformatf("core %0d: second beat of a data response missing", core));
      dn_beat1 = 0;
    end
    // Forward channel, at most one snoop per line and none inside a grant.
    // A stash hint is not a snoop, so it is left out of both checks.
    if (vif.fwd_valid === 1'b1 && vif.fwd.op == FWD_STASH_HINT) begin
      fwd_msg_t m;
      m = vif.fwd;
      if (fwd_given == 0) model.fail($sformatf("core %0d: stash hint sent without a fwd credit", core));
      else fwd_given--;
      if (m.l2_txn !== '0)
        model.fail($sformatf("core %0d: stash hint for line 0x%0h carries l2_txn 0x%0h, expected zero", core,
                             m.addr, m.l2_txn));
      if (cfg.log_events) begin
        tb_event_t e;
        e.cycle = model.cycle;
        e.op = int'(m.op);
        e.addr = m.addr;
        e.err = 0;
        fwd_log.push_back(e);
      end
      `GW_TB_NOTE(model, $sformatf("core %0d: stash hint line 0x%0h", core, m.addr));
      model.hint_seen(core, m.addr);
      hint_buf.push_back(m.addr);
      n_hints++;
    end else if (vif.fwd_valid === 1'b1) begin
      fwd_msg_t m;
      m = vif.fwd;
      if (fwd_given == 0) model.fail($sformatf("core %0d: snoop sent without a fwd credit", core));
      else fwd_given--;
      if (m.op != FWD_SNP_SHARED && m.op != FWD_SNP_INV)
        model.fail($sformatf("core %0d: fwd opcode %0d is not defined", core, m.op));
      if (snoop_open.exists(m.addr))
        model.fail($sformatf("core %0d: second snoop for line 0x%0h before the first was answered",
                             core, m.addr));
      if (ack_open.exists(m.addr))
        model.fail($sformatf("core %0d: snoop for line 0x%0h between its grant and the CompAck", core,
                             m.addr));
      snoop_open[m.addr] = 1;
      if (cfg.log_events) begin
        tb_event_t e;
        e.cycle = model.cycle;
        e.op = int'(m.op);
        e.addr = m.addr;
        e.err = 0;
        fwd_log.push_back(e);
      end
      fwd_buf.push_back(m);
      n_snoops++;
    end
  endfunction

  // Grants and WbAck
  function void handle_rspdn(gw_rspdn_item_t it);
    int t, idx;
    gw_pend_t p;
    gw_rspup_item_t ack;
    line_addr_t a;
    rspdn_op_e op;
    op = it.hdr.op;
    t = int'(it.hdr.txn);
    p = pend[t];
    `GW_TB_NOTE(model, $sformatf("core %0d: %s%s txn %0d line 0x%0h", core, op.name(),
                                 it.hdr.err ? " error" : "", t, p.addr));
    model.count_grant(op, it.hdr.err);

    if (p.kind == PEND_NONE) begin
      model.fail($sformatf("core %0d: %s for transaction %0d that has nothing outstanding", core,
                           op.name(), t));
      return;
    end
    a = p.addr;
    if (p.kind == PEND_ATOMIC || op == RSPDN_ATOMIC_DATA) begin
      if (p.kind != PEND_ATOMIC)
        model.fail($sformatf("core %0d: AtomicData answers %s of line 0x%0h", core,
                             p.kind == PEND_PUTM ? "the PutM" : p.op.name(), a));
      else if (op != RSPDN_ATOMIC_DATA)
        model.fail($sformatf("core %0d: %s answers the atomic of line 0x%0h", core, op.name(), a));
      else finish_atomic(t, it);
      return;
    end

    // Writeback acknowledgement
    if (p.kind == PEND_PUTM) begin
      if (op != RSPDN_WB_ACK) begin
        model.fail($sformatf("core %0d: %s answers the PutM of line 0x%0h", core, op.name(), a));
        return;
      end
      model.note_putm(core, a, 0);
      line_txn.delete(a);
      pend[t].kind = PEND_NONE;
      outstanding--;
      return;
    end
    if (op == RSPDN_WB_ACK) begin
      model.fail($sformatf("core %0d: WbAck answers %s of line 0x%0h", core, p.op.name(), a));
      return;
    end

    // Every grant gets a CompAck, error grants included
    n_grants++;
    ack.op = RSPUP_COMP_ACK;
    ack.l2_txn = it.hdr.l2_txn;
    ack.data = '0;
    ack.addr = a;
    rspup_q.push_back(ack);
    model.retire_evict(core, a);
    model.note_request_done(a);
    line_txn.delete(a);
    pend[t].kind = PEND_NONE;
    outstanding--;
    idx = p.slot;
    reserved[idx] = 0;
    if (p.hint && p.hint_rec >= 0) begin
      hint_log[p.hint_rec].grant_cycle = it.first_beat;
      hint_log[p.hint_rec].grant_op = op;
      hint_log[p.hint_rec].grant_err = it.hdr.err;
      n_hint_grants++;
    end
    if (p.accept_cycle >= 0) begin
      lat_all_sum += it.first_beat - p.accept_cycle;
      lat_all_count++;
      if (it.first_beat - p.accept_cycle > lat_max) lat_max = it.first_beat - p.accept_cycle;
      if (p.measure) lat_samples.push_back(it.first_beat - p.accept_cycle);
    end

    // Error grant: a data message of the request's kind, and no copy
    if (it.hdr.err) begin
      n_error_grants++;
      model.check_error_grant(core, a);
      if (!is_data_rspdn(op)
          || (p.op == REQ_READ_SHARED && op == RSPDN_DATA_M)
          || (p.op != REQ_READ_SHARED && op != RSPDN_DATA_M))
        model.fail($sformatf("core %0d: error grant %s answers %s of line 0x%0h", core, op.name(),
                             p.op.name(), a));
      if (st[idx] != L1_I) set_way(idx, L1_I);
      if (p.has_op) ops_done++;
      return;
    end

    // Grant type against the request
    case (p.op)
      REQ_READ_SHARED: begin
        if (op != RSPDN_DATA_S && op != RSPDN_DATA_E)
          model.fail($sformatf("core %0d: %s answers ReadShared of line 0x%0h", core, op.name(), a));
        else if (op == RSPDN_DATA_S && model.others_quiet(core, a))
          model.fail($sformatf("core %0d: DataS for line 0x%0h that no other core holds (expected DataE)",
                               core, a));
      end
      REQ_READ_UNIQUE: begin
        if (op != RSPDN_DATA_M)
          model.fail($sformatf("core %0d: %s answers ReadUnique of line 0x%0h", core, op.name(), a));
      end
      default: begin
        if (!p.lost_copy && op != RSPDN_GRANT_M)
          model.fail($sformatf("core %0d: %s answers Upgrade of line 0x%0h still held in S (expected GrantM)",
                               core, op.name(), a));
        if (p.lost_copy && op != RSPDN_DATA_M)
          model.fail($sformatf("core %0d: %s answers Upgrade of line 0x%0h after a SnpInv (expected DataM)",
                               core, op.name(), a));
      end
    endcase

    // Install
    tag[idx] = a;
    if (is_data_rspdn(op)) begin
      model.check_line(core, a, it.data, op.name());
      data[idx] = it.data;
    end else if (st[idx] != L1_S) begin
      model.fail($sformatf("core %0d: GrantM for line 0x%0h without a copy to upgrade", core, a));
      data[idx] = model.value_of(a);
    end
    case (op)
      RSPDN_DATA_S: set_way(idx, L1_S);
      RSPDN_DATA_E: set_way(idx, L1_E);
      default: set_way(idx, L1_M);
    endcase

    // Finish the operation that missed
    if (p.has_op) begin
      ops_done++;
      if (p.op_rec.kind == OP_STORE) begin
        if (st[idx] == L1_S) model.fail($sformatf("core %0d: store miss granted S", core));
        else do_store(idx, p.op_rec);
      end else model.check_load(core, a, p.op_rec.word, data[idx][p.op_rec.word*64+:64]);
    end
  endfunction

  // Take AtomicData without a CompAck. The core's own copy must have been
  // taken by a SnpInv before the atomic was performed.
  function void finish_atomic(int t, gw_rspdn_item_t it);
    tb_atomic_rec_t r;
    line_addr_t a;
    int idx;
    a = pend[t].addr;
    r = pend[t].at_rec;
    r.line = it.data;
    r.err = it.hdr.err;
    r.answered = it.first_beat;
    r.snooped = pend[t].snooped;
    r.old = at_read(it.data, r.at);
    r.result = at_result(r.at, r.old);
    idx = find_way(a);
    if (idx < 0 && cfg.split_l1) idx = find_way(a, 1);
    if (idx >= 0)
      model.fail($sformatf("core %0d: AtomicData for line 0x%0h while the core still holds it in %s, no SnpInv reached the requester",
                           core, a, st[idx].name()));
    model.atomic_answered(core, a, pend[t].at_serial, r);
    line_txn.delete(a);
    pend[t].kind = PEND_NONE;
    outstanding--;
    if (pend[t].has_op) ops_done++;
    n_atomics++;
    if (r.err) n_at_errors++;
    if (r.snooped) n_at_snooped++;
    at_log.push_back(r);
  endfunction

  // Snoops
  function void handle_snoop(fwd_msg_t m);
    gw_rspup_item_t r;
    line_addr_t a;
    int idx;
    a = m.addr;
    r.addr = a;
    r.l2_txn = m.l2_txn;
    r.data = '0;
    idx = find_way(a);
    if (idx < 0 && cfg.split_l1) idx = find_way(a, 1);
    if (line_txn.exists(a) && pend[line_txn[a]].kind == PEND_ATOMIC && m.op == FWD_SNP_INV)
      pend[line_txn[a]].snooped = 1;
    if (line_txn.exists(a) && pend[line_txn[a]].kind == PEND_PUTM) begin
      int t;
      t = line_txn[a];
      r.op = RSPUP_SNP_RESP_DATA_I;
      r.data = pend[t].data;
      pend[t].snooped = 1;
      n_snp_putm++;
      model.note_snoop(core, m, RECALL_PUTM);
    end else if (idx < 0) begin
      r.op = RSPUP_SNP_RESP_I;
      n_snp_stale++;
      model.note_snoop(core, m, RECALL_I);
    end else begin
      bit keep;
      case (st[idx])
        L1_S:
        model.note_snoop(core, m, (line_txn.exists(a) && pend[line_txn[a]].kind == PEND_UPGRADE) ?
                         RECALL_UPGRADE : RECALL_S);
        L1_E: model.note_snoop(core, m, RECALL_E);
        default: model.note_snoop(core, m, RECALL_M);
      endcase
      keep = (m.op == FWD_SNP_SHARED) && ($urandom_range(99) < cfg.snp_keep_pct);
      if (m.op == FWD_SNP_SHARED && st[idx] == L1_S) begin
        model.fail($sformatf("core %0d: SnpShared for line 0x%0h held in S (the L2 lists it as owner)",
                             core, a));
        keep = 1;
      end
      if (st[idx] == L1_M) begin
        r.op = keep ? RSPUP_SNP_RESP_DATA_S : RSPUP_SNP_RESP_DATA_I;
        r.data = data[idx];
      end else r.op = keep ? RSPUP_SNP_RESP_S : RSPUP_SNP_RESP_I;
      if (keep) begin
        if (st[idx] != L1_S) n_snp_shared_keep++;
        set_way(idx, L1_S);
      end else begin
        if (line_txn.exists(a) && pend[line_txn[a]].kind == PEND_UPGRADE) begin
          pend[line_txn[a]].lost_copy = 1;
          n_snp_upgrade++;
        end
        set_way(idx, L1_I);
      end
    end
    `GW_TB_NOTE(model, $sformatf("core %0d: %s line 0x%0h answered %s", core, m.op.name(), a,
                                 r.op.name()));
    rspup_q.push_back(r);
  endfunction

  function int free_txns();
    int n;
    n = 0;
    foreach (pend[t]) if (pend[t].kind == PEND_NONE) n++;
    return n;
  endfunction

  // Consume a stash hint, reading its line by chance where the core rules allow
  function void handle_hint(line_addr_t a);
    gw_hint_rec_t r;
    int victim, base, spare, t;
    int cand[$];
    tb_op_t o;
    r.addr = a;
    r.arrived = model.cycle;
    r.read = 0;
    r.grant_cycle = -1;
    r.grant_op = RSPDN_DATA_S;
    r.grant_err = 0;
    spare = req_credits - req_q.size();

    // Apply the core rules
    if (find_way(a) >= 0 || (cfg.split_l1 && find_way(a, 1) >= 0)) begin
      r.reason = "held";
      n_hint_held++;
    end else if (line_txn.exists(a)) begin
      r.reason = pend[line_txn[a]].kind == PEND_PUTM ? "PutM awaiting WbAck" : "request outstanding";
      n_hint_busy++;
    end else if (spare < 1 || alloc_txn() < 0 || outstanding >= cfg.max_outstanding) begin
      r.reason = "no credit or transaction id";
      n_hint_full++;
    end else if ($urandom_range(99) >= cfg.hint_read_pct[core]) begin
      r.reason = "dropped by choice";
      n_hint_skipped++;
    end else r.reason = "";

    // Find room in the data L1
    victim = -1;
    if (r.reason == "") begin
      if (cfg.split_l1) begin
        if (spare >= 2 && free_txns() >= 2) victim = split_victim(a, 0);
      end else begin
        base = set_base(a);
        for (int w = 0; w < cfg.l1_ways; w++)
          if (st[base+w] == L1_I && !reserved[base+w]) victim = base + w;
        if (victim < 0) begin
          for (int w = 0; w < cfg.l1_ways; w++) if (!reserved[base+w] && !pinned(base + w)) cand.push_back(base + w);
          if (cand.size() > 0) begin
            int pick;
            pick = cand[$urandom_range(cand.size() - 1)];
            if (st[pick] == L1_M ? free_txns() >= 2 : spare >= 2)
              if (evict_way(pick)) victim = pick;
          end
        end
      end
      t = alloc_txn();
      if (victim < 0 || t < 0) begin
        r.reason = "no room in the L1";
        n_hint_full++;
      end
    end

    // Read the line or drop the hint
    if (r.reason == "") begin
      o.kind = OP_LOAD;
      o.addr = a;
      o.word = 0;
      o.measure = 0;
      send_req(REQ_READ_SHARED, a, victim, t, o, PEND_READ);
      pend[t].has_op = 0;
      pend[t].hint = 1;
      pend[t].hint_rec = hint_log.size();
      r.read = 1;
      n_hint_reads++;
    end else n_hint_drops++;
    `GW_TB_NOTE(model, $sformatf("core %0d: stash hint line 0x%0h %s", core, a,
                                 r.read ? "read" : {"dropped, ", r.reason}));
    hint_log.push_back(r);
  endfunction

  // The first access of the core to the line hit in its L1, its only
  // request for the line was the read a hint caused, and that read got
  // DataE without error, at the cycle given
  function bit hint_measure(line_addr_t a, output longint data_cycle);
    data_cycle = -1;
    if (!first_access.exists(a) || first_access[a] != ACCESS_HIT) return 0;
    if (!line_reqs.exists(a) || line_reqs[a] != 1) return 0;
    foreach (hint_log[i])
      if (hint_log[i].addr == a && hint_log[i].read && hint_log[i].grant_cycle >= 0 && !hint_log[i].grant_err
          && hint_log[i].grant_op == RSPDN_DATA_E)
        data_cycle = hint_log[i].grant_cycle;
    return data_cycle >= 0;
  endfunction

  // Count the hints of a line since a cycle
  function int hints_for(line_addr_t a, longint from, output int reads);
    int n;
    n = 0;
    reads = 0;
    foreach (hint_log[i])
      if (hint_log[i].addr == a && hint_log[i].arrived >= from) begin
        n++;
        if (hint_log[i].read) reads++;
      end
    return n;
  endfunction

  // Try an operation and note a first access
  function bit try_access(tb_op_t o);
    longint reqs_before;
    bit done;
    reqs_before = n_reqs;
    done = try_op(o);
    if (done && (o.kind == OP_LOAD || o.kind == OP_STORE || o.kind == OP_FETCH) && !first_access.exists(o.addr))
      first_access[o.addr] = n_reqs == reqs_before ? ACCESS_HIT : ACCESS_MISS;
    return done;
  endfunction

  // Work through the receive buffers and start new operations
  function void process();
    while (hint_buf.size() > 0) begin
      handle_hint(hint_buf.pop_front());
      schedule_credit(fwd_ret);
    end
    if (rspdn_buf.size() > 0 && $urandom_range(99) >= cfg.proc_hold_pct) begin
      handle_rspdn(rspdn_buf.pop_front());
      schedule_credit(rspdn_ret);
    end
    if (fwd_buf.size() > 0 && !hold_fwd && $urandom_range(99) >= cfg.proc_hold_pct) begin
      handle_snoop(fwd_buf.pop_front());
      schedule_credit(fwd_ret);
    end

    // Directed operations go in order
    if (directed.size() > 0) begin
      if (try_access(directed[0])) void'(directed.pop_front());
      else n_blocked++;
    end else if (random_on && stream_on && $urandom_range(99) < cfg.op_pct) begin
      tb_op_t o;
      int unsigned offset;
      // An odd multiplier permutes the 8 MiB region, so no line repeats
      offset = (stream_count * 40503) & 32'h1FFFF;
      o.addr = stream_set >= 0 ? make_line(stream_tag, stream_set, stream_bank) :
          stream_base + line_addr_t'(offset);
      o.word = $urandom_range(WORDS_PER_LINE - 1);
      o.kind = OP_LOAD;
      o.measure = 0;
      if (try_access(o)) begin
        stream_count++;
        stream_tag++;
      end else n_blocked++;
    end else if (random_on && (pool.size() > 0 || page_on) && ops_done < cfg.ops_per_core
                 && $urandom_range(99) < cfg.op_pct) begin
      if (page_on && (pool.size() == 0 || $urandom_range(99) < page_pct)) begin
        if (page_open() >= page_depth || !page_read()) n_blocked++;
      end else begin
        tb_op_t o;
        o.addr = pool[$urandom_range(pool.size() - 1)];
        o.word = $urandom_range(WORDS_PER_LINE - 1);
        o.kind = ($urandom_range(99) < (store_pct_override >= 0 ? store_pct_override : cfg.store_pct)) ?
            OP_STORE : OP_LOAD;
        if (cfg.split_l1 && o.kind == OP_LOAD && $urandom_range(99) < cfg.fetch_pct) o.kind = OP_FETCH;
        o.measure = 0;
        if (cfg.at_pct > 0 && $urandom_range(99) < cfg.at_pct) begin
          if (at_pool.size() > 0) o.addr = at_pool[$urandom_range(at_pool.size() - 1)];
          o.kind = TB_ATOMIC;
          o.at = random_atomic(o.addr);
        end
        if (!try_access(o)) n_blocked++;
      end
    end

    // Random voluntary evictions
    if (random_on && $urandom_range(999) < cfg.evict_permille && pool.size() > 0) begin
      tb_op_t o;
      o.addr = pool[$urandom_range(pool.size() - 1)];
      o.word = 0;
      o.measure = 0;
      o.kind = ($urandom_range(99) < cfg.evict_reload_pct) ? OP_EVICT_RELOAD : OP_EVICT;
      if (cfg.split_l1) o.kind = $urandom_range(1) ? OP_IEVICT : OP_EVICT;
      void'(try_op(o));

      // An atomic right behind the Evict can overtake it
      if (cfg.at_pct > 0 && $urandom_range(99) < cfg.at_evict_pct && at_line_ok(o.addr)) begin
        o.kind = TB_ATOMIC;
        o.at = random_atomic(o.addr);
        void'(try_op(o));
      end
    end
  endfunction

  // Drive the next cycle
  function void drive();
    // Request channel
    if (req_q.size() > 0 && req_credits > 0) begin
      gw_req_item_t r;
      r = req_q.pop_front();
      req_credits--;
      if (first_send < 0) first_send = model.cycle;
      vif.req_valid <= 1'b1;
      vif.req <= r.msg;
      if (r.txn >= 0) begin
        pend[r.txn].accept_cycle = model.cycle + 1;
        model.note_request(r.msg.addr);
      end
      if (r.msg.op == REQ_UPGRADE) upgrade_sent[r.msg.addr] = model.cycle;
      `GW_TB_NOTE(model, $sformatf("core %0d: %s line 0x%0h txn %0d", core, r.msg.op.name(),
                                   r.msg.addr, r.msg.txn));
    end else vif.req_valid <= 1'b0;

    // Writeback channel, header held over both beats
    if (wb_beat == 1) begin
      wb_msg_t m;
      m = wb_q.pop_front();
      m.data = wb_data_q.pop_front()[BEAT_WIDTH+:BEAT_WIDTH];
      vif.wb_valid <= 1'b1;
      vif.wb <= m;
      wb_beat = 0;
    end else if (wb_q.size() > 0 && wb_credits > 0 && wb_q[0].op == WB_ATOMIC) begin
      wb_msg_t m;
      m = wb_q.pop_front();
      m.data = wb_data_q.pop_front()[0+:BEAT_WIDTH];
      wb_credits--;
      pend[int'(m.txn)].at_rec.sent = model.cycle + 1;
      `GW_TB_NOTE(model, $sformatf("core %0d: atomic line 0x%0h txn %0d", core, m.addr, m.txn));
      vif.wb_valid <= 1'b1;
      vif.wb <= m;
    end else if (wb_q.size() > 0 && wb_credits > 0) begin
      wb_msg_t m;
      m = wb_q[0];
      m.data = wb_data_q[0][0+:BEAT_WIDTH];
      wb_credits--;
      model.note_putm_sent(m.addr, wb_data_q[0]);
      `GW_TB_NOTE(model, $sformatf("core %0d: PutM line 0x%0h txn %0d", core, m.addr, m.txn));
      vif.wb_valid <= 1'b1;
      vif.wb <= m;
      wb_beat = 1;
    end else vif.wb_valid <= 1'b0;

    // Response channel towards the L2
    if (up_beat == 1) begin
      gw_rspup_item_t r;
      rspup_msg_t m;
      r = rspup_q.pop_front();
      m.op = r.op;
      m.l2_txn = r.l2_txn;
      m.data = r.data[BEAT_WIDTH+:BEAT_WIDTH];
      vif.rspup_valid <= 1'b1;
      vif.rspup <= m;
      up_beat = 0;
    end else if (rspup_q.size() > 0 && rspup_credits > 0) begin
      rspup_msg_t m;
      m.op = rspup_q[0].op;
      m.l2_txn = rspup_q[0].l2_txn;
      m.data = rspup_q[0].data[0+:BEAT_WIDTH];
      rspup_credits--;
      vif.rspup_valid <= 1'b1;
      vif.rspup <= m;
      if (m.op == RSPUP_COMP_ACK) ack_open.delete(rspup_q[0].addr);
      else snoop_open.delete(rspup_q[0].addr);
      if (is_data_rspup(m.op)) up_beat = 1;
      else void'(rspup_q.pop_front());
    end else vif.rspup_valid <= 1'b0;

    // Credit returns, one pulse per cycle and channel
    if (rspdn_ret.size() > 0 && rspdn_ret[0] <= model.cycle && !hold_rspdn
        && $urandom_range(99) >= cfg.credit_hold_pct) begin
      void'(rspdn_ret.pop_front());
      rspdn_given++;
      vif.rspdn_credit <= 1'b1;
    end else vif.rspdn_credit <= 1'b0;
    if (fwd_ret.size() > 0 && fwd_ret[0] <= model.cycle && !hold_fwd_credit
        && $urandom_range(99) >= cfg.credit_hold_pct) begin
      void'(fwd_ret.pop_front());
      fwd_given++;
      vif.fwd_credit <= 1'b1;
    end else vif.fwd_credit <= 1'b0;
  endfunction

  // Every held line must still match the global value
  function void summary();
    $display("core %0d: ops %0d, hits %0d, requests %0d, grants %0d (errors %0d), Evict %0d, PutM %0d, snoops %0d",
             core, ops_done, n_hits, n_reqs, n_grants, n_error_grants, n_evicts, n_putms, n_snoops);
    $display("core %0d: snoops on PutM %0d, on Upgrade %0d, stale %0d, owner kept S %0d, Evict then request %0d, blocked %0d, longest request %0d cycles",
             core, n_snp_putm, n_snp_upgrade, n_snp_stale, n_snp_shared_keep, n_evict_reload,
             n_blocked, lat_max);
    if (cfg.split_l1)
      $display("core %0d: fetches %0d, misses filled from the other L1 %0d, copies dropped silently %0d",
               core, n_fetches, n_inner_fills, n_silent_drops);
    if (n_page_reads > 0)
      $display("core %0d: page stream reads %0d in %0d runs, %0d runs to a page end, at most %0d outstanding",
               core, n_page_reads, n_page_runs, n_page_ends, page_depth);
    if (n_atomics > 0 || n_at_malformed > 0)
      $display("core %0d: atomics %0d (error %0d, malformed sent %0d), sent with the line held %0d, behind an Evict %0d, own copy snooped %0d",
               core, n_atomics, n_at_errors, n_at_malformed, n_at_held, n_at_after_evict, n_at_snooped);
    if (n_hints > 0)
      $display("core %0d: stash hints %0d, read %0d (granted %0d), dropped %0d (line held %0d, line busy %0d, no credit, id or room %0d, by choice %0d)",
               core, n_hints, n_hint_reads, n_hint_grants, n_hint_drops, n_hint_held, n_hint_busy, n_hint_full,
               n_hint_skipped);
  endfunction

  function void final_check();
    foreach (st[i])
      if (st[i] != L1_I && twin(i) >= 0 && (st[twin(i)] != st[i] || data[twin(i)] !== data[i]))
        model.fail($sformatf("core %0d: the two L1 copies of line 0x%0h differ (testbench error)", core,
                             tag[i]));
    foreach (st[i])
      if (st[i] != L1_I) begin
        line_data_t exp;
        exp = model.value_of(tag[i]);
        if ((st[i] == L1_M || st[i] == L1_E || st[i] == L1_S) && data[i] !== exp)
          model.fail($sformatf("core %0d: held line 0x%0h differs from the global value at the end",
                               core, tag[i]));
      end
    if (req_credits != REQ_CREDITS || wb_credits != WB_CREDITS || rspup_credits != RSPUP_CREDITS)
      model.fail($sformatf("core %0d: credits at rest req %0d wb %0d rspup %0d, expected %0d %0d %0d",
                           core, req_credits, wb_credits, rspup_credits, REQ_CREDITS, WB_CREDITS,
                           RSPUP_CREDITS));
  endfunction
endclass
