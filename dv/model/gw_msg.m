-- Gromwell-L2 message model

const
  -- writebacks of one line queued at once
  WB_LINE: 2;

type
  Core: scalarset(CORES);
  Line: scalarset(LINES);
  Way: scalarset(WAYS);
  -- a data copy is only tracked as holding the latest value or not
  Val: boolean;

  ReqOp: enum {REQ_RS, REQ_RU, REQ_UPG, REQ_EVICT};
  RspUpOp: enum {UP_COMPACK, UP_RESP_I, UP_RESP_S, UP_DATA_I, UP_DATA_S};
  FwdOp: enum {SNP_SHARED, SNP_INV, STASH_HINT};
  -- AtomicData with the error flag is its own opcode here
  RspDnOp: enum {DN_DATA_S, DN_DATA_E, DN_DATA_M, DN_GRANT_M, DN_WB_ACK, DN_AT_DATA, DN_AT_ERR};
  Op: enum {OP_RS, OP_RU, OP_UPG, OP_EVICT, OP_PUTM, OP_IO_RD, OP_IO_WF, OP_IO_WP, OP_IO_SF,
            OP_ATOMIC, OP_ATOMIC_BAD};
  WbKind: enum {WB_PUTM, WB_ATOMIC, WB_ATOMIC_BAD};

  ReqMsg: record op: ReqOp; line: Line; end;
  WbMsg: record kind: WbKind; line: Line; data: Val; end;
  RspUpMsg: record op: RspUpOp; line: Line; data: Val; end;
  FwdMsg: record op: FwdOp; line: Line; end;
  RspDnMsg: record op: RspDnOp; line: Line; data: Val; end;

  ReqIdx: 0..REQ_DEPTH - 1;
  WbIdx: 0..WB_DEPTH - 1;
  RspUpIdx: 0..RSPUP_DEPTH - 1;
  FwdIdx: 0..FWD_DEPTH - 1;
  RspDnIdx: 0..RSPDN_DEPTH - 1;
  WbLineIdx: 0..WB_LINE - 1;

  Port: record
    req: array [ReqIdx] of ReqMsg;
    req_n: 0..REQ_DEPTH;
    wb: array [WbIdx] of WbMsg;
    wb_n: 0..WB_DEPTH;
    up: array [RspUpIdx] of RspUpMsg;
    up_n: 0..RSPUP_DEPTH;
    fwd: array [FwdIdx] of FwdMsg;
    fwd_n: 0..FWD_DEPTH;
    dn: array [RspDnIdx] of RspDnMsg;
    dn_n: 0..RSPDN_DEPTH;
  end;

  -- L1 line states; IS, IM and SM wait for a grant, MIA and IIA for WbAck
  L1State: enum {L1_I, L1_S, L1_E, L1_M, L1_IS, L1_IM, L1_SM, L1_MIA, L1_IIA};
  L1Line: record st: L1State; data: Val; end;

  Dir: enum {DIR_I, DIR_S, DIR_X};
  WayRec: record
    valid: boolean;
    line: Line;
    dirty: boolean;
    data: Val;
    dir: Dir;
    sh: array [Core] of boolean;
  end;

  Src: record io: boolean; core: Core; end;

  Kind: enum {ACT_IDLE, ACT_OWN, ACT_VIC};
  Phase: enum {PH_DECIDE, PH_SNOOP, PH_MISS, PH_MEMRD, PH_GRANT, PH_WAITACK};
  Refill: enum {RF_NONE, RF_WAIT, RF_DONE};

  -- active entry of a line, or the recall of a line that is another entry's victim
  Act: record
    kind: Kind;
    src: Src;
    op: Op;
    pool: boolean;
    stash: boolean;
    target: Core;
    wdata: Val;
    phase: Phase;
    way: Way;
    has_vic: boolean;
    vline: Line;
    refill: Refill;
    rdata: Val;
    gop: RspDnOp;
    gdata: Val;
    snp: FwdOp;
    to_send: array [Core] of boolean;
    to_recv: array [Core] of boolean;
    vdata_valid: boolean;
    vdata: Val;
    owner: Line;
    -- the atomic's read of a clean line will find a double-bit error
    dbe: boolean;
  end;

  -- messages linked behind a busy line, kept in order per source
  Waiter: record op: Op; pool: boolean; wdata: Val; end;
  WaitIdx: 0..CORE_WAIT - 1;
  CoreWait: record q: array [WaitIdx] of Waiter; n: 0..CORE_WAIT; end;
  WaitQ: record
    core: array [Core] of CoreWait;
    io: boolean;
    io_op: Op;
    io_stash: boolean;
    io_target: Core;
  end;

  -- a bank holds one hint per core beside its snoop queue
  HintSlot: record valid: boolean; line: Line; end;

  AtRsp: enum {AR_NONE, AR_DATA, AR_ERR};
  AtCover: enum {AC_OWN_SNOOP, AC_OVERTAKE, AC_PUTM_CROSS, AC_MISS_VICTIM, AC_SLOT_WAIT,
                 AC_BEHIND_ATOMIC, AC_BESIDE_IO, AC_REFUSED, AC_REDO};

var
  port: array [Core] of Port;
  l1: array [Core] of array [Line] of L1Line;
  way: array [Way] of WayRec;
  act: array [Line] of Act;
  waitq: array [Line] of WaitQ;
  resv_used: array [Core] of 0..RESERVED;
  pool_used: 0..POOL;
  io_out: 0..IO_MAX;
  core_ops: array [Core] of 0..CORE_OPS;
  io_ops: 0..IO_OPS;
  mem: array [Line] of Val;
  wb_n: array [Line] of 0..WB_LINE;
  wb_data: array [Line] of array [WbLineIdx] of Val;
  wback_pend: array [Core] of array [Line] of boolean;
  hint_slot: array [Core] of HintSlot;

  -- atomic state of each core and line, and the resources held until the done report
  at_out: array [Core] of array [Line] of boolean;
  at_done: array [Core] of array [Line] of boolean;
  at_rsp: array [Core] of array [Line] of AtRsp;
  at_rsp_data: array [Core] of array [Line] of Val;
  at_slots: 0..AT_SLOTS;
  at_end_resv: array [Core] of 0..RESERVED;
  at_end_pool: 0..POOL;
  at_behind_evict: array [Core] of array [Line] of boolean;
  at_redo: array [Core] of array [Line] of boolean;
  at_redo_pool: array [Core] of array [Line] of boolean;

-- Channel helpers

procedure push_req(c: Core; o: ReqOp; l: Line);
begin
  port[c].req[port[c].req_n].op := o;
  port[c].req[port[c].req_n].line := l;
  port[c].req_n := port[c].req_n + 1;
end;

procedure pop_req(c: Core);
begin
  for i: ReqIdx do
    if i < port[c].req_n - 1 then port[c].req[i] := port[c].req[i + 1]; end;
  end;
  port[c].req_n := port[c].req_n - 1;
  undefine port[c].req[port[c].req_n];
end;

procedure push_wb(c: Core; k: WbKind; l: Line; d: Val);
begin
  port[c].wb[port[c].wb_n].kind := k;
  port[c].wb[port[c].wb_n].line := l;
  if k = WB_PUTM then port[c].wb[port[c].wb_n].data := d; end;
  port[c].wb_n := port[c].wb_n + 1;
end;

procedure pop_wb(c: Core);
begin
  for i: WbIdx do
    if i < port[c].wb_n - 1 then port[c].wb[i] := port[c].wb[i + 1]; end;
  end;
  port[c].wb_n := port[c].wb_n - 1;
  undefine port[c].wb[port[c].wb_n];
end;

procedure push_up(c: Core; o: RspUpOp; l: Line; d: Val; has_data: boolean);
begin
  port[c].up[port[c].up_n].op := o;
  port[c].up[port[c].up_n].line := l;
  if has_data then port[c].up[port[c].up_n].data := d; end;
  port[c].up_n := port[c].up_n + 1;
end;

procedure pop_up(c: Core);
begin
  for i: RspUpIdx do
    if i < port[c].up_n - 1 then port[c].up[i] := port[c].up[i + 1]; end;
  end;
  port[c].up_n := port[c].up_n - 1;
  undefine port[c].up[port[c].up_n];
end;

procedure push_fwd(c: Core; o: FwdOp; l: Line);
begin
  port[c].fwd[port[c].fwd_n].op := o;
  port[c].fwd[port[c].fwd_n].line := l;
  port[c].fwd_n := port[c].fwd_n + 1;
end;

procedure pop_fwd(c: Core);
begin
  for i: FwdIdx do
    if i < port[c].fwd_n - 1 then port[c].fwd[i] := port[c].fwd[i + 1]; end;
  end;
  port[c].fwd_n := port[c].fwd_n - 1;
  undefine port[c].fwd[port[c].fwd_n];
end;

procedure push_dn(c: Core; o: RspDnOp; l: Line; d: Val; has_data: boolean);
begin
  port[c].dn[port[c].dn_n].op := o;
  port[c].dn[port[c].dn_n].line := l;
  if has_data then port[c].dn[port[c].dn_n].data := d; end;
  port[c].dn_n := port[c].dn_n + 1;
end;

procedure pop_dn(c: Core);
begin
  for i: RspDnIdx do
    if i < port[c].dn_n - 1 then port[c].dn[i] := port[c].dn[i + 1]; end;
  end;
  port[c].dn_n := port[c].dn_n - 1;
  undefine port[c].dn[port[c].dn_n];
end;

-- Writebacks of a line reach memory in the order they were queued
procedure push_mem_write(l: Line; d: Val);
begin
  if wb_n[l] = WB_LINE then error "writeback queue of a line overflows"; end;
  wb_data[l][wb_n[l]] := d;
  wb_n[l] := wb_n[l] + 1;
end;

-- Mark an atomic path
-- A path that the configuration cannot take is marked at the end of every run.
procedure at_cover(k: AtCover; hit: boolean);
begin
  switch k
  case AC_OWN_SNOOP: cover hit | !(ATOMICS & CORE_OPS != 1) "atomic snoops its own requester";
  case AC_OVERTAKE: cover hit | !(ATOMICS & CORE_OPS != 1) "Evict overtaken by an atomic is dropped";
  case AC_PUTM_CROSS: cover hit | !ATOMICS "atomic takes the data of a PutM of another core";
  case AC_MISS_VICTIM: cover hit | !(ATOMICS & LINES > WAYS) "atomic miss evicts a victim";
  case AC_SLOT_WAIT: cover hit | !ATOMICS "atomic waits for an operand slot";
  case AC_BEHIND_ATOMIC: cover hit | !(ATOMICS & AT_SLOTS > 1) "atomic waits behind an atomic of another core";
  case AC_BESIDE_IO: cover hit | !(ATOMICS & IO_AGENT) "atomic and I/O write meet on a line";
  case AC_REFUSED: cover hit | !(ATOMICS & AT_BAD) "malformed atomic refused";
  case AC_REDO: cover hit | !(ATOMICS & AT_REDO) "clean line unlisted and the atomic decided again";
  endswitch;
end;

-- Directory helpers

function present(l: Line): boolean;
begin
  return exists w: Way do way[w].valid & way[w].line = l end;
end;

function way_busy(w: Way): boolean;
begin
  return exists l: Line do act[l].kind = ACT_OWN & !isundefined(act[l].way) & act[l].way = w end;
end;

function sharer_count(w: Way): 0..CORES;
var n: 0..CORES;
begin
  n := 0;
  for c: Core do
    if way[w].sh[c] then n := n + 1; end;
  end;
  return n;
end;

procedure clear_way(w: Way);
begin
  way[w].valid := false;
  undefine way[w].line;
  undefine way[w].dirty;
  undefine way[w].data;
  undefine way[w].dir;
  for c: Core do way[w].sh[c] := false; end;
end;

-- Mark every copy of a line stale once a newer value is written
procedure stale_all(l: Line);
begin
  for c: Core do
    if !isundefined(l1[c][l].data) then l1[c][l].data := false; end;
    for i: WbIdx do
      if i < port[c].wb_n then
        if port[c].wb[i].line = l & port[c].wb[i].kind = WB_PUTM then port[c].wb[i].data := false; end;
      end;
    end;
    for i: RspUpIdx do
      if i < port[c].up_n then
        if port[c].up[i].line = l & !isundefined(port[c].up[i].data) then port[c].up[i].data := false; end;
      end;
    end;
    -- AtomicData carries the value before its atomic, which later writes do not change
    for i: RspDnIdx do
      if i < port[c].dn_n then
        if port[c].dn[i].line = l & port[c].dn[i].op != DN_AT_DATA & !isundefined(port[c].dn[i].data) then
          port[c].dn[i].data := false;
        end;
      end;
    end;
  end;
  for w: Way do
    if way[w].valid then
      if way[w].line = l then way[w].data := false; end;
    end;
  end;
  mem[l] := false;
  for i: WbLineIdx do
    if i < wb_n[l] then wb_data[l][i] := false; end;
  end;
  if !isundefined(act[l].wdata) then act[l].wdata := false; end;
  if !isundefined(act[l].rdata) then act[l].rdata := false; end;
  if !isundefined(act[l].gdata) then act[l].gdata := false; end;
  if !isundefined(act[l].vdata) then act[l].vdata := false; end;
  for c: Core do
    for i: WaitIdx do
      if i < waitq[l].core[c].n then
        if !isundefined(waitq[l].core[c].q[i].wdata) then waitq[l].core[c].q[i].wdata := false; end;
      end;
    end;
  end;
end;

-- Tracker helpers

procedure start_entry(l: Line; src: Src; o: Op; pool: boolean; wdata: Val; has_wdata: boolean);
begin
  undefine act[l];
  act[l].kind := ACT_OWN;
  act[l].src := src;
  act[l].op := o;
  act[l].pool := pool;
  act[l].stash := false;
  act[l].dbe := false;
  if has_wdata then act[l].wdata := wdata; end;
  act[l].phase := PH_DECIDE;
  act[l].has_vic := false;
  act[l].refill := RF_NONE;
  for c: Core do
    act[l].to_send[c] := false;
    act[l].to_recv[c] := false;
  end;
end;

function has_waiters(l: Line): boolean;
begin
  return waitq[l].io | exists c: Core do waitq[l].core[c].n > 0 end;
end;

-- Link behind the active entry of the line, or start at once
procedure enqueue(l: Line; src: Src; o: Op; pool: boolean; wdata: Val; has_wdata: boolean);
var n: 0..CORE_WAIT;
begin
  if act[l].kind = ACT_OWN & !isundefined(act[l].op) then
    if o = OP_ATOMIC then
      at_cover(AC_BEHIND_ATOMIC, act[l].op = OP_ATOMIC & act[l].src.core != src.core);
      at_cover(AC_BESIDE_IO, act[l].op = OP_IO_WF | act[l].op = OP_IO_WP);
    elsif act[l].op = OP_ATOMIC & (o = OP_IO_WF | o = OP_IO_WP) then
      at_cover(AC_BESIDE_IO, true);
    end;
  end;
  if act[l].kind = ACT_IDLE & !has_waiters(l) then
    start_entry(l, src, o, pool, wdata, has_wdata);
  elsif src.io then
    if waitq[l].io then error "second I/O waiter"; end;
    waitq[l].io := true;
    waitq[l].io_op := o;
  else
    n := waitq[l].core[src.core].n;
    if n = CORE_WAIT then error "wait list overflow"; end;
    waitq[l].core[src.core].q[n].op := o;
    waitq[l].core[src.core].q[n].pool := pool;
    if has_wdata then waitq[l].core[src.core].q[n].wdata := wdata; end;
    waitq[l].core[src.core].n := n + 1;
  end;
end;

procedure release_line(l: Line);
begin
  undefine act[l];
  act[l].kind := ACT_IDLE;
end;

-- An undecided entry whose way is taken as a victim links behind the
-- claiming entry, ahead of its own source's later messages
procedure park_undecided(m: Line);
var n: 0..CORE_WAIT;
var j: 0..CORE_WAIT;
var c: Core;
begin
  if act[m].src.io then
    if waitq[m].io then error "second I/O waiter"; end;
    waitq[m].io := true;
    waitq[m].io_op := act[m].op;
    waitq[m].io_stash := act[m].stash;
    if act[m].stash then waitq[m].io_target := act[m].target; end;
  else
    c := act[m].src.core;
    n := waitq[m].core[c].n;
    if n = CORE_WAIT then error "wait list overflow"; end;
    j := n;
    while j > 0 do
      waitq[m].core[c].q[j] := waitq[m].core[c].q[j - 1];
      j := j - 1;
    end;
    undefine waitq[m].core[c].q[0];
    waitq[m].core[c].q[0].op := act[m].op;
    waitq[m].core[c].q[0].pool := act[m].pool;
    if !isundefined(act[m].wdata) then waitq[m].core[c].q[0].wdata := act[m].wdata; end;
    waitq[m].core[c].n := n + 1;
  end;
  undefine act[m];
  act[m].kind := ACT_IDLE;
end;

-- The hint is dropped when the hint slot of its core is taken
procedure offer_hint(c: Core; l: Line);
begin
  if !hint_slot[c].valid then
    hint_slot[c].valid := true;
    hint_slot[c].line := l;
  end;
end;

procedure free_entry(l: Line);
begin
  if act[l].pool then
    pool_used := pool_used - 1;
  else
    resv_used[act[l].src.core] := resv_used[act[l].src.core] - 1;
  end;
  if act[l].src.io then
    io_out := io_out - 1;
    if act[l].stash then offer_hint(act[l].target, l); end;
  end;
  release_line(l);
end;

-- Release an atomic's line at commit, keeping its entry and operand slot
procedure commit_atomic(l: Line);
begin
  if act[l].pool then
    at_end_pool := at_end_pool + 1;
  else
    at_end_resv[act[l].src.core] := at_end_resv[act[l].src.core] + 1;
  end;
  release_line(l);
end;

procedure try_atomic_rsp(c: Core; l: Line);
begin
  if at_rsp[c][l] != AR_NONE & port[c].dn_n < RSPDN_DEPTH then
    if at_rsp[c][l] = AR_DATA then
      push_dn(c, DN_AT_DATA, l, at_rsp_data[c][l], true);
    else
      push_dn(c, DN_AT_ERR, l, false, false);
    end;
    at_rsp[c][l] := AR_NONE;
    undefine at_rsp_data[c][l];
  end;
end;

-- Answer a malformed atomic with the error flag
procedure refuse_atomic(l: Line);
var c: Core;
begin
  at_cover(AC_REFUSED, true);
  c := act[l].src.core;
  if at_rsp[c][l] != AR_NONE then error "second AtomicData for one line"; end;
  at_rsp[c][l] := AR_ERR;
  free_entry(l);
  try_atomic_rsp(c, l);
end;

function can_alloc(c: Core): boolean;
begin
  return resv_used[c] < RESERVED | pool_used < POOL;
end;

procedure alloc_core(c: Core; var pool: boolean);
begin
  if resv_used[c] < RESERVED then
    resv_used[c] := resv_used[c] + 1;
    pool := false;
  else
    pool_used := pool_used + 1;
    pool := true;
  end;
end;

function core_src(c: Core): Src;
var s: Src;
begin
  s.io := false;
  s.core := c;
  return s;
end;

function io_src(): Src;
var s: Src;
begin
  s.io := true;
  undefine s.core;
  return s;
end;

-- Send what the credits allow; the rest waits in the tracker or the egress
procedure try_snoops(l: Line);
begin
  for o: Core do
    if act[l].to_send[o] & port[o].fwd_n < FWD_DEPTH then
      push_fwd(o, act[l].snp, l);
      act[l].to_send[o] := false;
    end;
  end;
end;

-- Keep only what the entry needs until its CompAck
procedure wait_ack(l: Line);
var src: Src;
var pool: boolean;
var w: Way;
begin
  src := act[l].src;
  pool := act[l].pool;
  w := act[l].way;
  undefine act[l];
  act[l].kind := ACT_OWN;
  act[l].src := src;
  act[l].pool := pool;
  act[l].way := w;
  act[l].phase := PH_WAITACK;
  act[l].has_vic := false;
  act[l].refill := RF_NONE;
  for o: Core do
    act[l].to_send[o] := false;
    act[l].to_recv[o] := false;
  end;
end;

procedure try_grant(l: Line);
var c: Core;
begin
  c := act[l].src.core;
  if port[c].dn_n < RSPDN_DEPTH then
    push_dn(c, act[l].gop, l, act[l].gdata, act[l].gop != DN_GRANT_M);
    wait_ack(l);
  end;
end;

procedure try_wback(c: Core; l: Line);
begin
  if port[c].dn_n < RSPDN_DEPTH then
    push_dn(c, DN_WB_ACK, l, false, false);
    wback_pend[c][l] := false;
  end;
end;

-- Apply the request once no snoop is outstanding and the line is in way w
procedure resolve(l: Line; w: Way);
var c: Core;
var others: 0..CORES;
begin
  alias e: act[l] do
  alias r: way[w] do

  -- settle the directory after the snoop answers
  if sharer_count(w) = 0 then
    r.dir := DIR_I;
  elsif r.dir = DIR_X & e.phase = PH_SNOOP then
    if e.snp = SNP_SHARED then r.dir := DIR_S; end;
  end;

  switch e.op
  case OP_RS:
    c := e.src.core;
    if r.sh[c] then error "ReadShared from a listed core"; end;
    if r.dir = DIR_I then
      r.dir := DIR_X;
      e.gop := DN_DATA_E;
    else
      if r.dir = DIR_X then error "ReadShared decided with an owner left"; end;
      r.dir := DIR_S;
      e.gop := DN_DATA_S;
    end;
    r.sh[c] := true;
    e.gdata := r.data;
    e.phase := PH_GRANT;
    try_grant(l);

  case OP_RU, OP_UPG:
    c := e.src.core;
    others := sharer_count(w);
    if r.sh[c] then others := others - 1; end;
    if others != 0 then error "exclusive grant with other sharers left"; end;
    if e.op = OP_UPG & r.sh[c] then
      e.gop := DN_GRANT_M;
    else
      e.gop := DN_DATA_M;
      e.gdata := r.data;
    end;
    r.sh[c] := true;
    r.dir := DIR_X;
    e.phase := PH_GRANT;
    try_grant(l);

  case OP_IO_RD:
    if !r.data then error "I/O read returned stale data"; end;
    free_entry(l);

  case OP_IO_WF, OP_IO_SF:
    if sharer_count(w) != 0 then error "full-line write with L1 copies left"; end;
    stale_all(l);
    r.data := true;
    r.dirty := true;
    free_entry(l);

  case OP_IO_WP:
    if sharer_count(w) != 0 then error "partial write with L1 copies left"; end;
    if !r.data then error "partial write merged into a stale line"; end;
    stale_all(l);
    r.data := true;
    r.dirty := true;
    free_entry(l);

  -- perform an atomic, unless its clean line meets a double-bit error
  case OP_ATOMIC:
    c := e.src.core;
    if e.dbe & !r.dirty then
      at_redo[c][l] := true;
      at_redo_pool[c][l] := e.pool;
      -- the clean line stays held by the entry until its done report
      e.phase := PH_WAITACK;
    else
      if sharer_count(w) != 0 then error "atomic performed with L1 copies left"; end;
      if at_done[c][l] then error "atomic performed twice"; end;
      if at_rsp[c][l] != AR_NONE then error "second AtomicData for one line"; end;
      at_done[c][l] := true;
      at_rsp[c][l] := AR_DATA;
      at_rsp_data[c][l] := r.data;
      stale_all(l);
      r.data := true;
      r.dirty := true;
      r.dir := DIR_I;
      commit_atomic(l);
      try_atomic_rsp(c, l);
    end;

  else
    error "resolve of an unexpected operation";
  endswitch;

  endalias;
  endalias;
end;

-- Start the snoops a request needs, or resolve at once
procedure decide_present(l: Line; w: Way);
var c: Core;
var any: boolean;
begin
  alias e: act[l] do
  alias r: way[w] do
  e.way := w;
  any := false;
  for o: Core do
    e.to_send[o] := false;
    e.to_recv[o] := false;
  end;

  switch e.op
  case OP_RS:
    c := e.src.core;
    if r.dir = DIR_X then
      if r.sh[c] then error "ReadShared from the current owner"; end;
      e.snp := SNP_SHARED;
      for o: Core do
        if r.sh[o] then e.to_send[o] := true; e.to_recv[o] := true; any := true; end;
      end;
    end;
  case OP_RU, OP_UPG:
    c := e.src.core;
    if r.dir = DIR_X & r.sh[c] then error "exclusive request from the current owner"; end;
    e.snp := SNP_INV;
    for o: Core do
      if r.sh[o] & o != c then e.to_send[o] := true; e.to_recv[o] := true; any := true; end;
    end;
  case OP_IO_RD:
    if r.dir = DIR_X then
      e.snp := SNP_SHARED;
      for o: Core do
        if r.sh[o] then e.to_send[o] := true; e.to_recv[o] := true; any := true; end;
      end;
    end;
  case OP_IO_WF, OP_IO_WP, OP_IO_SF, OP_ATOMIC:
    e.snp := SNP_INV;
    for o: Core do
      if r.sh[o] then e.to_send[o] := true; e.to_recv[o] := true; any := true; end;
    end;
    if e.op = OP_ATOMIC then at_cover(AC_OWN_SNOOP, r.sh[e.src.core]); end;
  else
    error "decide of an unexpected operation";
  endswitch;

  if any then
    e.phase := PH_SNOOP;
    try_snoops(l);
  else
    undefine e.snp;
    resolve(l, w);
  end;
  endalias;
  endalias;
end;

function needs_alloc(o: Op): boolean;
begin
  return o = OP_RS | o = OP_RU | o = OP_UPG | o = OP_IO_WP | o = OP_IO_SF | o = OP_ATOMIC;
end;


-- Take an active entry as far as it can go without another message
procedure progress(l: Line);
var c: Core;
var w: Way;
begin
  -- decision on a present line, or on an absent line that allocates nothing
  if act[l].kind = ACT_OWN & act[l].phase = PH_DECIDE then
    if present(l) then
      for x: Way do
        if way[x].valid & way[x].line = l then w := x; end;
      end;
      switch act[l].op
      case OP_EVICT:
        c := act[l].src.core;
        if at_behind_evict[c][l] then
          if way[w].sh[c] then error "Evict overtaken by an atomic found its core listed"; end;
          at_cover(AC_OVERTAKE, true);
          at_behind_evict[c][l] := false;
        end;
        if way[w].sh[c] then
          way[w].sh[c] := false;
          if way[w].dir = DIR_X | sharer_count(w) = 0 then way[w].dir := DIR_I; end;
        end;
        free_entry(l);
      case OP_PUTM:
        c := act[l].src.core;
        if way[w].dir = DIR_X & way[w].sh[c] then
          way[w].data := act[l].wdata;
          way[w].dirty := true;
          way[w].sh[c] := false;
          way[w].dir := DIR_I;
        end;
        wback_pend[c][l] := true;
        free_entry(l);
        try_wback(c, l);
      case OP_ATOMIC_BAD:
        refuse_atomic(l);
      else
        decide_present(l, w);
      endswitch;
    elsif !needs_alloc(act[l].op) then
      switch act[l].op
      case OP_EVICT:
        c := act[l].src.core;
        at_behind_evict[c][l] := false;
        free_entry(l);
      case OP_ATOMIC_BAD:
        refuse_atomic(l);
      case OP_PUTM:
        c := act[l].src.core;
        wback_pend[c][l] := true;
        free_entry(l);
        try_wback(c, l);
      case OP_IO_RD:
        act[l].phase := PH_MEMRD;
        act[l].refill := RF_WAIT;
      case OP_IO_WF:
        if wb_n[l] = 0 then
          stale_all(l);
          push_mem_write(l, true);
          free_entry(l);
        end;
      else
        error "absent-line decide of an unexpected operation";
      endswitch;
    end;
  end;

  -- snoop answers all in
  if act[l].kind = ACT_OWN & act[l].phase = PH_SNOOP then
    if forall o: Core do !act[l].to_recv[o] end then
      resolve(l, act[l].way);
    end;
  end;

  -- a read of a line waits while a write of it is in the writeback buffer
  if act[l].kind = ACT_OWN & (act[l].phase = PH_MISS | act[l].phase = PH_MEMRD) then
    if act[l].refill = RF_WAIT & wb_n[l] = 0 then
      act[l].rdata := mem[l];
      act[l].refill := RF_DONE;
      if act[l].phase = PH_MEMRD then
        if !act[l].rdata then error "I/O read from memory returned stale data"; end;
        free_entry(l);
      end;
    end;
  end;

  -- fill once the victim is gone and the refill is in
  if act[l].kind = ACT_OWN & act[l].phase = PH_MISS then
    if act[l].refill = RF_DONE & !act[l].has_vic then
      w := act[l].way;
      if way[w].valid then error "fill into a valid way"; end;
      way[w].valid := true;
      way[w].line := l;
      way[w].dirty := false;
      way[w].data := act[l].rdata;
      way[w].dir := DIR_I;
      act[l].phase := PH_DECIDE;
      act[l].refill := RF_NONE;
      act[l].dbe := false;
      undefine act[l].rdata;
      decide_present(l, w);
    end;
  end;
end;

-- The victim line is released once its tag is invalid and its data is in a writeback slot
procedure finish_eviction(m: Line);
var w: Way;
var o: Line;
begin
  o := act[m].owner;
  w := act[o].way;
  if act[m].vdata_valid then
    push_mem_write(m, act[m].vdata);
  elsif way[w].dirty then
    push_mem_write(m, way[w].data);
  end;
  clear_way(w);
  act[o].has_vic := false;
  undefine act[o].vline;
  release_line(m);
  progress(o);
end;

startstate
begin
  for c: Core do
    undefine port[c];
    port[c].req_n := 0;
    port[c].wb_n := 0;
    port[c].up_n := 0;
    port[c].fwd_n := 0;
    port[c].dn_n := 0;
    for l: Line do
      l1[c][l].st := L1_I;
      undefine l1[c][l].data;
    end;
    resv_used[c] := 0;
    for l: Line do wback_pend[c][l] := false; end;
    hint_slot[c].valid := false;
    undefine hint_slot[c].line;
    for l: Line do
      at_out[c][l] := false;
      at_done[c][l] := false;
      at_rsp[c][l] := AR_NONE;
      undefine at_rsp_data[c][l];
      at_behind_evict[c][l] := false;
      at_redo[c][l] := false;
      undefine at_redo_pool[c][l];
    end;
    at_end_resv[c] := 0;
  end;
  at_slots := 0;
  at_end_pool := 0;
  for w: Way do
    undefine way[w];
    clear_way(w);
  end;
  for l: Line do
    undefine act[l];
    act[l].kind := ACT_IDLE;
    undefine waitq[l];
    waitq[l].io := false;
    waitq[l].io_stash := false;
    for c: Core do waitq[l].core[c].n := 0; end;
    mem[l] := true;
    wb_n[l] := 0;
    undefine wb_data[l];
  end;
  pool_used := 0;
  io_out := 0;
  for c: Core do core_ops[c] := CORE_OPS; end;
  io_ops := IO_OPS;
end;

-- Request budget of a bounded run

function core_may_request(c: Core): boolean;
begin
  return CORE_OPS = 0 | core_ops[c] > 0;
end;

procedure core_spend(c: Core);
begin
  if CORE_OPS > 0 then core_ops[c] := core_ops[c] - 1; end;
end;

function io_may_request(): boolean;
begin
  return IO_AGENT & io_out < IO_MAX & pool_used < POOL & (IO_OPS = 0 | io_ops > 0);
end;

-- Give the I/O operation just queued its stash target
procedure mark_stash(l: Line; t: Core);
begin
  if waitq[l].io then
    waitq[l].io_stash := true;
    waitq[l].io_target := t;
  else
    act[l].stash := true;
    act[l].target := t;
  end;
end;

procedure io_spend();
begin
  if IO_OPS > 0 then io_ops := io_ops - 1; end;
  io_out := io_out + 1;
  pool_used := pool_used + 1;
end;

-- L1 agents

ruleset c: Core; l: Line do

  rule "core ReadShared"
    l1[c][l].st = L1_I & !at_out[c][l] & port[c].req_n < REQ_DEPTH & core_may_request(c)
  ==>
  begin
    core_spend(c);
    push_req(c, REQ_RS, l);
    l1[c][l].st := L1_IS;
  end;

  rule "core ReadUnique"
    l1[c][l].st = L1_I & !at_out[c][l] & port[c].req_n < REQ_DEPTH & core_may_request(c)
  ==>
  begin
    core_spend(c);
    push_req(c, REQ_RU, l);
    l1[c][l].st := L1_IM;
  end;

  rule "core Upgrade"
    l1[c][l].st = L1_S & !at_out[c][l] & port[c].req_n < REQ_DEPTH & core_may_request(c)
  ==>
  begin
    core_spend(c);
    push_req(c, REQ_UPG, l);
    l1[c][l].st := L1_SM;
  end;

  rule "core Evict"
    (l1[c][l].st = L1_S | l1[c][l].st = L1_E) & !at_out[c][l] & port[c].req_n < REQ_DEPTH
  ==>
  begin
    push_req(c, REQ_EVICT, l);
    l1[c][l].st := L1_I;
    undefine l1[c][l].data;
  end;

  rule "core PutM"
    l1[c][l].st = L1_M & !at_out[c][l] & port[c].wb_n < WB_DEPTH
  ==>
  begin
    push_wb(c, WB_PUTM, l, l1[c][l].data);
    l1[c][l].st := L1_MIA;
  end;

  -- An atomic needs no grant or WbAck outstanding for its line, and the core keeps its copy
  rule "core atomic"
    ATOMICS & !at_out[c][l] & port[c].wb_n < WB_DEPTH & core_may_request(c)
    & (l1[c][l].st = L1_I | l1[c][l].st = L1_S | l1[c][l].st = L1_E | l1[c][l].st = L1_M)
  ==>
  begin
    core_spend(c);
    push_wb(c, WB_ATOMIC, l, false);
    at_out[c][l] := true;
  end;

  rule "core malformed atomic"
    ATOMICS & AT_BAD & !at_out[c][l] & port[c].wb_n < WB_DEPTH & core_may_request(c)
    & (l1[c][l].st = L1_I | l1[c][l].st = L1_S | l1[c][l].st = L1_E | l1[c][l].st = L1_M)
  ==>
  begin
    core_spend(c);
    push_wb(c, WB_ATOMIC_BAD, l, false);
    at_out[c][l] := true;
  end;

  rule "core store"
    l1[c][l].st = L1_E | l1[c][l].st = L1_M
  ==>
  begin
    stale_all(l);
    l1[c][l].st := L1_M;
    l1[c][l].data := true;
  end;

end;

ruleset c: Core do

  -- Responses down; only a grant needs an rsp up credit for its CompAck
  rule "core takes rsp down"
    port[c].dn_n > 0
    & (port[c].dn[0].op = DN_WB_ACK | port[c].dn[0].op = DN_AT_DATA | port[c].dn[0].op = DN_AT_ERR
       | port[c].up_n < RSPUP_DEPTH)
  ==>
  var m: RspDnMsg;
  begin
    m := port[c].dn[0];
    pop_dn(c);
    alias s: l1[c][m.line] do
    switch m.op
    case DN_DATA_S:
      if s.st != L1_IS then error "unexpected DataS"; end;
      if !m.data then error "DataS carries stale data"; end;
      s.st := L1_S;
      s.data := m.data;
    case DN_DATA_E:
      if s.st != L1_IS then error "unexpected DataE"; end;
      if !m.data then error "DataE carries stale data"; end;
      s.st := L1_E;
      s.data := m.data;
    case DN_DATA_M:
      if s.st != L1_IM then error "unexpected DataM"; end;
      if !m.data then error "DataM carries stale data"; end;
      s.st := L1_M;
      s.data := m.data;
    case DN_GRANT_M:
      if s.st != L1_SM then error "unexpected GrantM"; end;
      s.st := L1_M;
    case DN_WB_ACK:
      if s.st != L1_MIA & s.st != L1_IIA then error "unexpected WbAck"; end;
      s.st := L1_I;
      undefine s.data;
    case DN_AT_DATA:
      if !at_out[c][m.line] then error "unexpected AtomicData"; end;
      if !at_done[c][m.line] then error "AtomicData before its atomic was performed"; end;
      if !m.data then error "AtomicData does not carry the value before its atomic"; end;
      at_out[c][m.line] := false;
      at_done[c][m.line] := false;
    case DN_AT_ERR:
      if !at_out[c][m.line] then error "unexpected AtomicData"; end;
      if at_done[c][m.line] then error "AtomicData with the error flag for a performed atomic"; end;
      at_out[c][m.line] := false;
    endswitch;
    if m.op != DN_WB_ACK & m.op != DN_AT_DATA & m.op != DN_AT_ERR then
      push_up(c, UP_COMPACK, m.line, false, false);
    end;
    endalias;
  end;

  -- Snoops; a PutM pending is answered from the writeback buffer
  rule "core takes snoop"
    port[c].fwd_n > 0 & port[c].fwd[0].op != STASH_HINT & port[c].up_n < RSPUP_DEPTH
  ==>
  var m: FwdMsg;
  begin
    m := port[c].fwd[0];
    pop_fwd(c);
    alias s: l1[c][m.line] do
    if m.op = SNP_SHARED then
      switch s.st
      case L1_E:
        s.st := L1_S;
        push_up(c, UP_RESP_S, m.line, false, false);
      case L1_M:
        s.st := L1_S;
        push_up(c, UP_DATA_S, m.line, s.data, true);
      case L1_MIA:
        s.st := L1_IIA;
        push_up(c, UP_DATA_I, m.line, s.data, true);
        undefine s.data;
      case L1_I, L1_IS, L1_IM, L1_IIA:
        push_up(c, UP_RESP_I, m.line, false, false);
      else
        error "unexpected SnpShared";
      endswitch;
    else
      switch s.st
      case L1_S, L1_E:
        s.st := L1_I;
        undefine s.data;
        push_up(c, UP_RESP_I, m.line, false, false);
      case L1_SM:
        s.st := L1_IM;
        undefine s.data;
        push_up(c, UP_RESP_I, m.line, false, false);
      case L1_M:
        push_up(c, UP_DATA_I, m.line, s.data, true);
        s.st := L1_I;
        undefine s.data;
      case L1_MIA:
        push_up(c, UP_DATA_I, m.line, s.data, true);
        s.st := L1_IIA;
        undefine s.data;
      case L1_I, L1_IS, L1_IM, L1_IIA:
        push_up(c, UP_RESP_I, m.line, false, false);
      endswitch;
    end;
    endalias;
  end;

end;

-- Stash hints need no rsp up credit, and dropping one is always allowed
ruleset c: Core do

  rule "core drops hint"
    port[c].fwd_n > 0 & port[c].fwd[0].op = STASH_HINT
  ==>
  begin
    pop_fwd(c);
  end;

  -- A read on a hint is an ordinary ReadShared outside the request budget
  rule "core reads on hint"
    port[c].fwd_n > 0 & port[c].fwd[0].op = STASH_HINT
    & l1[c][port[c].fwd[0].line].st = L1_I & !at_out[c][port[c].fwd[0].line] & port[c].req_n < REQ_DEPTH
  ==>
  var l: Line;
  begin
    l := port[c].fwd[0].line;
    pop_fwd(c);
    push_req(c, REQ_RS, l);
    l1[c][l].st := L1_IS;
  end;

end;

-- I/O agent

ruleset l: Line do
  rule "io read"
    io_may_request()
  ==>
  begin
    io_spend();
    enqueue(l, io_src(), OP_IO_RD, true, false, false);
    progress(l);
  end;

  rule "io full write"
    io_may_request()
  ==>
  begin
    io_spend();
    enqueue(l, io_src(), OP_IO_WF, true, false, false);
    progress(l);
  end;

  rule "io partial write"
    io_may_request()
  ==>
  begin
    io_spend();
    enqueue(l, io_src(), OP_IO_WP, true, false, false);
    progress(l);
  end;

  ruleset t: Core do
    rule "io stash full write"
      STASH & io_may_request()
    ==>
    begin
      io_spend();
      enqueue(l, io_src(), OP_IO_SF, true, false, false);
      mark_stash(l, t);
      progress(l);
    end;

    rule "io stash partial write"
      STASH & io_may_request()
    ==>
    begin
      io_spend();
      enqueue(l, io_src(), OP_IO_WP, true, false, false);
      mark_stash(l, t);
      progress(l);
    end;
  end;
end;

-- Admission; one message per grant, only with an entry free

function slot_waited(): boolean;
begin
  return at_slots = AT_SLOTS & exists d: Core do port[d].wb_n > 0 & port[d].wb[0].kind = WB_ATOMIC end;
end;

ruleset c: Core do
  rule "admit request"
    port[c].req_n > 0 & can_alloc(c)
  ==>
  var m: ReqMsg;
  var pool: boolean;
  var o: Op;
  begin
    m := port[c].req[0];
    pop_req(c);
    alloc_core(c, pool);
    switch m.op
    case REQ_RS: o := OP_RS;
    case REQ_RU: o := OP_RU;
    case REQ_UPG: o := OP_UPG;
    case REQ_EVICT: o := OP_EVICT;
    endswitch;
    enqueue(m.line, core_src(c), o, pool, false, false);
    progress(m.line);
  end;

  -- An atomic also needs an operand slot, and its wb slot frees as the bank takes its beat
  rule "admit writeback"
    port[c].wb_n > 0 & can_alloc(c) & (port[c].wb[0].kind != WB_ATOMIC | at_slots < AT_SLOTS)
  ==>
  var m: WbMsg;
  var pool: boolean;
  begin
    m := port[c].wb[0];
    pop_wb(c);
    alloc_core(c, pool);
    switch m.kind
    case WB_PUTM:
      enqueue(m.line, core_src(c), OP_PUTM, pool, m.data, true);
    case WB_ATOMIC:
      at_slots := at_slots + 1;
      for i: ReqIdx do
        if i < port[c].req_n then
          if port[c].req[i].op = REQ_EVICT & port[c].req[i].line = m.line then
            at_behind_evict[c][m.line] := true;
          end;
        end;
      end;
      enqueue(m.line, core_src(c), OP_ATOMIC, pool, false, false);
    case WB_ATOMIC_BAD:
      enqueue(m.line, core_src(c), OP_ATOMIC_BAD, pool, false, false);
    endswitch;
    progress(m.line);
  end;

  -- An atomic admitted to an idle line may meet a double-bit error if the line is clean
  rule "admit atomic to meet a double-bit error"
    AT_REDO & port[c].wb_n > 0 & can_alloc(c) & port[c].wb[0].kind = WB_ATOMIC & at_slots < AT_SLOTS
    & act[port[c].wb[0].line].kind = ACT_IDLE & !has_waiters(port[c].wb[0].line)
  ==>
  var m: WbMsg;
  var pool: boolean;
  begin
    m := port[c].wb[0];
    pop_wb(c);
    alloc_core(c, pool);
    at_slots := at_slots + 1;
    enqueue(m.line, core_src(c), OP_ATOMIC, pool, false, false);
    act[m.line].dbe := true;
    progress(m.line);
  end;

  -- The done report with the error flag unlists the way and decides the atomic again as a miss
  ruleset l: Line do
    rule "atomic done with error"
      at_redo[c][l]
    ==>
    begin
      at_cover(AC_REDO, true);
      for w: Way do
        if way[w].valid then
          if way[w].line = l then clear_way(w); end;
        end;
      end;
      at_redo[c][l] := false;
      if act[l].kind != ACT_OWN | act[l].op != OP_ATOMIC then error "redo without its held line"; end;
      start_entry(l, core_src(c), OP_ATOMIC, at_redo_pool[c][l], false, false);
      undefine at_redo_pool[c][l];
      progress(l);
    end;
  end;

  -- The done report of an atomic's data command frees its entry and operand slot
  rule "atomic done"
    at_end_resv[c] > 0
  ==>
  begin
    at_cover(AC_SLOT_WAIT, slot_waited());
    at_slots := at_slots - 1;
    at_end_resv[c] := at_end_resv[c] - 1;
    resv_used[c] := resv_used[c] - 1;
  end;

  ruleset l: Line do
    rule "send AtomicData"
      at_rsp[c][l] != AR_NONE & port[c].dn_n < RSPDN_DEPTH
    ==>
    begin
      try_atomic_rsp(c, l);
    end;
  end;

  -- Responses up are absorbed by the tracker without waiting
  rule "tracker takes rsp up"
    port[c].up_n > 0
  ==>
  var m: RspUpMsg;
  var w: Way;
  begin
    m := port[c].up[0];
    pop_up(c);
    alias e: act[m.line] do
    if m.op = UP_COMPACK then
      if e.kind != ACT_OWN then error "CompAck with no entry"; end;
      if e.src.io | e.src.core != c | e.phase != PH_WAITACK then error "unexpected CompAck"; end;
      free_entry(m.line);
    else
      if e.kind = ACT_IDLE then error "snoop response with no entry"; end;
      if !e.to_recv[c] | e.to_send[c] then error "unexpected snoop response"; end;
      if e.snp = SNP_INV & (m.op = UP_RESP_S | m.op = UP_DATA_S) then error "SnpInv answered S"; end;
      e.to_recv[c] := false;
      if e.kind = ACT_OWN & e.op = OP_ATOMIC then
        at_cover(AC_PUTM_CROSS, m.op = UP_DATA_I & l1[c][m.line].st = L1_IIA);
      end;
      if e.kind = ACT_OWN then
        w := e.way;
      else
        w := act[e.owner].way;
      end;
      if m.op = UP_RESP_I | m.op = UP_DATA_I then
        way[w].sh[c] := false;
        if sharer_count(w) = 0 then way[w].dir := DIR_I; end;
      end;
      if m.op = UP_DATA_I | m.op = UP_DATA_S then
        if e.kind = ACT_OWN then
          way[w].data := m.data;
          way[w].dirty := true;
        else
          e.vdata_valid := true;
          e.vdata := m.data;
        end;
      end;
      if e.kind = ACT_VIC then
        if forall o: Core do !e.to_recv[o] end then finish_eviction(m.line); end;
      else
        progress(m.line);
      end;
    end;
    endalias;
  end;
end;

rule "atomic done, pool entry"
  at_end_pool > 0
==>
begin
  at_cover(AC_SLOT_WAIT, slot_waited());
  at_slots := at_slots - 1;
  at_end_pool := at_end_pool - 1;
  pool_used := pool_used - 1;
end;

-- Tracker and protocol engine

ruleset l: Line do

  -- Replay the oldest waiter of one source; chain order is one of these choices
  ruleset c: Core do
    rule "replay"
      act[l].kind = ACT_IDLE & waitq[l].core[c].n > 0
    ==>
    var h: Waiter;
    begin
      h := waitq[l].core[c].q[0];
      for i: WaitIdx do
        if i < waitq[l].core[c].n - 1 then waitq[l].core[c].q[i] := waitq[l].core[c].q[i + 1]; end;
      end;
      waitq[l].core[c].n := waitq[l].core[c].n - 1;
      undefine waitq[l].core[c].q[waitq[l].core[c].n];
      start_entry(l, core_src(c), h.op, h.pool, h.wdata, !isundefined(h.wdata));
      progress(l);
    end;
  end;

  rule "replay I/O"
    act[l].kind = ACT_IDLE & waitq[l].io
  ==>
  var o: Op;
  begin
    o := waitq[l].io_op;
    start_entry(l, io_src(), o, true, false, false);
    act[l].stash := waitq[l].io_stash;
    if waitq[l].io_stash then act[l].target := waitq[l].io_target; end;
    waitq[l].io := false;
    undefine waitq[l].io_op;
    waitq[l].io_stash := false;
    undefine waitq[l].io_target;
    progress(l);
  end;

  -- A miss takes an invalid way first, else any way no entry holds
  ruleset w: Way do
    rule "choose a victim"
      act[l].kind = ACT_OWN & act[l].phase = PH_DECIDE & !present(l) & needs_alloc(act[l].op)
      & !way_busy(w)
      & (!way[w].valid | !exists x: Way do !way[x].valid & !way_busy(x) end)
      & (!way[w].valid | wb_n[way[w].line] < WB_LINE)
    ==>
    var m: Line;
    begin
      act[l].way := w;
      act[l].phase := PH_MISS;

      -- a full-line stash write reads nothing and overwrites the old bits
      if act[l].op = OP_IO_SF then
        act[l].refill := RF_DONE;
        act[l].rdata := false;
      else
        act[l].refill := RF_WAIT;
      end;
      if act[l].op = OP_ATOMIC then at_cover(AC_MISS_VICTIM, way[w].valid); end;
      if way[w].valid then
        m := way[w].line;
        if act[m].kind = ACT_OWN & act[m].phase = PH_DECIDE then
          park_undecided(m);
        end;
        if act[m].kind != ACT_IDLE then error "victim line held by an entry"; end;
        act[l].has_vic := true;
        act[l].vline := m;
        undefine act[m];
        act[m].kind := ACT_VIC;
        act[m].owner := l;
        act[m].snp := SNP_INV;
        act[m].vdata_valid := false;
        for o: Core do
          act[m].to_send[o] := way[w].sh[o];
          act[m].to_recv[o] := way[w].sh[o];
        end;
        try_snoops(m);
        if forall o: Core do !act[m].to_recv[o] end then
          finish_eviction(m);
        else
          progress(l);
        end;
      else
        progress(l);
      end;
    end;
  end;

  rule "send snoop"
    act[l].kind != ACT_IDLE & exists o: Core do act[l].to_send[o] & port[o].fwd_n < FWD_DEPTH end
  ==>
  begin
    try_snoops(l);
  end;

  rule "send grant"
    act[l].kind = ACT_OWN & act[l].phase = PH_GRANT & port[act[l].src.core].dn_n < RSPDN_DEPTH
  ==>
  begin
    try_grant(l);
  end;

  -- WbAck leaves through the queue for responses without data
  ruleset c: Core do
    rule "send WbAck"
      wback_pend[c][l] & port[c].dn_n < RSPDN_DEPTH
    ==>
    begin
      try_wback(c, l);
    end;
  end;

  rule "memory write"
    wb_n[l] > 0
  ==>
  begin
    mem[l] := wb_data[l][0];
    for i: WbLineIdx do
      if i < wb_n[l] - 1 then wb_data[l][i] := wb_data[l][i + 1]; end;
    end;
    wb_n[l] := wb_n[l] - 1;
    undefine wb_data[l][wb_n[l]];
    progress(l);
  end;

end;

-- Egress

-- A snoop waiting for a fwd credit stands for one queued in the egress
function snoop_waiting(c: Core): boolean;
begin
  return exists l: Line do act[l].kind != ACT_IDLE & act[l].to_send[c] end;
end;

-- A hint leaves under a fwd credit once no snoop for its core is queued
ruleset c: Core do
  rule "send hint"
    hint_slot[c].valid & port[c].fwd_n < FWD_DEPTH & !snoop_waiting(c)
  ==>
  begin
    push_fwd(c, STASH_HINT, hint_slot[c].line);
    hint_slot[c].valid := false;
    undefine hint_slot[c].line;
  end;
end;

-- Nothing in flight: no request waiting, no message queued, no entry held
function quiescent(): boolean;
begin
  return io_out = 0 & pool_used = 0 & at_slots = 0
    & forall l: Line do wb_n[l] = 0 end
    & forall c: Core do
        resv_used[c] = 0 & port[c].req_n = 0
        & port[c].wb_n = 0 & port[c].up_n = 0 & port[c].fwd_n = 0 & port[c].dn_n = 0
        & !hint_slot[c].valid
        & forall l: Line do
            !wback_pend[c][l] & !at_out[c][l] & at_rsp[c][l] = AR_NONE & !at_redo[c][l]
            & l1[c][l].st != L1_IS & l1[c][l].st != L1_IM & l1[c][l].st != L1_SM
            & l1[c][l].st != L1_MIA & l1[c][l].st != L1_IIA
          end
      end;
end;

-- A bounded run may end here; a state with no rule and work in flight is a deadlock
rule "run ends"
  quiescent()
==>
begin
  for k: AtCover do at_cover(k, false); end;
end;

-- Invariants

function holds(s: L1State): boolean;
begin
  return s = L1_S | s = L1_E | s = L1_M | s = L1_SM;
end;

invariant "single writer or many readers"
  forall l: Line do
    forall c: Core do
      (l1[c][l].st = L1_E | l1[c][l].st = L1_M) ->
        forall d: Core do d = c | !holds(l1[d][l].st) end
    end
  end;

invariant "sharer vector covers every L1 copy"
  forall l: Line do
    forall c: Core do
      holds(l1[c][l].st) ->
        exists w: Way do
          way[w].valid & way[w].line = l & way[w].sh[c]
          & ((l1[c][l].st = L1_E | l1[c][l].st = L1_M) -> way[w].dir = DIR_X)
        end
    end
  end;

invariant "directory state matches the sharer vector"
  forall w: Way do
    way[w].valid ->
      ((way[w].dir = DIR_I -> sharer_count(w) = 0)
       & (way[w].dir = DIR_S -> sharer_count(w) >= 1)
       & (way[w].dir = DIR_X -> sharer_count(w) = 1))
  end;

-- A snoop is answered when the L1 agent takes it; hints are not counted
function snoops_out(c: Core; l: Line): 0..FWD_DEPTH;
var n: 0..FWD_DEPTH;
begin
  n := 0;
  for i: FwdIdx do
    if i < port[c].fwd_n then
      if port[c].fwd[i].line = l & port[c].fwd[i].op != STASH_HINT then n := n + 1; end;
    end;
  end;
  return n;
end;

invariant "at most one snoop of a line outstanding at a core"
  forall c: Core do
    forall l: Line do
      snoops_out(c, l) <= 1
    end
  end;

invariant "every L1 copy holds the latest value"
  forall l: Line do
    forall c: Core do
      holds(l1[c][l].st) -> l1[c][l].data
    end
  end;

liveness "every request completes and every entry is freed"
  quiescent();
