// Reference model and scoreboard

typedef class gw_tb_mem;
typedef class gw_tb_stash;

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

  // Cycle of the last store per line, and of the last change of any kind
  longint last_store[line_addr_t];
  longint last_change[line_addr_t];

  // Lines whose value can turn into memory's copy, with the cycle that
  // allowed it: an Invalidate covering the line, or a memory write error of
  // it. Memory's copy can only come back through a memory read of the line
  // after that cycle. The value such a read would have led to, with I/O
  // writes taken since, is kept beside the latest value until a read shows
  // which one the line holds.
  longint discard_open[line_addr_t];
  bit discard_done[line_addr_t];
  longint discard_last[line_addr_t];
  longint discard_end[line_addr_t];
  longint loss_open[line_addr_t];
  line_data_t alt_values[line_addr_t][$];
  longint last_mem_read[line_addr_t];
  longint discards_seen;
  longint losses_seen;

  // Memory read errors not yet answered by an error grant or SLVERR, and
  // lines with an injected double-bit data error
  bit strict_errors = 1;
  int read_err_open[line_addr_t];
  bit poisoned[line_addr_t];
  longint read_errors_taken;
  longint poison_errors;

  // Counts
  longint loads_checked;
  longint stores;
  longint grants[rspdn_op_e];
  longint error_grants;
  longint swmr_checks;
  longint data_checks;

  // Snoops by L2 transaction, sorted into recalls when the grant shows its line
  typedef struct {
    int core;
    line_addr_t addr;
    int kind;
  } snoop_rec_t;
  snoop_rec_t snoops_open[int][$];
  longint recalls[RECALL_KINDS];
  longint recall_txns;
  longint shared_recall_txns;
  longint other_snoops;

  // Requests in flight per line, and the last one sent
  int req_open[line_addr_t];
  longint req_sent[line_addr_t];
  bit replay_wait[line_addr_t];
  longint victim_replays;

  // Last request sent per line, kept after it ends
  longint req_last_sent[line_addr_t];

  // PutM data sent per line, until memory takes the line or a snoop finds it
  line_data_t putm_data[line_addr_t];
  longint putm_victims;

  // Memory writes
  longint mem_writes;
  longint dirty_victims;

  // I/O write line operations accepted and not yet seen performed, per line
  // in the order they must be performed
  typedef struct {
    int serial;
    int id;
    bit maybe_lost;
    bit maybe_failed;
    longint accepted;
    longint lost_at;
    logic [LINE_WIDTH/8-1:0] mask;
    line_data_t data;
  } io_piece_t;
  io_piece_t io_pending[line_addr_t][$];

  // Earlier values of each line while an I/O read may still return them,
  // with a serial per value so that the beats of one line operation can be
  // held to a single value
  typedef struct {
    longint serial;
    longint ended;
    bit by_full_write;
    line_data_t value;
  } io_version_t;
  io_version_t alt_history[line_addr_t][$];

  // Values that I/O writes dropped with their line gave before the drop,
  // each with the serial and end of the value it was performed on, so that
  // reads open then can still return them
  io_version_t io_dropped[line_addr_t][$];
  bit io_track;
  longint io_oldest_read;
  longint version[line_addr_t];
  io_version_t history[line_addr_t][$];
  longint io_commits;
  longint io_seen_early;
  longint io_ambiguous;
  longint io_old_writebacks;
  longint io_order_commits;
  longint io_lost_writes;

  // Version of the value memory was last written with, per line. An older
  // value can still reach memory after full-line I/O write misses of the
  // line were answered, from a writeback buffered ahead of them, but never
  // after another kind of change, which needs the line back in the L2.
  longint mem_version[line_addr_t];

  // Start of each running Clean command per line covered. Its writeback can
  // reach memory after a later change of the line was answered, because the
  // line stays valid and the order of the two is free (interface
  // specification, Maintenance and Meeting requests).
  longint clean_open[line_addr_t];
  longint clean_old_writebacks;

  // Atomics sent and not yet answered, per line. The L2 decides their
  // order, so one takes its place in the line's order when data leaving
  // the L2 first shows its result, or else when its AtomicData arrives.
  typedef struct {
    int serial;
    int core;
    atomic_t at;
    bit malformed;
    bit performed;
    bit answering;
    line_data_t prior;
    int prior_step;
    longint sent;
    int first_step;
  } at_open_t;
  at_open_t at_open[line_addr_t][$];

  // Values the line took while atomics were open, oldest first, with the
  // I/O write that made each, so that an atomic performed ahead of I/O
  // writes can still be placed. A value that data leaving the L2 showed is
  // marked seen, because no atomic can then be moved ahead of it.
  typedef struct {
    line_data_t value;
    bit by_io;
    bit seen;
    io_piece_t piece;
    longint cycle;
  } at_step_t;
  at_step_t at_steps[line_addr_t][$];

  // Search state of at_explain, with pending I/O writes taken in order,
  // atomics taken by mask, and the steps in the order taken (-1 for an I/O
  // write)
  typedef struct {
    line_data_t value;
    int io;
    int mask;
    int path[$];
  } at_node_t;
  bit at_io_change;
  io_piece_t at_io_piece;
  longint last_copy[line_addr_t];
  int at_serial;

  // Atomics answered, in the order of their AtomicData
  tb_atomic_rec_t at_log[$];
  longint at_performed, at_errors, at_seen_early, at_placed_late, at_noop_placed, at_dropped, at_moved;
  longint at_ops[AT_OPS][2];

  // Stash hint checks
  gw_tb_stash stash;

  // Residency and way locking, kept by the directed lock cases
  gw_tb_lock_model lock;

  // Prefetch checks
  gw_tb_pf pf;

  // Creating an object draws on the thread's random state, so restore it
  // to keep the stimulus of every test as it was before the prefetch checks
  function new(gw_tb_cfg cfg);
    process self;
    string state;
    this.cfg = cfg;
    self = process::self();
    state = self.get_randstate();
    pf = new(this);
    self.set_randstate(state);
  endfunction

  function void hint_seen(int core, line_addr_t a);
    if (stash != null) stash.hint_seen(core, a);
    else fail($sformatf("core %0d: stash hint for line 0x%0h with no stash checks set up (testbench error)", core, a));
  endfunction

  function void fail(string msg);
    errors++;
    $error("[%0d] %s", cycle, msg);
    if (errors >= cfg.max_errors) $fatal(1, "TEST FAILED: %0d errors, stopping", errors);
  endfunction

  // Called through `GW_TB_NOTE, which tests cfg.verbose
  function void note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function line_data_t value_of(line_addr_t a);
    if (golden.exists(a)) return golden[a];
    return init_line(a);
  endfunction

  // Every change of a line's value goes through here
  function void set_value(line_addr_t a, line_data_t d, bit full_write = 0);
    if (io_track) begin
      io_version_t v;
      int keep;
      v.serial = version.exists(a) ? version[a] : 0;
      v.ended = cycle;
      v.by_full_write = full_write;
      v.value = value_of(a);
      history[a].push_back(v);

      // Keep what open reads can return and the values a buffered
      // writeback can still carry
      keep = history[a].size() - 1;
      while (keep > 0 && history[a][keep-1].by_full_write) keep--;
      while (keep > 0 && history[a][0].ended < io_oldest_read) begin
        void'(history[a].pop_front());
        keep--;
      end
    end
    version[a] = (version.exists(a) ? version[a] : 0) + 1;
    last_change[a] = cycle;
    golden[a] = d;
    if (at_open.exists(a)) begin
      at_step_t step;
      step.value = d;
      step.by_io = at_io_change;
      step.seen = 0;
      step.piece = at_io_piece;
      step.cycle = cycle;
      at_steps[a].push_back(step);
    end
  endfunction

  // Open a window in which the line may turn into memory's copy. Keep the
  // start of a window that no read has settled yet, because a refill after
  // that earlier Invalidate may already have brought memory's copy back.
  function void open_discard(line_addr_t a);
    if (!discard_open.exists(a)) discard_open[a] = cycle;
    discard_done.delete(a);
    discard_last[a] = cycle;
    discard_end.delete(a);
  endfunction

  // The Invalidate has completed, so the next read of the line settles it
  function void close_discards();
    foreach (discard_open[a]) begin
      discard_done[a] = 1;
      discard_end[a] = cycle;
    end
  endfunction

  function bit changed_since(line_addr_t a, longint since);
    return last_change.exists(a) && last_change[a] >= since;
  endfunction

  function bit refilled_since(line_addr_t a, longint since);
    return last_mem_read.exists(a) && last_mem_read[a] >= since;
  endfunction

  function bit copy_allowed(line_addr_t a);
    return (discard_open.exists(a) && refilled_since(a, discard_open[a]))
      || (loss_open.exists(a) && refilled_since(a, loss_open[a]));
  endfunction

  // Values the line can hold besides the latest one: memory's copy, that
  // copy with I/O writes taken after a refill, and values without an I/O
  // write that a discard may have dropped after it was performed
  function void copy_values(line_addr_t a, ref line_data_t values[$]);
    values.delete();
    if (copy_allowed(a)) values.push_back(gw_tb_mem::read_line(a));
    if (alt_values.exists(a)) for (int i = 0; i < alt_values[a].size(); i++) values.push_back(alt_values[a][i]);
  endfunction

  function bit has_alternatives(line_addr_t a);
    return copy_allowed(a) || alt_values.exists(a);
  endfunction

  // Keep the values a line may have held while an I/O read can still return them
  function void retire_alternatives(line_addr_t a);
    line_data_t values[$];
    if (!io_track || !has_alternatives(a)) return;
    copy_values(a, values);
    foreach (values[i]) begin
      io_version_t v;
      v.serial = -1;
      v.ended = cycle;
      v.by_full_write = 0;
      v.value = values[i];
      alt_history[a].push_back(v);
    end
    while (alt_history[a].size() > 0 && alt_history[a][0].ended < io_oldest_read) void'(alt_history[a].pop_front());
  endfunction

  function void copy_apply(line_addr_t a, io_piece_t p);
    line_data_t values[$];
    line_data_t next[$];
    copy_values(a, values);

    retire_alternatives(a);
    if (p.maybe_lost || p.maybe_failed) values.push_back(value_of(a));
    foreach (values[i]) begin
      line_data_t d;
      d = ((p.maybe_lost || p.maybe_failed) && i == values.size() - 1) ? values[i] : io_apply(values[i], p);
      add_value(next, d);

      // A write that may have failed may be missing from every value
      if (p.maybe_failed) add_value(next, values[i]);
    end
    alt_values[a] = next;
  endfunction

  function void add_value(ref line_data_t values[$], input line_data_t d);
    foreach (values[j]) if (values[j] === d) return;
    if (values.size() < 16) values.push_back(d);
  endfunction

  function void close_copy(line_addr_t a);
    retire_alternatives(a);
    discard_open.delete(a);
    discard_done.delete(a);
    discard_last.delete(a);
    discard_end.delete(a);
    loss_open.delete(a);
    alt_values.delete(a);
  endfunction

  // A read showed a memory-based value, which becomes the line's value.
  // An access that started at cycle since can have been performed before
  // every Invalidate that had not completed by then.
  function void take_copy(line_addr_t a, line_data_t d, longint since = -1);
    bit later;
    if (since < 0) since = cycle;
    later = discard_open.exists(a) && discard_last[a] > discard_open[a]
      && !(discard_end.exists(a) && discard_end[a] <= since);
    if (discard_open.exists(a)) discards_seen++;
    else losses_seen++;
    `GW_TB_NOTE(this, $sformatf("line 0x%0h seen with memory's copy", a));
    last_copy[a] = cycle;
    set_value(a, d);

    // I/O writes not yet answered may have been performed before the line
    // was dropped
    if (io_pending.exists(a))
      for (int i = 0; i < io_pending[a].size(); i++) begin
        io_pending[a][i].maybe_lost = 1;
        io_pending[a][i].lost_at = cycle;
      end

    // Keep the window open while an Invalidate over the line runs. The copy
    // seen can come from an earlier window before the running command
    // reaches the line, and a set and way walk can meet the line again in
    // another way after its refill.
    if (discard_open.exists(a) && !discard_done.exists(a)) begin
      discard_open[a] = cycle;
      loss_open.delete(a);
      alt_values.delete(a);
    end else if (later) begin

      // Restart the window at the latest Invalidate, because the copy can
      // come from an earlier one and the latest can still drop the line
      retire_alternatives(a);
      discard_open[a] = discard_last[a];
      loss_open.delete(a);
      alt_values.delete(a);
    end else close_copy(a);
  endfunction

  // A read showed the latest value
  function void saw_latest(line_addr_t a);
    // When the latest value is also memory's copy, an I/O write still pending
    // may have been performed and then dropped with the line, so keep that
    // outcome open for its response
    if (copy_allowed(a) && io_pending.exists(a) && value_of(a) === gw_tb_mem::read_line(a))
      foreach (io_pending[a][i])
        if (!io_pending[a][i].maybe_lost) begin
          io_pending[a][i].maybe_lost = 1;
          io_pending[a][i].lost_at = cycle;
        end
    retire_alternatives(a);
    alt_values.delete(a);
    if (discard_open.exists(a) && discard_done.exists(a)) close_copy(a);
    else if (!discard_open.exists(a) && loss_open.exists(a) && refilled_since(a, loss_open[a])) close_copy(a);
  endfunction

  // Queue the bytes of one I/O write line operation
  function void io_write_accepted(line_addr_t a, int serial, logic [LINE_WIDTH/8-1:0] mask,
                                  line_data_t data, int id = -1);
    io_piece_t p;
    p.serial = serial;
    p.id = id;
    p.maybe_lost = 0;
    p.maybe_failed = 0;
    p.accepted = cycle;
    p.lost_at = -1;
    p.mask = mask;
    p.data = data;
    io_pending[a].push_back(p);
  endfunction

  function line_data_t io_apply(line_data_t d, io_piece_t p);
    for (int i = 0; i < LINE_WIDTH / 8; i++) if (p.mask[i]) d[i*8+:8] = p.data[i*8+:8];
    return d;
  endfunction

  // Take the first k pending operations of a line into its value
  function void io_commit(line_addr_t a, int k);
    line_data_t d;
    if (k <= 0) return;
    // Keep the value between two operations, which a read may have seen
    for (int i = 0; i < k; i++) begin
      io_piece_t p;
      p = io_pending[a].pop_front();

      // A write performed after the line was dropped would have taken back
      // every L1 copy, so a copy held now shows it was dropped with the line
      if (p.maybe_lost && any_holder(a)) begin
        io_lost_writes++;
        keep_dropped(a, p);
        continue;
      end
      if (has_alternatives(a) || p.maybe_lost || p.maybe_failed) copy_apply(a, p);
      at_io_change = 1;
      at_io_piece = p;
      set_value(a, io_apply(value_of(a), p), p.mask == '1);
      at_io_change = 0;
    end
    if (io_pending[a].size() == 0) io_pending.delete(a);
    if (!store_count.exists(a)) store_count[a] = 0;
    store_count[a] += k;
    last_store[a] = cycle;
    io_commits += k;
  endfunction

  // The longest run of dropped writes performed on a value the line held
  function line_data_t dropped_value(line_addr_t a, io_version_t h);
    line_data_t d;
    d = h.value;
    if (io_dropped.exists(a))
      foreach (io_dropped[a][i]) if (io_dropped[a][i].serial == h.serial) d = io_dropped[a][i].value;
    return d;
  endfunction

  // Keep the write over each value held while it was pending and before the
  // drop was seen. The value it gave ended with the value it was performed
  // on, so a read accepted after that cannot return it.
  function void keep_dropped(line_addr_t a, io_piece_t p);
    io_version_t v;
    io_version_t added[$];
    if (!io_track || !history.exists(a)) return;
    foreach (history[a][i]) begin
      if (history[a][i].ended < p.accepted || history[a][i].ended > p.lost_at) continue;
      v = history[a][i];
      v.by_full_write = 0;
      v.value = io_apply(dropped_value(a, history[a][i]), p);
      added.push_back(v);
    end
    foreach (added[i]) io_dropped[a].push_back(added[i]);

    // Drop values no open read can return
    for (int i = io_dropped[a].size() - 1; i >= 0; i--)
      if (io_dropped[a][i].ended < io_oldest_read) io_dropped[a].delete(i);
    if (io_dropped[a].size() == 0) io_dropped.delete(a);
  endfunction

  // A write seen performed means every earlier write of its id was too
  function void io_commit_earlier(int id, int serial);
    line_addr_t lines[$];
    if (id < 0) return;
    foreach (io_pending[a]) lines.push_back(a);
    foreach (lines[i]) begin
      int k;
      k = 0;
      while (k < io_pending[lines[i]].size() && io_pending[lines[i]][k].id == id
             && io_pending[lines[i]][k].serial < serial)
        k++;
      if (k > 0) begin
        io_order_commits += k;
        io_commit(lines[i], k);
      end
    end
  endfunction

  // Commit the pending operations of one burst on a line when it is
  // answered. An unsure line may or may not have been performed, so the
  // value without it stays possible until a read shows which.
  function void io_write_answered(line_addr_t a, int serial, bit performed, bit unsure = 0);
    int last;
    if (!io_pending.exists(a)) return;
    last = -1;
    for (int i = 0; i < io_pending[a].size(); i++) if (io_pending[a][i].serial == serial) last = i;
    if (last < 0) return;
    if (unsure) for (int i = 0; i <= last; i++) if (io_pending[a][i].serial == serial) io_pending[a][i].maybe_failed = 1;
    if (performed) io_commit(a, last + 1);
    else begin
      for (int i = last; i >= 0; i--) if (io_pending[a][i].serial == serial) io_pending[a].delete(i);
      if (io_pending[a].size() == 0) io_pending.delete(a);
    end
  endfunction

  // Pending operation i of a line and the next one are the two line
  // operations of a burst that touches the line twice, which are performed
  // in either order and can each fail alone
  function bit io_pair(line_addr_t a, int i);
    return i + 1 < io_pending[a].size() && io_pending[a][i+1].serial == io_pending[a][i].serial;
  endfunction

  // Number of pending I/O writes of the line that, applied to a base
  // value, give the data seen, or -1. When the second operation of a pair
  // alone explains the data, it is moved ahead of the first.
  function int io_prefix(line_addr_t a, line_data_t base, line_data_t seen);
    line_data_t d;
    d = base;
    if (seen === d) return 0;
    if (!io_pending.exists(a)) return -1;
    for (int i = 0; i < io_pending[a].size(); i++) begin
      if (io_pair(a, i) && io_apply(d, io_pending[a][i+1]) === seen && io_apply(d, io_pending[a][i]) !== seen) begin
        io_piece_t p;
        p = io_pending[a][i];
        io_pending[a][i] = io_pending[a][i+1];
        io_pending[a][i+1] = p;
        return i + 1;
      end
      d = io_apply(d, io_pending[a][i]);
      if (seen === d) return i + 1;
    end
    return -1;
  endfunction

  // Data seen leaving the L2 that only I/O writes in flight, or memory's
  // copy where the line may have lost its value, explain: the first k writes
  // were performed, so commit them and every earlier write of their ids.
  // Returns k, or -1 when nothing explains the data.
  function int io_explain(line_addr_t a, line_data_t seen);
    int found;
    found = io_prefix(a, value_of(a), seen);
    if (found < 0 && at_open.exists(a)) found = at_explain(a, seen);
    if (found == 0 && io_pending.exists(a) && io_apply(seen, io_pending[a][0]) === seen) io_ambiguous++;
    if (found >= 0) saw_latest(a);
    if (found < 0 && has_alternatives(a)) begin
      line_data_t values[$];
      copy_values(a, values);
      foreach (values[i])
        if (found < 0) begin
          found = io_prefix(a, values[i], seen);
          if (found >= 0) take_copy(a, values[i]);
        end
    end
    if (found < 0) return -1;
    if (found > 0) begin
      int id, serial;
      id = io_pending[a][found-1].id;
      serial = io_pending[a][found-1].serial;
      io_seen_early++;
      io_commit(a, found);
      io_commit_earlier(id, serial);
    end
    if (value_of(a) === seen) at_mark_seen(a);
    return found;
  endfunction

  // Values an I/O read accepted at a cycle may return: every value the line
  // held since then, and the current one with any prefix of the pending
  // writes. A key names each value.
  function void io_candidates(line_addr_t a, longint since, ref line_data_t values[$],
                              ref longint keys[$]);
    line_data_t d;
    longint serial;
    values.delete();
    keys.delete();
    if (history.exists(a))
      for (int i = 0; i < history[a].size(); i++)
        if (history[a][i].ended >= since) begin
          values.push_back(history[a][i].value);
          keys.push_back(history[a][i].serial * 64);

          // Writes already dropped with the line, then those that may still
          // turn out dropped, can have been performed on a value it held
          // before the drop
          if (io_dropped.exists(a))
            foreach (io_dropped[a][k])
              if (io_dropped[a][k].serial == history[a][i].serial) begin
                values.push_back(io_dropped[a][k].value);
                keys.push_back(history[a][i].serial * 64 + 63);
              end
          d = dropped_value(a, history[a][i]);
          if (io_pending.exists(a))
            for (int k = 0; k < io_pending[a].size(); k++) begin
              if (!io_pending[a][k].maybe_lost || io_pending[a][k].accepted > history[a][i].ended) break;
              d = io_apply(d, io_pending[a][k]);
              values.push_back(d);
              keys.push_back(history[a][i].serial * 64 + k + 1);
            end
        end
    d = value_of(a);
    serial = version.exists(a) ? version[a] : 0;
    values.push_back(d);
    keys.push_back(serial * 64);
    if (at_open.exists(a)) at_candidates(a, d, serial * 64 + 62, values, keys);
    if (io_pending.exists(a))
      for (int i = 0; i < io_pending[a].size(); i++) begin
        if (io_pair(a, i)) begin
          values.push_back(io_apply(d, io_pending[a][i+1]));
          keys.push_back(serial * 64 + i + 1);
        end
        d = io_apply(d, io_pending[a][i]);
        values.push_back(d);
        keys.push_back(serial * 64 + i + 1);
      end

    // Values after a lost value, earlier ones included, each with any
    // prefix of the pending writes, marked by negative keys
    begin
      line_data_t copies[$];
      int current;
      if (has_alternatives(a)) copy_values(a, copies);
      current = copies.size();
      if (alt_history.exists(a))
        for (int i = 0; i < alt_history[a].size(); i++)
          if (alt_history[a][i].ended >= since) copies.push_back(alt_history[a][i].value);
      foreach (copies[i]) begin
        longint key;
        key = i < current ? -1 - i : -1000 - i;
        d = copies[i];
        values.push_back(d);
        keys.push_back(key);
        if (io_pending.exists(a))
          for (int k = 0; k < io_pending[a].size(); k++) begin
            d = io_apply(d, io_pending[a][k]);
            values.push_back(d);
            keys.push_back(-1000);
          end
      end
    end
  endfunction

  // A memory write of an older value: only values that full-line I/O
  // writes replaced since, none older than memory's last write of the line
  function bit io_older_value(line_addr_t a, line_data_t d);
    if (!history.exists(a)) return 0;
    for (int i = history[a].size() - 1; i >= 0 && history[a][i].by_full_write; i--) begin
      if (mem_version.exists(a) && history[a][i].serial < mem_version[a]) return 0;
      if (history[a][i].value === d) begin
        io_old_writebacks++;
        mem_version[a] = history[a][i].serial;
        return 1;
      end
    end
    return 0;
  endfunction

  // A memory write of a value the line held after a running Clean started
  function bit clean_value(line_addr_t a, line_data_t d);
    if (!clean_open.exists(a) || !history.exists(a)) return 0;
    for (int i = history[a].size() - 1; i >= 0; i--) begin
      if (history[a][i].ended < clean_open[a]) return 0;
      if (mem_version.exists(a) && history[a][i].serial < mem_version[a]) return 0;
      if (history[a][i].value === d) begin
        clean_old_writebacks++;
        mem_version[a] = history[a][i].serial;
        return 1;
      end
    end
    return 0;
  endfunction

  function void note_mem_version(line_addr_t a);
    mem_version[a] = version.exists(a) ? version[a] : 0;
    at_mark_seen(a);
  endfunction

  function void io_history_dump(line_addr_t a);
    if (history.exists(a))
      foreach (history[a][k]) $display("io:   line 0x%0h value %0d held until cycle %0d", a, history[a][k].serial, history[a][k].ended);
    if (io_pending.exists(a))
      foreach (io_pending[a][k]) $display("io:   line 0x%0h write #%0d pending, strobes 0x%016h", a, io_pending[a][k].serial, io_pending[a][k].mask);
    if (io_dropped.exists(a))
      foreach (io_dropped[a][k]) $display("io:   line 0x%0h value %0d with writes dropped with the line, held until cycle %0d", a, io_dropped[a][k].serial, io_dropped[a][k].ended);
  endfunction

  function void io_prune(longint oldest_read);
    io_oldest_read = oldest_read;
  endfunction

  // Reset to the memory contents, because everything above memory is lost
  function void reset(ref line_data_t mem[line_addr_t]);
    golden.delete();
    foreach (mem[a]) golden[a] = mem[a];
    io_pending.delete();
    mem_version.delete();
    clean_open.delete();
    history.delete();
    version.delete();
    for (int c = 0; c < NUM_CORES; c++) begin
      l1[c].delete();
      evict_pending[c].delete();
      putm_pending[c].delete();
    end
    touched.delete();
    snoops_open.delete();
    req_open.delete();
    req_sent.delete();
    req_last_sent.delete();
    replay_wait.delete();
    putm_data.delete();
    last_store.delete();
    last_change.delete();
    discard_open.delete();
    discard_done.delete();
    discard_last.delete();
    discard_end.delete();
    loss_open.delete();
    alt_values.delete();
    alt_history.delete();
    io_dropped.delete();
    last_mem_read.delete();
    read_err_open.delete();
    claims_min = 0;
    claims_max = 0;
    poisoned.delete();
    at_open.delete();
    at_steps.delete();
    last_copy.delete();
    pf_errors_max = 0;
    pf.reset(cycle);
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

  // Open an atomic queued by a core and return its serial
  function int atomic_sent(int core, line_addr_t a, atomic_t at);
    at_open_t e;
    if (!at_open.exists(a)) begin
      at_step_t step;
      step.value = value_of(a);
      step.by_io = 0;
      step.seen = 0;
      step.cycle = cycle;
      at_steps[a].delete();
      at_steps[a].push_back(step);
    end
    at_serial++;
    e.serial = at_serial;
    e.core = core;
    e.at = at;
    e.malformed = at_malformed(at);
    e.performed = 0;
    e.answering = 0;
    e.prior = '0;
    e.prior_step = -1;
    e.sent = cycle;
    e.first_step = at_steps[a].size() - 1;
    at_open[a].push_back(e);
    return at_serial;
  endfunction

  function bit at_usable(line_addr_t a, int i);
    return !at_open[a][i].performed && !at_open[a][i].malformed && !at_open[a][i].answering;
  endfunction

  // Perform open atomic i of a line on the line's value
  function void at_commit(line_addr_t a, int i);
    line_data_t d;
    d = value_of(a);
    at_open[a][i].prior = d;
    at_open[a][i].prior_step = at_steps[a].size() - 1;
    at_open[a][i].performed = 1;
    `GW_TB_NOTE(this, $sformatf("line 0x%0h: atomic of core %0d performed, %s", a, at_open[a][i].core,
                                at_describe(at_open[a][i].at)));
    set_value(a, at_apply(d, at_open[a][i].at));
    last_store[a] = cycle;
    if (!store_count.exists(a)) store_count[a] = 0;
    store_count[a]++;
    at_performed++;
  endfunction

  // Data leaving the L2 that the line's value with open atomics performed,
  // among pending I/O writes in their order, explains. The shortest such
  // sequence is taken, because an atomic that changes nothing can sit
  // anywhere and is placed by its own AtomicData. Returns 0 with the
  // sequence taken into the line's value, or -1.
  function int at_explain(line_addr_t a, line_data_t seen);
    at_node_t frontier[$];
    at_node_t n, next;
    int io_max, budget;
    io_max = io_pending.exists(a) ? (io_pending[a].size() < 8 ? io_pending[a].size() : 8) : 0;
    n.value = value_of(a);
    n.io = 0;
    n.mask = 0;
    n.path.delete();
    frontier.push_back(n);
    budget = 4096;
    while (frontier.size() > 0 && budget > 0) begin
      n = frontier.pop_front();
      budget--;
      if (n.path.size() > 0 && n.value === seen) begin
        foreach (n.path[j])
          if (n.path[j] < 0) io_commit(a, 1);
          else at_commit(a, n.path[j]);
        saw_latest(a);
        at_seen_early++;
        return 0;
      end
      if (n.io < io_max) begin
        next = n;
        next.value = io_apply(n.value, io_pending[a][n.io]);
        next.io++;
        next.path.push_back(-1);
        frontier.push_back(next);
      end
      foreach (at_open[a][i])
        if (at_usable(a, i) && !n.mask[i]) begin
          next = n;
          next.value = at_apply(n.value, at_open[a][i].at);
          if (next.value === n.value) continue;
          next.mask[i] = 1'b1;
          next.path.push_back(i);
          frontier.push_back(next);
        end
    end
    return -1;
  endfunction

  // Values an I/O read may see besides the line's value d, which are d with
  // up to three open atomics performed
  function void at_candidates(line_addr_t a, line_data_t d, longint key, ref line_data_t values[$],
                              ref longint keys[$]);
    line_data_t level[$];
    line_data_t next[$];
    level.push_back(d);
    for (int depth = 0; depth < 3; depth++) begin
      next.delete();
      foreach (level[l])
        foreach (at_open[a][i])
          if (!at_open[a][i].performed && !at_open[a][i].malformed && values.size() < 256) begin
            line_data_t v;
            v = at_apply(level[l], at_open[a][i].at);
            next.push_back(v);
            values.push_back(v);
            keys.push_back(key);
          end
      level = next;
    end
  endfunction

  // AtomicData arrived for open atomic serial of a line
  function void atomic_answered(int core, line_addr_t a, int serial, tb_atomic_rec_t r);
    int i;
    at_open_t e;
    i = -1;
    if (at_open.exists(a)) foreach (at_open[a][k]) if (at_open[a][k].serial == serial) i = k;
    if (i < 0) begin
      fail($sformatf("core %0d: atomic %0d of line 0x%0h not open in the model (testbench error)", core, serial, a));
      return;
    end
    at_open[a][i].answering = 1;
    e = at_open[a][i];
    if (!e.malformed) at_ops[int'(e.at.op)][e.at.size == AT_SIZE_8]++;
    if (r.err) begin
      at_errors++;
      if (e.performed)
        fail($sformatf("core %0d: AtomicData with the error flag for line 0x%0h, whose result data leaving the L2 showed before",
                       core, a));
      else if (!e.malformed && strict_errors && !take_read_error(a))
        fail($sformatf("core %0d: AtomicData with the error flag for line 0x%0h (%s) with no memory read error or data error to answer",
                       core, a, at_describe(e.at)));
    end else if (e.malformed)
      fail($sformatf("core %0d: malformed atomic on line 0x%0h (%s) answered without the error flag", core, a,
                     at_describe(e.at)));
    else if (e.performed) begin
      if (r.line !== e.prior && !at_earlier(a, i, r.line)) at_line_fail(core, a, e, r.line, e.prior);
    end else at_place(core, a, i, r.line);
    at_log.push_back(r);
    at_open[a].delete(i);
    if (at_open[a].size() == 0) begin
      at_open.delete(a);
      at_steps.delete(a);
    end else begin
      int oldest;

      // Drop the values no open atomic can have been performed on
      oldest = at_open[a][0].first_step;
      foreach (at_open[a][k]) if (at_open[a][k].first_step < oldest) oldest = at_open[a][k].first_step;
      repeat (oldest) void'(at_steps[a].pop_front());
      foreach (at_open[a][k]) begin
        at_open[a][k].first_step -= oldest;
        if (at_open[a][k].performed) at_open[a][k].prior_step -= oldest;
      end
    end
    progress();
  endfunction

  // Place an atomic whose result nothing showed yet, by the line it returned
  function void at_place(int core, line_addr_t a, int i, line_data_t seen);
    at_open_t e;
    e = at_open[a][i];

    // Performed on the latest value, or after open atomics and I/O writes
    // that nothing showed yet
    if (seen === value_of(a)) begin
      saw_latest(a);
      at_commit(a, i);
      return;
    end
    if (io_explain(a, seen) >= 0 && seen === value_of(a)) begin
      at_commit(a, i);
      return;
    end

    // Performed ahead of I/O writes already taken, or without effect on an
    // earlier value
    for (int k = at_steps[a].size() - 1; k >= e.first_step && k >= 0; k--)
      if (at_steps[a][k].value === seen) begin
        line_data_t d;
        if (at_apply(seen, e.at) === seen) begin
          at_open[a][i].prior = seen;
          at_open[a][i].performed = 1;
          at_noop_placed++;
          return;
        end
        if (at_move(a, i, k, at_steps[a].size() - 1, 0, d)) begin
          at_open[a][i].prior = seen;
          at_open[a][i].performed = 1;
          at_placed_late++;
          set_value(a, d);
          at_performed++;
          return;
        end
      end

    // Performed on a value the line then lost to memory's copy
    if (last_copy.exists(a) && last_copy[a] >= e.sent)
      for (int k = at_steps[a].size() - 1; k >= e.first_step && k >= 0; k--)
        if (at_steps[a][k].value === seen) begin
          at_open[a][i].prior = seen;
          at_open[a][i].performed = 1;
          at_dropped++;
          return;
        end
    at_line_fail(core, a, e, seen, value_of(a));

    // Go on from what the L2 returned, to keep one fault from failing every later check
    set_value(a, at_apply(seen, e.at));
  endfunction

  // Data leaving the L2 showed the line's latest value
  function void at_mark_seen(line_addr_t a);
    if (at_open.exists(a) && at_steps[a].size() > 0) at_steps[a][at_steps[a].size()-1].seen = 1;
  endfunction

  // Whether atomic i of a line can have been performed on the value of step
  // k, ahead of the I/O writes of steps k+1 to last. Every value in that run
  // that data showed must also occur in the new order, and with same_end
  // the new order must give the line that followed step last. The run then
  // takes the values of the new order, and d is its last.
  function bit at_move(line_addr_t a, int i, int k, int last, bit same_end, output line_data_t d);
    line_data_t moved[$];
    d = at_apply(at_steps[a][k].value, at_open[a][i].at);
    for (int j = k + 1; j <= last; j++) begin
      if (!at_steps[a][j].by_io) return 0;
      d = io_apply(d, at_steps[a][j].piece);
      if (at_steps[a][j].seen && at_steps[a][j].value !== d) return 0;
      moved.push_back(d);
    end
    if (same_end && d !== at_apply(at_steps[a][last].value, at_open[a][i].at)) return 0;
    foreach (moved[j]) at_steps[a][k+1+j].value = moved[j];
    return 1;
  endfunction

  // AtomicData of an atomic placed by earlier data that returns a line held
  // before its place. The atomic can have been performed there when only
  // I/O writes that give the same line in either order, such as writes of
  // other bytes, came between and no data showed a value between.
  function bit at_earlier(line_addr_t a, int i, line_data_t seen);
    line_data_t d;
    int p;
    p = at_open[a][i].prior_step;
    for (int k = p - 1; k >= at_open[a][i].first_step && k >= 0; k--) begin
      if (!at_steps[a][k+1].by_io) return 0;
      if (at_steps[a][k].value === seen && at_move(a, i, k, p, 1, d)) begin
        at_open[a][i].prior = seen;
        at_moved++;
        return 1;
      end
    end
    return 0;
  endfunction

  function void at_line_fail(int core, line_addr_t a, at_open_t e, line_data_t seen, line_data_t exp);
    for (int w = 0; w < WORDS_PER_LINE; w++)
      if (seen[w*64+:64] !== exp[w*64+:64]) begin
        fail($sformatf("core %0d AtomicData line 0x%0h (%s) word %0d: expected the line before the atomic, 0x%016h (%s), seen 0x%016h (%s), memory holds 0x%016h",
                       core, a, at_describe(e.at), w, exp[w*64+:64], word_origin(exp[w*64+:64]), seen[w*64+:64],
                       word_origin(seen[w*64+:64]), gw_tb_mem::read_line(a)[w*64+:64]));
        break;
      end

    // Name the earlier value of the line that the returned line matches
    if (history.exists(a))
      foreach (history[a][k])
        if (history[a][k].value === seen)
          $display("model: line 0x%0h returned the value it held until cycle %0d", a, history[a][k].ended);
    if (seen === gw_tb_mem::read_line(a)) $display("model: line 0x%0h returned memory's copy", a);
  endfunction

  // Store into the global order; only an M holder may store
  function void store(int core, line_addr_t a, int w, word_t v);
    line_data_t d;
    if (state_of(core, a) != L1_M)
      fail($sformatf("core %0d stores to line 0x%0h without M (model error)", core, a));
    d = value_of(a);
    d[w*64+:64] = v;
    set_value(a, d);
    last_store[a] = cycle;
    if (!store_count.exists(a)) store_count[a] = 0;
    store_count[a]++;
    stores++;
  endfunction

  // Requests sent and granted, for the same-line hazard counts
  function void note_request(line_addr_t a);
    if (!req_open.exists(a)) req_open[a] = 0;
    req_open[a]++;
    req_sent[a] = cycle;
    req_last_sent[a] = cycle;
  endfunction

  function void note_request_done(line_addr_t a);
    if (!req_open.exists(a)) return;
    req_open[a]--;
    if (req_open[a] <= 0) begin
      req_open.delete(a);
      req_sent.delete(a);
    end
  endfunction

  function longint request_cycle(line_addr_t a);
    if (req_sent.exists(a)) return req_sent[a];
    return longint'(1) << 62;
  endfunction

  // A snoop as the core found it
  function void note_snoop(int core, fwd_msg_t m, int kind);
    snoop_rec_t r;
    r.core = core;
    r.addr = m.addr;
    r.kind = kind;
    snoops_open[int'(m.l2_txn)].push_back(r);
    if (kind == RECALL_PUTM) putm_data.delete(m.addr);
  endfunction

  // A grant ends its transaction; snoops of another line were recalls
  function void note_grant(l2_txn_t l2_txn, line_addr_t a);
    int t;
    int n;
    t = int'(l2_txn);
    if (!snoops_open.exists(t)) return;
    n = 0;
    for (int i = 0; i < snoops_open[t].size(); i++) begin
      snoop_rec_t r;
      r = snoops_open[t][i];
      if (r.addr == a) other_snoops++;
      else begin
        recalls[r.kind]++;
        n++;
        if (req_open.exists(r.addr)) replay_wait[r.addr] = 1;
      end
    end
    if (n > 0) recall_txns++;
    if (n > 1) shared_recall_txns++;
    snoops_open.delete(t);
  endfunction

  function longint recall_count();
    longint n;
    n = 0;
    foreach (recalls[k]) n += recalls[k];
    return n;
  endfunction

  function void note_putm_sent(line_addr_t a, line_data_t d);
    putm_data[a] = d;
  endfunction

  // Memory took a line; dirty when it differs from what memory held
  function void note_mem_write(line_addr_t a, bit dirty);
    mem_writes++;
    if (dirty) dirty_victims++;
    if (putm_data.exists(a) && putm_data[a] === value_of(a)) putm_victims++;
    putm_data.delete(a);
  endfunction

  function void note_mem_read(line_addr_t a);
    last_mem_read[a] = cycle;
    if (replay_wait.exists(a)) begin
      victim_replays++;
      replay_wait.delete(a);
    end
  endfunction

  // A write error loses the data written. The line keeps its value while it
  // stays in the L2, and reads after it was refilled see memory's copy.
  function void lose_write(line_addr_t a, line_data_t old);
    loss_open[a] = cycle;
    alt_values.delete(a);
  endfunction

  // A memory read error owes exactly one error grant or SLVERR of its line
  function void note_read_error(line_addr_t a);
    if (!read_err_open.exists(a)) read_err_open[a] = 0;
    read_err_open[a]++;
  endfunction

  // An error response for a line: explained by a data error in the line or
  // by a memory read error of it not yet answered
  function bit take_read_error(line_addr_t a);
    if (poisoned.exists(a)) begin
      poison_errors++;
      return 1;
    end
    if (!read_err_open.exists(a) || read_err_open[a] == 0) return 0;
    read_err_open[a]--;
    if (read_err_open[a] == 0) read_err_open.delete(a);
    read_errors_taken++;
    return 1;
  endfunction

  // A write answered SLVERR by a refill error of one of its partial lines,
  // where the lines' errors could also belong to other requests: it answers
  // at least one and at most that many of the errors left at the end
  longint claims_min;
  longint claims_max;

  // Read errors that a Load's refills may have met, which no grant answers
  longint load_errors_max;

  // Read errors of reads that a prefetch may have made, which no grant answers
  longint pf_errors_max;

  function bit read_error_open(line_addr_t a);
    return read_err_open.exists(a) && read_err_open[a] > 0;
  endfunction

  function void check_error_grant(int core, line_addr_t a);
    if (strict_errors && !take_read_error(a))
      fail($sformatf("core %0d: error grant for line 0x%0h with no memory read error or data error to answer",
                     core, a));
  endfunction

  // Every memory read error was answered
  function void check_read_errors();
    longint left;
    if (!strict_errors) return;
    left = 0;
    foreach (read_err_open[a]) left += read_err_open[a];
    if (left < claims_min || left > claims_max + load_errors_max + pf_errors_max) begin
      fail($sformatf("%0d memory read errors left unanswered by an error grant or SLVERR, writes answered SLVERR account for %0d to %0d of them, short Loads for up to %0d and prefetches for up to %0d",
                     left, claims_min, claims_max, load_errors_max, pf_errors_max));
      foreach (read_err_open[a]) $display("model:   line 0x%0h, %0d memory read errors unanswered", a, read_err_open[a]);
    end
  endfunction

  // Data that leaves the L2 with an uncorrectable error becomes the line's value
  function void corrupt(line_addr_t a, line_data_t d);
    set_value(a, d);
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
    pf.grant_data(core, a);
    if (seen === exp) begin
      saw_latest(a);
      at_mark_seen(a);
    end else if (io_explain(a, seen) >= 0) exp = seen;
    if (seen !== exp) begin
      for (int w = 0; w < WORDS_PER_LINE; w++)
        if (seen[w*64+:64] !== exp[w*64+:64]) begin
          fail($sformatf("core %0d %s line 0x%0h word %0d: expected 0x%016h (%s), seen 0x%016h (%s), memory holds 0x%016h%s",
                         core, what, a, w, exp[w*64+:64], word_origin(exp[w*64+:64]),
                         seen[w*64+:64], word_origin(seen[w*64+:64]), gw_tb_mem::read_line(a)[w*64+:64],
                         copy_allowed(a) ? ", memory's copy allowed" :
                         discard_open.exists(a) ? $sformatf(", Invalidate window open at cycle %0d, no refill since", discard_open[a]) :
                         loss_open.exists(a) ? $sformatf(", write lost at cycle %0d, no refill since", loss_open[a]) : ""));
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

  // Check one writer or many readers on every line changed this cycle. The
  // states are kept so that the message is formatted only on a failure.
  function void end_cycle();
    int owners, sharers;
    string who;
    l1_state_e states[NUM_CORES];
    pf.sample();
    foreach (touched[i]) begin
      line_addr_t a;
      a = touched[i];
      owners = 0;
      sharers = 0;
      for (int c = 0; c < NUM_CORES; c++) begin
        states[c] = state_of(c, a);
        if (states[c] == L1_E || states[c] == L1_M) owners++;
        if (states[c] == L1_S) sharers++;
      end
      swmr_checks++;
      if (owners > 1 || (owners == 1 && sharers > 0)) begin
        who = "";
        foreach (states[c])
          if (states[c] != L1_I) who = {who, $sformatf(" core%0d:%s", c, states[c].name())};
        fail($sformatf("line 0x%0h held by%s, breaking one writer or many readers", a, who));
      end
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
    $display("model: evictions recalling more than one core %0d", shared_recall_txns);
    $display("model: recalls %0d in %0d evictions (core held I %0d, S %0d, E %0d, M %0d, PutM pending %0d, Upgrade pending %0d), other snoops %0d",
             recall_count(), recall_txns, recalls[RECALL_I], recalls[RECALL_S], recalls[RECALL_E],
             recalls[RECALL_M], recalls[RECALL_PUTM], recalls[RECALL_UPGRADE], other_snoops);
    $display("model: memory writes %0d, dirty victims %0d, PutM data evicted without a recall %0d, requests replayed behind their line's eviction %0d",
             mem_writes, dirty_victims, putm_victims, victim_replays);
    $display("model: loads checked %0d, stores %0d, grant lines checked %0d, one-writer checks %0d",
             loads_checked, stores, data_checks, swmr_checks);
    $display("model: responses down:%s, error grants %0d, lines written %0d",
             s, error_grants, store_count.num());
    if (pf.enabled() || pf.ctrl_taken + pf.ctrl_refused > 0) pf.summary();
    if (at_log.size() > 0)
      $display("model: atomics answered %0d (error %0d), performed %0d, seen in data before their AtomicData %0d, placed ahead of I/O writes %0d, moved ahead of I/O writes by their AtomicData %0d, without effect placed earlier %0d, dropped with their line %0d",
               at_log.size(), at_errors, at_performed, at_seen_early, at_placed_late, at_moved, at_noop_placed,
               at_dropped);
    if (io_track)
      $display("model: I/O write line operations taken into the line values %0d, of them seen leaving the L2 before their response %0d, undecidable observations %0d, memory writes of an older value %0d, of a value older than the latest by a Clean %0d",
               io_commits, io_seen_early, io_ambiguous, io_old_writebacks, clean_old_writebacks);
  endfunction
endclass
