const
  WARPS: 2;       -- one thread each
  LINES: 2;       -- one word each
  MSHRS: 1;
  SLOTS: MSHRS + 1; -- fill slots
  QUEUE: 1;       -- miss queue
  PRT: 3;         -- pending-request table
  WTRACK: 1;      -- write tracker
  ATOMQ: 1;       -- atomics between request and response
  OPS: 2;         -- memory instructions per warp
  TOTAL: WARPS * OPS; -- memory instructions of all warps
  INFLIGHT: 4;    -- memory instructions of a warp between issue and acceptance
  ABORTS: 0;      -- warps whose abort rises
  FENCEQ: 4;      -- fence queue of the LSU
  EXTERNAL: 1;    -- writes by another core
  ERRORS: 0;      -- refills answered with an error
  MAXV: WARPS * OPS + EXTERNAL;
  MAXCOUNT: TOTAL + WARPS; -- frees and wakes given back, not yet applied

  -- L1D RULES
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

  -- ORDER AND REPLAY RULES
  ORDER_CHECK: true;            -- a request goes to the L1D only as its warp's oldest unaccepted
  BEHIND_WAITS_OLDEST: true;    -- a WAIT_BEHIND entry waits until its number is the oldest
  HOLD_UNITS: true;             -- a woken MSHR waiter holds an allocation unit for its replay
  HOLD_PORT: true;              -- a woken port waiter holds an atomic queue entry for its replay
  DROP_ENDS_WAIT: true;         -- a drop clears the warp's waiter record
  PASS_UNUSED_WAKE: true;       -- a wake its replay did not use goes to the next waiter

  -- A load refused for a full pending-request table waits for a freed entry, not for an MSHR.
  -- This is not in the microarchitecture notes yet. Without it the checker finds trace P.
  TABLE_WAITS_ENTRY: true;

  -- FILL SLOT RULES
  MERGE_INTO_SLOT: true;       -- a load merges into a filled slot until the slot installs
  REFUSE_WRITE_ON_SLOT: true;  -- a store or atomic to a line with an uninstalled slot is refused
  REFUSE_WRITE_ON_INSTALLED: true; -- and while an installed slot still owes answers
  ORDER_WAKES_ON_SLOT: true;   -- order waiters are woken by slot frees, not MSHR frees
  FENCE_WAITS_SLOTS: true;     -- a fence waits for the slots present at its start
  STALE_SLOT_ON_INVALIDATE: true; -- a filled slot not yet installed at an invalidation is stale
  SKIP_ERROR_INSTALL: true;    -- an errored line is never installed
  UNITS_COUNT_SLOTS: true;     -- a unit needs a free MSHR and a free slot

type
  warp_t: scalarset(WARPS);
  line_t: scalarset(LINES);
  mshr_t: scalarset(MSHRS);
  slot_t: scalarset(SLOTS);
  prt_t: scalarset(PRT);
  rank_t: 0..WARPS-1;
  unit_t: 0..MSHRS + QUEUE;
  queue_t: 0..QUEUE-1;
  wtrack_t: 0..WTRACK-1;
  atomq_t: 0..ATOMQ-1;
  op_t: 0..OPS-1;
  count_t: 0..OPS;
  fq_t: 0..FENCEQ-1;
  ver_t: 0..MAXV;
  wake_t: 0..MAXCOUNT;

  kind_t: enum { LD, ST, AMO, AMO_AQ, FENCE };
  res_t: enum { RES_MSHR, RES_PRT, RES_WTRACK, RES_ORDER, RES_PORT, RES_BEHIND };
  op_state_t: enum { OP_NONE, OP_ISSUED, OP_ACCEPTED, OP_DONE, OP_DROPPED };

  -- where the scheduler sees an issued, unaccepted instruction
  at_t: enum {
    AT_COLLECT,              -- in a collector unit, after issue or replay
    AT_LSU,                  -- sent to the LSU
    AT_WAIT,                 -- replay entry waiting on an L1D resource
    AT_BEHIND,               -- replay entry waiting behind an older instruction
    AT_WOKEN                 -- replay entry woken
  };

  -- floor, pend, ceil and got are the checker's
  op_rec: record
    st: op_state_t;
    at: at_t;
    kind: kind_t;
    line: line_t;
    got: boolean;    -- value read (load) or returned (atomic)
    floor: ver_t;    -- oldest version it may return
    pend: count_t;   -- earlier own writes to its line not yet in memory
    ceil: ver_t;     -- newest version it may return
  end;

  warp_rec: record
    next: count_t;           -- number of the next issue
    oldest: count_t;         -- oldest unaccepted number, in the LSU and the scheduler
    abort: boolean;
    floor: array[line_t] of ver_t;
    wpend: array[line_t] of count_t;
    ops: array[op_t] of op_rec;
  end;

  -- refusal on its way to the scheduler, with refuse_seq as the index
  report_rec: record
    valid: boolean;
    res: res_t;
  end;

  -- a woken waiter until its replay is decided, holding a unit on RES_MSHR and an atomic
  -- queue entry on RES_PORT
  hold_rec: record
    valid: boolean;
    op: op_t;
    res: res_t;
  end;

  line_rec: record
    valid: boolean;
    data: ver_t;
    bad: boolean;            -- checker: installed from an errored read
  end;

  mshr_rec: record
    valid: boolean;
    line: line_t;
    ar_sent: boolean;
    fence_wait: boolean;     -- present when the running fence started
    stale: boolean;          -- open at the last invalidation
    behind: boolean;         -- checker: its data is older than a later invalidation
    slot: slot_t;            -- taken at allocation
  end;

  -- A slot is taken with its MSHR and takes over the line at the last beat.
  slot_rec: record
    valid: boolean;
    line: line_t;
    filled: boolean;         -- last beat arrived, MSHR freed
    installed: boolean;      -- install done or skipped, no more merges
    stale: boolean;
    err: boolean;
    data: ver_t;
    fence_wait: boolean;
    behind: boolean;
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
    filled: boolean;         -- answer owed by slot
    slot: slot_t;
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
    err: boolean;
  end;

var
  -- SCHEDULER
  warp: array[warp_t] of warp_rec;
  report: array[warp_t] of array[op_t] of report_rec;
  abort_left: 0..ABORTS;

  -- LSU WAKE-UP
  waitq: array[rank_t] of warp_t;        -- waiters on L1D resources, oldest first
  waiters: 0..WARPS;
  wait_res: array[warp_t] of res_t;
  wait_op: array[warp_t] of op_t;
  wake_sig: array[warp_t] of boolean;    -- wake[l] on its way to the scheduler
  hold: array[warp_t] of hold_rec;
  freed: array[res_t] of wake_t;         -- wake_count not yet applied, and wakes given back

  -- L1D
  cache: array[line_t] of line_rec;
  mshr: array[mshr_t] of mshr_rec;
  slot: array[slot_t] of slot_rec;
  queue: array[queue_t] of queue_rec;    -- oldest first
  prt: array[prt_t] of prt_rec;
  wtrack: array[wtrack_t] of wtrack_rec; -- one AWID, so it frees in order
  bcount: 0..WTRACK;
  atomq: array[atomq_t] of atomq_rec;
  rspcount: 0..ATOMQ;

  -- FENCES
  -- The LSU queues fences in order and the L1D runs one at a time.
  fq: array[fq_t] of fq_rec;
  fq_count: 0..FENCEQ;
  fence_busy: boolean;                   -- the queue head has started in the L1D

  -- AXI READ CHANNELS AND MEMORY
  ar: array[mshr_t] of ar_rec;
  r: array[mshr_t] of r_rec;
  mem: array[line_t] of ver_t;
  acked: array[line_t] of ver_t;         -- newest atomic result answered to the core
  external_left: 0..EXTERNAL;
  errors_left: 0..ERRORS;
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

-- issued or accepted, and not retired
function pending(w: warp_t; k: kind_t): boolean;
begin
  return exists i: op_t do
    (warp[w].ops[i].st = OP_ISSUED | warp[w].ops[i].st = OP_ACCEPTED) & warp[w].ops[i].kind = k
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

function warp_empty(w: warp_t): boolean;
begin
  return forall i: op_t do
    warp[w].ops[i].st != OP_ISSUED & warp[w].ops[i].st != OP_ACCEPTED
  end;
end;

function unaccepted(w: warp_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: op_t do
    if warp[w].ops[i].st = OP_ISSUED then n := n + 1; end;
  end;
  return n;
end;

function accepted(w: warp_t; i: op_t): boolean;
begin
  return warp[w].ops[i].st = OP_ACCEPTED | warp[w].ops[i].st = OP_DONE;
end;

function is_entry(w: warp_t; i: op_t): boolean;
begin
  return warp[w].ops[i].st = OP_ISSUED
       & (warp[w].ops[i].at = AT_WAIT | warp[w].ops[i].at = AT_BEHIND
          | warp[w].ops[i].at = AT_WOKEN);
end;

function has_entry(w: warp_t): boolean;
begin
  return exists i: op_t do is_entry(w, i) end;
end;

-- oldest instruction of the warp in a collector unit, or OPS if none
function collected(w: warp_t): count_t;
var n: count_t;
begin
  n := OPS;
  for i: op_t do
    if n = OPS & warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_COLLECT then n := i; end;
  end;
  return n;
end;

function issue_over(w: warp_t): boolean;
begin
  return warp[w].abort | warp[w].next = OPS | issued_total() = TOTAL;
end;

function free_slots(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: slot_t do
    if !slot[s].valid then n := n + 1; end;
  end;
  return n;
end;

function free_mshrs(): 0..MSHRS;
var n: 0..MSHRS;
begin
  n := 0;
  for m: mshr_t do
    if !mshr[m].valid then n := n + 1; end;
  end;
  return n;
end;

-- A unit is a free MSHR with a free slot while the queue is empty, or a free queue slot.
function units(): unit_t;
var n: unit_t;
begin
  n := 0;
  if !queue[0].valid then
    n := free_mshrs();
    if UNITS_COUNT_SLOTS & free_slots() < n then n := free_slots(); end;
  end;
  for q: queue_t do
    if !queue[q].valid then n := n + 1; end;
  end;
  return n;
end;

function holds_of(): 0..WARPS;
var n: 0..WARPS;
begin
  n := 0;
  for u: warp_t do
    if hold[u].valid & hold[u].res = RES_MSHR then n := n + 1; end;
  end;
  return n;
end;

function port_holds(): 0..WARPS;
var n: 0..WARPS;
begin
  n := 0;
  for u: warp_t do
    if hold[u].valid & hold[u].res = RES_PORT then n := n + 1; end;
  end;
  return n;
end;

function free_atomq(): 0..ATOMQ;
var n: 0..ATOMQ;
begin
  n := 0;
  for a: atomq_t do
    if !atomq[a].valid then n := n + 1; end;
  end;
  return n;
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

-- a filled slot that takes merges
function line_fresh_fill(l: line_t): boolean;
begin
  return exists s: slot_t do
    slot[s].valid & slot[s].filled & !slot[s].installed & !slot[s].stale & !slot[s].err
    & slot[s].line = l
  end;
end;

function line_filling(l: line_t): boolean;
begin
  return exists s: slot_t do slot[s].valid & !slot[s].installed & slot[s].line = l end;
end;

function line_answering(l: line_t): boolean;
begin
  return exists s: slot_t do slot[s].valid & slot[s].installed & slot[s].line = l end;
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

function prt_all_filled(): boolean;
begin
  return forall p: prt_t do prt[p].valid & prt[p].filled end;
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
  return (forall w: warp_t do
            issue_over(w) & warp_empty(w) & !wake_sig[w] & !hold[w].valid
            & forall i: op_t do !report[w][i].valid end
          end)
       & waiters = 0
       & (forall v: res_t do freed[v] = 0 end)
       & (forall m: mshr_t do !mshr[m].valid end)
       & (forall s: slot_t do !slot[s].valid end)
       & (forall q: queue_t do !queue[q].valid end)
       & (forall p: prt_t do !prt[p].valid end)
       & (forall t: wtrack_t do !wtrack[t].valid end)
       & (forall a: atomq_t do !atomq[a].valid end)
       & fq_count = 0;
end;

-- CHECKER
procedure retire(w: warp_t; i: op_t);
begin
  assert warp[w].ops[i].st = OP_ACCEPTED "retired twice or before its acceptance";
  warp[w].ops[i].st := OP_DONE;
  undefine warp[w].ops[i].at;
  undefine warp[w].ops[i].kind;
  undefine warp[w].ops[i].line;
  undefine warp[w].ops[i].got;
  undefine warp[w].ops[i].floor;
  undefine warp[w].ops[i].pend;
  undefine warp[w].ops[i].ceil;
end;

-- A refused instruction of an aborting warp retires without its access.
procedure drop(w: warp_t; i: op_t);
begin
  assert warp[w].ops[i].st = OP_ISSUED & warp[w].abort "dropped outside an abort";
  warp[w].ops[i].st := OP_DROPPED;
  undefine warp[w].ops[i].at;
  undefine warp[w].ops[i].kind;
  undefine warp[w].ops[i].line;
  undefine warp[w].ops[i].got;
  undefine warp[w].ops[i].floor;
  undefine warp[w].ops[i].pend;
  undefine warp[w].ops[i].ceil;
end;

-- Ordering state is taken at acceptance, which follows the thread's program order.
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
        if j != i & o.st = OP_ACCEPTED & o.kind = LD & o.line = l & !isundefined(o.got)
           & !o.got then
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
      if j != i & o.st = OP_ACCEPTED & !isundefined(o.got) & !o.got & o.line = l then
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
  undefine mshr[m].slot;
end;

procedure clear_slot(s: slot_t);
begin
  slot[s].valid := false;
  undefine slot[s].line;
  undefine slot[s].filled;
  undefine slot[s].installed;
  undefine slot[s].stale;
  undefine slot[s].err;
  undefine slot[s].data;
  undefine slot[s].fence_wait;
  undefine slot[s].behind;
end;

-- A new MSHR takes the first free slot.
procedure take_slot(m: mshr_t; l: line_t; waited: boolean);
var done: boolean;
begin
  done := false;
  for s: slot_t do
    if !done & !slot[s].valid then
      slot[s].valid := true;
      slot[s].line := l;
      slot[s].filled := false;
      slot[s].installed := false;
      slot[s].fence_wait := waited;
      mshr[m].slot := s;
      done := true;
    end;
  end;
  assert done "MSHR allocated with no free slot";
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
      prt[p].filled := false;
      undefine prt[p].slot;
      for m: mshr_t do
        if mshr[m].valid & !mshr[m].stale & mshr[m].line = l then
          prt[p].linked := true;
          prt[p].mshr := m;
        end;
      end;
      for x: slot_t do
        if slot[x].valid & slot[x].filled & !slot[x].installed & !slot[x].stale
           & !slot[x].err & slot[x].line = l then
          prt[p].filled := true;
          prt[p].slot := x;
        end;
      end;
      done := true;
    end;
  end;
  assert done "pending-request table overflow";
end;

-- LSU WAITERS
procedure remove_waiter(u: warp_t);
var n: 0..WARPS;
begin
  n := 0;
  for x: rank_t do
    if x < waiters & waitq[x] != u then
      waitq[n] := waitq[x];
      n := n + 1;
    end;
  end;
  for x: rank_t do
    if x >= n then undefine waitq[x]; end;
  end;
  waiters := n;
  undefine wait_res[u];
  undefine wait_op[u];
end;

procedure give_back(v: res_t);
begin
  freed[v] := freed[v] + 1;
end;

procedure end_hold(w: warp_t);
begin
  hold[w].valid := false;
  undefine hold[w].op;
  undefine hold[w].res;
end;

-- The LSU hears of a drop in its cycle. A wake the dropped entry held goes to the next waiter.
procedure lsu_drop(w: warp_t; i: op_t);
begin
  if hold[w].valid & hold[w].op = i then
    if PASS_UNUSED_WAKE then give_back(hold[w].res); end;
    end_hold(w);
  end;
  if DROP_ENDS_WAIT & exists x: rank_t do x < waiters & waitq[x] = w end then
    if wait_op[w] = i then remove_waiter(w); end;
  end;
end;

-- The queue head takes a free MSHR and a free slot as soon as both exist, ahead of new misses.
procedure queue_moves();
var done: boolean;
begin
  done := false;
  for m: mshr_t do
    if !done & queue[0].valid & !mshr[m].valid & free_slots() > 0 then
      take_slot(m, queue[0].line, queue[0].fence_wait);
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
      done := true;
    end;
  end;
end;

-- A slot frees once it has installed and owes no answer. Order waiters wait for this.
procedure free_slot_if_done(x: slot_t);
begin
  if slot[x].installed
     & !exists p: prt_t do prt[p].valid & prt[p].filled & prt[p].slot = x end then
    clear_slot(x);
    if ORDER_WAKES_ON_SLOT then give_back(RES_ORDER); end;
    queue_moves();
  end;
end;

-- START
startstate
begin
  for w: warp_t do
    warp[w].next := 0;
    warp[w].oldest := 0;
    warp[w].abort := false;
    for l: line_t do
      warp[w].floor[l] := 0;
      warp[w].wpend[l] := 0;
    end;
    for i: op_t do
      warp[w].ops[i].st := OP_NONE;
      undefine warp[w].ops[i].at;
      undefine warp[w].ops[i].kind;
      undefine warp[w].ops[i].line;
      undefine warp[w].ops[i].got;
      undefine warp[w].ops[i].floor;
      undefine warp[w].ops[i].pend;
      undefine warp[w].ops[i].ceil;
      report[w][i].valid := false;
      undefine report[w][i].res;
    end;
    undefine wait_res[w];
    undefine wait_op[w];
    wake_sig[w] := false;
    hold[w].valid := false;
    undefine hold[w].op;
    undefine hold[w].res;
  end;
  abort_left := ABORTS;
  for x: rank_t do
    undefine waitq[x];
  end;
  waiters := 0;
  for v: res_t do
    freed[v] := 0;
  end;

  for l: line_t do
    cache[l].valid := false;
    undefine cache[l].data;
    undefine cache[l].bad;
    mem[l] := 0;
    acked[l] := 0;
  end;
  for m: mshr_t do
    free_mshr(m);
    ar[m].valid := false;
    undefine ar[m].line;
    r[m].valid := false;
    undefine r[m].data;
    undefine r[m].err;
  end;
  for s: slot_t do
    clear_slot(s);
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
    undefine prt[p].slot;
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
  for f: fq_t do
    undefine fq[f].warp;
    undefine fq[f].op;
  end;
  fq_count := 0;
  fence_busy := false;
  external_left := EXTERNAL;
  errors_left := ERRORS;
  undefine ended;
end;

-- LSU REQUEST
-- The request stage checks the number and the L1D decides in one step. A warp's instructions
-- come here oldest first, and acceptance is seen by the scheduler at once, so it is no message.
procedure lsu_request(w: warp_t; i: op_t);
var k: kind_t;
var l: line_t;
var placed: boolean;
var refused: boolean;
var res: res_t;
var hit: boolean;
var unit_taken: boolean;
var wt_taken: boolean;
var at_taken: boolean;
var prt_taken: boolean;
var table_res: res_t;
var load_queued: boolean;
var store_queued: boolean;
var held_taken: boolean;
var table_full: boolean;
var table_filled: boolean;
var matched: boolean;
var blocked: boolean;
var took: boolean;
var room: unit_t;
begin
  assert warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_LSU
    "request for an instruction not sent to the LSU";
  assert !report[w][i].valid "request while its last refusal is on its way";
  k := warp[w].ops[i].kind;
  refused := false;
  hit := false;
  unit_taken := false;
  wt_taken := false;
  at_taken := false;
  prt_taken := false;
  load_queued := false;
  store_queued := false;
  held_taken := false;
  table_full := false;
  table_filled := false;
  if TABLE_WAITS_ENTRY then table_res := RES_PRT; else table_res := RES_MSHR; end;
  matched := hold[w].valid & hold[w].op = i;

  cover "request refused behind an older refusal" i != warp[w].oldest;
  if ORDER_CHECK & i != warp[w].oldest then
    refused := true;
    res := RES_BEHIND;
  else
    switch k
    case LD:
      l := warp[w].ops[i].line;
      if cache[l].valid then
        assert !cache[l].bad "hit on a line installed from an errored read";
        hit := true;
      elsif line_queued(l) then
        load_queued := true;
        refused := true;
        res := RES_MSHR;
      elsif line_has_fresh_mshr(l) then
        if prt_free() then
          prt_taken := true;
          snapshot(w, i);
          add_prt(w, i, l);
        else
          refused := true;
          res := table_res;
        end;
      elsif MERGE_INTO_SLOT & line_fresh_fill(l) then
        if prt_free() then
          cover "merge into a filled slot" true;
          prt_taken := true;
          snapshot(w, i);
          add_prt(w, i, l);
        else
          refused := true;
          res := table_res;
        end;
      elsif !prt_free() then
        table_full := true;
        table_filled := prt_all_filled();
        refused := true;
        res := table_res;
      else
        -- A new MSHR or queue slot leaves the reserved units to the replays that hold them.
        room := units();
        if matched & hold[w].res = RES_MSHR then
          assert room > 0 "held unit taken by another request";
          held_taken := true;
        end;
        blocked := HOLD_UNITS & !(matched & hold[w].res = RES_MSHR)
                   & room <= holds_of() + freed[RES_MSHR];
        cover "miss refused for a held unit" LINES < 3 | MSHRS > 1 | blocked & room > 0;
        placed := false;
        if !blocked & !queue[0].valid & free_slots() > 0 then
          for m: mshr_t do
            if !placed & !mshr[m].valid then
              cover "MSHR allocated while a slot of its last line answers"
                exists s: slot_t do slot[s].valid & slot[s].filled end;
              take_slot(m, l, false);
              mshr[m].valid := true;
              mshr[m].line := l;
              mshr[m].ar_sent := false;
              mshr[m].fence_wait := false;
              mshr[m].stale := false;
              mshr[m].behind := false;
              placed := true;
            end;
          end;
        end;
        if !blocked then
          for q: queue_t do
            if !placed & !queue[q].valid then
              cover "miss queued for want of a slot"
                LINES < 3 & ERRORS = 0 | free_mshrs() > 0 & free_slots() = 0;
              queue[q].valid := true;
              queue[q].line := l;
              queue[q].fence_wait := false;
              placed := true;
            end;
          end;
        end;
        if placed then
          unit_taken := true;
          prt_taken := true;
          cover "miss queued" line_queued(l);
          cover "miss beside a stale MSHR of its line"
            exists m: mshr_t do mshr[m].valid & mshr[m].stale & mshr[m].line = l end;
          cover "second MSHR for a line" MSHRS < 2 | !line_queued(l)
            & exists m: mshr_t do mshr[m].valid & mshr[m].stale & mshr[m].line = l end;
          cover "AR held behind a write or atomic" line_has_mshr(l) & line_writes(l);
          snapshot(w, i);
          add_prt(w, i, l);
        else
          refused := true;
          res := RES_MSHR;
        end;
      end;

    case ST:
      l := warp[w].ops[i].line;
      if REFUSE_STORE_ON_MISS & (line_has_mshr(l) | line_queued(l)) then
        store_queued := line_queued(l);
        refused := true;
        res := RES_ORDER;
      elsif (REFUSE_WRITE_ON_SLOT & line_filling(l))
            | (REFUSE_WRITE_ON_INSTALLED & line_answering(l)) then
        cover "store refused for an installed slot that owes answers" !line_filling(l);
        refused := true;
        res := RES_ORDER;
      elsif wtrack[WTRACK - 1].valid then
        cover "store refused for the write tracker" true;
        refused := true;
        res := RES_WTRACK;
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
        wt_taken := true;
        warp[w].wpend[l] := warp[w].wpend[l] + 1;
      end;

    case AMO, AMO_AQ:
      l := warp[w].ops[i].line;
      -- A fresh atomic leaves the reserved queue entries to the replays that hold them.
      if matched & hold[w].res = RES_PORT then
        assert free_atomq() > 0 "held atomic queue entry taken by another request";
      end;
      blocked := HOLD_PORT & !(matched & hold[w].res = RES_PORT)
                 & free_atomq() <= port_holds() + freed[RES_PORT];
      if REFUSE_ATOMIC_ON_MISS & (line_has_mshr(l) | line_queued(l)) then
        cover "atomic refused behind a miss" true;
        refused := true;
        res := RES_ORDER;
      elsif (REFUSE_WRITE_ON_SLOT & line_filling(l))
            | (REFUSE_WRITE_ON_INSTALLED & line_answering(l)) then
        cover "atomic refused for a slot" true;
        refused := true;
        res := RES_ORDER;
      elsif atomq[ATOMQ - 1].valid | blocked then
        cover "atomic refused for the atomic queue" true;
        cover "atomic refused for a held queue entry"
          TOTAL < 4 | blocked & !atomq[ATOMQ - 1].valid;
        refused := true;
        res := RES_PORT;
      else
        cover "held replay takes its queue entry" matched & hold[w].res = RES_PORT;
        at_taken := true;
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
      end;

    case FENCE:
      assert !in_flight(w, ST) & !in_flight(w, AMO) & !in_flight(w, AMO_AQ)
        "FENCE reached the L1D with writes of its warp in flight";
      queue_fence(w, i);
    end;
  end;

  -- OUTCOME
  -- Two MSHRs and two lines never queue a miss or run out of units, and three instructions
  -- never fill the pending-request table.
  cover "load refused behind a queued miss of its line" LINES <= MSHRS | load_queued;
  cover "store refused behind a queued miss" LINES <= MSHRS | store_queued;
  cover "held replay takes its unit" LINES <= MSHRS | TOTAL <= PRT | held_taken;
  cover "refused for the pending-request table" TOTAL <= PRT | table_full;
  cover "refused for a table of filled requests" TOTAL <= PRT | table_filled;
  if refused then
    report[w][i].valid := true;
    report[w][i].res := res;
    -- The LSU records the warp as the youngest waiter on the resource.
    if res != RES_BEHIND then
      assert !exists x: rank_t do x < waiters & waitq[x] = w end "two waiters of one warp";
      waitq[waiters] := w;
      waiters := waiters + 1;
      wait_res[w] := res;
      wait_op[w] := i;
    end;
  else
    for j: op_t do
      if j < i then
        assert accepted(w, j) "accepted while an older instruction of its warp is unaccepted";
      end;
    end;
    if hit then
      snapshot(w, i);
      capture(w, i, cache[l].data);
    end;
    warp[w].ops[i].st := OP_ACCEPTED;
    undefine warp[w].ops[i].at;
    warp[w].oldest := warp[w].oldest + 1;
    if hit then
      retire(w, i);
    end;
  end;

  -- A hold ends when its request is decided, whatever the outcome. A replay that takes no
  -- entry of the resource it was woken for passes the wake to the next waiter.
  if matched then
    took := !refused
            & ((hold[w].res = RES_MSHR & unit_taken) | (hold[w].res = RES_PRT & prt_taken)
               | (hold[w].res = RES_WTRACK & wt_taken) | (hold[w].res = RES_PORT & at_taken));
    cover "woken replay refused again" refused;
    cover "woken replay takes no entry of its resource" !refused & !took;
    if PASS_UNUSED_WAKE & !took then
      give_back(hold[w].res);
    end;
    end_hold(w);
  end;
end;

-- SCHEDULER ISSUE
function can_issue(w: warp_t): boolean;
begin
  return !warp[w].abort & warp[w].next < OPS & issued_total() < TOTAL
       & unaccepted(w) < INFLIGHT & !has_entry(w) & !pending(w, FENCE);
end;

procedure issue_op(w: warp_t; k: kind_t);
begin
  alias o: warp[w].ops[warp[w].next] do
    o.st := OP_ISSUED;
    o.at := AT_COLLECT;
    o.kind := k;
  end;
  warp[w].next := warp[w].next + 1;
end;

ruleset w: warp_t; k: kind_t; l: line_t do
  -- An atomic may issue behind an aq atomic of its warp, whose fence is then queued.
  rule "issue"
    can_issue(w) & k != FENCE
    & ((k = LD | k = ST) -> !pending(w, AMO) & !pending(w, AMO_AQ))
    & (is_atomic(k) -> unaccepted(w) = 0 & !in_flight(w, ST) & !in_flight(w, LD))
  ==>
  begin
    warp[w].ops[warp[w].next].line := l;
    issue_op(w, k);
  end;
end;

ruleset w: warp_t do
  rule "issue FENCE"
    can_issue(w) & warp_empty(w)
  ==>
  begin
    issue_op(w, FENCE);
  end;

  -- The staging register passes a warp's collected instructions oldest first. The choice
  -- between warps is free.
  rule "LSU takes a request"
    collected(w) < OPS
  ==>
  var i: op_t;
  begin
    i := collected(w);
    cover "second instruction of a warp sent before the first is accepted"
      exists j: op_t do j < i & warp[w].ops[j].st = OP_ISSUED end;
    warp[w].ops[i].at := AT_LSU;
    lsu_request(w, i);
  end;

  -- The abort rises while the warp has an unaccepted instruction and stays high.
  rule "abort"
    abort_left > 0 & !warp[w].abort & unaccepted(w) > 0
  ==>
  begin
    warp[w].abort := true;
    abort_left := abort_left - 1;
  end;

  rule "abort drops replay entries"
    warp[w].abort & has_entry(w)
  ==>
  begin
    for i: op_t do
      if is_entry(w, i) then
        drop(w, i);
        lsu_drop(w, i);
      end;
    end;
  end;

  -- wake[l] comes with its refusal or after it.
  rule "scheduler takes wake"
    wake_sig[w]
    & !exists i: op_t do report[w][i].valid & report[w][i].res != RES_BEHIND end
  ==>
  begin
    wake_sig[w] := false;
    if !warp[w].abort then
      assert exists i: op_t do warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WAIT end
        "wake for a warp with no waiting entry";
      for i: op_t do
        if warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WAIT then
          warp[w].ops[i].at := AT_WOKEN;
        end;
      end;
    end;
  end;
end;

ruleset w: warp_t; i: op_t do
  rule "scheduler takes refusal"
    report[w][i].valid
  ==>
  var res: res_t;
  begin
    res := report[w][i].res;
    report[w][i].valid := false;
    undefine report[w][i].res;
    assert warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_LSU
      "refusal for an instruction that the scheduler has not sent";
    if warp[w].abort then
      drop(w, i);
      lsu_drop(w, i);
    elsif res = RES_BEHIND then
      if !BEHIND_WAITS_OLDEST | i = warp[w].oldest then
        cover "behind refusal woken at its arrival" true;
        warp[w].ops[i].at := AT_WOKEN;
      else
        warp[w].ops[i].at := AT_BEHIND;
      end;
    elsif wake_sig[w] then
      cover "refusal woken at its arrival" true;
      wake_sig[w] := false;
      warp[w].ops[i].at := AT_WOKEN;
    else
      warp[w].ops[i].at := AT_WAIT;
    end;
  end;

  rule "scheduler wakes a behind entry"
    warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_BEHIND & i = warp[w].oldest
    & !warp[w].abort
  ==>
  begin
    warp[w].ops[i].at := AT_WOKEN;
  end;

  -- A woken entry replays into a collector unit with priority over issue.
  rule "replay"
    warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WOKEN & !warp[w].abort
  ==>
  begin
    for j: op_t do
      if j < i then
        assert !(warp[w].ops[j].st = OP_ISSUED & (report[w][j].valid | is_entry(w, j)))
          "replay entry left ahead of an older one";
      end;
    end;
    warp[w].ops[i].at := AT_COLLECT;
  end;
end;

-- LSU WAKE-UP
-- The counts of frees and of wakes given back wake the oldest waiters of their resource, and
-- every order waiter on an MSHR free. A woken MSHR waiter holds a unit until its replay is
-- decided. The counts not used free their units.
rule "LSU wakes waiters"
  exists v: res_t do freed[v] > 0 end
==>
var seen: array[res_t] of 0..WARPS;
var woken: array[warp_t] of boolean;
var u: warp_t;
var v: res_t;
begin
  for x: res_t do seen[x] := 0; end;
  for x: warp_t do woken[x] := false; end;
  for x: rank_t do
    if x < waiters then
      u := waitq[x];
      v := wait_res[u];
      if (ORDER_WAKES_ALL & v = RES_ORDER & freed[RES_ORDER] > 0) | seen[v] < freed[v] then
        assert !wake_sig[u] "two wakes on their way to one warp";
        cover "waiter on the pending-request table woken"
          !TABLE_WAITS_ENTRY | TOTAL <= PRT | v = RES_PRT;
        woken[u] := true;
        wake_sig[u] := true;
        if !(ORDER_WAKES_ALL & v = RES_ORDER) then
          hold[u].valid := true;
          hold[u].op := wait_op[u];
          hold[u].res := v;
        end;
      end;
      seen[v] := seen[v] + 1;
    end;
  end;
  for x: warp_t do
    if woken[x] then remove_waiter(x); end;
  end;
  for x: res_t do freed[x] := 0; end;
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
    r[m].err := false;
    r[m].data := mem[ar[m].line];
    ar[m].valid := false;
    undefine ar[m].line;
  end;

  -- R data of different IDs come back in any order; the model gives the last beat only.
  -- The MSHR frees and its slot takes the data and the requests.
  rule "R last beat"
    r[m].valid
  ==>
  var x: slot_t;
  var before: unit_t;
  begin
    assert mshr[m].valid & mshr[m].ar_sent "R data for an MSHR that has no read out";
    before := units();
    x := mshr[m].slot;
    assert slot[x].valid & !slot[x].filled "MSHR without its fill slot";
    cover "stale MSHR answers a request" mshr[m].stale & exists p: prt_t do
      prt[p].valid & prt[p].linked & prt[p].mshr = m end;
    slot[x].filled := true;
    slot[x].stale := mshr[m].stale;
    slot[x].err := r[m].err;
    slot[x].data := r[m].data;
    slot[x].behind := mshr[m].behind;
    r[m].valid := false;
    undefine r[m].data;
    undefine r[m].err;
    for p: prt_t do
      if prt[p].valid & prt[p].linked & prt[p].mshr = m then
        prt[p].filled := true;
        prt[p].slot := x;
        prt[p].linked := false;
        undefine prt[p].mshr;
      end;
    end;

    free_mshr(m);
    queue_moves();
    freed[RES_MSHR] := freed[RES_MSHR] + units() - before;
    if !ORDER_WAKES_ON_SLOT then give_back(RES_ORDER); end;
  end;

end;

-- An errored read returns a value that is never the line's.
ruleset m: mshr_t do
  rule "L2 reads line with an error"
    ar[m].valid & errors_left > 0
  ==>
  begin
    r[m].valid := true;
    r[m].err := true;
    r[m].data := 0;
    errors_left := errors_left - 1;
    ar[m].valid := false;
    undefine ar[m].line;
  end;
end;

-- FILL SLOTS
ruleset x: slot_t do
  -- The install takes any time after the last beat. A stale or errored slot installs nothing.
  rule "slot installs"
    slot[x].valid & slot[x].filled & !slot[x].installed
  ==>
  var before: unit_t;
  begin
    before := units();
    slot[x].installed := true;
    cover "errored line not installed" ERRORS = 0 | slot[x].err;
    if !slot[x].stale & !(SKIP_ERROR_INSTALL & slot[x].err) then
      assert !slot[x].behind "data read before an invalidation installed";
      cache[slot[x].line].valid := true;
      cache[slot[x].line].data := slot[x].data;
      cache[slot[x].line].bad := slot[x].err;
    end;
    free_slot_if_done(x);
    freed[RES_MSHR] := freed[RES_MSHR] + units() - before;
  end;
end;

-- The fill buffer writes one request back at a time, so a request may stay long after its
-- MSHR has freed. The row read that serves the install serves the answers too, so no answer
-- comes before the install.
ruleset p: prt_t do
  rule "fill buffer answers"
    prt[p].valid & prt[p].filled & slot[prt[p].slot].installed
  ==>
  var x: slot_t;
  var before: unit_t;
  begin
    before := units();
    x := prt[p].slot;
    if !slot[prt[p].slot].err then
      capture(prt[p].warp, prt[p].op, slot[prt[p].slot].data);
    end;
    retire(prt[p].warp, prt[p].op);
    prt[p].valid := false;
    undefine prt[p].warp;
    undefine prt[p].op;
    undefine prt[p].line;
    undefine prt[p].linked;
    undefine prt[p].mshr;
    undefine prt[p].filled;
    undefine prt[p].slot;
    if TABLE_WAITS_ENTRY then give_back(RES_PRT); end;
    free_slot_if_done(x);
    freed[RES_MSHR] := freed[RES_MSHR] + units() - before;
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
  give_back(RES_WTRACK);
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
  give_back(RES_PORT);

  if aq then
    queue_fence(w, i);
  else
    retire(w, i);
  end;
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
  cover "fence waits for a filled slot" exists x: slot_t do slot[x].valid & slot[x].filled end;
  fence_busy := true;
  for x: slot_t do
    if slot[x].valid then slot[x].fence_wait := true; end;
  end;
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
  & (forall x: slot_t do !(FENCE_WAITS_SLOTS & slot[x].valid & slot[x].fence_wait) end)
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
  for x: slot_t do
    if slot[x].valid & slot[x].filled & !slot[x].installed then
      cover "filled slot not installed at an invalidation" true;
      if STALE_SLOT_ON_INVALIDATE then slot[x].stale := true; end;
      if slot[x].data < mem[slot[x].line] then slot[x].behind := true; end;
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

-- The end state alternates so that neither stuck nor stuttering detection takes it for a
-- deadlock.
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
    cache[l].valid -> !line_has_fresh_mshr(l) & !line_queued(l) & !line_fresh_fill(l)
  end;

-- A filled slot that has not installed takes the line's merges, as a fresh MSHR does. A stale
-- or errored slot takes none, so a new miss may open beside it.
invariant "a fresh slot before its install is the line's only fresh miss"
  forall l: line_t do
    line_fresh_fill(l) -> !line_has_fresh_mshr(l) & !line_queued(l)
  end
  & forall x: slot_t do forall y: slot_t do
    (x != y & slot[x].valid & slot[x].filled & !slot[x].installed & !slot[x].stale
     & !slot[x].err & slot[y].valid & slot[y].filled & !slot[y].installed
     & !slot[y].stale & !slot[y].err)
    -> slot[x].line != slot[y].line
  end end;

invariant "every open MSHR has its own empty slot"
  forall m: mshr_t do
    mshr[m].valid
    -> slot[mshr[m].slot].valid & !slot[mshr[m].slot].filled
       & slot[mshr[m].slot].line = mshr[m].line
       & forall n: mshr_t do (n != m & mshr[n].valid) -> mshr[n].slot != mshr[m].slot end
  end
  & forall x: slot_t do
    (slot[x].valid & !slot[x].filled) -> exists m: mshr_t do mshr[m].valid & mshr[m].slot = x end
  end;

invariant "no fresh slot holds data older than an invalidation"
  forall x: slot_t do
    (slot[x].valid & slot[x].filled & !slot[x].installed & !slot[x].stale) -> !slot[x].behind
  end;

-- A load merges only into a fresh MSHR, and only a fresh MSHR installs, so this and the
-- assertion at the install keep data read before an invalidation from every request accepted
-- after it.
invariant "no fresh MSHR holds data older than an invalidation"
  forall m: mshr_t do
    (mshr[m].valid & !mshr[m].stale) -> !mshr[m].behind
  end;

invariant "pending requests wait on the miss of their own line until filled"
  forall p: prt_t do
    (prt[p].valid & !prt[p].filled)
    -> (prt[p].linked & mshr[prt[p].mshr].valid & mshr[prt[p].mshr].line = prt[p].line)
       | (!prt[p].linked & line_queued(prt[p].line))
  end
  & forall p: prt_t do
    (prt[p].valid & prt[p].filled)
    -> slot[prt[p].slot].valid & slot[prt[p].slot].filled & slot[prt[p].slot].line = prt[p].line
  end;

-- The fence that marks an MSHR stale has waited for the older stale MSHRs, so the L1D keeps
-- one stale MSHR index per held AR.
invariant "at most one stale MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    (m != n & mshr[m].valid & mshr[m].stale & mshr[n].valid & mshr[n].stale)
    -> mshr[m].line != mshr[n].line
  end end;

-- ORDER AND REPLAY
invariant "no instruction is accepted while an older one of its warp is unaccepted"
  forall w: warp_t do forall i: op_t do forall j: op_t do
    (i < j & accepted(w, j)) -> accepted(w, i)
  end end end;

invariant "a warp's acceptances follow its issue sequence"
  forall w: warp_t do forall i: op_t do
    accepted(w, i) = (i < warp[w].oldest)
  end end;

invariant "only the oldest unaccepted instruction waits on an L1D resource"
  forall w: warp_t do forall i: op_t do
    ((warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WAIT)
     | (report[w][i].valid & report[w][i].res != RES_BEHIND))
    -> i = warp[w].oldest
  end end;

invariant "a warp has at most one woken entry"
  forall w: warp_t do forall i: op_t do forall j: op_t do
    (i != j & warp[w].ops[i].st = OP_ISSUED & warp[w].ops[j].st = OP_ISSUED)
    -> !(warp[w].ops[i].at = AT_WOKEN & warp[w].ops[j].at = AT_WOKEN)
  end end end;

invariant "every waiter record is for a waiting instruction"
  forall x: rank_t do
    x < waiters
    -> warp[waitq[x]].ops[wait_op[waitq[x]]].st = OP_ISSUED
       & (report[waitq[x]][wait_op[waitq[x]]].valid
          | warp[waitq[x]].ops[wait_op[waitq[x]]].at = AT_WAIT)
  end;

-- An aborting warp's entries are dropped, so they need no wake.
invariant "every waiting entry has a waiter record or a wake on its way"
  forall w: warp_t do forall i: op_t do
    (warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WAIT & !warp[w].abort)
    -> wake_sig[w] | exists x: rank_t do x < waiters & waitq[x] = w end
  end end;

-- HELD UNITS
invariant "every hold belongs to its warp's replay"
  forall w: warp_t do
    hold[w].valid
    -> hold[w].op = warp[w].oldest
       & warp[w].ops[hold[w].op].st = OP_ISSUED
       & (warp[w].ops[hold[w].op].at != AT_WAIT | wake_sig[w] | warp[w].abort)
       & warp[w].ops[hold[w].op].at != AT_BEHIND
  end;

invariant "reserved units never exceed the free units"
  holds_of() + freed[RES_MSHR] <= units();

invariant "held and reported queue entries are free"
  !HOLD_PORT | port_holds() + freed[RES_PORT] <= free_atomq();

-- Some covers hold trivially at sizes where the case cannot arise.
cover "refused with every MSHR and queue entry busy"
  LINES <= MSHRS + QUEUE
  | exists w: warp_t do exists i: op_t do
      report[w][i].valid & report[w][i].res = RES_MSHR
      & (forall m: mshr_t do mshr[m].valid end) & (forall q: queue_t do queue[q].valid end)
    end end;

cover "two refills in flight"
  MSHRS < 2
  | exists m: mshr_t do exists n: mshr_t do
      m != n & mshr[m].valid & mshr[m].ar_sent & mshr[n].valid & mshr[n].ar_sent
    end end;

cover "stale MSHR with data older than its invalidation"
  exists m: mshr_t do mshr[m].valid & mshr[m].behind end;

cover "AR held behind a stale MSHR of its line"
  MSHRS < 2
  | exists m: mshr_t do mshr[m].valid & !mshr[m].ar_sent & behind_stale(m) end;

cover "two instructions of one warp unaccepted"
  exists w: warp_t do unaccepted(w) = 2 end;

cover "behind entry waiting"
  exists w: warp_t do exists i: op_t do
    warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_BEHIND
  end end;

-- The abort covers are states from which the drop must follow, so that a run without aborts
-- can pass them trivially.
cover "abort with a replay entry"
  ABORTS = 0 | exists w: warp_t do warp[w].abort & has_entry(w) end;

cover "abort with a refusal on its way"
  ABORTS = 0 | exists w: warp_t do exists i: op_t do warp[w].abort & report[w][i].valid end end;

cover "abort with a woken entry"
  ABORTS = 0 | exists w: warp_t do warp[w].abort & hold[w].valid end;

cover "abort with a wake on its way"
  ABORTS = 0 | exists w: warp_t do warp[w].abort & wake_sig[w] end;

cover "younger instruction left behind a dropped one"
  ABORTS = 0 | exists w: warp_t do exists i: op_t do exists j: op_t do
    j < i & warp[w].ops[j].st = OP_DROPPED & warp[w].ops[i].st = OP_ISSUED
  end end end;
