// Test configuration

class gw_tb_cfg;
  string test = "smoke";
  int sets = 16;

  // L1 agents
  bit [NUM_CORES-1:0] active = '1;
  int l1_sets = 4;
  int l1_ways = 2;
  int rspdn_depth = 8;
  int fwd_depth = 4;
  int credit_delay_max = 4;
  int credit_hold_pct = 10;
  int proc_hold_pct = 10;
  int max_outstanding = 8;
  int op_pct = 30;
  int store_pct = 40;
  int evict_permille = 20;
  int evict_reload_pct = 30;
  int snp_keep_pct = 50;
  int ops_per_core = 200;
  bit split_l1;
  int fetch_pct = 40;

  // Random atomics stay off unless a test or a plusarg sets at_pct, the
  // share of random operations sent as atomics. The other two give the
  // share of random evictions followed at once by an atomic on the line and
  // the share of CAS that compare with the location's value.
  int at_pct = 0;
  int at_evict_pct = 30;
  int at_cas_hit_pct = 50;

  // Stash hint reads per core, in percent
  int hint_read_pct[NUM_CORES] = '{default: 50};

  // Memory
  int mem_ready_pct = 80;
  int mem_rd_err_pct = 0;
  int mem_wr_err_pct = 0;
  int mem_latency = 60;
  int mem_jitter = 60;
  int mem_b_delay_max = 120;
  int hazard_window = 16;

  // Watchdog
  int watchdog_cycles = 4000;
  longint max_cycles = 400000;
  int max_errors = 10;
  bit verbose;
  bit log_events;

  // Read overrides from plusargs
  function void read_plusargs();
    int v;
    if ($value$plusargs("TEST=%s", test)) ;
    if ($value$plusargs("RSPDN_CREDITS=%d", v)) rspdn_depth = v;
    if ($value$plusargs("FWD_CREDITS=%d", v)) fwd_depth = v;
    if ($value$plusargs("OPS=%d", v)) ops_per_core = v;
    if ($value$plusargs("WATCHDOG=%d", v)) watchdog_cycles = v;
    if ($value$plusargs("MAX_CYCLES=%d", v)) max_cycles = longint'(v);
    if ($value$plusargs("MAX_ERRORS=%d", v)) max_errors = v;
    if ($test$plusargs("VERBOSE")) verbose = 1;
    if ($value$plusargs("HINT_READ_PCT=%d", v)) foreach (hint_read_pct[c]) hint_read_pct[c] = v;
    if ($value$plusargs("AT_PCT=%d", v)) at_pct = v;
    if ($value$plusargs("AT_EVICT_PCT=%d", v)) at_evict_pct = v;
  endfunction

  function void show();
    $display("cfg: test %s, SETS %0d, L1 %0d sets x %0d ways, credits rsp down %0d fwd %0d",
             test, sets, l1_sets, l1_ways, rspdn_depth, fwd_depth);
    if (split_l1)
      $display("cfg: instruction and data L1 per core, %0d%% of reads are fetches", fetch_pct);
    $display("cfg: ops %0d per core, op %0d%%, store %0d%%, evict %0d per mille, credit hold %0d%%",
             ops_per_core, op_pct, store_pct, evict_permille, credit_hold_pct);
    if (at_pct > 0)
      $display("cfg: atomics %0d%% of random operations, after %0d%% of random evictions, CAS matching %0d%%",
               at_pct, at_evict_pct, at_cas_hit_pct);
    $display("cfg: memory latency %0d plus up to %0d, write response within %0d, ready %0d%%, read errors %0d%%, write errors %0d%%",
             mem_latency, mem_jitter, mem_b_delay_max, mem_ready_pct, mem_rd_err_pct, mem_wr_err_pct);
  endfunction
endclass
