-- Gromwell-L2 bank pipeline model

type
  Line: scalarset(LINES);
  Way: scalarset(WAYS);
  Entry: scalarset(ENTRIES);
  Stage: 3..8;
  QIdx: 0..QDEPTH - 1;

  EntryState: enum {
    E_FREE,      -- not allocated
    E_CAM,       -- admitted, CAM and chaining next cycle
    E_WAIT,      -- linked behind another entry of its line
    E_SETWAIT,   -- a miss with no eligible victim, waiting on its set
    E_QUEUED,    -- in the bank input queue or the replay queue
    E_PIPE,      -- in the pipeline
    E_EVICT,     -- victim claimed, eviction or refill still running
    E_HOLD       -- granted, holding its way until CompAck
  };
  OpKind: enum {OP_LOOKUP, OP_INVAL, OP_FILL};

  EntryRec: record
    st: EntryState;
    line: Line;
    has_way: boolean;
    way: Way;
    has_vic: boolean;
    vic: Line;
    vic_live: boolean;
    evicted: boolean;
    refilled: boolean;
    has_succ: boolean;
    succ: Entry;
    has_vsucc: boolean;
    vsucc: Entry;
  end;

  TagRec: record valid: boolean; line: Line; end;

  Slot: record
    valid: boolean;
    row: array [Way] of TagRec;
    e: Entry;
    kind: OpKind;
    hit: boolean;
    hway: Way;
    mask: array [Way] of boolean;
    has_claim: boolean;
    claim: Way;
  end;

  Queue: record
    q: array [QIdx] of Entry;
    k: array [QIdx] of OpKind;
    n: 0..QDEPTH;
  end;

  EventKind: enum {EV_NONE, EV_ACK, EV_EVICTED, EV_REFILL};

var
  ent: array [Entry] of EntryRec;
  pipe: array [Stage] of Slot;
  newq: Queue;
  replayq: Queue;
  tags: array [Way] of TagRec;
  busy_now: array [Way] of boolean;
  closed: boolean;

-- Queues

procedure qpush(var q: Queue; e: Entry; k: OpKind);
begin
  if q.n = QDEPTH then error "queue overflow"; end;
  q.q[q.n] := e;
  q.k[q.n] := k;
  q.n := q.n + 1;
end;

procedure qpop(var q: Queue);
begin
  for i: QIdx do
    if i < q.n - 1 then
      q.q[i] := q.q[i + 1];
      q.k[i] := q.k[i + 1];
    end;
  end;
  q.n := q.n - 1;
  undefine q.q[q.n];
  undefine q.k[q.n];
end;

-- Entries

procedure clear_entry(e: Entry);
begin
  undefine ent[e];
  ent[e].st := E_FREE;
  ent[e].has_way := false;
  ent[e].has_vic := false;
  ent[e].vic_live := false;
  ent[e].evicted := false;
  ent[e].refilled := false;
  ent[e].has_succ := false;
  ent[e].has_vsucc := false;
end;

procedure replay(e: Entry);
begin
  ent[e].st := E_QUEUED;
  qpush(replayq, e, OP_LOOKUP);
end;

-- Ways held by tracker entries
procedure sample_busy();
begin
  for w: Way do
    busy_now[w] := exists e: Entry do ent[e].has_way & ent[e].way = w end;
  end;
end;

-- The tail of a line's chain is the entry of that line, by request or
-- live victim, that has no successor for it
function is_tail(x: Entry; l: Line): boolean;
begin
  return (ent[x].st != E_FREE & ent[x].st != E_CAM & ent[x].line = l & !ent[x].has_succ)
       | (ent[x].has_vic & ent[x].vic_live & ent[x].vic = l & !ent[x].has_vsucc);
end;

-- Link behind the tail of the line, or return false if the line is idle
function link(e: Entry; l: Line): boolean;
var found: boolean;
begin
  found := false;
  for x: Entry do
    if !found & x != e & is_tail(x, l) then
      found := true;
      if ent[x].has_vic & ent[x].vic_live & ent[x].vic = l & !ent[x].has_vsucc then
        ent[x].has_vsucc := true;
        ent[x].vsucc := e;
      else
        ent[x].has_succ := true;
        ent[x].succ := e;
      end;
      ent[e].st := E_WAIT;
    end;
  end;
  return found;
end;

-- An op that finds its line claimed as a victim after it passed the CAM
-- goes directly behind the claiming entry and keeps its own successors
procedure park_behind(e: Entry; x: Entry);
var t: Entry;
var more: boolean;
begin
  if ent[x].has_vsucc then
    t := e;
    more := ent[t].has_succ;
    while more do
      t := ent[t].succ;
      more := ent[t].has_succ;
    end;
    ent[t].has_succ := true;
    ent[t].succ := ent[x].vsucc;
  end;
  ent[x].has_vsucc := true;
  ent[x].vsucc := e;
  ent[e].st := E_WAIT;
end;

-- Release the way and the request line; the successor goes to replay
procedure free_entry(e: Entry);
var s: Entry;
var has: boolean;
begin
  if ent[e].has_vic & ent[e].vic_live then error "entry freed with its victim live"; end;
  has := ent[e].has_succ;
  if has then s := ent[e].succ; end;
  clear_entry(e);
  if has then replay(s); end;
  if !SETWAIT_LEVEL then
    for x: Entry do
      if ent[x].st = E_SETWAIT then replay(x); end;
    end;
  end;
end;

procedure fill_if_ready(e: Entry);
begin
  if ent[e].st = E_EVICT & ent[e].refilled & !ent[e].vic_live then
    ent[e].st := E_QUEUED;
    qpush(replayq, e, OP_FILL);
  end;
end;

-- One bank clock

procedure clock(admit: boolean; al: Line; ev: EventKind; ee: Entry; pick: Way);
var cm: array [Way] of boolean;
var any: boolean;
var v: Way;
var e: Entry;
var got: boolean;
var inv: boolean;
begin
  sample_busy();

  -- stage 8: victim line released when its tag write lands
  if pipe[8].valid then
    e := pipe[8].e;
    switch pipe[8].kind
    case OP_INVAL:
      ent[e].vic_live := false;
      if ent[e].has_vsucc then
        ent[e].has_vsucc := false;
        replay(ent[e].vsucc);
        undefine ent[e].vsucc;
      end;
      ent[e].st := E_EVICT;
      fill_if_ready(e);
    case OP_FILL:
      ent[e].st := E_HOLD;
    else
    endswitch;
  end;

  -- decision stages: merge claims of ops ahead, then commit
  for s: Stage do
    if pipe[s].valid & pipe[s].kind = OP_LOOKUP then
      e := pipe[s].e;

      if s = MASK_STAGE then
        for w: Way do pipe[s].mask[w] := busy_now[w]; end;
      end;
      if s = MASK_STAGE + 1 then
        for t: Stage do
          if t > s & pipe[t].valid & pipe[t].has_claim then
            pipe[s].mask[pipe[t].claim] := true;
          end;
        end;
      end;

      if s = 5 then
        pipe[s].hit := false;
        undefine pipe[s].hway;
        for w: Way do
          if pipe[s].row[w].valid & pipe[s].row[w].line = ent[e].line then
            pipe[s].hit := true;
            pipe[s].hway := w;
          end;
        end;
      end;

      if (pipe[s].hit & s = HIT_STAGE) | (!pipe[s].hit & s = 7) then
        for w: Way do cm[w] := pipe[s].mask[w]; end;
        if CHECK_AHEAD then
          for t: Stage do
            if t > s & pipe[t].valid & pipe[t].has_claim then cm[pipe[t].claim] := true; end;
          end;
        end;
      end;

      if pipe[s].valid & pipe[s].hit & s = HIT_STAGE then
        if cm[pipe[s].hway] then
          -- hit on a claimed way: linked behind the claiming entry
          got := false;
          for x: Entry do
            if !got & x != e & ent[x].has_way & ent[x].way = pipe[s].hway then
              got := true;
              if !ent[x].has_vic | !ent[x].vic_live | ent[x].vic != ent[e].line then
                error "claimed way held for another line";
              end;
              park_behind(e, x);
            end;
          end;
          if !got then error "claimed way with no claiming entry"; end;
          pipe[s].valid := false;
        else
          ent[e].has_way := true;
          ent[e].way := pipe[s].hway;
          ent[e].st := E_HOLD;
          pipe[s].has_claim := true;
          pipe[s].claim := pipe[s].hway;
        end;
      elsif pipe[s].valid & !pipe[s].hit & s = 7 then
        -- victim choice: invalid first, else the picked candidate, else any
        any := false;
        inv := false;
        for w: Way do
          if !cm[w] & !tags[w].valid & !any then any := true; inv := true; v := w; end;
        end;
        if !any & !cm[pick] then any := true; v := pick; end;
        for w: Way do
          if !cm[w] & !any then any := true; v := w; end;
        end;
        if !any then
          ent[e].st := E_SETWAIT;
          pipe[s].valid := false;
        else
          ent[e].has_way := true;
          ent[e].way := v;
          ent[e].st := E_EVICT;
          pipe[s].has_claim := true;
          pipe[s].claim := v;
          if tags[v].valid then
            ent[e].has_vic := true;
            ent[e].vic := tags[v].line;
            ent[e].vic_live := true;
          end;
        end;
      end;
    end;
  end;

  -- environment: CompAck, eviction end, refill
  switch ev
  case EV_ACK:
    if ent[ee].st = E_HOLD then free_entry(ee); end;
  case EV_EVICTED:
    if ent[ee].st = E_EVICT & ent[ee].vic_live & !ent[ee].evicted then
      ent[ee].evicted := true;
      ent[ee].st := E_QUEUED;
      qpush(replayq, ee, OP_INVAL);
    end;
  case EV_REFILL:
    if (ent[ee].st = E_EVICT | ((ent[ee].st = E_QUEUED | ent[ee].st = E_PIPE) & ent[ee].evicted)) & !ent[ee].refilled
       & ent[ee].has_way then
      ent[ee].refilled := true;
      fill_if_ready(ee);
    end;
  else
  endswitch;

  -- set-waits re-checked against the current busy-way mask
  if SETWAIT_LEVEL then
    sample_busy();
    for x: Entry do
      if ent[x].st = E_SETWAIT & exists w: Way do !busy_now[w] end then replay(x); end;
    end;
  end;

  -- advance the pipeline
  pipe[8] := pipe[7];
  pipe[7] := pipe[6];
  pipe[6] := pipe[5];
  pipe[5] := pipe[4];
  pipe[4] := pipe[3];
  undefine pipe[3];
  pipe[3].valid := false;
  pipe[3].has_claim := false;

  -- issue: follow-ups and replays ahead of new work
  got := false;
  if replayq.n > 0 then
    e := replayq.q[0];
    pipe[3].kind := replayq.k[0];
    qpop(replayq);
    got := true;
  elsif newq.n > 0 then
    e := newq.q[0];
    pipe[3].kind := OP_LOOKUP;
    qpop(newq);
    got := true;
  end;
  if got then
    pipe[3].valid := true;
    pipe[3].e := e;
    pipe[3].hit := false;
    for w: Way do pipe[3].mask[w] := false; end;
    ent[e].st := E_PIPE;
    -- tag writes reach younger ops through the set-row bypass
    switch pipe[3].kind
    case OP_INVAL:
      tags[ent[e].way].valid := false;
      undefine tags[ent[e].way].line;
    case OP_FILL:
      tags[ent[e].way].valid := true;
      tags[ent[e].way].line := ent[e].line;
    else
    endswitch;
    if pipe[3].kind = OP_LOOKUP then
      if ent[e].has_way then error "lookup of an entry holding a way"; end;
      pipe[3].row := tags;
    end;
  end;

  -- CAM and chaining; a match on an entry freed this cycle goes straight on
  for x: Entry do
    if ent[x].st = E_CAM then
      if !link(x, ent[x].line) then
        ent[x].st := E_QUEUED;
        qpush(newq, x, OP_LOOKUP);
      end;
    end;
  end;

  -- admission allocates an entry
  if admit then
    got := false;
    for x: Entry do
      if !got & ent[x].st = E_FREE then
        got := true;
        ent[x].st := E_CAM;
        ent[x].line := al;
      end;
    end;
  end;

  for w: Way do undefine busy_now[w]; end;
end;

startstate
begin
  for e: Entry do clear_entry(e); end;
  for s: Stage do
    undefine pipe[s];
    pipe[s].valid := false;
    pipe[s].has_claim := false;
  end;
  undefine newq;
  newq.n := 0;
  undefine replayq;
  replayq.n := 0;
  for w: Way do
    undefine tags[w];
    tags[w].valid := false;
    undefine busy_now[w];
  end;
  closed := false;
end;

-- New work may stop at any point, so no later request can wake a lost waiter
rule "stop admission"
  !closed
==>
begin
  closed := true;
end;

-- Every cycle takes one choice of admission, environment event and victim pick

ruleset p: Way do
  ruleset l: Line do
    rule "cycle with admission"
      !closed & exists x: Entry do ent[x].st = E_FREE end
    ==>
    var e: Entry;
    begin
      clock(true, l, EV_NONE, e, p);
    end;

    ruleset k: EventKind; e: Entry do
      rule "cycle with admission and event"
        k != EV_NONE & !closed & exists x: Entry do ent[x].st = E_FREE end
      ==>
      begin
        clock(true, l, k, e, p);
      end;
    end;
  end;

  rule "cycle"
    true
  ==>
  var e: Entry;
  var l: Line;
  begin
    clock(false, l, EV_NONE, e, p);
  end;

  ruleset k: EventKind; e: Entry do
    rule "cycle with event"
      k != EV_NONE
    ==>
    var l: Line;
    begin
      clock(false, l, k, e, p);
    end;
  end;
end;

-- Invariants

invariant "no way held by two entries"
  forall a: Entry do
    forall b: Entry do
      (a != b & ent[a].has_way & ent[b].has_way) -> ent[a].way != ent[b].way
    end
  end;

invariant "a hit never on a way being evicted"
  forall a: Entry do
    forall b: Entry do
      (a != b & ent[a].st = E_HOLD & ent[a].has_way & ent[b].has_vic & ent[b].vic_live)
        -> ent[b].vic != ent[a].line
    end
  end;

-- Entries past their decision own their line; at most one per line
invariant "one active entry per line"
  forall l: Line do
    forall a: Entry do
      forall b: Entry do
        (a != b & ent[a].has_way & ent[a].line = l
         & ((ent[b].has_way & ent[b].line = l) | (ent[b].has_vic & ent[b].vic_live & ent[b].vic = l)))
          -> false
      end
    end
  end;

invariant "tag of a held way"
  forall a: Entry do
    (ent[a].st = E_HOLD & ent[a].has_way) -> (tags[ent[a].way].valid & tags[ent[a].way].line = ent[a].line)
  end;

liveness "every request completes"
  forall e: Entry do ent[e].st = E_FREE end;
