// Atomic cases

  // One completed atomic as a case sees it
  typedef struct {
    int core;
    line_addr_t addr;
    atomic_t at;
    bit err;
    logic [63:0] old;
    line_data_t line;
    longint sent;
    longint answered;
  } at_seen_t;

  // The line values the cases expect, kept apart from the scoreboard
  line_data_t at_ref[line_addr_t];

  // Request credits taken away from a core while its channel is held
  int at_req_held[NUM_CORES];

  function void at_preset();
    case (cfg.test)
      "at_ops", "at_states", "at_putm_cross", "at_victim", "at_errors", "at_order", "at_counter", "at_meet": begin
        cfg.log_events = 1;
        cfg.evict_permille = 0;
        cfg.snp_keep_pct = 100;
        cfg.max_cycles = 1500000;
      end
      default: ;
    endcase
  endfunction

  task run_at(output bit known);
    known = 1;
    case (cfg.test)
      "at_ops": test_at_ops();
      "at_states": test_at_states();
      "at_putm_cross": test_at_putm_cross();
      "at_victim": test_at_victim();
      "at_errors": test_at_errors();
      "at_order": test_at_order();
      "at_counter": test_at_counter();
      "at_meet": test_at_meet();
      default: known = 0;
    endcase
  endtask

  // Atomic fields, values and lines

  function atomic_t at_make(int kind, logic [1:0] size, int offset, logic [63:0] operand,
                            logic [63:0] compare = '0);
    atomic_t at;
    at.op = atomic_op_e'(kind);
    at.size = size;
    at.offset = LINE_OFFSET_BITS'(offset);
    at.operand = operand;
    at.compare = compare;
    return at;
  endfunction

  function logic [63:0] at_mask(logic [1:0] size);
    return size == AT_SIZE_8 ? 64'hFFFF_FFFF_FFFF_FFFF : 64'h0000_0000_FFFF_FFFF;
  endfunction

  function logic [63:0] at_get(line_data_t d, atomic_t at);
    if (at.size == AT_SIZE_8) return d[int'(at.offset)*8+:64];
    return {32'b0, d[int'(at.offset)*8+:32]};
  endfunction

  function line_data_t at_put(line_data_t d, atomic_t at, logic [63:0] v);
    if (at.size == AT_SIZE_8) d[int'(at.offset)*8+:64] = v;
    else d[int'(at.offset)*8+:32] = v[31:0];
    return d;
  endfunction

  function bit at_less_signed(logic [63:0] a, logic [63:0] b, logic [1:0] size);
    if (size == AT_SIZE_8) return $signed(a) < $signed(b);
    return $signed(a[31:0]) < $signed(b[31:0]);
  endfunction

  // New value of the location from its old value
  function logic [63:0] at_value(atomic_t at, logic [63:0] old);
    logic [63:0] a, b, c, r;
    a = old & at_mask(at.size);
    b = at.operand & at_mask(at.size);
    c = at.compare & at_mask(at.size);
    case (at.op)
      AT_ADD: r = a + b;
      AT_CLR: r = a & ~b;
      AT_EOR: r = a ^ b;
      AT_SET: r = a | b;
      AT_SMAX: r = at_less_signed(a, b, at.size) ? b : a;
      AT_SMIN: r = at_less_signed(a, b, at.size) ? a : b;
      AT_UMAX: r = a < b ? b : a;
      AT_UMIN: r = a < b ? a : b;
      AT_SWAP: r = b;
      AT_CAS: r = a == c ? b : a;
      default: r = a;
    endcase
    return r & at_mask(at.size);
  endfunction

  function line_data_t at_after(line_data_t d, atomic_t at);
    return at_put(d, at, at_value(at, at_get(d, at)));
  endfunction

  function string at_text(atomic_t at);
    string name;
    name = at.op < AT_OPS ? at.op.name() : $sformatf("op %0d", at.op);
    return $sformatf("%s size %0d offset %0d operand 0x%016h compare 0x%016h", name, at.size, at.offset, at.operand,
                     at.compare);
  endfunction

  function line_data_t at_expected(line_addr_t a);
    if (!at_ref.exists(a)) at_ref[a] = model.value_of(a);
    return at_ref[a];
  endfunction

  // Atomics of one core for a line answered since a cycle
  function void at_answers(int core, line_addr_t a, longint from, ref at_seen_t found[$]);
    found.delete();
    foreach (l1[core].at_log[i])
      if (l1[core].at_log[i].addr == a && l1[core].at_log[i].answered >= from) begin
        at_seen_t s;
        s.core = core;
        s.addr = a;
        s.at = l1[core].at_log[i].at;
        s.err = l1[core].at_log[i].err;
        s.old = l1[core].at_log[i].old;
        s.line = l1[core].at_log[i].line;
        s.sent = l1[core].at_log[i].sent;
        s.answered = l1[core].at_log[i].answered;
        found.push_back(s);
      end
  endfunction

  function void at_answers_all(line_addr_t a, longint from, ref at_seen_t found[$]);
    at_seen_t one[$];
    found.delete();
    foreach (l1[c]) begin
      at_answers(c, a, from, one);
      foreach (one[i]) found.push_back(one[i]);
    end
  endfunction

  // Wait for n answers of one core for a line, or fail after a limit
  task automatic at_wait(string what, int core, line_addr_t a, longint from, int n, ref at_seen_t found[$],
                         input int limit = 5000);
    longint t;
    t = model.cycle;
    do begin
      next_cycle();
      at_answers(core, a, from, found);
    end while (found.size() < n && model.cycle - t < longint'(limit));
    if (found.size() < n)
      model.fail($sformatf("%s: core %0d got %0d of %0d AtomicData for line 0x%0h within %0d cycles", what, core,
                           found.size(), n, a, limit));
  endtask

  // Send one atomic with nothing else running and check its answer against
  // the value the case expects, which it then updates
  task automatic at_do(string what, int core, line_addr_t a, atomic_t at, output at_seen_t r,
                       input bit err = 0);
    at_seen_t found[$];
    line_data_t prior;
    longint t0;
    prior = at_expected(a);
    t0 = model.cycle;
    atomic(core, a, at);
    wait_idle();
    at_answers(core, a, t0, found);
    r.core = core;
    r.addr = a;
    r.at = at;
    r.err = 1;
    r.old = '0;
    r.line = '0;
    r.sent = -1;
    r.answered = -1;
    if (found.size() != 1) begin
      model.fail($sformatf("%s: core %0d got %0d AtomicData for %s on line 0x%0h, expected one", what, core,
                           found.size(), at_text(at), a));
      return;
    end
    r = found[0];
    at_check(what, r, prior, err);
    if (!r.err && !err) at_ref[a] = at_after(prior, at);
  endtask

  // Check one answer against the line before the atomic
  function void at_check(string what, at_seen_t r, line_data_t prior, bit err);
    logic [63:0] expected;
    if (r.err != err) begin
      model.fail($sformatf("%s: core %0d %s on line 0x%0h answered %s, expected %s", what, r.core, at_text(r.at),
                           r.addr, r.err ? "with the error flag" : "without the error flag",
                           err ? "the error flag" : "no error flag"));
      return;
    end
    if (err) return;
    expected = at_get(prior, r.at);
    if ((r.old & at_mask(r.at.size)) !== expected)
      model.fail($sformatf("%s: core %0d %s on line 0x%0h returned old value 0x%016h, expected 0x%016h", what,
                           r.core, at_text(r.at), r.addr, r.old & at_mask(r.at.size), expected));
    if (r.line !== prior)
      for (int w = 0; w < WORDS_PER_LINE; w++)
        if (r.line[w*64+:64] !== prior[w*64+:64])
          model.fail($sformatf("%s: core %0d %s on line 0x%0h returned word %0d 0x%016h, the line held 0x%016h",
                               what, r.core, at_text(r.at), r.addr, w, r.line[w*64+:64], prior[w*64+:64]));
  endfunction

  // Read a line into a core and return its copy
  task automatic at_load(string what, int core, line_addr_t a, output line_data_t d, input bit keep = 0);
    int idx;
    op(core, OP_LOAD, a);
    wait_idle();
    idx = l1[core].find_way(a);
    d = '0;
    if (idx < 0) model.fail($sformatf("%s: core %0d holds no copy of line 0x%0h after a load", what, core, a));
    else d = l1[core].data[idx];
    if (!keep) begin
      op(core, OP_EVICT, a);
      wait_idle();
    end
  endtask

  // Read a line and compare it with the value the case expects
  task automatic at_read_check(string what, int core, line_addr_t a, input bit keep = 0);
    line_data_t d, expected;
    expected = at_expected(a);
    at_load(what, core, a, d, keep);
    if (d !== expected)
      for (int w = 0; w < WORDS_PER_LINE; w++)
        if (d[w*64+:64] !== expected[w*64+:64])
          model.fail($sformatf("%s: core %0d read word %0d of line 0x%0h as 0x%016h, expected 0x%016h", what, core,
                               w, a, d[w*64+:64], expected[w*64+:64]));
  endtask

  // Snoops of every core for a line since a cycle, against the holders
  function void at_expect_snoops(string what, line_addr_t a, longint from, bit held[NUM_CORES], int either = -1);
    foreach (held[c]) begin
      int inv, shared;
      inv = snoop_count(c, a, from, FWD_SNP_INV);
      shared = snoop_count(c, a, from, FWD_SNP_SHARED);
      if (shared != 0)
        model.fail($sformatf("%s: core %0d got %0d SnpShared for line 0x%0h, an atomic sends SnpInv only", what, c,
                             shared, a));
      if (c == either && inv <= 1) continue;
      if (inv != (held[c] ? 1 : 0))
        model.fail($sformatf("%s: core %0d %s line 0x%0h and got %0d SnpInv, expected %0d", what, c,
                             held[c] ? "held" : "did not hold", a, inv, held[c] ? 1 : 0));
    end
  endfunction

  function void at_holders(line_addr_t a, output bit held[NUM_CORES]);
    foreach (held[c]) held[c] = model.state_of(c, a) != L1_I;
  endfunction

  function void at_expect_no_copy(string what, line_addr_t a);
    foreach (l1[c])
      if (model.state_of(c, a) != L1_I)
        model.fail($sformatf("%s: core %0d still holds line 0x%0h after an atomic", what, c, a));
  endfunction

  // Hold a core's request channel by taking its credits away
  function void at_hold_req(int core);
    at_req_held[core] += l1[core].req_credits;
    l1[core].req_credits = 0;
  endfunction

  function void at_release_req(int core);
    l1[core].req_credits += at_req_held[core];
    at_req_held[core] = 0;
  endfunction

  // Data array row that holds one beat of a line in its bank
  task automatic at_find_row(line_addr_t a, int beat, line_data_t d, output int row);
    ram_read(RAM_DATA, line_bank(a));
    row = -1;
    for (int r = 0; r < 2048; r++)
      if (ram_dump[r][BEAT_WIDTH-1:0] === d[beat*BEAT_WIDTH+:BEAT_WIDTH]) begin
        if (row >= 0) model.fail($sformatf("two data rows hold beat %0d of line 0x%0h", beat, a));
        row = r;
      end
    if (row < 0) model.fail($sformatf("no data row holds beat %0d of line 0x%0h", beat, a));
  endtask

  // Flip one bit, or two bits of one word, in the row of a beat
  task automatic at_flip(line_addr_t a, int beat, int word, bit two, line_data_t d, output int row);
    at_find_row(a, beat, d, row);
    if (row < 0) return;
    ram_flip(RAM_DATA, line_bank(a), row, word * 64 + INJECT_BIT_A, two ? word * 64 + INJECT_BIT_B : -1);
    $display("tb: flipped %0d bit%s of word %0d in beat %0d of line 0x%0h (row %0d)", two ? 2 : 1, two ? "s" : "",
             word, beat, a, row);
  endtask

  function line_data_t at_flipped(line_data_t d, int beat, int word, bit two);
    d[beat*BEAT_WIDTH+word*64+INJECT_BIT_A] ^= 1'b1;
    if (two) d[beat*BEAT_WIDTH+word*64+INJECT_BIT_B] ^= 1'b1;
    return d;
  endfunction

  // Flush one line and compare memory with the value given
  task automatic at_flush_check(string what, line_addr_t a, line_data_t expected);
    bit completed;
    line_data_t seen;
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(mnt_addr_cmd(MNT_FLUSH, a, a), completed);
    set_irq_enable(32'h0);
    seen = gw_tb_mem::read_line(a);
    if (seen !== expected)
      for (int w = 0; w < WORDS_PER_LINE; w++)
        if (seen[w*64+:64] !== expected[w*64+:64])
          model.fail($sformatf("%s: memory holds word %0d of line 0x%0h as 0x%016h after a Flush, expected 0x%016h",
                               what, w, a, seen[w*64+:64], expected[w*64+:64]));
  endtask

  task automatic at_expect_protocol(string what, int core, int channel, int opcode, int cause);
    logic [APB_DATA_WIDTH-1:0] info, expected;
    expected = (32'(cause) << 12) | (32'(opcode) << 8) | (32'(channel) << 4) | 32'(core);
    rd(R_PROTOCOL_INFO, info);
    if (info !== expected)
      model.fail($sformatf("%s: ERR_PROTOCOL_INFO 0x%08h, expected 0x%08h (core %0d, channel %0d, opcode %0d, cause %0d)",
                           what, info, expected, core, channel, opcode, cause));
  endtask

  // Operations at both sizes over limit values

  function logic [63:0] at_limit(int k, logic [1:0] size);
    logic [63:0] junk;
    junk = {$urandom, 32'b0};
    if (size == AT_SIZE_8)
      case (k)
        0: return 64'h0;
        1: return 64'h1;
        2: return 64'h7FFF_FFFF_FFFF_FFFF;
        3: return 64'h8000_0000_0000_0000;
        4: return 64'hFFFF_FFFF_FFFF_FFFF;
        default: return {$urandom, $urandom};
      endcase

    // The upper half of a 4-byte operand must be ignored, so fill it
    case (k)
      0: return junk | 64'h0;
      1: return junk | 64'h1;
      2: return junk | 64'h7FFF_FFFF;
      3: return junk | 64'h8000_0000;
      4: return junk | 64'hFFFF_FFFF;
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function int at_offset(logic [1:0] size, int n);
    int offsets8[8] = '{0, 8, 24, 32, 40, 56, 16, 48};
    int offsets4[8] = '{0, 4, 28, 32, 36, 60, 44, 12};
    return size == AT_SIZE_8 ? offsets8[n%8] : offsets4[n%8];
  endfunction

  task test_at_ops();
    string what;
    pool_t lines;
    int n, combos;
    what = "at_ops";
    case_start();
    for (int i = 0; i < 8; i++) lines.push_back(fresh_line($urandom_range(cfg.sets - 1), i % NUM_BANKS));
    n = 0;
    combos = 0;
    for (int kind = 0; kind < AT_OPS; kind++)
      for (int s = 0; s < 2; s++) begin
        logic [1:0] size;
        atomic_op_e name;
        size = s == 0 ? AT_SIZE_4 : AT_SIZE_8;
        name = atomic_op_e'(kind);
        $display("tb: [%0d] %s at %0d bytes", model.cycle, name.name(), size == AT_SIZE_8 ? 8 : 4);
        for (int i = 0; i < 6; i++)
          for (int j = 0; j < 6; j++) begin
            line_addr_t a;
            logic [63:0] old, operand, compare;
            int offset, setter, doer, reader;
            at_seen_t r;
            a = lines[n%lines.size()];
            offset = at_offset(size, n);
            setter = n % NUM_CORES;
            doer = (n + 3) % NUM_CORES;
            reader = (n + 5) % NUM_CORES;
            old = at_limit(i, size);
            operand = at_limit(j, size);

            // Match a CAS on every other pair, and once on the low half only
            compare = at_limit(5, size);
            if (kind == AT_CAS && (i + j) % 2 == 0) compare = old;
            if (kind == AT_CAS && size == AT_SIZE_4 && j == 5) compare = {~old[63:32], old[31:0]};

            // Set the location with a SWAP, then run the operation
            at_do(what, setter, a, at_make(AT_SWAP, size, offset, old), r);
            at_do(what, doer, a, at_make(kind, size, offset, operand, compare), r);
            combos++;

            // Read back from a third core, now and then keeping the copy
            // so that the next atomic on the line meets a holder
            at_read_check(what, reader, a, n % 5 == 0);
            n++;
          end
      end
    $display("tb: %0d operation pairs checked on %0d lines", combos, lines.size());
    foreach (lines[i]) at_read_check(what, i % NUM_CORES, lines[i]);
    case_end(what);
  endtask

  // Line states at the decision

  // One atomic on a line prepared in a state, checked for its snoops,
  // memory reads and data
  task automatic at_state_case(string what, int core, line_addr_t a, bit expect_read, bit cas_fails = 0);
    bit held[NUM_CORES];
    at_seen_t r;
    atomic_t at;
    longint t0, first;
    int reads;
    logic [APB_DATA_WIDTH-1:0] misses;
    at_holders(a, held);
    at = at_make(AT_ADD, AT_SIZE_8, 8 * $urandom_range(7), 64'h1_0000_0001);
    if (cas_fails) at = at_make(AT_CAS, AT_SIZE_8, at.offset, 64'h1234, ~at_get(at_expected(a), at));

    // Clear the partition's miss count, which counts an atomic's miss
    wr(R_MISS_COUNT, 32'h0);
    t0 = model.cycle;
    at_do(what, core, a, at, r);
    rd(R_MISS_COUNT, misses);
    if (misses != (expect_read ? 1 : 0))
      model.fail($sformatf("%s: MISS_COUNT0 %0d after the atomic, expected %0d", what, misses, expect_read ? 1 : 0));
    at_expect_snoops(what, a, t0, held);
    at_expect_no_copy(what, a);
    reads = mem_count(0, a, t0, first);
    if (reads != (expect_read ? 1 : 0))
      model.fail($sformatf("%s: line 0x%0h read %0d times from memory, expected %0d", what, a, reads,
                           expect_read ? 1 : 0));
    $display("tb: [%0d] %s: core %0d, old value 0x%016h, holders snooped %0d", model.cycle, what, core, r.old,
             $countones({held[7], held[6], held[5], held[4], held[3], held[2], held[1], held[0]}));
    at_read_check(what, (core + 4) % NUM_CORES, a);
  endtask

  // Take the data of a modified copy as the value the case expects
  function void at_take_copy(int core, line_addr_t a);
    int idx;
    idx = l1[core].find_way(a);
    if (idx >= 0 && l1[core].st[idx] == L1_M) at_ref[a] = l1[core].data[idx];
  endfunction

  // Evict a held line from the requester just before its atomic. With the
  // request channel held, the atomic reaches the L2 first.
  task automatic at_evict_race(string what, int core, line_addr_t a, bit hold);
    bit held[NUM_CORES];
    at_seen_t found[$];
    line_data_t prior;
    longint t0;
    int stale_before;
    at_holders(a, held);
    prior = at_expected(a);
    stale_before = l1[core].n_snp_stale;
    if (hold) at_hold_req(core);
    t0 = model.cycle;
    op(core, OP_EVICT, a);
    atomic(core, a, at_make(AT_EOR, AT_SIZE_4, 4 * $urandom_range(15), 64'h5A5A_5A5A));
    at_wait(what, core, a, t0, 1, found);
    if (hold) begin
      if (l1[core].req_q.size() == 0)
        model.fail($sformatf("%s: the Evict of line 0x%0h left although the request channel was held", what, a));
      at_release_req(core);
    end
    wait_idle();
    if (found.size() == 0) return;
    at_check(what, found[0], prior, 0);
    at_ref[a] = at_after(prior, found[0].at);
    // An Evict that arrives first unlists the requester, so it may see no snoop
    at_expect_snoops(what, a, t0, held, hold ? -1 : core);
    at_expect_no_copy(what, a);
    $display("tb: [%0d] %s: Evict %s, the requester answered %0d snoop%s from I", model.cycle, what,
             hold ? "held until the AtomicData" : "sent one cycle ahead", l1[core].n_snp_stale - stale_before,
             l1[core].n_snp_stale - stale_before == 1 ? "" : "s");
    at_read_check(what, (core + 4) % NUM_CORES, a);
  endtask

  task test_at_states();
    string what;
    line_addr_t a;
    what = "at_states";
    case_start();

    // I, absent and present without a copy
    a = fresh_line(3, 0);
    at_state_case("at_states absent", 0, a, 1);
    a = fresh_line(3, 1);
    op(1, OP_LOAD, a);
    wait_idle();
    op(1, OP_EVICT, a);
    wait_idle();
    at_state_case("at_states present without copies", 0, a, 0);

    // S at other cores, then S at the requester and another core
    a = fresh_line(4, 2);
    for (int c = 1; c <= 3; c++) begin
      op(c, OP_LOAD, a);
      wait_idle();
    end
    at_state_case("at_states S at other cores", 0, a, 0);
    a = fresh_line(4, 1);
    for (int c = 1; c <= 2; c++) begin
      op(c, OP_LOAD, a);
      wait_idle();
    end
    at_state_case("at_states S at other cores, CAS failing", 0, a, 0, 1);
    a = fresh_line(4, 3);
    op(0, OP_LOAD, a);
    wait_idle();
    op(2, OP_LOAD, a);
    wait_idle();
    at_state_case("at_states S at the requester", 0, a, 0);

    // E and M at another core
    a = fresh_line(5, 0);
    op(1, OP_LOAD, a);
    wait_idle();
    at_state_case("at_states E at another core", 0, a, 0);
    a = fresh_line(5, 1);
    op(1, OP_STORE, a);
    wait_idle();
    at_take_copy(1, a);
    at_state_case("at_states M at another core", 0, a, 0);

    // E and M at the requester
    a = fresh_line(6, 2);
    op(0, OP_LOAD, a);
    wait_idle();
    at_state_case("at_states E at the requester", 0, a, 0);
    a = fresh_line(6, 3);
    op(0, OP_STORE, a);
    wait_idle();
    at_take_copy(0, a);
    at_state_case("at_states M at the requester", 0, a, 0);

    // The requester's Evict overtaken by its atomic, in E and in S
    for (int round = 0; round < 4; round++) begin
      a = fresh_line(7 + round, round % NUM_BANKS);
      op(2, OP_LOAD, a);
      wait_idle();
      if (round % 2 == 1) begin
        op(3, OP_LOAD, a);
        wait_idle();
      end
      at_evict_race($sformatf("at_states Evict overtaken, %s", round % 2 == 1 ? "S" : "E"), 2, a, 1);
    end

    // The Evict sent beside the atomic, either may arrive first
    for (int round = 0; round < 4; round++) begin
      a = fresh_line(11 + round, round % NUM_BANKS);
      op(5, OP_LOAD, a);
      wait_idle();
      at_evict_race("at_states Evict beside the atomic", 5, a, 0);
    end
    case_end(what);
  endtask

  // A PutM of the owner crossing the atomic's SnpInv
  task test_at_putm_cross();
    string what;
    pool_t pool;
    longint putm_before, crossed, decided_first;
    what = "at_putm_cross";
    case_start();
    pool = shared_pool(16);
    putm_before = sum_count("putm");
    crossed = 0;
    decided_first = 0;
    for (int round = 0; round < 48; round++) begin
      line_addr_t x;
      int owner, other, gap_putm, gap_atomic;
      longint snooped_before, t0;
      at_seen_t found[$];
      line_data_t prior;
      atomic_t at;
      x = pool[round%pool.size()];
      owner = $urandom_range(NUM_CORES - 1);
      other = (owner + 1 + $urandom_range(NUM_CORES - 2)) % NUM_CORES;
      op(owner, OP_STORE, x);
      wait_idle();
      at_take_copy(owner, x);
      prior = at_expected(x);
      at = at_make(AT_ADD, round % 2 == 0 ? AT_SIZE_8 : AT_SIZE_4, 8 * $urandom_range(7), 64'h0000_0001_0000_0003);
      gap_putm = $urandom_range(3);
      gap_atomic = $urandom_range(3);
      snooped_before = l1[owner].n_snp_putm;
      t0 = model.cycle;
      fork
        begin
          wait_cycles(gap_putm);
          op(owner, OP_EVICT, x);
        end
        begin
          wait_cycles(gap_atomic);
          atomic(other, x, at);
        end
      join
      wait_idle();
      at_answers(other, x, t0, found);
      if (found.size() != 1) begin
        model.fail($sformatf("%s: round %0d, core %0d got %0d AtomicData for line 0x%0h", what, round, other,
                             found.size(), x));
        continue;
      end
      at_check(what, found[0], prior, 0);
      at_ref[x] = at_after(prior, at);
      if (l1[owner].n_snp_putm > snooped_before) crossed++;
      else if (snoop_count(owner, x, t0, FWD_SNP_INV) == 0) decided_first++;
      if (round % 4 == 3) at_read_check(what, (other + 1) % NUM_CORES, x);
    end
    $display("tb: %0d SnpInv found the PutM waiting for its WbAck, %0d PutM decided before the atomic", crossed,
             decided_first);
    if (crossed == 0) model.fail("corner not reached: no atomic's SnpInv crossed a PutM");
    if (decided_first == 0) model.fail("corner not reached: no PutM was decided before the atomic");
    foreach (pool[i]) at_read_check(what, i % NUM_CORES, pool[i]);
    case_end(what);
  endtask

  // A miss whose victim is dirty and held in an L1
  task test_at_victim();
    string what;
    int way;
    what = "at_victim";
    case_start();
    way = 5;
    set_partition(0, 1);
    set_partition(3, 1);
    set_way_mask(1, WAYS'(1) << way);
    for (int round = 0; round < 6; round++) begin
      line_addr_t v, x;
      line_data_t vdata;
      at_seen_t r;
      longint t0, first;
      bit held[NUM_CORES];
      string kind;
      v = fresh_line(case_set, case_bank);
      x = fresh_line(case_set, case_bank);

      // Place the victim in the one way of partition 1, then leave it
      // modified in core 3, or dirty in the L2 and shared by cores 4 and 5
      op(3, OP_STORE, v);
      wait_idle();
      if (round % 2 == 0) begin
        kind = "modified in an L1";
        at_take_copy(3, v);
      end else begin
        kind = "dirty in the L2 and shared by two L1s";
        at_take_copy(3, v);
        op(3, OP_EVICT, v);
        wait_idle();
        op(4, OP_LOAD, v);
        wait_idle();
        op(5, OP_LOAD, v);
        wait_idle();
      end
      vdata = at_expected(v);
      at_holders(v, held);
      t0 = model.cycle;
      at_do(what, 0, x, at_make(AT_UMAX, AT_SIZE_8, 8 * (round % 8), 64'hFFFF_0000_0000_0000), r);
      wait_cycles(cfg.mem_b_delay_max + 20);
      foreach (held[c])
        if (held[c] && snoop_count(c, v, t0, FWD_SNP_INV) != 1)
          model.fail($sformatf("%s: core %0d held victim 0x%0h (%s) and got %0d SnpInv", what, c, v, kind,
                               snoop_count(c, v, t0, FWD_SNP_INV)));
      at_expect_no_copy(what, v);
      if (mem_count(1, v, t0, first) != 1)
        model.fail($sformatf("%s: victim 0x%0h (%s) written %0d times, expected once", what, v, kind,
                             mem_count(1, v, t0, first)));
      if (gw_tb_mem::read_line(v) !== vdata)
        model.fail($sformatf("%s: memory lacks the data of victim 0x%0h (%s)", what, v, kind));
      if (mem_count(0, x, t0, first) != 1)
        model.fail($sformatf("%s: atomic miss on line 0x%0h read it %0d times", what, x, mem_count(0, x, t0, first)));
      $display("tb: [%0d] atomic miss on line 0x%0h evicted victim 0x%0h %s", model.cycle, x, v, kind);
      at_read_check(what, 6, x);
      at_read_check(what, 6, v);
    end
    set_partition(0, 0);
    set_partition(3, 0);
    set_way_mask(1, 16'hFFFF);
    case_end(what);
  endtask

  // Error cases

  task automatic at_refill_error(string what);
    line_addr_t a;
    at_seen_t r;
    longint t0, first;
    a = fresh_line(2, 1);
    gw_tb_mem::fail_next_read[a] = 1;
    t0 = model.cycle;
    at_do(what, 1, a, at_make(AT_ADD, AT_SIZE_8, 16, 64'h77), r, 1);
    if (mem_count(0, a, t0, first) != 1) model.fail($sformatf("%s: the atomic miss did not read its line once", what));
    expect_event(IRQ_MEM_READ, 0, what);
    expect_addr_log(R_MEM_READ_LO, a, what);
    clear_event(IRQ_MEM_READ, what);

    // The line stays as memory holds it, and a later atomic succeeds
    at_read_check(what, 2, a);
    at_do(what, 1, a, at_make(AT_ADD, AT_SIZE_8, 16, 64'h77), r);
    at_read_check(what, 2, a);
  endtask

  task automatic at_retired_set(string what);
    line_addr_t x, y, z;
    logic [639:0] row_before;
    int changed[$];
    int bank, set;
    at_seen_t r;
    bit completed;
    bank = 3;
    set = 13;

    // Retire a dirty way by flipping two bits of its tag
    x = fresh_line(set, bank);
    ram_read(RAM_TAG, bank);
    row_before = ram_dump[set];
    op(0, OP_STORE, x);
    wait_idle();
    op(0, OP_EVICT, x);
    wait_idle();
    ram_read(RAM_TAG, bank);
    for (int i = 0; i < 640; i++) if (ram_dump[set][i] !== row_before[i]) changed.push_back(i);
    if (changed.size() < 2) begin
      model.fail($sformatf("%s: installing a dirty line changed fewer than two bits of its tag row", what));
      return;
    end
    ram_flip(RAM_TAG, bank, set, changed[0], changed[1]);
    model.golden[x] = gw_tb_mem::read_line(x);
    model.discard_open.delete(x);
    at_ref.delete(x);

    // Atomic misses in the set answer with the error flag. No data error
    // explains that flag to the scoreboard, so mark both lines while they fail.
    y = fresh_line(set, bank);
    z = fresh_line(set, bank);
    model.poisoned[y] = 1;
    model.poisoned[z] = 1;
    at_do({what, " (first lookup of the set)"}, 1, y, at_make(AT_SET, AT_SIZE_4, 8, 64'h10), r, 1);
    at_do({what, " (set with a retired way)"}, 2, z, at_make(AT_SET, AT_SIZE_4, 8, 64'h10), r, 1);
    model.poisoned.delete(y);
    model.poisoned.delete(z);
    expect_event(1, 0, what);
    clear_event(1, what);

    // A set and way Invalidate clears the way and the atomics succeed
    set_irq_enable(32'(1) << IRQ_MNT_DONE);
    mnt_run(mnt_sw_cmd(MNT_INVAL, set, set, 0, WAYS - 1, 4'(1) << bank), completed);
    set_irq_enable(32'h0);
    at_ref.delete(x);
    at_do(what, 1, y, at_make(AT_SET, AT_SIZE_4, 8, 64'h10), r);
    at_do(what, 2, z, at_make(AT_SET, AT_SIZE_4, 8, 64'h10), r);
    at_read_check(what, 4, y);
    at_read_check(what, 4, z);
  endtask

  // A malformed atomic changes nothing and logs a protocol error
  task automatic at_bad(string what, int core, atomic_t at);
    line_addr_t a;
    line_data_t prior;
    at_seen_t r;
    longint t0, first;
    bit held[NUM_CORES];
    a = fresh_line(9, core % NUM_BANKS);
    op((core + 1) % NUM_CORES, OP_LOAD, a);
    wait_idle();
    prior = at_expected(a);
    at_holders(a, held);
    t0 = model.cycle;
    at_do(what, core, a, at, r, 1);
    foreach (held[c])
      if (snoop_count(c, a, t0, FWD_SNP_INV) + snoop_count(c, a, t0, FWD_SNP_SHARED) != 0)
        model.fail($sformatf("%s: core %0d was snooped for line 0x%0h by a malformed atomic", what, c, a));
    if (model.state_of((core + 1) % NUM_CORES, a) != L1_E)
      model.fail($sformatf("%s: core %0d lost its copy of line 0x%0h to a malformed atomic", what, (core + 1) % NUM_CORES,
                           a));
    if (mem_count(0, a, t0, first) + mem_count(1, a, t0, first) != 0)
      model.fail($sformatf("%s: line 0x%0h went to or from memory for a malformed atomic", what, a));
    if (r.line !== '0)
      $display("tb: note, %s answered with data other than zeros on the error AtomicData", what);
    expect_event(IRQ_PROTOCOL, 0, what);
    at_expect_protocol(what, core, 1, 1, 3);
    clear_event(IRQ_PROTOCOL, what);
    op((core + 1) % NUM_CORES, OP_EVICT, a);
    wait_idle();
    at_read_check(what, (core + 2) % NUM_CORES, a);
    if (at_expected(a) !== prior) model.fail($sformatf("%s: line 0x%0h changed", what, a));
  endtask

  // A clean line with a double-bit error is read again from memory and the
  // atomic performed on memory's copy
  task automatic at_clean_uncorr(string what, int beat, int word, int offset);
    line_addr_t a;
    line_data_t good;
    at_seen_t r;
    longint t0, first;
    int row;
    a = fresh_line(10, 2);
    load_line(1, a);
    good = at_expected(a);
    at_flip(a, beat, word, 1, good, row);
    if (row < 0) return;
    t0 = model.cycle;
    at_do(what, 3, a, at_make(AT_ADD, AT_SIZE_8, offset, 64'h0000_0100_0000_0001), r);
    if (mem_count(0, a, t0, first) != 1)
      model.fail($sformatf("%s: line 0x%0h read %0d times from memory, expected once after the clean copy failed", what,
                           a, mem_count(0, a, t0, first)));
    expect_event(3, 0, what);
    expect_addr_log(R_DATA_UNCORR_LO, a, what);
    clear_event(3, what);
    at_flush_check(what, a, at_expected(a));
  endtask

  // Two atomics on a clean line with a double-bit error. The first drops
  // the line and refills it, and the second must not lose its result.
  task automatic at_clean_uncorr_pair(string what);
    line_addr_t a;
    line_data_t good, final_value;
    line_data_t steps[$];
    at_seen_t answers[$];
    longint t0;
    int row;
    a = fresh_line(10, 3);
    load_line(1, a);
    good = at_expected(a);
    at_flip(a, 1, 0, 1, good, row);
    if (row < 0) return;
    t0 = model.cycle;
    atomic(3, a, at_make(AT_ADD, AT_SIZE_8, 16, 64'h1));
    atomic(4, a, at_make(AT_ADD, AT_SIZE_8, 16, 64'h100));
    wait_idle();
    at_answers_all(a, t0, answers);
    if (answers.size() != 2) model.fail($sformatf("%s: %0d AtomicData, expected 2", what, answers.size()));
    else if (!at_chain(good, answers, final_value, steps))
      model.fail($sformatf("%s: the two atomics on line 0x%0h returned no order from memory's copy", what, a));
    else at_ref[a] = final_value;
    foreach (answers[i])
      if (answers[i].err) model.fail($sformatf("%s: core %0d got AtomicData with the error flag", what, answers[i].core));
    expect_event(3, 0, what);
    expect_addr_log(R_DATA_UNCORR_LO, a, what);
    clear_event(3, what);
    at_flush_check(what, a, at_ref[a]);
  endtask

  // A dirty line with a double-bit error in another word: performed, with
  // the bad word kept as it was read
  task automatic at_dirty_uncorr_other(string what);
    line_addr_t a;
    line_data_t good, bad;
    at_seen_t found[$];
    atomic_t at;
    longint t0;
    int row;
    logic [APB_DATA_WIDTH-1:0] status;
    a = fresh_line(11, 1);
    op(2, OP_STORE, a);
    wait_idle();
    at_take_copy(2, a);
    op(2, OP_EVICT, a);
    wait_idle();
    good = at_expected(a);
    at_flip(a, 1, 2, 1, good, row);
    if (row < 0) return;
    bad = at_flipped(good, 1, 2, 1);
    model.corrupt(a, bad);
    model.poisoned[a] = 1;
    at_ref[a] = bad;
    at = at_make(AT_SWAP, AT_SIZE_8, 8, 64'hC0FF_EE00_DEAD_BEEF);
    t0 = model.cycle;
    atomic(3, a, at);
    wait_idle();
    at_answers(3, a, t0, found);
    if (found.size() != 1) model.fail($sformatf("%s: %0d AtomicData for line 0x%0h", what, found.size(), a));
    else begin
      line_data_t seen;
      seen = found[0].line;
      if (found[0].err) model.fail($sformatf("%s: AtomicData with the error flag, the location was good", what));
      if ((found[0].old & at_mask(at.size)) !== at_get(good, at))
        model.fail($sformatf("%s: old value 0x%016h, expected 0x%016h", what, found[0].old, at_get(good, at)));
      for (int w = 0; w < WORDS_PER_LINE; w++)
        if (w != WORDS_PER_BEAT + 2 && seen[w*64+:64] !== good[w*64+:64])
          model.fail($sformatf("%s: returned word %0d 0x%016h, expected 0x%016h", what, w, seen[w*64+:64],
                               good[w*64+:64]));
      $display("tb: %s: the word with the double-bit error came back as 0x%016h (stored 0x%016h)", what,
               seen[(WORDS_PER_BEAT+2)*64+:64], bad[(WORDS_PER_BEAT+2)*64+:64]);
    end
    at_ref[a] = at_after(bad, at);
    rd(R_IRQ_STATUS, status);
    $display("tb: %s: IRQ_STATUS 0x%08h after the atomic", what, status);

    // The Flush writes the line as read, with the atomic's value, and logs
    // the uncorrectable word
    at_flush_check(what, a, at_ref[a]);
    rd(R_IRQ_STATUS, status);
    if (!status[3]) model.fail($sformatf("%s: IRQ_STATUS 0x%08h without DATA_UNCORR after the Flush", what, status));
    wr(R_IRQ_STATUS, 32'h8);
    model.poisoned.delete(a);
    model.golden[a] = gw_tb_mem::read_line(a);
    at_ref[a] = model.golden[a];
  endtask

  // A dirty line with a double-bit error in the location: not performed,
  // and the line written back as it was read
  task automatic at_dirty_uncorr_location(string what);
    line_addr_t a;
    line_data_t good, bad;
    at_seen_t r;
    longint t0;
    int row;
    a = fresh_line(12, 0);
    op(4, OP_STORE, a);
    wait_idle();
    at_take_copy(4, a);
    op(4, OP_EVICT, a);
    wait_idle();

    // A sharer taken before the error must still lose its copy
    op(6, OP_LOAD, a);
    wait_idle();
    good = at_expected(a);
    at_flip(a, 0, 3, 1, good, row);
    if (row < 0) return;
    bad = at_flipped(good, 0, 3, 1);
    model.corrupt(a, bad);
    model.poisoned[a] = 1;
    at_ref[a] = bad;
    t0 = model.cycle;
    at_do(what, 5, a, at_make(AT_ADD, AT_SIZE_4, 28, 64'h1), r, 1);
    if (snoop_count(6, a, t0, FWD_SNP_INV) != 1)
      model.fail($sformatf("%s: core 6 held line 0x%0h and got %0d SnpInv", what, a, snoop_count(6, a, t0, FWD_SNP_INV)));
    at_expect_no_copy(what, a);
    expect_event(3, 0, what);
    expect_addr_log(R_DATA_UNCORR_LO, a, what);
    clear_event(3, what);
    at_flush_check(what, a, bad);
    wr(R_IRQ_STATUS, 32'h8);
    model.poisoned.delete(a);
    model.golden[a] = gw_tb_mem::read_line(a);
    at_ref[a] = model.golden[a];

    // Memory's copy then takes the atomic
    at_do(what, 5, a, at_make(AT_ADD, AT_SIZE_4, 28, 64'h1), r);
    at_read_check(what, 6, a);
  endtask

  // A single-bit error in the beat the atomic does not target is corrected,
  // counted and written back corrected
  task automatic at_single(string what, bit dirty);
    line_addr_t a;
    line_data_t good;
    at_seen_t r;
    logic [APB_DATA_WIDTH-1:0] v;
    int row;
    a = fresh_line(14, dirty ? 3 : 2);
    if (dirty) begin
      op(6, OP_STORE, a);
      wait_idle();
      at_take_copy(6, a);
      op(6, OP_EVICT, a);
      wait_idle();
    end else load_line(6, a);
    good = at_expected(a);
    wr(R_DATA_CORR_COUNT, 32'h0);
    at_flip(a, 1, 1, 0, good, row);
    if (row < 0) return;
    at_do(what, 7, a, at_make(AT_EOR, AT_SIZE_8, 24, 64'hFFFF_0000_FFFF_0000), r);
    rd(R_DATA_CORR_COUNT, v);
    if (v != 1) model.fail($sformatf("%s: ERR_DATA_CORR_COUNT %0d, expected 1", what, v));
    expect_event(2, 0, what);
    expect_addr_log(R_DATA_CORR_LO, a, what);
    clear_event(2, what);
    ram_read(RAM_DATA, line_bank(a));
    if (ram_dump[row][BEAT_WIDTH-1:0] !== good[BEAT_WIDTH+:BEAT_WIDTH])
      model.fail($sformatf("%s: row %0d of beat 1 of line 0x%0h was not written back corrected", what, row, a));
    at_read_check(what, 0, a);
  endtask

  task test_at_errors();
    string what;
    what = "at_errors";
    if (cfg.sets != 16) begin
      model.fail("at_errors needs SETS 16");
      return;
    end
    case_start();
    set_irq_enable(32'h0);

    $display("tb: [%0d] refill error on an atomic miss", model.cycle);
    at_refill_error("at_errors refill error");

    $display("tb: [%0d] atomic misses in a set with a retired way", model.cycle);
    at_retired_set("at_errors retired way");

    $display("tb: [%0d] malformed atomics", model.cycle);
    at_bad("at_errors bad op 10", 1, at_make(10, AT_SIZE_8, 0, 64'h1));
    at_bad("at_errors bad op 15", 2, at_make(15, AT_SIZE_4, 4, 64'h1));
    at_bad("at_errors bad size 0", 3, at_make(AT_ADD, 2'd0, 0, 64'h1));
    at_bad("at_errors bad size 1", 4, at_make(AT_SWAP, 2'd1, 2, 64'h1));
    at_bad("at_errors bad offset 8-byte", 5, at_make(AT_ADD, AT_SIZE_8, 4, 64'h1));
    at_bad("at_errors bad offset 4-byte", 6, at_make(AT_CAS, AT_SIZE_4, 34, 64'h1, 64'h0));

    $display("tb: [%0d] clean lines with a double-bit error", model.cycle);
    at_clean_uncorr("at_errors clean, error in the other beat", 1, 2, 8);
    at_clean_uncorr("at_errors clean, error in another word of the beat", 0, 3, 8);
    at_clean_uncorr("at_errors clean, error in the location", 0, 1, 8);
    at_clean_uncorr_pair("at_errors clean, two atomics behind the error");

    $display("tb: [%0d] dirty lines with a double-bit error", model.cycle);
    at_dirty_uncorr_other("at_errors dirty, error in another word");
    at_dirty_uncorr_location("at_errors dirty, error in the location");

    $display("tb: [%0d] single-bit errors in the beat the atomic does not target", model.cycle);
    at_single("at_errors single-bit, clean line", 0);
    at_single("at_errors single-bit, dirty line", 1);
    case_end(what);
  endtask

  // Order of atomics and a read on one line behind queued hits

  // Find an order of the answers in which each old value is the value the
  // previous atomics left, starting from the line given
  function bit at_chain(line_data_t start, at_seen_t answers[$], output line_data_t final_value,
                        ref line_data_t steps[$]);
    bit used[$];
    line_data_t v;
    v = start;
    steps.delete();
    steps.push_back(v);
    foreach (answers[i]) used.push_back(answers[i].err);
    for (int k = 0; k < answers.size(); k++) begin
      int pick;
      pick = -1;
      foreach (answers[i])
        if (!used[i] && pick < 0 && answers[i].line === v) pick = i;
      if (pick < 0) begin
        int left;
        left = 0;
        foreach (used[i]) if (!used[i]) left++;
        if (left == 0) break;
        final_value = v;
        return 0;
      end
      used[pick] = 1;
      v = at_after(v, answers[pick].at);
      steps.push_back(v);
    end
    final_value = v;
    return 1;
  endfunction

  task test_at_order();
    string what;
    pool_t hits;
    line_addr_t x;
    int bank, reads_kept;
    what = "at_order";
    reads_kept = 0;
    case_start();
    bank = 1;

    // Resident lines of the bank with no L1 copy, for the hits
    for (int i = 0; i < 24; i++) hits.push_back(fresh_line(i % cfg.sets, bank));
    foreach (hits[i]) op(7, OP_LOAD, hits[i]);
    wait_idle();
    foreach (hits[i]) op(7, OP_EVICT, hits[i]);
    wait_idle();

    for (int round = 0; round < 24; round++) begin
      line_data_t start, final_value, seen;
      line_data_t steps[$];
      at_seen_t answers[$];
      longint t0;
      int reader, gap;
      bit found;
      x = fresh_line((round * 5) % cfg.sets, bank);
      if (round % 3 != 0) load_line(6, x);
      start = at_expected(x);
      reader = 4;

      // An atomic takes longer than a request to reach its bank, so spread
      // the read from ahead of the atomics to well behind them
      gap = (round % 8) * 4;

      // Hits from three cores, then atomics of four cores on one line and a
      // read from a fifth
      for (int c = 5; c <= 7; c++)
        for (int k = 0; k < 3; k++) op(c, OP_LOAD, hits[(round * 9 + c * 3 + k) % hits.size()]);
      wait_cycles(1);
      t0 = model.cycle;
      for (int c = 0; c < 4; c++)
        atomic(c, x, at_make(AT_ADD, AT_SIZE_8, 8 * ((round + c) % 8), 64'(1) << (c * 8 + round % 8)));
      wait_cycles(gap);
      op(reader, OP_LOAD, x);
      wait_idle();
      at_answers_all(x, t0, answers);
      if (answers.size() != 4) begin
        model.fail($sformatf("%s: round %0d, %0d AtomicData for line 0x%0h, expected 4", what, round, answers.size(),
                             x));
        continue;
      end
      if (!at_chain(start, answers, final_value, steps)) begin
        model.fail($sformatf("%s: round %0d, the old lines of the four atomics on line 0x%0h form no order", what,
                             round, x));
        foreach (answers[i])
          $display("tb:   core %0d %s answered at cycle %0d, old value 0x%016h", answers[i].core,
                   at_text(answers[i].at), answers[i].answered, answers[i].old);
        continue;
      end
      at_ref[x] = final_value;

      // A read that kept its copy saw the line at one point of that order.
      // A later atomic's SnpInv takes the copy, and the scoreboard checked
      // its data at the grant.
      if (l1[reader].find_way(x) >= 0) begin
        seen = l1[reader].data[l1[reader].find_way(x)];
        found = 0;
        foreach (steps[i]) if (steps[i] === seen) found = 1;
        if (!found)
          model.fail($sformatf("%s: round %0d, the read of line 0x%0h saw a value outside the atomics' order", what,
                               round, x));
        reads_kept++;
      end
      for (int c = 5; c <= 7; c++) foreach (hits[i]) op(c, OP_EVICT, hits[i]);
      op(reader, OP_EVICT, x);
      wait_idle();
      at_read_check(what, 6, x);
    end
    $display("tb: %0d of 24 reads kept their copy to the end of the round", reads_kept);
    case_end(what);
  endtask

  // Eight cores counting on one location
  task test_at_counter();
    string what;
    line_addr_t x;
    atomic_t at;
    at_seen_t answers[$];
    logic [63:0] base;
    int per_core, total;
    bit seen[logic [63:0]];
    longint t0;
    what = "at_counter";
    per_core = 40;
    if ($value$plusargs("AT_COUNT=%d", per_core)) ;
    case_start();
    x = fresh_line(8, 2);
    at = at_make(AT_ADD, AT_SIZE_8, 40, 64'h1);
    base = at_get(at_expected(x), at);
    total = per_core * NUM_CORES;
    $display("tb: eight cores add 1 to the word at offset 40 of line 0x%0h, %0d times each", x, per_core);
    t0 = model.cycle;
    for (int i = 0; i < per_core; i++) foreach (l1[c]) atomic(c, x, at);
    wait_idle();
    at_answers_all(x, t0, answers);
    if (answers.size() != total)
      model.fail($sformatf("%s: %0d AtomicData, expected %0d", what, answers.size(), total));
    foreach (answers[i]) begin
      logic [63:0] k;
      if (answers[i].err) model.fail($sformatf("%s: core %0d got an error AtomicData", what, answers[i].core));
      k = answers[i].old - base;
      if (k >= 64'(total))
        model.fail($sformatf("%s: core %0d got old value 0x%016h, outside the count", what, answers[i].core,
                             answers[i].old));
      else if (seen.exists(answers[i].old))
        model.fail($sformatf("%s: old value 0x%016h returned twice", what, answers[i].old));
      seen[answers[i].old] = 1;
    end
    at_ref[x] = at_put(at_expected(x), at, base + 64'(total));
    at_read_check(what, 0, x);
    $display("tb: %0d atomics answered with %0d different old values, the counter reads %0d", answers.size(),
             seen.num(), total);
    case_end(what);
  endtask

  // Atomics meeting other work on their line

  // Two cores on one line in one cycle, with and without their copies
  task automatic at_meet_pair(string what);
    int same_cycle;
    pool_t pool;
    same_cycle = 0;
    pool = shared_pool(8);
    for (int round = 0; round < 24; round++) begin
      line_addr_t x;
      int a, b;
      at_seen_t answers[$];
      line_data_t start, final_value;
      line_data_t steps[$];
      longint t0;
      x = pool[round%pool.size()];
      a = round % NUM_CORES;
      b = (round + 3) % NUM_CORES;
      if (round % 3 == 1) begin
        op(a, OP_LOAD, x);
        op(b, OP_LOAD, x);
        wait_idle();
      end else if (round % 3 == 2) begin
        op(a, OP_STORE, x);
        wait_idle();
        at_take_copy(a, x);
      end
      start = at_expected(x);
      t0 = model.cycle;
      atomic(a, x, at_make(AT_SMAX, AT_SIZE_4, 4 * (round % 16), 64'(round * 3 + 1)));
      atomic(b, x, at_make(AT_SWAP, AT_SIZE_4, 4 * (round % 16), 64'(round * 5 + 7)));
      wait_idle();
      at_answers_all(x, t0, answers);
      if (answers.size() != 2) begin
        model.fail($sformatf("%s: round %0d, %0d AtomicData, expected 2", what, round, answers.size()));
        continue;
      end
      if (answers[0].sent == answers[1].sent) same_cycle++;
      if (!at_chain(start, answers, final_value, steps))
        model.fail($sformatf("%s: round %0d, the two atomics on line 0x%0h were not serialized", what, round, x));
      else at_ref[x] = final_value;
      at_read_check(what, (round + 5) % NUM_CORES, x);
    end
    $display("tb: %0d of 24 atomic pairs were sent in one cycle", same_cycle);
    if (same_cycle == 0) model.fail("corner not reached: no two atomics on one line in one cycle");
  endtask

  // An atomic beside an I/O or stash write: either order, with the final
  // line of that order
  task automatic at_meet_io(string what, bit stash);
    pool_t pool;
    int atomic_first, io_first;
    atomic_first = 0;
    io_first = 0;
    pool = shared_pool(8);
    if (stash) stash_enable(8'hFF);
    for (int round = 0; round < 24; round++) begin
      line_addr_t x;
      gw_tb_io_burst b;
      atomic_t at;
      at_seen_t found[$];
      line_data_t start, after_io, after_atomic, seen;
      logic [GW_IO_LINE_BYTES-1:0] mask;
      int core;
      longint t0;
      x = pool[round%pool.size()];
      core = round % NUM_CORES;
      at = at_make(AT_ADD, AT_SIZE_8, 8 * (round % 8), 64'h0101_0101_0101_0101);
      if (round % 2 == 0) load_line((core + 1) % NUM_CORES, x);
      start = at_expected(x);
      mask = round % 3 == 0 ? '1 : word_mask(round % 8);
      b = stash ? stash_line_write(x, mask, (core + 2) % NUM_CORES) : io_line_write(x, mask);
      t0 = model.cycle;
      fork
        io_push(b);
        begin
          // Let the write's address and data beats get ahead on some rounds
          wait_cycles((round % 6) * 8);
          atomic(core, x, at);
        end
      join
      wait_idle();
      if (!b.answered) model.fail($sformatf("%s: round %0d, the write of line 0x%0h was not answered", what, round, x));
      at_answers(core, x, t0, found);
      if (found.size() != 1) begin
        model.fail($sformatf("%s: round %0d, %0d AtomicData", what, round, found.size()));
        continue;
      end
      after_io = burst_over(b, x, start);
      after_atomic = at_after(start, at);
      if (found[0].line === start) begin
        atomic_first++;
        at_ref[x] = burst_over(b, x, after_atomic);
      end else if (found[0].line === after_io) begin
        io_first++;
        at_ref[x] = at_after(after_io, at);
      end else begin
        model.fail($sformatf("%s: round %0d, the atomic on line 0x%0h returned a line of neither order", what, round,
                             x));
        continue;
      end
      if (found[0].err) model.fail($sformatf("%s: round %0d, error AtomicData", what, round));
      at_read_check(what, (core + 3) % NUM_CORES, x);
    end
    if (stash) stash_enable(8'h00);
    $display("tb: %s: atomic first %0d times, %s write first %0d times", what, atomic_first, stash ? "stash" : "I/O",
             io_first);
    if (atomic_first == 0 || io_first == 0)
      model.fail($sformatf("%s: corner not reached, one of the two orders never happened", what));
  endtask

  // An atomic beside a Load or a Clean or Flush of its line
  task automatic at_meet_mnt(string what, int kind);
    pool_t pool;
    bit completed, short_seen;
    pool = shared_pool(4);
    if (kind == MNT_LOAD) wr(R_WAY_LOCK, 32'h0000_0003);
    for (int round = 0; round < 12; round++) begin
      line_addr_t x;
      atomic_t at;
      at_seen_t found[$];
      int core;
      longint t0;
      x = pool[round%pool.size()];
      core = (round * 3) % NUM_CORES;
      at = at_make(AT_EOR, AT_SIZE_8, 8 * (round % 8), 64'h8000_0000_0000_0001);
      if (round % 2 == 1) begin
        op((core + 1) % NUM_CORES, OP_STORE, x);
        wait_idle();
        at_take_copy((core + 1) % NUM_CORES, x);
      end
      void'(at_expected(x));
      t0 = model.cycle;
      set_irq_enable(32'(1) << IRQ_MNT_DONE);
      fork
        if (kind == MNT_LOAD) lock_load(x, x, 0, completed, short_seen);
        else mnt_run(mnt_addr_cmd(kind, x, x), completed);
        begin
          wait_cycles(round % 6);
          atomic(core, x, at);
        end
      join
      wait_idle();
      at_answers(core, x, t0, found);
      if (found.size() != 1) model.fail($sformatf("%s: round %0d, %0d AtomicData", what, round, found.size()));
      else begin
        at_check(what, found[0], at_ref[x], 0);
        at_ref[x] = at_after(at_ref[x], at);
      end
      at_read_check(what, (core + 2) % NUM_CORES, x);
    end
    if (kind == MNT_LOAD) wr(R_WAY_LOCK, 32'h0);
    foreach (pool[i]) at_flush_check(what, pool[i], at_ref[pool[i]]);
  endtask

  task test_at_meet();
    string what;
    what = "at_meet";

    // The I/O master stays idle unless the test switches it on
    io_on = 1;
    model.io_track = 1;
    case_start();
    $display("tb: [%0d] two atomics on one line in one cycle", model.cycle);
    at_meet_pair("at_meet pair");
    $display("tb: [%0d] atomics beside I/O writes", model.cycle);
    at_meet_io("at_meet I/O write", 0);
    $display("tb: [%0d] atomics beside stash writes", model.cycle);
    at_meet_io("at_meet stash write", 1);
    $display("tb: [%0d] atomics beside a Load", model.cycle);
    at_meet_mnt("at_meet Load", MNT_LOAD);
    $display("tb: [%0d] atomics beside a Clean", model.cycle);
    at_meet_mnt("at_meet Clean", MNT_CLEAN);
    $display("tb: [%0d] atomics beside a Flush", model.cycle);
    at_meet_mnt("at_meet Flush", MNT_FLUSH);
    case_end(what);
  endtask
