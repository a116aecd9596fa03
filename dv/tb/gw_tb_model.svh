// Reference model and scoreboard

typedef class gw_tb_mem;

class gw_tb_model;
  gw_tb_cfg cfg;
  longint cycle;
  int errors;

  // Global line values and store order
  line_data_t golden[line_addr_t];
  int unsigned store_count[line_addr_t];

  // L1 states as the agents hold them
  l1_state_e l1[NUM_CORES][line_addr_t];
  line_addr_t touched[$];

  // Cleaning obligations the L2 may not have seen yet
  int evict_pending[NUM_CORES][line_addr_t];
  int putm_pending[NUM_CORES][line_addr_t];

  // Progress
  longint last_progress;

  // Cycle of the last store per line, and lines an Invalidate may have
  // discarded, whose next value can be the memory copy instead
  longint last_store[line_addr_t];
  bit discard_open[line_addr_t];
  longint discards_seen;

  // Counts
  longint loads_checked;
  longint stores;
  longint grants[rspdn_op_e];
  longint error_grants;
  longint swmr_checks;
  longint data_checks;

  function new(gw_tb_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= cfg.max_errors) $fatal(1, "TEST FAILED: %0d errors, stopping", errors);
  endfunction

  function void note(string msg);
    if (cfg.verbose) $display("[%0d] %s", cycle, msg);
  endfunction

  function line_data_t value_of(line_addr_t a);
    if (golden.exists(a)) return golden[a];
    return init_line(a);
  endfunction

  // Reset to the memory contents, because everything above memory is lost
  function void reset(ref line_data_t mem[line_addr_t]);
    golden.delete();
    foreach (mem[a]) golden[a] = mem[a];
    for (int c = 0; c < NUM_CORES; c++) begin
      l1[c].delete();
      evict_pending[c].delete();
      putm_pending[c].delete();
    end
    touched.delete();
    last_store.delete();
    discard_open.delete();
    last_progress = cycle;
  endfunction

  function l1_state_e state_of(int core, line_addr_t a);
    if (l1[core].exists(a)) return l1[core][a];
    return L1_I;
  endfunction

  function void set_state(int core, line_addr_t a, l1_state_e st);
    if (st == L1_I) l1[core].delete(a);
    else l1[core][a] = st;
    touched.push_back(a);
  endfunction

  // Store into the global order; only an M holder may store
  function void store(int core, line_addr_t a, int w, word_t v);
    line_data_t d;
    if (state_of(core, a) != L1_M)
      fail($sformatf("core %0d stores to line 0x%0h without M (model error)", core, a));
    d = value_of(a);
    d[w*64+:64] = v;
    golden[a] = d;
    last_store[a] = cycle;
    if (!store_count.exists(a)) store_count[a] = 0;
    store_count[a]++;
    stores++;
  endfunction

  // Compare one word of a load
  function void check_load(int core, line_addr_t a, int w, word_t seen);
    word_t exp;
    exp = value_of(a)[w*64+:64];
    loads_checked++;
    if (seen !== exp)
      fail($sformatf("core %0d load line 0x%0h word %0d: expected 0x%016h (%s), seen 0x%016h (%s)",
                     core, a, w, exp, word_origin(exp), seen, word_origin(seen)));
  endfunction

  // Compare a whole line delivered with a grant
  function void check_line(int core, line_addr_t a, line_data_t seen, string what);
    line_data_t exp;
    exp = value_of(a);
    data_checks++;
    if (seen !== exp && discard_open.exists(a) && seen === gw_tb_mem::read_line(a)) begin
      note($sformatf("line 0x%0h discarded by Invalidate, memory copy taken", a));
      golden[a] = seen;
      discards_seen++;
      exp = seen;
    end
    if (seen !== exp) begin
      for (int w = 0; w < WORDS_PER_LINE; w++)
        if (seen[w*64+:64] !== exp[w*64+:64]) begin
          fail($sformatf("core %0d %s line 0x%0h word %0d: expected 0x%016h (%s), seen 0x%016h (%s)",
                         core, what, a, w, exp[w*64+:64], word_origin(exp[w*64+:64]),
                         seen[w*64+:64], word_origin(seen[w*64+:64])));
          break;
        end
    end
  endfunction

  // No other agent holds the line or owes the L2 an eviction for it
  function bit others_quiet(int core, line_addr_t a);
    for (int c = 0; c < NUM_CORES; c++) begin
      if (c == core) continue;
      if (state_of(c, a) != L1_I) return 0;
      if (evict_pending[c].exists(a)) return 0;
      if (putm_pending[c].exists(a)) return 0;
    end
    return 1;
  endfunction

  function bit any_holder(line_addr_t a);
    for (int c = 0; c < NUM_CORES; c++) if (state_of(c, a) != L1_I) return 1;
    return 0;
  endfunction

  function void note_evict(int core, line_addr_t a);
    if (!evict_pending[core].exists(a)) evict_pending[core][a] = 0;
    evict_pending[core][a]++;
  endfunction

  function void note_putm(int core, line_addr_t a, bit sent);
    if (sent) putm_pending[core][a] = 1;
    else putm_pending[core].delete(a);
  endfunction

  // A grant to the core proves its earlier Evict of the line was processed
  function void retire_evict(int core, line_addr_t a);
    evict_pending[core].delete(a);
  endfunction

  function void progress();
    last_progress = cycle;
  endfunction

  // Check one writer or many readers on every line changed this cycle
  function void end_cycle();
    int owners, sharers;
    string who;
    foreach (touched[i]) begin
      line_addr_t a;
      a = touched[i];
      owners = 0;
      sharers = 0;
      who = "";
      for (int c = 0; c < NUM_CORES; c++) begin
        l1_state_e st;
        st = state_of(c, a);
        if (st == L1_E || st == L1_M) owners++;
        if (st == L1_S) sharers++;
        if (st != L1_I) who = {who, $sformatf(" core%0d:%s", c, st.name())};
      end
      swmr_checks++;
      if (owners > 1 || (owners == 1 && sharers > 0))
        fail($sformatf("line 0x%0h held by%s, breaking one writer or many readers", a, who));
    end
    touched.delete();
  endfunction

  function void count_grant(rspdn_op_e op, bit err);
    if (!grants.exists(op)) grants[op] = 0;
    grants[op]++;
    if (err) error_grants++;
    progress();
  endfunction

  function void summary();
    string s;
    s = "";
    foreach (grants[op]) s = {s, $sformatf(" %s %0d", op.name(), grants[op])};
    $display("model: loads checked %0d, stores %0d, grant lines checked %0d, one-writer checks %0d",
             loads_checked, stores, data_checks, swmr_checks);
    $display("model: responses down:%s, error grants %0d, lines written %0d",
             s, error_grants, store_count.num());
  endfunction
endclass
