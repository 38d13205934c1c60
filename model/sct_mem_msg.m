const
  WARPS: 2;       -- one thread each
  LINES: 3;       -- one word each
  MSHRS: 1;
  QUEUE: 1;       -- miss queue
  PRT: 3;         -- pending-request table
  WTRACK: 1;      -- write tracker
  ATOMQ: 1;       -- atomics between request and response
  OPS: 2;         -- memory instructions per warp
  TOTAL: WARPS * OPS; -- memory instructions of all warps
  FENCEQ: 4;      -- fence queue of the LSU
  EXTERNAL: 1;    -- writes by another core
  MAXV: WARPS * OPS + EXTERNAL;

  -- RULES
  -- Every switch is true in the design. Turning one off removes that rule, and the checker
  -- must then fail. FENCE_WAITS_MISSES no longer fails, because a refill that a fence does not
  -- wait for turns stale at its invalidation.
  HOLD_AR_FOR_WRITES: true;     -- a refill's AR waits for writes to its line
  HOLD_AR_FOR_ATOMICS: true;    -- and for atomics to its line
  REFUSE_STORE_ON_MISS: true;   -- a store to a line with an MSHR or queued miss is refused
  REFUSE_ATOMIC_ON_MISS: true;  -- so is an atomic
  EVICT_ON_WRITE: true;         -- stores and atomics evict their line
  FENCE_WAITS_MISSES: true;     -- a fence waits for the misses present when it starts
  ORDER_WAKES_ALL: true;        -- a free wakes every order waiter, not only the oldest
  STALE_ON_INVALIDATE: true;    -- MSHRs open at an invalidation install nothing, take no merges
  HOLD_AR_FOR_STALE: true;      -- an AR waits while a stale MSHR of its line lacks data

type
  warp_t: scalarset(WARPS);
  line_t: scalarset(LINES);
  mshr_t: scalarset(MSHRS);
  rank_t: 0..WARPS-1;
  queue_t: 0..QUEUE-1;
  prt_t: scalarset(PRT);
  wtrack_t: 0..WTRACK-1;
  atomq_t: 0..ATOMQ-1;
  op_t: 0..OPS-1;
  count_t: 0..OPS;
  fq_t: 0..FENCEQ-1;
  ver_t: 0..MAXV;

  kind_t: enum { LD, ST, AMO, AMO_AQ, FENCE };
  res_t: enum { RES_MSHR, RES_WTRACK, RES_ORDER, RES_PORT };
  op_state_t: enum { OP_NONE, OP_ISSUED, OP_ACCEPTED, OP_DONE };
  mem_state_t: enum { MI_IDLE, MI_SENT, MI_WAIT, MI_WOKEN, MI_HELD };
  evt_kind_t: enum { EV_NONE, EV_REFUSE };

  -- ops[i] is the warp's i-th memory instruction; floor, pend, ceil and got are the checker's
  op_rec: record
    st: op_state_t;
    kind: kind_t;
    line: line_t;
    got: boolean;    -- value read (load) or returned (atomic)
    floor: ver_t;    -- oldest version it may return
    pend: count_t;   -- earlier own writes to its line not yet in memory
    ceil: ver_t;     -- newest version it may return
  end;

  warp_rec: record
    next: count_t;
    mem: mem_state_t;        -- the instruction at next, between issue and acceptance
    res: res_t;
    early: boolean;          -- replaying after a wake at the refusal's arrival
    floor: array[line_t] of ver_t;
    wpend: array[line_t] of count_t;
    ops: array[op_t] of op_rec;
  end;

  evt_rec: record
    kind: evt_kind_t;
    res: res_t;
    stale: boolean;          -- its resource freed after the refusal was decided
  end;

  line_rec: record
    valid: boolean;
    data: ver_t;
  end;

  mshr_rec: record
    valid: boolean;
    line: line_t;
    ar_sent: boolean;
    fence_wait: boolean;     -- present when the running fence started
    stale: boolean;          -- open at the last invalidation
    behind: boolean;         -- checker: its data is older than a later invalidation
  end;

  queue_rec: record
    valid: boolean;
    line: line_t;
    fence_wait: boolean;
  end;

  prt_rec: record
    valid: boolean;
    warp: warp_t;
    op: op_t;
    line: line_t;
    linked: boolean;         -- waits on mshr, else on the queued miss of line
    mshr: mshr_t;
    filled: boolean;
    data: ver_t;
  end;

  wtrack_rec: record
    valid: boolean;
    warp: warp_t;
    op: op_t;
    line: line_t;
    done: boolean;           -- written by the L2, B on its way
    fence_wait: boolean;
  end;

  atomq_rec: record
    valid: boolean;
    warp: warp_t;
    op: op_t;
    line: line_t;
    aq: boolean;
    done: boolean;
    ver: ver_t;              -- version it wrote, once performed by the L2
    fence_wait: boolean;
  end;

  -- a FENCE instruction or the fence of an aq atomic
  fq_rec: record
    warp: warp_t;
    op: op_t;
  end;

  ar_rec: record
    valid: boolean;
    line: line_t;
  end;

  r_rec: record
    valid: boolean;
    data: ver_t;
  end;

var
  -- SCHEDULER SIDE
  warp: array[warp_t] of warp_rec;
  waitq: array[rank_t] of warp_t;     -- refused warps, oldest first
  waiters: 0..WARPS;
  evt: array[warp_t] of evt_rec;      -- refusal on its way back to the scheduler

  -- L1D
  cache: array[line_t] of line_rec;
  mshr: array[mshr_t] of mshr_rec;
  queue: array[queue_t] of queue_rec; -- oldest first
  prt: array[prt_t] of prt_rec;
  wtrack: array[wtrack_t] of wtrack_rec; -- one AWID, so it frees in order
  bcount: 0..WTRACK;
  atomq: array[atomq_t] of atomq_rec;
  rspcount: 0..ATOMQ;
  held: boolean;                      -- an atomic waits at the L1D input for the atomic queue
  held_warp: warp_t;

  -- FENCES
  -- The LSU queues fences in order and the L1D runs one at a time.
  fq: array[fq_t] of fq_rec;
  fq_count: 0..FENCEQ;
  fence_busy: boolean;                -- the queue head has started in the L1D

  -- AXI READ CHANNELS AND MEMORY
  ar: array[mshr_t] of ar_rec;
  r: array[mshr_t] of r_rec;
  mem: array[line_t] of ver_t;
  acked: array[line_t] of ver_t;      -- newest atomic result answered to the core
  external_left: 0..EXTERNAL;
  ended: boolean;

-- HELPERS

function vmax(a: ver_t; b: ver_t): ver_t;
begin
  if a > b then return a; else return b; end;
end;

function vmin(a: ver_t; b: ver_t): ver_t;
begin
  if a < b then return a; else return b; end;
end;

function is_write(k: kind_t): boolean;
begin
  return k = ST | k = AMO | k = AMO_AQ;
end;

function is_atomic(k: kind_t): boolean;
begin
  return k = AMO | k = AMO_AQ;
end;

function in_flight(w: warp_t; k: kind_t): boolean;
begin
  return exists i: op_t do
    warp[w].ops[i].st = OP_ACCEPTED & warp[w].ops[i].kind = k
  end;
end;

function issued_total(): 0..WARPS * OPS;
var n: 0..WARPS * OPS;
begin
  n := 0;
  for w: warp_t do
    for i: op_t do
      if warp[w].ops[i].st != OP_NONE then n := n + 1; end;
    end;
  end;
  return n;
end;

function any_in_flight(w: warp_t): boolean;
begin
  return exists i: op_t do warp[w].ops[i].st = OP_ACCEPTED end;
end;

function line_has_mshr(l: line_t): boolean;
begin
  return exists m: mshr_t do mshr[m].valid & mshr[m].line = l end;
end;

-- the MSHR that a load of the line merges into
function line_has_fresh_mshr(l: line_t): boolean;
begin
  return exists m: mshr_t do mshr[m].valid & !mshr[m].stale & mshr[m].line = l end;
end;

-- A stale MSHR frees at its last beat here, so an open one still lacks data.
function behind_stale(m: mshr_t): boolean;
begin
  return exists n: mshr_t do
    n != m & mshr[n].valid & mshr[n].stale & mshr[n].line = mshr[m].line
  end;
end;

function line_queued(l: line_t): boolean;
begin
  return exists q: queue_t do queue[q].valid & queue[q].line = l end;
end;

function line_writes(l: line_t): boolean;
begin
  return (HOLD_AR_FOR_WRITES & exists t: wtrack_t do wtrack[t].valid & wtrack[t].line = l end)
       | (HOLD_AR_FOR_ATOMICS & exists a: atomq_t do atomq[a].valid & atomq[a].line = l end);
end;

function prt_free(): boolean;
begin
  return exists p: prt_t do !prt[p].valid end;
end;

function write_unperformed(w: warp_t; i: op_t): boolean;
begin
  return (exists t: wtrack_t do
            wtrack[t].valid & !wtrack[t].done & wtrack[t].warp = w & wtrack[t].op = i end)
       | (exists a: atomq_t do
            atomq[a].valid & !atomq[a].done & atomq[a].warp = w & atomq[a].op = i end);
end;

function all_done(): boolean;
begin
  return issued_total() = TOTAL
       & (forall w: warp_t do
            warp[w].mem = MI_IDLE
            & evt[w].kind = EV_NONE
            & forall i: op_t do warp[w].ops[i].st = OP_DONE | warp[w].ops[i].st = OP_NONE end
          end)
       & (forall m: mshr_t do !mshr[m].valid end)
       & (forall q: queue_t do !queue[q].valid end)
       & (forall p: prt_t do !prt[p].valid end)
       & (forall t: wtrack_t do !wtrack[t].valid end)
       & (forall a: atomq_t do !atomq[a].valid end)
       & fq_count = 0 & !held;
end;

-- WAKE-UP
-- Refusals still on their way see the free through stale, which stands for refuse_seq
-- differing from the scheduler's sum when they arrive.
procedure wake(res: res_t; count: 0..WARPS);
var left: 0..WARPS;
var i: 0..WARPS;
var w: warp_t;
begin
  for v: warp_t do
    if evt[v].kind = EV_REFUSE & evt[v].res = res then
      evt[v].stale := true;
    end;
  end;

  left := count;
  i := 0;
  while i < waiters do
    w := waitq[i];
    if left > 0 & warp[w].res = res then
      warp[w].mem := MI_WOKEN;
      undefine warp[w].res;
      for j: rank_t do
        if j >= i & j < waiters - 1 then
          waitq[j] := waitq[j + 1];
        end;
      end;
      undefine waitq[waiters - 1];
      waiters := waiters - 1;
      left := left - 1;
    else
      i := i + 1;
    end;
  end;
end;

-- CHECKER
procedure retire(w: warp_t; i: op_t);
begin
  assert warp[w].ops[i].st = OP_ACCEPTED "retired twice or before its acceptance";
  warp[w].ops[i].st := OP_DONE;
  undefine warp[w].ops[i].kind;
  undefine warp[w].ops[i].line;
  undefine warp[w].ops[i].got;
  undefine warp[w].ops[i].floor;
  undefine warp[w].ops[i].pend;
  undefine warp[w].ops[i].ceil;
end;

-- Ordering state is taken when the L1D accepts, which is the thread's program order.
procedure snapshot(w: warp_t; i: op_t);
begin
  alias o: warp[w].ops[i] do
    o.got := false;
    o.floor := vmax(warp[w].floor[o.line], acked[o.line]);
    o.pend := warp[w].wpend[o.line];
    undefine o.ceil;
  end;
end;

procedure capture(w: warp_t; i: op_t; v: ver_t);
var l: line_t;
begin
  alias o: warp[w].ops[i] do
    assert !o.got "value returned twice";
    assert o.pend = 0 "value read before the thread's own earlier write reached memory";
    assert v >= o.floor "value older than the thread may see";
    assert isundefined(o.ceil) | v <= o.ceil "value newer than a later access of the thread";
    l := o.line;
    o.got := true;
    undefine o.floor;
    undefine o.pend;
    undefine o.ceil;
  end;

  -- loads of the thread to the same word stay in program order
  if warp[w].ops[i].kind = LD then
    for j: op_t do
      alias o: warp[w].ops[j] do
        if j != i & o.st != OP_NONE & o.st != OP_DONE & o.kind = LD & o.line = l
           & !isundefined(o.got) & !o.got then
          if j < i then
            if isundefined(o.ceil) then o.ceil := v; else o.ceil := vmin(o.ceil, v); end;
          else
            o.floor := vmax(o.floor, v);
          end;
        end;
      end;
    end;
    warp[w].floor[l] := vmax(warp[w].floor[l], v);
  end;
end;

procedure perform(w: warp_t; i: op_t; l: line_t; v: ver_t);
begin
  for j: op_t do
    if j < i then
      assert !write_unperformed(w, j) | warp[w].ops[j].line != l
        "two writes of one thread reached memory out of order";
    end;
  end;

  warp[w].wpend[l] := warp[w].wpend[l] - 1;
  warp[w].floor[l] := vmax(warp[w].floor[l], v);

  for j: op_t do
    alias o: warp[w].ops[j] do
      if j != i & o.st != OP_NONE & o.st != OP_DONE & !isundefined(o.got) & !o.got
         & o.line = l then
        if j < i then
          if isundefined(o.ceil) then o.ceil := v - 1; else o.ceil := vmin(o.ceil, v - 1); end;
        else
          assert o.pend > 0 "own write reached memory after a later access took its order";
          o.pend := o.pend - 1;
          o.floor := vmax(o.floor, v);
        end;
      end;
    end;
  end;
end;

procedure raise_floor(w: warp_t);
begin
  for l: line_t do
    warp[w].floor[l] := vmax(warp[w].floor[l], mem[l]);
  end;
end;

procedure queue_fence(w: warp_t; i: op_t);
begin
  assert fq_count < FENCEQ "fence queue overflow";
  cover "fence queued behind another" fq_count > 0;
  cover "two fences of one warp queued" exists f: fq_t do f < fq_count & fq[f].warp = w end;
  fq[fq_count].warp := w;
  fq[fq_count].op := i;
  fq_count := fq_count + 1;
end;

-- L1D TABLES
procedure free_mshr(m: mshr_t);
begin
  mshr[m].valid := false;
  undefine mshr[m].line;
  undefine mshr[m].ar_sent;
  undefine mshr[m].fence_wait;
  undefine mshr[m].stale;
  undefine mshr[m].behind;
end;

procedure free_queue_head();
begin
  for q: queue_t do
    if q < QUEUE - 1 then
      queue[q] := queue[q + 1];
    end;
  end;
  queue[QUEUE - 1].valid := false;
  undefine queue[QUEUE - 1].line;
  undefine queue[QUEUE - 1].fence_wait;
end;

procedure add_prt(w: warp_t; i: op_t; l: line_t);
var done: boolean;
begin
  done := false;
  for p: prt_t do
    if !done & !prt[p].valid then
      prt[p].valid := true;
      prt[p].warp := w;
      prt[p].op := i;
      prt[p].line := l;
      prt[p].linked := false;
      undefine prt[p].mshr;
      for m: mshr_t do
        if mshr[m].valid & !mshr[m].stale & mshr[m].line = l then
          prt[p].linked := true;
          prt[p].mshr := m;
        end;
      end;
      prt[p].filled := false;
      done := true;
    end;
  end;
  assert done "pending-request table overflow";
end;

procedure refuse(w: warp_t; res: res_t);
begin
  cover "refused again after a wake at arrival" warp[w].early;
  warp[w].early := false;
  warp[w].mem := MI_SENT;
  evt[w].kind := EV_REFUSE;
  evt[w].res := res;
  evt[w].stale := false;
end;

-- Acceptance is seen by the scheduler at once, so it is not a message here.
procedure accept(w: warp_t; hit: boolean);
var i: op_t;
begin
  i := warp[w].next;
  assert warp[w].ops[i].st = OP_ISSUED "acceptance for an instruction not issued";
  warp[w].ops[i].st := OP_ACCEPTED;
  if hit then
    retire(w, i);
  end;
  warp[w].next := warp[w].next + 1;
  warp[w].mem := MI_IDLE;
  warp[w].early := false;
end;

-- START
startstate
begin
  for w: warp_t do
    warp[w].next := 0;
    warp[w].mem := MI_IDLE;
    undefine warp[w].res;
    warp[w].early := false;
    for l: line_t do
      warp[w].floor[l] := 0;
      warp[w].wpend[l] := 0;
    end;
    for i: op_t do
      warp[w].ops[i].st := OP_NONE;
      undefine warp[w].ops[i].kind;
      undefine warp[w].ops[i].line;
      undefine warp[w].ops[i].got;
      undefine warp[w].ops[i].floor;
      undefine warp[w].ops[i].pend;
      undefine warp[w].ops[i].ceil;
    end;
    evt[w].kind := EV_NONE;
    undefine evt[w].res;
    undefine evt[w].stale;
  end;
  for i: rank_t do
    undefine waitq[i];
  end;
  waiters := 0;

  for l: line_t do
    cache[l].valid := false;
    undefine cache[l].data;
    mem[l] := 0;
    acked[l] := 0;
  end;
  for m: mshr_t do
    mshr[m].valid := false;
    undefine mshr[m].line;
    undefine mshr[m].ar_sent;
    undefine mshr[m].fence_wait;
    undefine mshr[m].stale;
    undefine mshr[m].behind;
    ar[m].valid := false;
    undefine ar[m].line;
    r[m].valid := false;
    undefine r[m].data;
  end;
  for q: queue_t do
    queue[q].valid := false;
    undefine queue[q].line;
    undefine queue[q].fence_wait;
  end;
  for p: prt_t do
    prt[p].valid := false;
    undefine prt[p].warp;
    undefine prt[p].op;
    undefine prt[p].line;
    undefine prt[p].linked;
    undefine prt[p].mshr;
    undefine prt[p].filled;
    undefine prt[p].data;
  end;
  for t: wtrack_t do
    wtrack[t].valid := false;
    undefine wtrack[t].warp;
    undefine wtrack[t].op;
    undefine wtrack[t].line;
    undefine wtrack[t].done;
    undefine wtrack[t].fence_wait;
  end;
  bcount := 0;
  for a: atomq_t do
    atomq[a].valid := false;
    undefine atomq[a].warp;
    undefine atomq[a].op;
    undefine atomq[a].line;
    undefine atomq[a].aq;
    undefine atomq[a].done;
    undefine atomq[a].ver;
    undefine atomq[a].fence_wait;
  end;
  rspcount := 0;
  held := false;
  undefine held_warp;
  for f: fq_t do
    undefine fq[f].warp;
    undefine fq[f].op;
  end;
  fq_count := 0;
  fence_busy := false;
  external_left := EXTERNAL;
  undefine ended;
end;

-- L1D REQUEST
-- The line request is taken in the step that issues or replays it. Nothing else of the warp
-- can happen in between, so this loses no ordering.
procedure l1d_request(w: warp_t);
var i: op_t;
var l: line_t;
var k: kind_t;
var placed: boolean;
begin
  assert evt[w].kind = EV_NONE "request while the last refusal is unread";
  i := warp[w].next;
  k := warp[w].ops[i].kind;

  switch k
  case LD:
    l := warp[w].ops[i].line;
    if cache[l].valid then
      snapshot(w, i);
      capture(w, i, cache[l].data);
      accept(w, true);
    elsif line_queued(l) then
      cover "load refused behind a queued miss of its line" true;
      refuse(w, RES_MSHR);
    elsif line_has_fresh_mshr(l) then
      if prt_free() then
        snapshot(w, i);
        add_prt(w, i, l);
        accept(w, false);
      else
        refuse(w, RES_MSHR);
      end;
    elsif !prt_free() then
      cover "refused for the pending-request table" true;
      refuse(w, RES_MSHR);
    else
      placed := false;
      for m: mshr_t do
        if !placed & !mshr[m].valid then
          mshr[m].valid := true;
          mshr[m].line := l;
          mshr[m].ar_sent := false;
          mshr[m].fence_wait := false;
          mshr[m].stale := false;
          mshr[m].behind := false;
          placed := true;
        end;
      end;
      for q: queue_t do
        if !placed & !queue[q].valid then
          queue[q].valid := true;
          queue[q].line := l;
          queue[q].fence_wait := false;
          placed := true;
        end;
      end;
      if placed then
        cover "miss queued" line_queued(l);
        cover "miss beside a stale MSHR of its line"
          exists m: mshr_t do mshr[m].valid & mshr[m].stale & mshr[m].line = l end;
        cover "second MSHR for a line" MSHRS < 2 | !line_queued(l)
          & exists m: mshr_t do mshr[m].valid & mshr[m].stale & mshr[m].line = l end;
        cover "AR held behind a write or atomic" line_has_mshr(l) & line_writes(l);
        snapshot(w, i);
        add_prt(w, i, l);
        accept(w, false);
      else
        refuse(w, RES_MSHR);
      end;
    end;

  case ST:
    l := warp[w].ops[i].line;
    if REFUSE_STORE_ON_MISS & (line_has_mshr(l) | line_queued(l)) then
      cover "store refused behind a queued miss" line_queued(l);
      refuse(w, RES_ORDER);
    elsif wtrack[WTRACK - 1].valid then
      cover "store refused for the write tracker" true;
      refuse(w, RES_WTRACK);
    else
      if EVICT_ON_WRITE then
        cache[l].valid := false;
        undefine cache[l].data;
      end;
      placed := false;
      for t: wtrack_t do
        if !placed & !wtrack[t].valid then
          wtrack[t].valid := true;
          wtrack[t].warp := w;
          wtrack[t].op := i;
          wtrack[t].line := l;
          wtrack[t].done := false;
          wtrack[t].fence_wait := false;
          placed := true;
        end;
      end;
      warp[w].wpend[l] := warp[w].wpend[l] + 1;
      accept(w, false);
    end;

  case AMO, AMO_AQ:
    l := warp[w].ops[i].line;
    if REFUSE_ATOMIC_ON_MISS & (line_has_mshr(l) | line_queued(l)) then
      cover "atomic refused behind a miss" true;
      refuse(w, RES_ORDER);
    elsif atomq[ATOMQ - 1].valid then
      cover "atomic held for the atomic queue" true;
      warp[w].mem := MI_HELD;
      held := true;
      held_warp := w;
    else
      if EVICT_ON_WRITE then
        cache[l].valid := false;
        undefine cache[l].data;
      end;
      placed := false;
      for a: atomq_t do
        if !placed & !atomq[a].valid then
          atomq[a].valid := true;
          atomq[a].warp := w;
          atomq[a].op := i;
          atomq[a].line := l;
          atomq[a].aq := (k = AMO_AQ);
          atomq[a].done := false;
          atomq[a].fence_wait := false;
          placed := true;
        end;
      end;
      snapshot(w, i);
      warp[w].wpend[l] := warp[w].wpend[l] + 1;
      accept(w, false);
    end;

  case FENCE:
    assert !in_flight(w, ST) & !in_flight(w, AMO) & !in_flight(w, AMO_AQ)
      "FENCE reached the L1D with writes of its warp in flight";
    queue_fence(w, i);
    accept(w, false);
  end;
end;

-- SCHEDULER
ruleset w: warp_t; k: kind_t; l: line_t do
  -- An atomic may issue behind an aq atomic of its warp, whose fence is then queued.
  rule "issue"
    warp[w].mem = MI_IDLE & warp[w].next < OPS & k != FENCE & !in_flight(w, FENCE) & !held
    & ((k = LD | k = ST) -> !in_flight(w, AMO) & !in_flight(w, AMO_AQ))
    & (is_atomic(k) -> !in_flight(w, ST) & !in_flight(w, LD))
    & issued_total() < TOTAL
  ==>
  begin
    alias o: warp[w].ops[warp[w].next] do
      o.st := OP_ISSUED;
      o.kind := k;
      o.line := l;
    end;
    l1d_request(w);
  end;
end;

ruleset w: warp_t do
  rule "issue FENCE"
    warp[w].mem = MI_IDLE & warp[w].next < OPS & !any_in_flight(w) & !held
    & issued_total() < TOTAL
  ==>
  begin
    warp[w].ops[warp[w].next].st := OP_ISSUED;
    warp[w].ops[warp[w].next].kind := FENCE;
    l1d_request(w);
  end;

  rule "scheduler takes refusal"
    evt[w].kind = EV_REFUSE
  ==>
  begin
    assert warp[w].mem = MI_SENT "refusal for a warp with no request";
    if evt[w].stale then
      warp[w].mem := MI_WOKEN;
      warp[w].early := true;
    else
      warp[w].mem := MI_WAIT;
      warp[w].res := evt[w].res;
      waitq[waiters] := w;
      waiters := waiters + 1;
    end;
    evt[w].kind := EV_NONE;
    undefine evt[w].res;
    undefine evt[w].stale;
  end;

  rule "replay"
    warp[w].mem = MI_WOKEN & !held
  ==>
  begin
    l1d_request(w);
  end;
end;

-- The held atomic blocks the L1D input for every warp until the atomic queue has room.
rule "held atomic retried"
  held & !atomq[ATOMQ - 1].valid
==>
var w: warp_t;
begin
  w := held_warp;
  held := false;
  undefine held_warp;
  l1d_request(w);
end;

-- MISS PATH
ruleset m: mshr_t do
  -- A refill reads only after this core's writes and atomics to the line are answered.
  rule "AR leaves"
    mshr[m].valid & !mshr[m].ar_sent & !line_writes(mshr[m].line)
    & !(HOLD_AR_FOR_STALE & behind_stale(m))
  ==>
  begin
    assert !ar[m].valid & !r[m].valid "ARID reused while its read is outstanding";
    mshr[m].ar_sent := true;
    ar[m].valid := true;
    ar[m].line := mshr[m].line;
  end;

  rule "L2 reads line"
    ar[m].valid
  ==>
  begin
    r[m].valid := true;
    r[m].data := mem[ar[m].line];
    ar[m].valid := false;
    undefine ar[m].line;
  end;

  -- R data of different IDs come back in any order; the model gives the last beat only.
  rule "R last beat"
    r[m].valid
  ==>
  var l: line_t;
  var v: ver_t;
  begin
    assert mshr[m].valid & mshr[m].ar_sent "R data for an MSHR that has no read out";
    l := mshr[m].line;
    v := r[m].data;
    r[m].valid := false;
    undefine r[m].data;

    if mshr[m].stale then
      cover "stale MSHR answers a request" exists p: prt_t do
        prt[p].valid & prt[p].linked & prt[p].mshr = m end;
    else
      assert !mshr[m].behind "data read before an invalidation installed";
      cache[l].valid := true;
      cache[l].data := v;
    end;
    for p: prt_t do
      if prt[p].valid & prt[p].linked & prt[p].mshr = m then
        prt[p].filled := true;
        prt[p].data := v;
        prt[p].linked := false;
        undefine prt[p].mshr;
      end;
    end;

    free_mshr(m);
    if queue[0].valid then
      mshr[m].valid := true;
      mshr[m].line := queue[0].line;
      mshr[m].ar_sent := false;
      mshr[m].fence_wait := queue[0].fence_wait;
      mshr[m].stale := false;
      mshr[m].behind := false;
      for p: prt_t do
        if prt[p].valid & !prt[p].filled & !prt[p].linked & prt[p].line = queue[0].line then
          prt[p].linked := true;
          prt[p].mshr := m;
        end;
      end;
      free_queue_head();
      wake(RES_MSHR, 1);
    end;
    if ORDER_WAKES_ALL then
      wake(RES_ORDER, WARPS);
    else
      wake(RES_ORDER, 1);
    end;
  end;
end;

ruleset p: prt_t do
  rule "fill buffer answers"
    prt[p].valid & prt[p].filled
  ==>
  begin
    capture(prt[p].warp, prt[p].op, prt[p].data);
    retire(prt[p].warp, prt[p].op);
    prt[p].valid := false;
    undefine prt[p].warp;
    undefine prt[p].op;
    undefine prt[p].line;
    undefine prt[p].linked;
    undefine prt[p].mshr;
    undefine prt[p].filled;
    undefine prt[p].data;
    wake(RES_MSHR, 1);
  end;
end;

-- WRITE PATH
rule "L2 performs write"
  exists t: wtrack_t do wtrack[t].valid & !wtrack[t].done end
==>
var found: boolean;
begin
  found := false;
  for t: wtrack_t do
    if !found & wtrack[t].valid & !wtrack[t].done then
      mem[wtrack[t].line] := mem[wtrack[t].line] + 1;
      perform(wtrack[t].warp, wtrack[t].op, wtrack[t].line, mem[wtrack[t].line]);
      wtrack[t].done := true;
      bcount := bcount + 1;
      found := true;
    end;
  end;
end;

rule "B response"
  bcount > 0
==>
begin
  assert wtrack[0].valid & wtrack[0].done "B response with no write answered";
  bcount := bcount - 1;
  retire(wtrack[0].warp, wtrack[0].op);
  for t: wtrack_t do
    if t < WTRACK - 1 then wtrack[t] := wtrack[t + 1]; end;
  end;
  wtrack[WTRACK - 1].valid := false;
  undefine wtrack[WTRACK - 1].warp;
  undefine wtrack[WTRACK - 1].op;
  undefine wtrack[WTRACK - 1].line;
  undefine wtrack[WTRACK - 1].done;
  undefine wtrack[WTRACK - 1].fence_wait;
  wake(RES_WTRACK, 1);
end;

-- ATOMIC PORT
rule "L2 performs atomic"
  exists a: atomq_t do atomq[a].valid & !atomq[a].done end
==>
var found: boolean;
var l: line_t;
begin
  found := false;
  for a: atomq_t do
    if !found & atomq[a].valid & !atomq[a].done then
      l := atomq[a].line;
      capture(atomq[a].warp, atomq[a].op, mem[l]);
      mem[l] := mem[l] + 1;
      perform(atomq[a].warp, atomq[a].op, l, mem[l]);
      atomq[a].done := true;
      atomq[a].ver := mem[l];
      rspcount := rspcount + 1;
      found := true;
    end;
  end;
end;

rule "atomic response"
  rspcount > 0
==>
var w: warp_t;
var i: op_t;
var aq: boolean;
begin
  assert atomq[0].valid & atomq[0].done "atomic response with no request answered";
  rspcount := rspcount - 1;
  w := atomq[0].warp;
  i := atomq[0].op;
  aq := atomq[0].aq;
  acked[atomq[0].line] := vmax(acked[atomq[0].line], atomq[0].ver);
  for a: atomq_t do
    if a < ATOMQ - 1 then atomq[a] := atomq[a + 1]; end;
  end;
  atomq[ATOMQ - 1].valid := false;
  undefine atomq[ATOMQ - 1].warp;
  undefine atomq[ATOMQ - 1].op;
  undefine atomq[ATOMQ - 1].line;
  undefine atomq[ATOMQ - 1].aq;
  undefine atomq[ATOMQ - 1].done;
  undefine atomq[ATOMQ - 1].ver;
  undefine atomq[ATOMQ - 1].fence_wait;

  if aq then
    queue_fence(w, i);
  else
    retire(w, i);
  end;
  wake(RES_PORT, 1);
end;

-- FENCE
-- The head of the fence queue starts when the L1D has no fence running. It waits for every
-- write and atomic accepted before it and for the MSHRs and queued misses present at its start.
rule "fence starts"
  fq_count > 0 & !fence_busy
==>
begin
  cover "fence waits for a miss"
    (exists m: mshr_t do mshr[m].valid end) | (exists q: queue_t do queue[q].valid end);
  cover "aq fence waits for an atomic of its warp"
    exists a: atomq_t do atomq[a].valid & atomq[a].warp = fq[0].warp end;
  fence_busy := true;
  if FENCE_WAITS_MISSES then
    for m: mshr_t do
      if mshr[m].valid then mshr[m].fence_wait := true; end;
    end;
    for q: queue_t do
      if queue[q].valid then queue[q].fence_wait := true; end;
    end;
  end;
  for t: wtrack_t do
    if wtrack[t].valid then wtrack[t].fence_wait := true; end;
  end;
  for a: atomq_t do
    if atomq[a].valid then atomq[a].fence_wait := true; end;
  end;
end;

rule "fence completes"
  fence_busy
  & (forall m: mshr_t do !(mshr[m].valid & mshr[m].fence_wait) end)
  & (forall q: queue_t do !(queue[q].valid & queue[q].fence_wait) end)
  & (forall t: wtrack_t do !(wtrack[t].valid & wtrack[t].fence_wait) end)
  & (forall a: atomq_t do !(atomq[a].valid & atomq[a].fence_wait) end)
==>
begin
  cover "MSHR open at an invalidation" exists m: mshr_t do mshr[m].valid end;
  for l: line_t do
    cache[l].valid := false;
    undefine cache[l].data;
  end;
  for m: mshr_t do
    if mshr[m].valid then
      if STALE_ON_INVALIDATE then mshr[m].stale := true; end;
      if r[m].valid & r[m].data < mem[mshr[m].line] then mshr[m].behind := true; end;
    end;
  end;
  raise_floor(fq[0].warp);
  retire(fq[0].warp, fq[0].op);
  for f: fq_t do
    if f < FENCEQ - 1 then fq[f] := fq[f + 1]; end;
  end;
  undefine fq[FENCEQ - 1].warp;
  undefine fq[FENCEQ - 1].op;
  fq_count := fq_count - 1;
  fence_busy := false;
end;

-- ANOTHER CORE
ruleset l: line_t do
  rule "other core writes"
    external_left > 0 & mem[l] < MAXV
  ==>
  begin
    cover "other core writes between a refill's read and its data"
      exists m: mshr_t do r[m].valid end;
    mem[l] := mem[l] + 1;
    external_left := external_left - 1;
  end;
end;

-- Every other rule uses up an issue, a free or a message, so the graph has no cycle and a
-- state with nothing enabled is a deadlock. The end state alternates so that neither stuck nor
-- stuttering detection takes it for one.
rule "all retired"
  all_done()
==>
begin
  if isundefined(ended) then ended := true; else ended := !ended; end;
end;

-- PROPERTIES
-- Stale MSHRs are left out of ownership. A line may have any number of them besides its one
-- fresh MSHR or queued miss.
invariant "one fresh MSHR or queued miss per line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].valid & !mshr[m].stale & mshr[n].valid & !mshr[n].stale)
    -> mshr[m].line != mshr[n].line
  end end
  & forall q: queue_t do forall n: queue_t do
    (q != n & queue[q].valid & queue[n].valid) -> queue[q].line != queue[n].line
  end end
  & forall m: mshr_t do forall q: queue_t do
    (mshr[m].valid & !mshr[m].stale & queue[q].valid) -> mshr[m].line != queue[q].line
  end end;

invariant "no line is installed while it has a fresh miss"
  forall l: line_t do
    cache[l].valid -> !line_has_fresh_mshr(l) & !line_queued(l)
  end;

-- A load merges only into a fresh MSHR, and only a fresh MSHR installs, so this and the
-- assertion at the install keep data read before an invalidation from every request accepted
-- after it.
invariant "no fresh MSHR holds data older than an invalidation"
  forall m: mshr_t do
    (mshr[m].valid & !mshr[m].stale) -> !mshr[m].behind
  end;

invariant "every waiting request is in the queue of waiters once"
  forall w: warp_t do
    (warp[w].mem = MI_WAIT) =
      (exists i: rank_t do i < waiters & waitq[i] = w end)
  end;

-- Two covers hold trivially at sizes where the case cannot arise.
cover "refused with every MSHR and queue entry busy"
  LINES <= MSHRS + QUEUE
  | exists w: warp_t do
      evt[w].kind = EV_REFUSE & evt[w].res = RES_MSHR
      & (forall m: mshr_t do mshr[m].valid end) & (forall q: queue_t do queue[q].valid end)
    end;

cover "two refills in flight"
  MSHRS < 2
  | exists m: mshr_t do exists n: mshr_t do
      m != n & mshr[m].valid & mshr[m].ar_sent & mshr[n].valid & mshr[n].ar_sent
    end end;

invariant "pending requests wait on the miss of their own line until filled"
  forall p: prt_t do
    (prt[p].valid & !prt[p].filled)
    -> (prt[p].linked & mshr[prt[p].mshr].valid & mshr[prt[p].mshr].line = prt[p].line)
       | (!prt[p].linked & line_queued(prt[p].line))
  end;

cover "stale MSHR with data older than its invalidation"
  exists m: mshr_t do mshr[m].valid & mshr[m].behind end;

-- The fence that marks an MSHR stale has waited for the older stale MSHRs, so the L1D keeps
-- one stale MSHR index per held AR.
invariant "at most one stale MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].valid & mshr[m].stale & mshr[n].valid & mshr[n].stale)
    -> mshr[m].line != mshr[n].line
  end end;

cover "AR held behind a stale MSHR of its line"
  MSHRS < 2
  | exists m: mshr_t do mshr[m].valid & !mshr[m].ar_sent & behind_stale(m) end;
