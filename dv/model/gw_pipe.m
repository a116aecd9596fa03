-- Gromwell-L2 bank pipeline model

const
  -- cycles from an atomic's first read to its first write, and late writes pending at once
  AT_WRITE: 6;
  WR_PEND: 3;

type
  Line: scalarset(LINES);
  Way: scalarset(WAYS);
  Entry: scalarset(ENTRIES);
  Stage: 3..8;
  QIdx: 0..QDEPTH - 1;
  DqIdx: 0..DQ_DEPTH - 1;
  WrIdx: 0..WR_PEND - 1;

  Phase: enum {
    P_FREE,      -- not allocated
    P_ALLOC,     -- admitted, CAM this cycle
    P_CHAINED,   -- on the list of a line, behind a request or victim
    P_QUEUED,    -- head in the new-work queue
    P_READY,     -- follow-up ready to issue
    P_FLIGHT,    -- in the issue register or the pipeline
    P_WAIT_SET,  -- miss with no free way in its set
    P_WAIT_RES,  -- missing response slot, writeback slot or token
    P_EVICT,     -- miss committed, victim held, snoops running
    P_REFILL,    -- miss committed, victim released, refill awaited
    P_ACK,       -- granted, waiting for CompAck
    P_DONE,      -- work done, waiting for the free pick
    P_AT_SNOOP,  -- atomic hit committed, L1 snoops running
    P_AT_DATA    -- atomic released, waiting for the done report of its data command
  };
  OpKind: enum {OP_LOOKUP, OP_SNOOP_END, OP_FILL, OP_PERFORM};
  Result: enum {R_HIT, R_MISS, R_MOVE, R_DECIDED, R_RELINK, R_WAIT_SET, R_WAIT_RES, R_RELEASE, R_GRANT,
                R_ATOMIC};
  Kind: enum {K_READ, K_EVICT, K_LOAD, K_ATOMIC};
  EventKind: enum {EV_ACK, EV_SNOOPED, EV_REFILL, EV_WAKE, EV_PICK};
  Choice: enum {C_PLAIN, C_MISSING, C_OTHER_VICTIM, C_PAUSE, C_L1_COPIES, C_NO_OPERAND};

  -- data commands, with the atomic's read and late write
  DcKind: enum {DC_READ, DC_WRITE, DC_ATOMIC, DC_ATOMIC_LB};
  DataCmd: record
    kind: DcKind;
    way: Way;
    e: Entry;
    -- committed writes of the row not yet in the array when the command was queued
    owed: 0..DQ_DEPTH + WR_PEND;
  end;
  PendWrite: record
    valid: boolean;
    way: Way;
    e: Entry;
    wait: 0..AT_WRITE + 1;
  end;
  LoadSource: enum {LD_NONE, LD_FOLLOW_UP, LD_QUEUE, LD_CAM};

  EntryRec: record
    phase: Phase;
    op: OpKind;
    line: Line;
    kind: Kind;
    disp: boolean;
    has_way: boolean;
    way: Way;
    held: boolean;
    vic: Line;
    refilled: boolean;
    stolen: boolean;
    has_rs: boolean;
    rs: Entry;
    has_vs: boolean;
    vs: Entry;
    has_hand: boolean;
    hand: Entry;
    released: boolean;
  end;

  TagRec: record valid: boolean; line: Line; end;

  Slot: record
    valid: boolean;
    e: Entry;
    op: OpKind;
    hit: boolean;
    hway: Way;
    mask: array [Way] of boolean;
    released: boolean;
    res: Result;
    has_claim: boolean;
    claim: Way;
    has_src: boolean;
    src: Way;
    has_vic: boolean;
    vic: Line;
  end;

var
  ent: array [Entry] of EntryRec;
  pipe: array [Stage] of Slot;
  newq: array [QIdx] of Entry;
  newq_n: 0..QDEPTH;
  tags: array [Way] of TagRec;
  locked: array [Way] of boolean;

  -- free pick register
  free_valid: boolean;
  free_e: Entry;

  -- victim registration register
  reg_valid: boolean;
  reg_holder: Entry;
  reg_match: array [Entry] of boolean;

  closed: boolean;
  loads_left: 0..LOAD_LIMIT;

  -- data command queue and data array
  dq: array [DqIdx] of DataCmd;
  dq_n: 0..DQ_DEPTH;
  dq_gap: 0..2;
  wr: array [WrIdx] of PendWrite;
  owed: array [Way] of 0..DQ_DEPTH + WR_PEND;

-- Entry helpers

-- A Load that displaces a locked line has not yet committed on its own line.
function committed(r: EntryRec): boolean;
begin
  if r.disp then return false; end;
  if r.released then return false; end;
  switch r.phase
  case P_EVICT, P_REFILL, P_ACK, P_DONE, P_AT_SNOOP:
    return true;
  case P_READY, P_FLIGHT:
    return r.op != OP_LOOKUP;
  else
    return false;
  endswitch;
end;

-- An atomic released at commit no longer takes part in the relations of its line
function live(r: EntryRec): boolean;
begin
  return r.phase != P_FREE & r.phase != P_ALLOC & !r.released;
end;

function is_head(r: EntryRec): boolean;
begin
  return live(r) & r.phase != P_CHAINED & !r.stolen;
end;

-- A done entry without a claimed way (a decided Evict) owns no line while it waits for its free.
function owns(r: EntryRec; l: Line): boolean;
begin
  return (committed(r) & r.line = l & !(r.phase = P_DONE & !r.has_way)) | (r.held & r.vic = l);
end;

function refill_due(r: EntryRec): boolean;
begin
  return !r.refilled & !r.disp
       & (r.phase = P_EVICT | r.phase = P_REFILL
          | ((r.phase = P_READY | r.phase = P_FLIGHT) & r.op = OP_SNOOP_END));
end;

procedure clear_entry(x: Entry);
begin
  undefine ent[x];
  ent[x].phase := P_FREE;
  ent[x].disp := false;
  ent[x].has_way := false;
  ent[x].held := false;
  ent[x].refilled := false;
  ent[x].stolen := false;
  ent[x].has_rs := false;
  ent[x].has_vs := false;
  ent[x].has_hand := false;
  ent[x].released := false;
end;

procedure make_ready(x: Entry; k: OpKind);
begin
  ent[x].phase := P_READY;
  ent[x].op := k;
end;

procedure set_vs(h: Entry; s: Entry);
begin
  if ent[h].has_vs then error "victim successor overwritten"; end;
  if !ent[h].held then error "successor given to an entry that holds no victim"; end;
  ent[h].has_vs := true;
  ent[h].vs := s;
end;

procedure clear_slot(s: Stage);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

-- Data command queue and data array

-- Queue a command, owing every committed write of its row not yet in the array
procedure dq_push(k: DcKind; w: Way; e: Entry);
begin
  if dq_n = DQ_DEPTH then error "data command queue overflow"; end;
  dq[dq_n].kind := k;
  dq[dq_n].way := w;
  dq[dq_n].e := e;
  dq[dq_n].owed := owed[w];
  dq_n := dq_n + 1;
  if k != DC_READ then owed[w] := owed[w] + 1; end;
end;

procedure dq_pop();
begin
  for i: DqIdx do
    if i < dq_n - 1 then dq[i] := dq[i + 1]; end;
  end;
  dq_n := dq_n - 1;
  undefine dq[dq_n];
end;

-- A write reaches the array, so every later command of its row owes it no more
procedure land(w: Way);
begin
  owed[w] := owed[w] - 1;
  for i: DqIdx do
    if i < dq_n then
      if dq[i].way = w then
        if dq[i].owed = 0 then error "queued command missed an older write of its row"; end;
        dq[i].owed := dq[i].owed - 1;
      end;
    end;
  end;
end;

-- Hold a command while a late write of its row is pending
function row_pending(w: Way): boolean;
begin
  return exists i: WrIdx do wr[i].valid & wr[i].way = w end;
end;

function rmw(k: DcKind): boolean;
begin
  return k = DC_ATOMIC | k = DC_ATOMIC_LB;
end;

-- One bank clock

procedure clock(admit: boolean; al: Line; ak: Kind; has_ev: boolean; ev: EventKind; ee: Entry;
                has_fu: boolean; fu: Entry; c: Choice);
var o: array [Entry] of EntryRec;
var rel: boolean;
var rel_h: Entry;
var act: boolean;
var freeing: boolean;
var f: Entry;
var way_rel: boolean;
var cam: boolean;
var n: Entry;
var cam_head: boolean;
var found: boolean;
var load: boolean;
var ld_src: LoadSource;
var ld: Entry;
var s: Entry;
var h: Entry;
var x: Entry;
var v: Way;
var any: boolean;
var fr_nxt_valid: boolean;
var fr_nxt: Entry;
var rg_nxt_valid: boolean;
var rg_nxt_holder: Entry;
var rg_nxt_match: array [Entry] of boolean;
var seen_wake: boolean;
var seen_pause: boolean;
var seen_steal_ready: boolean;
var seen_steal_waiting: boolean;
var seen_move: boolean;
var seen_replay_move: boolean;
var seen_behind_move: boolean;
var seen_displace: boolean;
var seen_load_refill: boolean;
var seen_load_kept: boolean;
var seen_load_wait: boolean;
var seen_displace_steal: boolean;
var seen_hand: boolean;
var seen_hand_free: boolean;
var seen_hand_act: boolean;
var seen_hand_releasing: boolean;
var at_rel: boolean;
var at_e: Entry;
var hold: boolean;
var dq_stop: boolean;
var inflight: 0..6;
var gap: boolean;
var wr_cycle: boolean;
var placed: boolean;
var seen_at_now: boolean;
var seen_at_perform: boolean;
var seen_at_fill: boolean;
var seen_at_succ: boolean;
var seen_lock_read: boolean;
var seen_lock_atomic: boolean;
var seen_no_operand: boolean;
var seen_victim_pending: boolean;
begin
  o := ent;
  seen_wake := false;
  seen_pause := false;
  seen_steal_ready := false;
  seen_steal_waiting := false;
  seen_move := false;
  seen_replay_move := false;
  seen_behind_move := false;
  seen_displace := false;
  seen_load_refill := false;
  seen_load_kept := false;
  seen_load_wait := false;
  seen_displace_steal := false;
  seen_hand := false;
  seen_hand_free := false;
  seen_hand_act := false;
  seen_hand_releasing := false;
  seen_at_now := false;
  seen_at_perform := false;
  seen_at_fill := false;
  seen_at_succ := false;
  seen_lock_read := false;
  seen_lock_atomic := false;
  seen_no_operand := false;
  seen_victim_pending := false;

  -- land late writes, then issue the head command
  if ATOMICS then
    gap := dq_gap > 0;
    if gap then dq_gap := dq_gap - 1; end;
    wr_cycle := false;
    for i: WrIdx do
      if wr[i].valid then
        wr[i].wait := wr[i].wait - 1;
        -- the two write cycles hold the queue's issue
        if wr[i].wait <= 1 then wr_cycle := true; end;
        if wr[i].wait = 0 then
          land(wr[i].way);
          if ent[wr[i].e].phase != P_AT_DATA then error "done report for an entry not waiting for it"; end;
          ent[wr[i].e].phase := P_DONE;
          undefine wr[i];
          wr[i].valid := false;
        end;
      end;
    end;
    if dq_n > 0 & !gap & !wr_cycle then
      if c = C_NO_OPERAND then
        seen_no_operand := true;
      elsif row_pending(dq[0].way) then
        if dq[0].kind = DC_READ then seen_lock_read := true; end;
        if rmw(dq[0].kind) then seen_lock_atomic := true; end;
      else
        if dq[0].owed != 0 then
          if dq[0].kind = DC_READ | dq[0].kind = DC_ATOMIC then
            error "read returns a row older than a committed write";
          else
            error "write issues before an older write of its row";
          end;
        end;
        switch dq[0].kind
        case DC_READ:
          dq_gap := 1;
          dq_pop();
        case DC_WRITE:
          dq_gap := 1;
          v := dq[0].way;
          dq_pop();
          land(v);
        case DC_ATOMIC, DC_ATOMIC_LB:
          dq_gap := 2;
          placed := false;
          for i: WrIdx do
            if !placed & !wr[i].valid then
              placed := true;
              wr[i].valid := true;
              wr[i].way := dq[0].way;
              wr[i].e := dq[0].e;
              wr[i].wait := AT_WRITE + 1;
            end;
          end;
          if !placed then error "no room for a late write"; end;
          dq_pop();
        endswitch;
      end;
    end;
  end;

  -- decode this cycle's release, act and free
  rel := pipe[8].valid & pipe[8].res = R_RELEASE;
  if rel then rel_h := pipe[8].e; end;
  at_rel := pipe[8].valid & pipe[8].res = R_ATOMIC;
  if at_rel then at_e := pipe[8].e; end;
  act := reg_valid & !(rel & rel_h = reg_holder);
  freeing := free_valid;
  if freeing then f := free_e; end;
  way_rel := (freeing & o[f].has_way) | (at_rel & o[at_e].has_way);

  -- match the entry admitted last cycle
  cam := false;
  cam_head := false;
  for y: Entry do
    if o[y].phase = P_ALLOC then cam := true; n := y; end;
  end;
  if cam then
    cam_head := true;
    for y: Entry do
      if y != n & live(o[y]) & o[y].line = o[n].line & !o[y].has_rs & !(freeing & y = f)
         & !(at_rel & y = at_e) then
        cam_head := false;
      end;
      if o[y].held & o[y].vic = o[n].line & !o[y].has_vs & !(rel & y = rel_h) then
        cam_head := false;
      end;
      cover freeing & y = f & o[y].line = o[n].line & !o[y].has_rs "CAM masks a freeing tail";
      cover rel & y = rel_h & o[y].vic = o[n].line & !o[y].has_vs "CAM masks a releasing holder";
    end;
  end;

  -- pick the issue register load, pausing also while the data command queue lacks room
  inflight := 0;
  for st: Stage do
    if st <= 7 & pipe[st].valid then inflight := inflight + 1; end;
  end;
  dq_stop := ATOMICS & dq_n + inflight >= DQ_DEPTH;
  hold := pipe[3].valid & (c = C_PAUSE | dq_stop);
  load := !hold & !dq_stop;
  ld_src := LD_NONE;
  if load then
    if has_fu then
      ld_src := LD_FOLLOW_UP; ld := fu;
    elsif newq_n > 0 then
      ld_src := LD_QUEUE; ld := newq[0];
    elsif cam_head then
      ld_src := LD_CAM; ld := n;
    end;
  end;

  -- apply the pass result
  rg_nxt_valid := false;
  if pipe[8].valid then
    x := pipe[8].e;
    -- check order on the line
    if (pipe[8].res = R_HIT | pipe[8].res = R_MISS | pipe[8].res = R_MOVE | pipe[8].res = R_DECIDED
        | pipe[8].res = R_ATOMIC)
       & !is_head(o[x]) then
      error "request committed while not the head of its line";
    end;
    switch pipe[8].res
    case R_HIT:
      ent[x].has_way := true;
      ent[x].way := pipe[8].claim;
      if o[x].kind = K_ATOMIC then
        ent[x].phase := P_AT_SNOOP;
      else
        ent[x].phase := P_ACK;
      end;
    case R_MISS:
      ent[x].has_way := true;
      ent[x].way := pipe[8].claim;
      if pipe[8].has_vic then
        ent[x].held := true;
        ent[x].vic := pipe[8].vic;
        ent[x].phase := P_EVICT;
        ent[x].disp := o[x].kind = K_LOAD;
        rg_nxt_valid := true;
        rg_nxt_holder := x;
        for y: Entry do
          rg_nxt_match[y] := o[y].phase != P_FREE & !o[y].released & o[y].line = pipe[8].vic;
        end;
      else
        ent[x].phase := P_REFILL;
      end;
    case R_MOVE:
      ent[x].has_way := true;
      ent[x].way := pipe[8].claim;
      ent[x].phase := P_DONE;
    case R_DECIDED:
      ent[x].phase := P_DONE;
    case R_RELINK:
      if o[x].stolen then
        ent[x].phase := P_CHAINED;
        ent[x].stolen := false;
        cover true "stolen entry relinks";
      else
        make_ready(x, OP_LOOKUP);
      end;
    case R_WAIT_SET:
      if pipe[8].released | way_rel then
        make_ready(x, OP_LOOKUP);
        cover pipe[8].released "set wait ready through the release flag";
        cover way_rel "set wait ready through the release of its result cycle";
      else
        ent[x].phase := P_WAIT_SET;
      end;
    case R_WAIT_RES:
      ent[x].phase := P_WAIT_RES;
    case R_RELEASE:
      ent[x].held := false;
      undefine ent[x].vic;
      if o[x].has_vs then
        s := o[x].vs;
        if o[s].phase = P_CHAINED then
          make_ready(s, OP_LOOKUP);
        elsif o[s].stolen then
          -- An entry taken over while queued, waiting or in flight carries on, since its pass sees the line free.
          ent[s].stolen := false;
          cover true "stolen entry carries on at the release";
        else
          error "victim successor neither chained nor stolen";
        end;
        ent[x].has_vs := false;
        undefine ent[x].vs;
      end;
      for y: Entry do
        if o[y].has_hand & o[y].hand = x then
          ent[y].has_hand := false;
          undefine ent[y].hand;
        end;
      end;
      if o[x].disp then
        -- replay the Load's request pass into the emptied way
        ent[x].disp := false;
        make_ready(x, OP_LOOKUP);
      elsif o[x].refilled then
        make_ready(x, OP_FILL);
      else
        ent[x].phase := P_REFILL;
      end;
    case R_ATOMIC:
      -- release the line at commit, keeping the entry until its done report
      ent[x].has_way := false;
      undefine ent[x].way;
      ent[x].released := true;
      ent[x].phase := P_AT_DATA;
      if o[x].has_rs then
        s := o[x].rs;
        if o[s].phase != P_CHAINED then error "request successor not chained"; end;
        if o[x].has_hand & !(rel & o[x].hand = rel_h) then
          set_vs(o[x].hand, s);
        elsif act & reg_match[x] then
          set_vs(reg_holder, s);
        else
          make_ready(s, OP_LOOKUP);
          seen_at_succ := true;
        end;
        ent[x].has_rs := false;
        undefine ent[x].rs;
      end;
      ent[x].has_hand := false;
      undefine ent[x].hand;
    case R_GRANT:
      if o[x].kind = K_LOAD then
        ent[x].phase := P_DONE;
      else
        ent[x].phase := P_ACK;
      end;
    endswitch;
  end;

  -- apply the environment event
  fr_nxt_valid := false;
  if has_ev then
    switch ev
    case EV_ACK:
      ent[ee].phase := P_DONE;
    case EV_SNOOPED:
      if o[ee].phase = P_AT_SNOOP then
        make_ready(ee, OP_PERFORM);
      else
        make_ready(ee, OP_SNOOP_END);
      end;
    case EV_REFILL:
      ent[ee].refilled := true;
      if o[ee].phase = P_REFILL then make_ready(ee, OP_FILL); end;
    case EV_WAKE:
      make_ready(ee, OP_LOOKUP);
      seen_wake := true;
    case EV_PICK:
      fr_nxt_valid := true;
      fr_nxt := ee;
    endswitch;
  end;

  -- free the picked entry
  if freeing then
    if o[f].held then error "entry freed with its victim line held"; end;
    if o[f].has_vs then error "entry freed with a victim successor"; end;
    if o[f].has_rs then
      s := o[f].rs;
      if o[s].phase != P_CHAINED then error "request successor not chained"; end;
      if o[f].has_hand & !(rel & o[f].hand = rel_h) then
        set_vs(o[f].hand, s);
        seen_hand_free := true;
      elsif act & reg_match[f] then
        set_vs(reg_holder, s);
        seen_hand_act := true;
      else
        make_ready(s, OP_LOOKUP);
        if o[f].has_hand then seen_hand_releasing := true; end;
      end;
    end;
    clear_entry(f);
  end;

  -- wake set waits
  if way_rel then
    for y: Entry do
      if o[y].phase = P_WAIT_SET then
        make_ready(y, OP_LOOKUP);
        cover true "set wait woken by a way release";
      end;
    end;
  end;

  -- act on the registered victim line
  if act then
    h := reg_holder;
    for y: Entry do
      if reg_match[y] & !(freeing & y = f) & o[y].phase != P_FREE then
        if is_head(o[y]) & !committed(o[y]) then
          set_vs(h, y);
          -- A displacing Load keeps its eviction running and replays as a stolen entry.
          if o[y].phase = P_QUEUED | o[y].phase = P_FLIGHT | (ld_src != LD_NONE & ld = y) | o[y].disp then
            ent[y].stolen := true;
            if o[y].disp then seen_displace_steal := true; end;
          else
            ent[y].phase := P_CHAINED;
          end;
          cover o[y].phase = P_QUEUED | !STEAL_PATHS "steal of a queued head";
          cover o[y].phase = P_FLIGHT "steal of a head in flight";
          cover (ld_src != LD_NONE & ld = y) | !STEAL_PATHS "steal of a head loaded in the same cycle";
          if o[y].phase = P_READY & !(ld_src != LD_NONE & ld = y) then seen_steal_ready := true; end;
          if o[y].phase = P_WAIT_RES | o[y].phase = P_WAIT_SET then seen_steal_waiting := true; end;
        elsif is_head(o[y]) then
          if o[y].has_hand then error "hand overwritten"; end;
          ent[y].has_hand := true;
          ent[y].hand := h;
          seen_hand := true;
        end;
      end;
    end;
  end;

  -- link behind a request tail, else a victim holder
  if cam then
    found := false;
    for y: Entry do
      if y != n & live(o[y]) & o[y].line = o[n].line & !o[y].has_rs & !(freeing & y = f)
         & !(at_rel & y = at_e) then
        if found then error "two request tails on one line"; end;
        found := true;
        ent[y].has_rs := true;
        ent[y].rs := n;
        ent[n].phase := P_CHAINED;
      end;
    end;
    if !found then
      for y: Entry do
        if !found & o[y].held & o[y].vic = o[n].line & !o[y].has_vs & !(rel & y = rel_h) then
          found := true;
          set_vs(y, n);
          ent[n].phase := P_CHAINED;
          cover true "CAM links behind a victim holder";
        end;
      end;
    end;
    cover !found & ld_src = LD_CAM "CAM head loaded at once";
    if !found & ld_src != LD_CAM then
      if newq_n = QDEPTH then error "new-work queue overflow"; end;
      newq[newq_n] := n;
      newq_n := newq_n + 1;
      ent[n].phase := P_QUEUED;
    end;
  end;

  -- read the busy-way mask, merge write-stage claims
  for st: Stage do
    if st >= 4 & st <= 7 & pipe[st].valid & pipe[st].op = OP_LOOKUP then
      if st = 4 then
        for w: Way do pipe[st].mask[w] := false; end;
        for y: Entry do
          if y != pipe[st].e & o[y].has_way then pipe[st].mask[o[y].way] := true; end;
        end;
        pipe[st].released := way_rel;
      elsif way_rel then
        pipe[st].released := true;
      end;
      if pipe[8].valid & pipe[8].has_claim then
        pipe[st].mask[pipe[8].claim] := true;
      end;
      -- Merge a move's source way too, because the row write empties it under the passes behind.
      if pipe[8].valid & pipe[8].has_src then
        pipe[st].mask[pipe[8].src] := true;
      end;
    end;
  end;

  -- commit in cycle 7
  if pipe[7].valid & pipe[7].op = OP_LOOKUP then
    x := pipe[7].e;
    pipe[7].has_claim := false;
    pipe[7].has_src := false;
    pipe[7].has_vic := false;
    if pipe[7].hit & pipe[7].mask[pipe[7].hway] then
      pipe[7].res := R_RELINK;
    elsif ent[x].kind = K_EVICT then
      -- decide an Evict
      pipe[7].res := R_DECIDED;
    elsif ent[x].kind = K_LOAD & pipe[7].hit & locked[pipe[7].hway] then
      -- keep a line found in a locked way
      pipe[7].res := R_DECIDED;
      seen_load_kept := true;
    elsif c = C_MISSING then
      pipe[7].res := R_WAIT_RES;
    elsif ent[x].kind = K_LOAD & ent[x].has_way then
      -- replay into the way the displacement emptied
      v := ent[x].way;
      if pipe[7].mask[v] then error "Load replay finds its own way claimed"; end;
      if tags[v].valid then error "Load replay finds its way valid"; end;
      pipe[7].has_claim := true;
      pipe[7].claim := v;
      if pipe[7].hit then
        pipe[7].res := R_MOVE;
        pipe[7].has_src := true;
        pipe[7].src := pipe[7].hway;
        seen_replay_move := true;
      else
        pipe[7].res := R_MISS;
        seen_load_refill := true;
      end;
    elsif ent[x].kind = K_READ & pipe[7].hit then
      pipe[7].res := R_HIT;
      pipe[7].has_claim := true;
      pipe[7].claim := pipe[7].hway;
    elsif ent[x].kind = K_ATOMIC & pipe[7].hit & c = C_L1_COPIES then
      -- hold the way while the L1 copies are snooped
      pipe[7].res := R_HIT;
      pipe[7].has_claim := true;
      pipe[7].claim := pipe[7].hway;
    elsif ent[x].kind = K_ATOMIC & pipe[7].hit then
      -- performed at once, so the pass claims nothing
      pipe[7].res := R_ATOMIC;
      seen_at_now := true;
    else
      -- choose the victim, among unlocked ways for a miss and locked ways for a Load
      if ent[x].kind = K_READ & pipe[8].valid & pipe[8].has_src then
        if !locked[pipe[8].src] then seen_behind_move := true; end;
      end;
      any := false;
      for w: Way do
        if !any & !pipe[7].mask[w] & locked[w] = (ent[x].kind = K_LOAD) & !tags[w].valid then
          any := true;
          v := w;
        end;
      end;
      for w: Way do
        if !pipe[7].mask[w] & locked[w] = (ent[x].kind = K_LOAD)
           & (!any | (c = C_OTHER_VICTIM & tags[v].valid)) then
          any := true;
          v := w;
        end;
      end;
      if !any & ent[x].kind = K_LOAD & !exists w: Way do locked[w] end then
        -- end a Load short in a set without a locked way
        pipe[7].res := R_DECIDED;
      elsif !any then
        pipe[7].res := R_WAIT_SET;
        if ent[x].kind = K_LOAD then seen_load_wait := true; end;
      elsif ent[x].kind = K_LOAD & pipe[7].hit & !tags[v].valid then
        pipe[7].res := R_MOVE;
        pipe[7].has_claim := true;
        pipe[7].claim := v;
        pipe[7].has_src := true;
        pipe[7].src := pipe[7].hway;
      else
        pipe[7].res := R_MISS;
        pipe[7].has_claim := true;
        pipe[7].claim := v;
        if tags[v].valid then
          pipe[7].has_vic := true;
          pipe[7].vic := tags[v].line;
          if ent[x].kind = K_LOAD then seen_displace := true; end;
        elsif ent[x].kind = K_LOAD then
          seen_load_refill := true;
        end;
      end;
    end;
    if pipe[7].res = R_MOVE then seen_move := true; end;
  end;

  -- queue the data command of the commit
  if ATOMICS & pipe[7].valid then
    x := pipe[7].e;
    switch pipe[7].op
    case OP_LOOKUP:
      if pipe[7].res = R_HIT & ent[x].kind = K_READ then
        dq_push(DC_READ, pipe[7].claim, x);
      elsif pipe[7].res = R_ATOMIC then
        dq_push(DC_ATOMIC, pipe[7].hway, x);
      elsif pipe[7].res = R_MOVE then
        error "Load move with the data array modelled";
      end;
    case OP_SNOOP_END:
      -- victim data to its writeback slot
      if row_pending(ent[x].way) | owed[ent[x].way] > 0 then seen_victim_pending := true; end;
      dq_push(DC_READ, ent[x].way, x);
    case OP_FILL:
      if ent[x].kind = K_ATOMIC then
        dq_push(DC_ATOMIC_LB, ent[x].way, x);
        seen_at_fill := true;
      else
        dq_push(DC_WRITE, ent[x].way, x);
      end;
    case OP_PERFORM:
      dq_push(DC_ATOMIC, ent[x].way, x);
      seen_at_perform := true;
    endswitch;
  end;

  -- write the row of a move in cycle 8
  if pipe[8].valid & pipe[8].res = R_MOVE then
    x := pipe[8].e;
    if !tags[pipe[8].src].valid | tags[pipe[8].src].line != ent[x].line then
      error "move source does not hold the Load's line";
    end;
    if tags[pipe[8].claim].valid then error "move target valid"; end;
    tags[pipe[8].claim] := tags[pipe[8].src];
    tags[pipe[8].src].valid := false;
    undefine tags[pipe[8].src].line;
  end;

  -- advance the pipeline
  pipe[8] := pipe[7];
  pipe[7] := pipe[6];
  pipe[6] := pipe[5];
  pipe[5] := pipe[4];
  if hold then
    clear_slot(4);
    if c = C_PAUSE then seen_pause := true; end;
  else
    pipe[4] := pipe[3];
    if pipe[4].valid then
      x := pipe[4].e;
      -- pass the set row to younger ops
      switch pipe[4].op
      case OP_SNOOP_END:
        tags[ent[x].way].valid := false;
        undefine tags[ent[x].way].line;
        pipe[4].res := R_RELEASE;
      case OP_FILL:
        tags[ent[x].way].valid := true;
        tags[ent[x].way].line := ent[x].line;
        if ent[x].kind = K_ATOMIC then
          pipe[4].res := R_ATOMIC;
        else
          pipe[4].res := R_GRANT;
        end;
      case OP_PERFORM:
        pipe[4].res := R_ATOMIC;
      case OP_LOOKUP:
        pipe[4].hit := false;
        for w: Way do
          if tags[w].valid & tags[w].line = ent[x].line then
            pipe[4].hit := true;
            pipe[4].hway := w;
          end;
        end;
      endswitch;
      pipe[4].has_claim := false;
      pipe[4].has_src := false;
    end;
    clear_slot(3);
  end;

  -- load the issue register
  if ld_src != LD_NONE then
    if ld_src = LD_QUEUE then
      for i: QIdx do
        if i < newq_n - 1 then newq[i] := newq[i + 1]; end;
      end;
      newq_n := newq_n - 1;
      undefine newq[newq_n];
    end;
    if ld_src = LD_FOLLOW_UP then
      pipe[3].op := o[ld].op;
    else
      pipe[3].op := OP_LOOKUP;
    end;
    pipe[3].valid := true;
    pipe[3].e := ld;
    pipe[3].released := false;
    pipe[3].has_claim := false;
    pipe[3].has_src := false;
    ent[ld].phase := P_FLIGHT;
    ent[ld].op := pipe[3].op;
  end;

  -- admit into a free entry
  if admit then
    found := false;
    for y: Entry do
      if !found & o[y].phase = P_FREE then
        found := true;
        ent[y].phase := P_ALLOC;
        ent[y].line := al;
        ent[y].kind := ak;
        if ak = K_LOAD then loads_left := loads_left - 1; end;
      end;
    end;
  end;

  -- start fills whose refill has arrived
  for y: Entry do
    if ent[y].phase = P_REFILL & ent[y].refilled then make_ready(y, OP_FILL); end;
  end;

  -- undefine idle fields
  for y: Entry do
    if ent[y].phase != P_READY & ent[y].phase != P_FLIGHT then undefine ent[y].op; end;
    if ent[y].phase = P_ACK | ent[y].phase = P_DONE | ent[y].phase = P_AT_DATA then ent[y].refilled := false; end;
  end;

  -- cover the paths that need resource waits or pauses
  cover seen_wake | !RESOURCE_WAITS "resource wait woken";
  cover seen_steal_waiting | !RESOURCE_WAITS "steal of a waiting head";
  cover seen_pause | !ISSUE_PAUSE "issue paused";
  cover seen_steal_ready | !(ISSUE_PAUSE & RESOURCE_WAITS) "steal of a ready head";
  cover seen_move | LOAD_LIMIT = 0 "Load moves its line";
  cover seen_replay_move | LOAD_LIMIT = 0 "Load moves its line after a displacement";
  cover seen_behind_move | LOAD_LIMIT = 0 "miss one pass behind a move";
  cover seen_displace | LOAD_LIMIT = 0 "Load displaces a locked line";
  cover seen_load_refill | LOAD_LIMIT = 0 "Load refills into a locked way";
  cover seen_load_kept | LOAD_LIMIT = 0 "Load finds its line locked";
  cover seen_load_wait | LOAD_LIMIT = 0 "Load waits on its set";
  cover seen_displace_steal | LOAD_LIMIT = 0 "displacing Load taken over";

  -- cover the atomic's passes and the row interlock
  cover seen_at_now | !ATOMICS "atomic performed at its lookup";
  cover seen_at_perform | !ATOMICS "atomic performed after its snoops";
  cover seen_at_fill | !ATOMICS "atomic performed in its fill pass";
  cover seen_at_succ | !ATOMICS "successor readied by an atomic's release";
  cover seen_lock_read | !ATOMICS "read held by the row interlock";
  cover seen_lock_atomic | !ATOMICS "atomic held by the row interlock";
  cover seen_victim_pending | !ATOMICS "victim read queued behind a late write of its row";
  cover seen_no_operand | !ATOMICS "atomic held at the queue head for its operand";

  -- cover the hand paths, which need a decided entry on a victim line
  cover seen_hand | !HAND_PATHS "hand recorded";
  cover seen_hand_free | !HAND_PATHS "hand-off at free";
  cover seen_hand_act | !HAND_PATHS "hand-off to the registration being acted on";
  cover seen_hand_releasing | !HAND_PATHS "no hand-off to a releasing holder";

  -- register the free pick and the victim line
  free_valid := fr_nxt_valid;
  if fr_nxt_valid then free_e := fr_nxt; else undefine free_e; end;
  reg_valid := rg_nxt_valid;
  if rg_nxt_valid then
    reg_holder := rg_nxt_holder;
    reg_match := rg_nxt_match;
  else
    undefine reg_holder;
    for y: Entry do reg_match[y] := false; end;
  end;
end;

startstate
var locks: 0..WAYS;
begin
  for x: Entry do clear_entry(x); end;
  for st: Stage do clear_slot(st); end;
  undefine newq;
  newq_n := 0;
  locks := 0;
  for w: Way do
    undefine tags[w];
    tags[w].valid := false;
    locked[w] := locks < LOCKED_WAYS;
    if locks < LOCKED_WAYS then locks := locks + 1; end;
  end;
  free_valid := false;
  undefine free_e;
  reg_valid := false;
  undefine reg_holder;
  for x: Entry do reg_match[x] := false; end;
  closed := false;
  loads_left := LOAD_LIMIT;
  if ATOMICS & LOAD_LIMIT > 0 then error "Loads and the data array are not modelled together"; end;
  undefine dq;
  dq_n := 0;
  dq_gap := 0;
  for i: WrIdx do
    undefine wr[i];
    wr[i].valid := false;
  end;
  for w: Way do owed[w] := 0; end;
end;

-- Choices of one cycle

function event_ok(k: EventKind; x: Entry): boolean;
begin
  switch k
  case EV_ACK:
    return ent[x].phase = P_ACK;
  case EV_SNOOPED:
    return ent[x].phase = P_EVICT | ent[x].phase = P_AT_SNOOP;
  case EV_REFILL:
    return refill_due(ent[x]);
  case EV_WAKE:
    return ent[x].phase = P_WAIT_RES;
  case EV_PICK:
    return ent[x].phase = P_DONE & !(free_valid & free_e = x);
  endswitch;
end;

function any_ready(): boolean;
begin
  return exists x: Entry do ent[x].phase = P_READY end;
end;

function can_admit(): boolean;
begin
  return !closed & exists x: Entry do ent[x].phase = P_FREE end;
end;

-- Two valid candidate ways free for a victim leave the choice to the replacement pick
function victim_open(): boolean;
var free_ways: 0..WAYS;
var load: boolean;
begin
  if !pipe[7].valid | pipe[7].op != OP_LOOKUP then return false; end;
  switch ent[pipe[7].e].kind
  case K_EVICT:
    return false;
  case K_READ, K_ATOMIC:
    if pipe[7].hit then return false; end;
  case K_LOAD:
    if ent[pipe[7].e].has_way | (pipe[7].hit & locked[pipe[7].hway]) then return false; end;
  endswitch;
  load := ent[pipe[7].e].kind = K_LOAD;
  free_ways := 0;
  for w: Way do
    if !pipe[7].mask[w] & locked[w] = load
       & !(pipe[8].valid & pipe[8].has_claim & pipe[8].claim = w)
       & !(pipe[8].valid & pipe[8].has_src & pipe[8].src = w) then
      if !tags[w].valid then return false; end;
      free_ways := free_ways + 1;
    end;
  end;
  return free_ways > 1;
end;

-- A Load that finds its line locked needs no resource
function may_miss_resource(): boolean;
begin
  if !pipe[7].valid | pipe[7].op != OP_LOOKUP then return false; end;
  switch ent[pipe[7].e].kind
  case K_EVICT:
    return false;
  case K_LOAD:
    return !(pipe[7].hit & locked[pipe[7].hway]);
  else
    return true;
  endswitch;
end;

function kind_ok(k: Kind): boolean;
begin
  return (k != K_LOAD | loads_left > 0) & (k != K_EVICT | EVICTS) & (k != K_ATOMIC | ATOMICS);
end;

-- One special choice per cycle: a missing resource, the other victim or a pause
function choice_ok(c: Choice): boolean;
begin
  switch c
  case C_PLAIN:
    return true;
  case C_MISSING:
    return RESOURCE_WAITS & may_miss_resource();
  case C_OTHER_VICTIM:
    return victim_open();
  case C_PAUSE:
    return ISSUE_PAUSE & pipe[3].valid;
  case C_L1_COPIES:
    return ATOMICS & pipe[7].valid & pipe[7].op = OP_LOOKUP & ent[pipe[7].e].kind = K_ATOMIC & pipe[7].hit;
  case C_NO_OPERAND:
    return ATOMICS & dq_n > 0 & rmw(dq[0].kind);
  endswitch;
end;

-- New work may stop at any point, so no later request can wake a lost waiter
rule "stop admission"
  !closed
==>
begin
  closed := true;
end;

ruleset c: Choice do
  rule "cycle"
    choice_ok(c) & !any_ready()
  ==>
  var l: Line;
  var e: Entry;
  var k: EventKind;
  begin
    clock(false, l, K_READ, false, k, e, false, e, c);
  end;

  ruleset u: Entry do
    rule "cycle with follow-up"
      ent[u].phase = P_READY & choice_ok(c)
    ==>
    var l: Line;
    var e: Entry;
    var k: EventKind;
    begin
      clock(false, l, K_READ, false, k, e, true, u, c);
    end;
  end;

  ruleset k: EventKind; e: Entry do
    rule "cycle with event"
      event_ok(k, e) & choice_ok(c) & !any_ready()
    ==>
    var l: Line;
    begin
      clock(false, l, K_READ, true, k, e, false, e, c);
    end;

    ruleset u: Entry do
      rule "cycle with event and follow-up"
        event_ok(k, e) & ent[u].phase = P_READY & choice_ok(c)
      ==>
      var l: Line;
      begin
        clock(false, l, K_READ, true, k, e, true, u, c);
      end;
    end;
  end;

  ruleset l: Line; ak: Kind do
    rule "cycle with admission"
      choice_ok(c) & can_admit() & kind_ok(ak) & !any_ready()
    ==>
    var e: Entry;
    var k: EventKind;
    begin
      clock(true, l, ak, false, k, e, false, e, c);
    end;

    ruleset u: Entry do
      rule "cycle with admission and follow-up"
        ent[u].phase = P_READY & choice_ok(c) & can_admit() & kind_ok(ak)
      ==>
      var e: Entry;
      var k: EventKind;
      begin
        clock(true, l, ak, false, k, e, true, u, c);
      end;
    end;

    ruleset k: EventKind; e: Entry do
      rule "cycle with admission and event"
        event_ok(k, e) & choice_ok(c) & can_admit() & kind_ok(ak) & !any_ready()
      ==>
      begin
        clock(true, l, ak, true, k, e, false, e, c);
      end;

      ruleset u: Entry do
        rule "cycle with admission, event and follow-up"
          event_ok(k, e) & ent[u].phase = P_READY & choice_ok(c) & can_admit() & kind_ok(ak)
        ==>
        begin
          clock(true, l, ak, true, k, e, true, u, c);
        end;
      end;
    end;
  end;
end;

-- Invariants

invariant "no way claimed by two entries"
  forall a: Entry do
    forall b: Entry do
      (a != b & ent[a].has_way & ent[b].has_way) -> ent[a].way != ent[b].way
    end
  end;

invariant "at most one owner per line"
  forall l: Line do
    forall a: Entry do
      forall b: Entry do
        (a != b & owns(ent[a], l)) -> !owns(ent[b], l)
      end
    end
  end;

invariant "no line in two ways"
  forall v: Way do
    forall w: Way do
      (v != w & tags[v].valid & tags[w].valid) -> tags[v].line != tags[w].line
    end
  end;

invariant "tag of a granted way"
  forall a: Entry do
    ((ent[a].phase = P_ACK | ent[a].phase = P_DONE | ent[a].phase = P_AT_SNOOP) & ent[a].has_way)
      -> (tags[ent[a].way].valid & tags[ent[a].way].line = ent[a].line)
  end;

invariant "released atomic holds nothing"
  forall a: Entry do
    ent[a].released
      -> (!ent[a].has_way & !ent[a].held & !ent[a].has_rs & !ent[a].has_vs & !ent[a].has_hand
          & (ent[a].phase = P_AT_DATA | ent[a].phase = P_DONE))
  end;

invariant "request successor chained on the same line"
  forall a: Entry do
    ent[a].has_rs
      -> (ent[ent[a].rs].phase = P_CHAINED & ent[ent[a].rs].line = ent[a].line)
  end;

invariant "victim successor on the line of a holder"
  forall a: Entry do
    ent[a].has_vs
      -> (ent[a].held & ent[ent[a].vs].line = ent[a].vic
          & (ent[ent[a].vs].phase = P_CHAINED | ent[ent[a].vs].stolen))
  end;

invariant "hand names a holder of the line"
  forall a: Entry do
    ent[a].has_hand
      -> (ent[ent[a].hand].held & ent[ent[a].hand].vic = ent[a].line)
  end;

invariant "every chained or stolen entry has a predecessor"
  forall a: Entry do
    (ent[a].phase = P_CHAINED | ent[a].stolen)
      -> exists b: Entry do
           (ent[b].has_rs & ent[b].rs = a) | (ent[b].has_vs & ent[b].vs = a)
         end
  end;

invariant "one head per line"
  forall a: Entry do
    forall b: Entry do
      (a != b & is_head(ent[a]) & is_head(ent[b])) -> ent[a].line != ent[b].line
    end
  end;

liveness "every chained entry runs"
  forall x: Entry do
    ent[x].phase != P_CHAINED & !ent[x].stolen & ent[x].phase != P_WAIT_SET
  end;

-- The drain check costs about as much as the rest of the run, so it has its own configuration
liveness "every request completes"
  !DRAIN | forall x: Entry do ent[x].phase = P_FREE end;
