// Atomic measurements

  localparam int AT_CONTENDED_LIMIT = 16;
  localparam int AT_BANK_LIMIT = 8;

  function void at_measure_preset();
    case (cfg.test)
      "at_contended", "at_bank": begin
        cfg.log_events = 0;
        cfg.mem_jitter = 0;
        cfg.credit_hold_pct = 0;
        cfg.proc_hold_pct = 0;
        cfg.credit_delay_max = 0;
        cfg.mem_ready_pct = 100;
        cfg.evict_permille = 0;
        cfg.max_outstanding = 16;
        cfg.max_cycles = 2000000;
      end
      default: ;
    endcase
  endfunction

  task run_at_measure(output bit known);
    known = 1;
    case (cfg.test)
      "at_contended": test_at_contended();
      "at_bank": test_at_bank();
      default: known = 0;
    endcase
  endtask

  // Cycles per event in the middle of a run, leaving out a quarter of the
  // events at each end to skip the start and the drain
  function real at_rate(longint cycles[$], output int counted, output longint span);
    int first, last;
    cycles.sort();
    counted = 0;
    span = 0;
    if (cycles.size() < 8) return 1.0e9;
    first = cycles.size() / 4;
    last = cycles.size() - 1 - cycles.size() / 4;
    counted = last - first;
    span = cycles[last] - cycles[first];
    return real'(span) / real'(counted);
  endfunction

  // Every answer of a line since a cycle, by answer cycle
  function void at_answer_cycles(line_addr_t a, longint from, ref longint cycles[$], ref int errors);
    at_seen_t found[$];
    at_answers_all(a, from, found);
    foreach (found[i]) begin
      cycles.push_back(found[i].answered);
      if (found[i].err) errors++;
    end
  endfunction

  // Eight cores with one ADD each outstanding on one counter, then the same
  // count of increments made by ReadUnique and a store in the L1
  task test_at_contended();
    string what;
    line_addr_t x;
    atomic_t at;
    longint t0, span;
    longint cycles[$];
    longint store_cycles[$];
    int per_core, counted, errors, done_cores;
    real rate, store_rate;
    logic [63:0] base;
    what = "at_contended";
    per_core = 64;
    if ($value$plusargs("AT_MEASURE_OPS=%d", per_core)) ;
    wait_idle();
    check_first_access();
    x = fresh_line(5, 1);
    at = at_make(AT_ADD, AT_SIZE_8, 0, 64'h1);

    // Bring the counter into the L2
    load_line(0, x);
    base = at_get(at_expected(x), at);
    $display("tb: %s: eight cores, one ADD outstanding each on line 0x%0h, %0d atomics per core", what, x, per_core);
    t0 = model.cycle;
    for (int i = 0; i < per_core; i++) foreach (l1[c]) atomic(c, x, at);
    wait_idle();
    errors = 0;
    at_answer_cycles(x, t0, cycles, errors);
    if (cycles.size() != per_core * NUM_CORES || errors != 0)
      model.fail($sformatf("%s: %0d AtomicData, %0d of them with the error flag, expected %0d without", what,
                           cycles.size(), errors, per_core * NUM_CORES));
    rate = at_rate(cycles, counted, span);
    at_ref[x] = at_put(at_expected(x), at, base + 64'(per_core * NUM_CORES));
    at_read_check(what, 0, x);

    // The same increments as a ReadUnique and a store per core, each core
    // waiting until another core has taken the line from it
    $display("tb: %s: the same %0d increments as ReadUnique and a store", what, per_core * NUM_CORES);
    done_cores = 0;
    foreach (l1[c]) begin
      fork
        automatic int core = c;
        begin
          for (int i = 0; i < per_core; i++) begin
            longint stores_before;
            stores_before = model.stores;
            op(core, OP_STORE, x);
            do next_cycle(); while (l1[core].directed.size() > 0 || l1[core].line_txn.exists(x));
            store_cycles.push_back(model.cycle);
            while (model.state_of(core, x) != L1_I && done_cores < NUM_CORES - 1) next_cycle();
          end
          done_cores++;
        end
      join_none
    end
    wait (done_cores == NUM_CORES);
    wait_idle();
    store_rate = at_rate(store_cycles, counted, span);
    at_ref[x] = model.value_of(x);
    at_read_check(what, 1, x);
    drain();

    report("contended atomics", $sformatf("one every %0.2f cycles over %0d atomics in the middle of %0d (%0d cycles)",
                                          rate, counted, cycles.size(), span),
           $sformatf("one every %0d cycles or fewer", AT_CONTENDED_LIMIT), rate <= real'(AT_CONTENDED_LIMIT));
    begin
      string line;
      line = $sformatf("measure: contended ReadUnique and store: one every %0.2f cycles over %0d increments in the middle of %0d (for comparison, no target)",
                       store_rate, counted, store_cycles.size());
      $display("%s", line);
      results.push_back(line);
    end
  endtask

  // Atomics spread over lines of one bank, each core with several lines
  task test_at_bank();
    string what;
    pool_t lines;
    longint t0, span;
    longint cycles[$];
    int per_core, counted, errors, bank, lines_per_core;
    real rate;
    what = "at_bank";
    per_core = 96;
    if ($value$plusargs("AT_MEASURE_OPS=%d", per_core)) ;
    bank = 2;
    lines_per_core = 8;
    wait_idle();
    check_first_access();

    // Lines of the bank in the L2, with no L1 copy
    for (int i = 0; i < NUM_CORES * lines_per_core; i++) lines.push_back(fresh_line(i % cfg.sets, bank));
    foreach (lines[i]) op(i % NUM_CORES, OP_LOAD, lines[i]);
    wait_idle();
    foreach (lines[i]) op(i % NUM_CORES, OP_EVICT, lines[i]);
    wait_idle();
    foreach (lines[i]) void'(at_expected(lines[i]));
    $display("tb: %s: eight cores, %0d atomics each over %0d lines of bank %0d", what, per_core, lines.size(), bank);

    // Each core walks its own lines, so no atomic waits on its core's last one
    t0 = model.cycle;
    for (int i = 0; i < per_core; i++)
      foreach (l1[c]) begin
        line_addr_t a;
        atomic_t at;
        a = lines[c+NUM_CORES*(i%lines_per_core)];
        at = at_make(i % 2 == 0 ? AT_ADD : AT_EOR, i % 3 == 0 ? AT_SIZE_4 : AT_SIZE_8, 8 * (i % 8), 64'(i + 1));
        atomic(c, a, at);
        at_ref[a] = at_apply(at_ref[a], at);
      end
    wait_idle();
    errors = 0;
    foreach (lines[i]) at_answer_cycles(lines[i], t0, cycles, errors);
    if (cycles.size() != per_core * NUM_CORES || errors != 0)
      model.fail($sformatf("%s: %0d AtomicData, %0d of them with the error flag, expected %0d without", what,
                           cycles.size(), errors, per_core * NUM_CORES));
    rate = at_rate(cycles, counted, span);
    foreach (lines[i]) if (i % 8 == 0) at_read_check(what, i % NUM_CORES, lines[i]);
    drain();
    report("atomics in one bank", $sformatf("one every %0.2f cycles over %0d atomics in the middle of %0d (%0d cycles)",
                                            rate, counted, cycles.size(), span),
           $sformatf("one every %0d cycles or fewer", AT_BANK_LIMIT), rate <= real'(AT_BANK_LIMIT));
  endtask
