// Residency and way locking in the reference model

typedef enum int {
  LOAD_IN_LOCKED,
  LOAD_MOVE,
  LOAD_REFILL,
  LOAD_SHORT
} load_kind_e;

class gw_tb_lock_model;
  int sets;

  // Lines known to be in the L2, with their partition tag and whether they
  // sit in a locked way. Only directed cases that control every install
  // keep this map; victims of misses are never entered here.
  int part_of[line_addr_t];
  bit locked[line_addr_t];

  // Lines counted by OCCUPANCY that the map does not name, per partition
  int base[NUM_PARTS];

  // Expected LOCK_REPLACED since its last clear, and LOAD_SHORT since the
  // last accepted START
  longint replaced;
  bit load_short;

  // Outcomes seen, for the summary
  longint kinds[load_kind_e];
  longint displaced;

  function new(int sets);
    this.sets = sets;
  endfunction

  function int set_key(line_addr_t a);
    return line_bank(a) * sets + line_set(a) % sets;
  endfunction

  function void install(line_addr_t a, int part, bit in_locked = 0);
    part_of[a] = part;
    locked[a] = in_locked;
  endfunction

  function void drop(line_addr_t a);
    part_of.delete(a);
    locked.delete(a);
  endfunction

  function void clear();
    part_of.delete();
    locked.delete();
    foreach (base[p]) base[p] = 0;
  endfunction

  function bit present(line_addr_t a);
    return part_of.exists(a);
  endfunction

  function int occupancy(int part);
    int n;
    n = base[part];
    foreach (part_of[a]) if (part_of[a] == part) n++;
    return n;
  endfunction

  // Lines in locked ways of the set of a
  function void locked_in_set(line_addr_t a, ref line_addr_t found[$]);
    found.delete();
    foreach (locked[x]) if (locked[x] && set_key(x) == set_key(a)) found.push_back(x);
  endfunction

  // Outcome of one Load line operation. Ways counts the locked ways of
  // WAY_MASK[part] & WAY_LOCK that are neither retired nor held, and every
  // locked line of the set is taken to sit in one of them. When they are all
  // full, candidates lists the lines that pseudo-LRU may displace.
  function load_kind_e load_expect(line_addr_t a, int ways, bit set_retired, ref line_addr_t candidates[$]);
    line_addr_t in_set[$];
    candidates.delete();
    if (present(a) && locked[a]) return LOAD_IN_LOCKED;
    if (ways == 0) return LOAD_SHORT;
    if (!present(a) && set_retired) return LOAD_SHORT;
    locked_in_set(a, in_set);
    if (in_set.size() >= ways) candidates = in_set;
    return present(a) ? LOAD_MOVE : LOAD_REFILL;
  endfunction

  // Apply a Load line operation once its outcome and any displaced line are known
  function void load_apply(line_addr_t a, int part, load_kind_e kind, line_addr_t victim, bit has_victim);
    kinds[kind]++;
    if (kind == LOAD_SHORT) begin
      load_short = 1;
      return;
    end
    if (has_victim) begin
      drop(victim);
      replaced++;
      displaced++;
    end
    if (kind != LOAD_IN_LOCKED) install(a, part, 1);
  endfunction

  // A whole-cache Flush or Invalidate empties every way, locked ones too
  function void flush_all();
    clear();
  endfunction

  function void summary();
    string s;
    s = "";
    foreach (kinds[k]) s = {s, $sformatf(" %s %0d", k.name(), kinds[k])};
    $display("tb: Load line operations by outcome:%s, lines displaced %0d", s == "" ? " none" : s, displaced);
  endfunction
endclass
