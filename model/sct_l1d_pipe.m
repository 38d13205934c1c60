const
  WARPS: 2;       -- one thread each, one partition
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
  HOLDS: WTRACK + ATOMQ;

  -- SAME-CYCLE RULES
  -- Every switch is true in the design. Turning one off removes that rule. QUEUE_FIRST needs
  -- three lines to fail, and FENCE_DONE_AFTER_FREE no longer fails, because the invalidation
  -- also removes a line installed in its cycle.
  FORWARD_TO_DECIDE: true;     -- decide sees the tables as the previous cycle left them
  MERGE_ON_FREE: true;         -- a merge in the cycle its MSHR frees takes that fill
  QUEUE_FIRST: true;           -- the queue head takes any free MSHR before a new miss does
  HOLD_SKIPS_ACKED: true;      -- an AR hold count leaves out writes answered in its cycle
  REFUSAL_JOINS_WAKE: true;    -- a refusal takes part in the wake-up of its decision cycle
  ORDER_WAKES_ALL: true;       -- a free wakes every order waiter, not only the oldest
  FENCE_DONE_AFTER_FREE: true; -- a fence completes after the cycle its last MSHR frees
  STALE_ON_INVALIDATE: true;   -- MSHRs open at an invalidation install nothing, take no merges
  HOLD_AR_FOR_STALE: true;     -- an AR waits while a stale MSHR of its line lacks data

  -- ORDER AND REPLAY RULES
  -- Without PASS_UNUSED_WAKE an abort can lose a wake and leave a waiter of another warp asleep.
  ORDER_CHECK: true;           -- a request goes to the L1D only as its warp's oldest unaccepted
  BEHIND_WAITS_OLDEST: true;   -- a WAIT_BEHIND entry waits until its number is the oldest
  HOLD_UNITS: true;            -- a woken MSHR waiter holds an allocation unit for its replay
  HOLD_PORT: true;             -- a woken port waiter holds an atomic queue entry for its replay
  DROP_ENDS_WAIT: true;        -- a drop clears the warp's waiter record before that cycle's wake
  PASS_UNUSED_WAKE: true;      -- a wake its replay did not use goes to the next waiter

  -- FILL SLOT RULES
  -- The checker passes without REFUSE_WRITE_ON_INSTALLED and FENCE_WAITS_SLOTS. The design
  -- keeps both.
  MERGE_INTO_SLOT: true;       -- a load merges into a filled slot until the slot installs
  REFUSE_WRITE_ON_SLOT: true;  -- a store or atomic to a line with an uninstalled slot is refused
  REFUSE_WRITE_ON_INSTALLED: true; -- and while an installed slot still owes answers
  ORDER_WAKES_ON_SLOT: true;   -- order waiters are woken by slot frees, not MSHR frees
  FENCE_WAITS_SLOTS: true;     -- a fence waits for the slots present at its start
  STALE_SLOT_ON_INVALIDATE: true; -- a filled slot not yet installed at an invalidation is stale
  SKIP_ERROR_INSTALL: true;    -- an errored line is never installed
  UNITS_COUNT_SLOTS: true;     -- a unit needs a free MSHR and a free slot
  LOAD_NEEDS_TAG: true;        -- a load enters only with a free line tag
  ORDER_HOLD: true;            -- a store or atomic refused for order holds its line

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
  hold_t: 0..HOLDS;

  kind_t: enum { LD, ST, AMO, AMO_AQ, FENCE };
  res_t: enum { RES_MSHR, RES_WTRACK, RES_ORDER, RES_PORT, RES_BEHIND };
  op_state_t: enum { OP_NONE, OP_ISSUED, OP_ACCEPTED, OP_DONE, OP_DROPPED };

  -- where an issued, unaccepted instruction is
  at_t: enum {
    AT_COLLECT,              -- in a collector unit, after issue or replay
    AT_PIPE,                 -- in the tag or decide stage
    AT_REFUSED,              -- refusal on its way to the scheduler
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
    got: boolean;
    floor: ver_t;
    pend: count_t;
    ceil: ver_t;
  end;

  warp_rec: record
    next: count_t;           -- number of the next issue
    oldest: count_t;         -- oldest unaccepted number, in the LSU and the scheduler
    abort: boolean;
    floor: array[line_t] of ver_t;
    wpend: array[line_t] of count_t;
    ops: array[op_t] of op_rec;
  end;

  report_rec: record
    valid: boolean;
    warp: warp_t;
    op: op_t;
    res: res_t;
  end;

  -- a woken waiter until its replay is decided, holding a unit on RES_MSHR and an atomic
  -- queue entry on RES_PORT
  hold_rec: record
    valid: boolean;
    op: op_t;
    res: res_t;
  end;

  lookup_rec: record
    hit: boolean;
    busy: boolean;           -- the line has an MSHR, stale or not
    mshr_hit: boolean;       -- the line has a fresh MSHR, which takes merges
    mshr: mshr_t;
    slot_hit: boolean;       -- the line has a filled slot that has not installed
    slot: slot_t;
    filling: boolean;        -- the line has a slot that has not installed
    answering: boolean;      -- the line has an installed slot that still owes answers
    queued: boolean;
    holds: hold_t;
  end;

  decide_rec: record
    valid: boolean;
    warp: warp_t;
    op: op_t;
    found: lookup_rec;       -- tag-stage results
  end;

  line_rec: record
    valid: boolean;
    data: ver_t;
    bad: boolean;            -- checker: installed from an errored read
  end;

  mshr_rec: record
    valid: boolean;
    line: line_t;
    hold: hold_t;            -- writes and atomics to the line still unanswered
    ar_sent: boolean;
    fence_wait: boolean;     -- present when the running fence started
    stale: boolean;          -- open at the end of the last invalidation cycle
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
    done: boolean;
    fence_wait: boolean;
  end;

  atomq_rec: record
    valid: boolean;
    warp: warp_t;
    op: op_t;
    line: line_t;
    aq: boolean;
    done: boolean;
    ver: ver_t;              -- version it wrote
    fence_wait: boolean;
  end;

  -- a FENCE instruction or the fence of an aq atomic
  fq_rec: record
    warp: warp_t;
    op: op_t;
  end;

  -- The line of a store or atomic refused for order, from the refusal to its acceptance or
  -- drop. pre and queued are the checker's: the line's slots and queued miss at the refusal.
  ohold_rec: record
    valid: boolean;
    op: op_t;
    line: line_t;
    pre: array[slot_t] of boolean;
    queued: boolean;
  end;

  ohold_tab: array[warp_t] of ohold_rec;
  cache_tab: array[line_t] of line_rec;
  hold_tab: array[warp_t] of hold_rec;
  mshr_tab: array[mshr_t] of mshr_rec;
  slot_tab: array[slot_t] of slot_rec;
  queue_tab: array[queue_t] of queue_rec;
  prt_tab: array[prt_t] of prt_rec;
  wtrack_tab: array[wtrack_t] of wtrack_rec;
  atomq_tab: array[atomq_t] of atomq_rec;

  last_free_rec: record
    valid: boolean;
    mshr: mshr_t;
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
  report: report_rec;                    -- refusal, seen the next cycle
  abort_left: 0..ABORTS;

  -- LSU WAKE-UP
  waitq: array[rank_t] of warp_t;        -- waiters on L1D resources, oldest first
  waiters: 0..WARPS;
  wait_res: array[warp_t] of res_t;
  wait_op: array[warp_t] of op_t;
  wake_sig: array[warp_t] of boolean;    -- wake[l], seen the next cycle
  hold: hold_tab;
  wake_count: array[res_t] of 0..3;      -- frees of the previous cycle
  ohold: ohold_tab;                      -- line holds of the L1D

  -- L1D
  decide: decide_rec;                    -- request between tag and decide stages
  cache: cache_tab;
  mshr: mshr_tab;
  slot: slot_tab;
  queue: queue_tab;
  prt: prt_tab;
  wtrack: wtrack_tab;
  bcount: 0..WTRACK;
  atomq: atomq_tab;
  rspcount: 0..ATOMQ;
  last_free: last_free_rec;

  -- FENCES
  -- The LSU queues fences in order and the L1D runs one at a time.
  fq: array[fq_t] of fq_rec;
  fq_count: 0..FENCEQ;
  fence_busy: boolean;                   -- the queue head has started in the L1D

  -- AXI READ CHANNELS AND MEMORY
  ar: array[mshr_t] of ar_rec;
  r: array[mshr_t] of r_rec;
  mem: array[line_t] of ver_t;
  acked: array[line_t] of ver_t;      -- newest atomic result answered to the core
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

-- issued or accepted, and not retired
function pending(w: warp_t; k: kind_t): boolean;
begin
  return exists i: op_t do
    (warp[w].ops[i].st = OP_ISSUED | warp[w].ops[i].st = OP_ACCEPTED) & warp[w].ops[i].kind = k
  end;
end;

function warp_empty(w: warp_t): boolean;
begin
  return forall i: op_t do
    warp[w].ops[i].st != OP_ISSUED & warp[w].ops[i].st != OP_ACCEPTED
  end;
end;

function unaccepted(w: warp_t): 0..OPS;
var n: 0..OPS;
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

-- first instruction of the warp in a collector unit, or OPS if none
function collected(w: warp_t): count_t;
var n: count_t;
begin
  n := OPS;
  for i: op_t do
    if n = OPS & warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_COLLECT then n := i; end;
  end;
  return n;
end;

-- allocation units of WAIT_MSHR
function free_slots(ss: slot_tab): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: slot_t do
    if !ss[s].valid then n := n + 1; end;
  end;
  return n;
end;

-- A unit is a free MSHR with a free slot while the queue is empty, or a free queue slot.
function units(ms: mshr_tab; qs: queue_tab; ss: slot_tab): unit_t;
var n: unit_t;
begin
  n := 0;
  if !qs[0].valid then
    for x: mshr_t do
      if !ms[x].valid then n := n + 1; end;
    end;
    if UNITS_COUNT_SLOTS & free_slots(ss) < n then n := free_slots(ss); end;
  end;
  for q: queue_t do
    if !qs[q].valid then n := n + 1; end;
  end;
  return n;
end;

function holds_of(hs: hold_tab): 0..WARPS;
var n: 0..WARPS;
begin
  n := 0;
  for u: warp_t do
    if hs[u].valid & hs[u].res = RES_MSHR then n := n + 1; end;
  end;
  return n;
end;

function port_holds(hs: hold_tab): 0..WARPS;
var n: 0..WARPS;
begin
  n := 0;
  for u: warp_t do
    if hs[u].valid & hs[u].res = RES_PORT then n := n + 1; end;
  end;
  return n;
end;

function free_atomq(as: atomq_tab): 0..ATOMQ;
var n: 0..ATOMQ;
begin
  n := 0;
  for a: atomq_t do
    if !as[a].valid then n := n + 1; end;
  end;
  return n;
end;

function issue_over(w: warp_t): boolean;
begin
  return warp[w].abort | warp[w].next = OPS | issued_total() = TOTAL;
end;

function line_has_fresh_mshr(l: line_t): boolean;
begin
  return exists m: mshr_t do mshr[m].valid & !mshr[m].stale & mshr[m].line = l end;
end;

function line_fresh_fill(l: line_t): boolean;
begin
  return exists s: slot_t do
    slot[s].valid & slot[s].filled & !slot[s].installed & !slot[s].stale & !slot[s].err
    & slot[s].line = l
  end;
end;

function line_held(os: ohold_tab; l: line_t): boolean;
begin
  return exists u: warp_t do os[u].valid & os[u].line = l end;
end;

function line_queued(l: line_t): boolean;
begin
  return exists q: queue_t do queue[q].valid & queue[q].line = l end;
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
            issue_over(w) & warp_empty(w) & !wake_sig[w] & !hold[w].valid & !ohold[w].valid
          end)
       & !report.valid
       & waiters = 0
       & (forall res: res_t do wake_count[res] = 0 end)
       & !decide.valid
       & (forall m: mshr_t do !mshr[m].valid end)
       & (forall s: slot_t do !slot[s].valid end)
       & (forall q: queue_t do !queue[q].valid end)
       & (forall p: prt_t do !prt[p].valid end)
       & (forall t: wtrack_t do !wtrack[t].valid end)
       & (forall a: atomq_t do !atomq[a].valid end)
       & fq_count = 0;
end;

-- Line compares against the tables as they stood at the start of a cycle.
procedure look_up(l: line_t; c: cache_tab; ms: mshr_tab; ss: slot_tab; qs: queue_tab;
                  ws: wtrack_tab; as: atomq_tab; var found: lookup_rec);
var n: hold_t;
begin
  found.hit := c[l].valid;
  found.busy := exists m: mshr_t do ms[m].valid & ms[m].line = l end;
  found.mshr_hit := false;
  undefine found.mshr;
  for m: mshr_t do
    if ms[m].valid & !ms[m].stale & ms[m].line = l then
      found.mshr_hit := true;
      found.mshr := m;
    end;
  end;
  found.slot_hit := false;
  undefine found.slot;
  for s: slot_t do
    if ss[s].valid & ss[s].filled & !ss[s].installed & !ss[s].stale & !ss[s].err
       & ss[s].line = l then
      found.slot_hit := true;
      found.slot := s;
    end;
  end;
  found.filling := exists s: slot_t do ss[s].valid & !ss[s].installed & ss[s].line = l end;
  found.answering := exists s: slot_t do ss[s].valid & ss[s].installed & ss[s].line = l end;
  found.queued := exists q: queue_t do qs[q].valid & qs[q].line = l end;
  n := 0;
  for t: wtrack_t do
    if ws[t].valid & ws[t].line = l then n := n + 1; end;
  end;
  for a: atomq_t do
    if as[a].valid & as[a].line = l then n := n + 1; end;
  end;
  found.holds := n;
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

-- L1D TABLES
procedure clear_mshr(m: mshr_t);
begin
  mshr[m].valid := false;
  undefine mshr[m].line;
  undefine mshr[m].hold;
  undefine mshr[m].ar_sent;
  undefine mshr[m].fence_wait;
  undefine mshr[m].stale;
  undefine mshr[m].behind;
  undefine mshr[m].slot;
end;

procedure clear_ohold(u: warp_t);
begin
  ohold[u].valid := false;
  undefine ohold[u].op;
  undefine ohold[u].line;
  undefine ohold[u].pre;
  undefine ohold[u].queued;
end;

procedure clear_slot(s: slot_t);
begin
  for u: warp_t do
    if ohold[u].valid then ohold[u].pre[s] := false; end;
  end;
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

procedure clear_prt(p: prt_t);
begin
  prt[p].valid := false;
  undefine prt[p].warp;
  undefine prt[p].op;
  undefine prt[p].line;
  undefine prt[p].linked;
  undefine prt[p].mshr;
  undefine prt[p].filled;
  undefine prt[p].slot;
end;

procedure add_prt(w: warp_t; i: op_t; l: line_t; var at: prt_t);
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
      prt[p].filled := false;
      undefine prt[p].slot;
      at := p;
      done := true;
    end;
  end;
  assert done "pending-request table overflow";
end;

procedure pop_wtrack();
begin
  for t: wtrack_t do
    if t < WTRACK - 1 then wtrack[t] := wtrack[t + 1]; end;
  end;
  wtrack[WTRACK - 1].valid := false;
  undefine wtrack[WTRACK - 1].warp;
  undefine wtrack[WTRACK - 1].op;
  undefine wtrack[WTRACK - 1].line;
  undefine wtrack[WTRACK - 1].done;
  undefine wtrack[WTRACK - 1].fence_wait;
end;

procedure pop_atomq();
begin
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
end;

procedure pop_queue();
begin
  for q: queue_t do
    if q < QUEUE - 1 then queue[q] := queue[q + 1]; end;
  end;
  queue[QUEUE - 1].valid := false;
  undefine queue[QUEUE - 1].line;
  undefine queue[QUEUE - 1].fence_wait;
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

procedure pop_fence();
begin
  for f: fq_t do
    if f < FENCEQ - 1 then fq[f] := fq[f + 1]; end;
  end;
  undefine fq[FENCEQ - 1].warp;
  undefine fq[FENCEQ - 1].op;
  fq_count := fq_count - 1;
end;

-- The first slot free at the start of the cycle goes with a new MSHR.
procedure take_slot(x: mshr_t; ss: slot_tab; l: line_t; waited: boolean);
var done: boolean;
begin
  done := false;
  for s: slot_t do
    if !done & !ss[s].valid then
      assert !slot[s].valid "one slot given to two misses in a cycle";
      slot[s].valid := true;
      slot[s].line := l;
      slot[s].filled := false;
      slot[s].installed := false;
      slot[s].fence_wait := waited;
      mshr[x].slot := s;
      done := true;
    end;
  end;
  assert done "MSHR allocated with no free slot";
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
    end;
    undefine wait_res[w];
    undefine wait_op[w];
    wake_sig[w] := false;
    hold[w].valid := false;
    undefine hold[w].op;
    undefine hold[w].res;
    clear_ohold(w);
  end;
  report.valid := false;
  undefine report.warp;
  undefine report.op;
  undefine report.res;
  abort_left := ABORTS;
  for i: rank_t do
    undefine waitq[i];
  end;
  waiters := 0;
  for res: res_t do
    wake_count[res] := 0;
  end;

  decide.valid := false;
  undefine decide.warp;
  undefine decide.op;
  undefine decide.found;
  for l: line_t do
    cache[l].valid := false;
    undefine cache[l].data;
    undefine cache[l].bad;
    mem[l] := 0;
    acked[l] := 0;
  end;
  for m: mshr_t do
    clear_mshr(m);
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
    clear_prt(p);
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
  last_free.valid := false;
  undefine last_free.mshr;
  external_left := EXTERNAL;
  errors_left := ERRORS;
  undefine ended;
end;

-- SCHEDULER ISSUE
-- Issue and replay put the instruction into a collector unit. The warp's oldest one there
-- enters the tag stage in a later cycle of the clock rule's choosing.
procedure issue_op(w: warp_t; k: kind_t);
begin
  alias o: warp[w].ops[warp[w].next] do
    o.st := OP_ISSUED;
    o.at := AT_COLLECT;
    o.kind := k;
  end;
  warp[w].next := warp[w].next + 1;
end;

function can_issue(w: warp_t): boolean;
begin
  return !warp[w].abort & warp[w].next < OPS & issued_total() < TOTAL
       & unaccepted(w) < INFLIGHT & !has_entry(w) & !pending(w, FENCE);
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
end;

-- A warp's entries leave the replay queue in sequence order.
ruleset w: warp_t; i: op_t do
  rule "replay"
    warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WOKEN & !warp[w].abort
  ==>
  begin
    for j: op_t do
      if j < i then
        assert !(warp[w].ops[j].st = OP_ISSUED
                 & (warp[w].ops[j].at = AT_REFUSED | is_entry(w, j)))
          "replay entry left ahead of an older one";
      end;
    end;
    warp[w].ops[i].at := AT_COLLECT;
  end;
end;

-- The abort rises while the warp has an unaccepted instruction and stays high.
ruleset w: warp_t do
  rule "abort"
    abort_left > 0 & !warp[w].abort & unaccepted(w) > 0
  ==>
  begin
    warp[w].abort := true;
    abort_left := abort_left - 1;
  end;
end;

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

-- CLOCK
-- One call is one core cycle. Every table is read as it stood at the start of the cycle
-- (the old_ copies) and written at its end. The parameters are the inputs of the cycle: the
-- warp whose oldest collected instruction enters the tag stage, an R last beat, a B and an
-- atomic response.
procedure clock(w: warp_t; enter: boolean; m: mshr_t; beat: boolean; bresp: boolean;
                aresp: boolean; wb: boolean);
var old_cache: cache_tab;
var old_mshr: mshr_tab;
var old_slot: slot_tab;
var old_units: unit_t;
var gained: 0..MSHRS + QUEUE + 1;
var install: boolean;
var install_at: slot_t;
var slot_to: slot_t;
var answered: boolean;
var owed: boolean;
var old_queue: queue_tab;
var old_prt: prt_tab;
var old_wtrack: wtrack_tab;
var old_atomq: atomq_tab;
var old_decide: decide_rec;
var old_report: report_rec;
var old_hold: hold_tab;
var old_ohold: ohold_tab;
var old_wake_sig: array[warp_t] of boolean;
var old_oldest: array[warp_t] of count_t;
var old_count: array[res_t] of 0..3;
var joined: boolean;
var dropping: boolean;
var took: boolean;
var mshr_new: boolean;
var blocked: boolean;
var matched: boolean;
var room: unit_t;
var old_fence_busy: boolean;
var old_fq_count: 0..FENCEQ;
var old_last_free: last_free_rec;
var wake: array[res_t] of 0..3;
var fill_line: line_t;
var fill_data: ver_t;
var fill_stale: boolean;
var b_line: line_t;
var a_line: line_t;
var moved: boolean;
var move_to: mshr_t;
var move_line: line_t;
var placed: boolean;
var target: mshr_t;
var invalidate: boolean;
var evict: boolean;
var evict_line: line_t;
var fence_warp: warp_t;
var fence_op: op_t;
var fence_now: boolean;
var fence_start: boolean;
var order_refused: boolean;
var ohold_end: boolean;
var queued_now: boolean;
var queue_at: queue_t;
var wt_new: boolean;
var wt_at: wtrack_t;
var at_new: boolean;
var at_at: atomq_t;
var dw: warp_t;
var i: op_t;
var k: kind_t;
var l: line_t;
var found: lookup_rec;
var holds: hold_t;
var at: prt_t;
var outcome: report_rec;
var count: array[res_t] of 0..WARPS;
var j: 0..WARPS;
var v: res_t;
var e: op_t;
var waiter: warp_t;
var entry: op_t;
begin
  old_cache := cache;
  old_mshr := mshr;
  old_slot := slot;
  old_units := units(mshr, queue, slot);
  old_queue := queue;
  old_prt := prt;
  old_wtrack := wtrack;
  old_atomq := atomq;
  old_decide := decide;
  old_report := report;
  old_hold := hold;
  old_ohold := ohold;
  old_wake_sig := wake_sig;
  old_count := wake_count;
  old_last_free := last_free;
  old_fence_busy := fence_busy;
  old_fq_count := fq_count;
  for u: warp_t do
    old_oldest[u] := warp[u].oldest;
    wake_sig[u] := false;
  end;
  report.valid := false;
  undefine report.warp;
  undefine report.op;
  undefine report.res;
  for res: res_t do wake[res] := 0; end;
  joined := false;
  mshr_new := false;
  moved := false;
  fill_stale := false;
  install := false;
  answered := false;
  invalidate := false;
  evict := false;
  fence_now := false;
  fence_start := false;
  order_refused := false;
  ohold_end := false;
  queued_now := false;
  wt_new := false;
  at_new := false;
  last_free.valid := false;
  undefine last_free.mshr;

  -- R LAST BEAT
  -- The MSHR frees and its slot takes the data and the requests. The slot installs the line in
  -- the next cycle.
  if beat then
    assert old_mshr[m].valid & old_mshr[m].ar_sent "R data for an MSHR that has no read out";
    fill_line := old_mshr[m].line;
    fill_data := r[m].data;
    fill_stale := old_mshr[m].stale;
    slot_to := old_mshr[m].slot;
    cover "stale MSHR answers a request" fill_stale & exists p: prt_t do
      old_prt[p].valid & !old_prt[p].filled & old_prt[p].linked & old_prt[p].mshr = m end;
    assert slot[slot_to].valid & !slot[slot_to].filled "MSHR without its fill slot";
    slot[slot_to].filled := true;
    slot[slot_to].installed := false;
    slot[slot_to].stale := fill_stale;
    slot[slot_to].err := r[m].err;
    slot[slot_to].data := fill_data;
    slot[slot_to].behind := old_mshr[m].behind;
    r[m].valid := false;
    undefine r[m].data;
    undefine r[m].err;
    for p: prt_t do
      if old_prt[p].valid & !old_prt[p].filled & old_prt[p].linked
         & old_prt[p].mshr = m then
        prt[p].filled := true;
        prt[p].slot := slot_to;
        undefine prt[p].linked;
        undefine prt[p].mshr;
      end;
    end;
    clear_mshr(m);
    last_free.valid := true;
    last_free.mshr := m;
    if !ORDER_WAKES_ON_SLOT then
      wake[RES_ORDER] := wake[RES_ORDER] + 1;
    end;
  end;

  -- INSTALL
  -- A slot filled in the previous cycle installs its line unless it is stale or errored, and
  -- takes no merge from then on.
  for s: slot_t do
    if old_slot[s].valid & old_slot[s].filled & !old_slot[s].installed then
      assert !install "two installs in one cycle";
      slot[s].installed := true;
      if !old_slot[s].stale & !(SKIP_ERROR_INSTALL & old_slot[s].err) then
        install := true;
        install_at := s;
      end;
      cover "errored line not installed" ERRORS = 0 | old_slot[s].err;
    end;
  end;

  -- B RESPONSE
  if bresp then
    assert old_wtrack[0].valid & old_wtrack[0].done "B response with no write answered";
    b_line := old_wtrack[0].line;
    retire(old_wtrack[0].warp, old_wtrack[0].op);
    pop_wtrack();
    bcount := bcount - 1;
    for u: mshr_t do
      if old_mshr[u].valid & mshr[u].valid & old_mshr[u].line = b_line then
        assert mshr[u].hold > 0 "write answered that its MSHR did not count";
        mshr[u].hold := mshr[u].hold - 1;
      end;
    end;
    wake[RES_WTRACK] := wake[RES_WTRACK] + 1;
  end;

  -- ATOMIC RESPONSE
  if aresp then
    assert old_atomq[0].valid & old_atomq[0].done "atomic response with no request answered";
    a_line := old_atomq[0].line;
    acked[a_line] := vmax(acked[a_line], old_atomq[0].ver);
    if old_atomq[0].aq then
      fence_now := true;
      fence_warp := old_atomq[0].warp;
      fence_op := old_atomq[0].op;
    else
      retire(old_atomq[0].warp, old_atomq[0].op);
    end;
    pop_atomq();
    rspcount := rspcount - 1;
    for u: mshr_t do
      if old_mshr[u].valid & mshr[u].valid & old_mshr[u].line = a_line then
        assert mshr[u].hold > 0 "atomic answered that its MSHR did not count";
        mshr[u].hold := mshr[u].hold - 1;
      end;
    end;
    wake[RES_PORT] := wake[RES_PORT] + 1;
  end;

  -- FILL ENGINE
  -- With the writeback port granted, one request filled in an earlier cycle is answered. An
  -- errored answer carries no value.
  if wb then
    for p: prt_t do
      if !answered & old_prt[p].valid & old_prt[p].filled then
        cover "answer of an installed slot held" old_slot[old_prt[p].slot].installed;
        if !slot[old_prt[p].slot].err then
          capture(old_prt[p].warp, old_prt[p].op, slot[old_prt[p].slot].data);
        end;
        retire(old_prt[p].warp, old_prt[p].op);
        clear_prt(p);
        answered := true;
      end;
    end;
  end;

  -- AR
  for u: mshr_t do
    -- A stale MSHR frees at its last beat here, so an open one still lacks data.
    if old_mshr[u].valid & !old_mshr[u].ar_sent & old_mshr[u].hold = 0
       & !(HOLD_AR_FOR_STALE & exists x: mshr_t do
             x != u & old_mshr[x].valid & old_mshr[x].stale & old_mshr[x].line = old_mshr[u].line
           end) then
      assert !ar[u].valid & !r[u].valid "ARID reused while its read is outstanding";
      mshr[u].ar_sent := true;
      ar[u].valid := true;
      ar[u].line := old_mshr[u].line;
    end;
  end;

  -- QUEUE HEAD TAKES AN MSHR AND A SLOT
  if old_queue[0].valid & free_slots(old_slot) > 0 then
    placed := false;
    if QUEUE_FIRST then
      for u: mshr_t do
        if !placed & !old_mshr[u].valid then
          target := u;
          placed := true;
        end;
      end;
    elsif old_last_free.valid then
      target := old_last_free.mshr;
      placed := true;
    end;
    if placed then
      take_slot(target, old_slot, old_queue[0].line, old_queue[0].fence_wait);
      moved := true;
      move_to := target;
      move_line := old_queue[0].line;
      holds := 0;
      for t: wtrack_t do
        if old_wtrack[t].valid & old_wtrack[t].line = move_line
           & !(HOLD_SKIPS_ACKED & bresp & t = 0) then
          holds := holds + 1;
        end;
      end;
      for a: atomq_t do
        if old_atomq[a].valid & old_atomq[a].line = move_line
           & !(HOLD_SKIPS_ACKED & aresp & a = 0) then
          holds := holds + 1;
        end;
      end;
      assert !old_mshr[target].valid "queued miss given a busy MSHR";
      mshr[target].valid := true;
      mshr[target].line := move_line;
      mshr[target].hold := holds;
      mshr[target].ar_sent := false;
      mshr[target].fence_wait := old_queue[0].fence_wait;
      mshr[target].stale := false;
      mshr[target].behind := false;
      for p: prt_t do
        if old_prt[p].valid & !old_prt[p].filled & !old_prt[p].linked
           & old_prt[p].line = move_line then
          prt[p].linked := true;
          prt[p].mshr := target;
        end;
      end;
      for u: warp_t do
        if ohold[u].valid & ohold[u].line = move_line & ohold[u].queued then
          ohold[u].pre[mshr[target].slot] := true;
          ohold[u].queued := false;
        end;
      end;
      pop_queue();
    end;
  end;

  -- FENCE
  -- The running fence completes once every entry it waits for freed in an earlier cycle. The
  -- next one starts at the earliest in the cycle after.
  if old_fence_busy
     & (forall x: mshr_t do
          !(old_mshr[x].valid & old_mshr[x].fence_wait)
          | (!FENCE_DONE_AFTER_FREE & beat & x = m)
        end)
     & (forall s: slot_t do
          !(FENCE_WAITS_SLOTS & old_slot[s].valid & old_slot[s].fence_wait)
        end)
     & (forall q: queue_t do !(old_queue[q].valid & old_queue[q].fence_wait) end)
     & (forall t: wtrack_t do !(old_wtrack[t].valid & old_wtrack[t].fence_wait) end)
     & (forall a: atomq_t do !(old_atomq[a].valid & old_atomq[a].fence_wait) end) then
    invalidate := true;
    raise_floor(fq[0].warp);
    retire(fq[0].warp, fq[0].op);
    pop_fence();
    fence_busy := false;
  elsif !old_fence_busy & old_fq_count > 0 then
    cover "fence waits for a miss"
      (exists x: mshr_t do old_mshr[x].valid end) | (exists q: queue_t do old_queue[q].valid end);
    cover "aq fence waits for an atomic of its warp"
      exists a: atomq_t do old_atomq[a].valid & old_atomq[a].warp = fq[0].warp end;
    cover "fence waits for a filled slot"
      exists s: slot_t do old_slot[s].valid & old_slot[s].filled end;
    fence_start := true;
    fence_busy := true;
  end;

  -- DECIDE STAGE
  if old_decide.valid then
    cover "line request in the cycle of an invalidation" invalidate;
    dw := old_decide.warp;
    i := old_decide.op;
    k := warp[dw].ops[i].kind;
    outcome.valid := false;
    undefine outcome.warp;
    undefine outcome.op;
    undefine outcome.res;
    matched := old_hold[dw].valid & old_hold[dw].op = i;

    if k != FENCE then
      l := warp[dw].ops[i].line;
      if FORWARD_TO_DECIDE then
        look_up(l, old_cache, old_mshr, old_slot, old_queue, old_wtrack, old_atomq, found);
      else
        found := old_decide.found;
      end;
    end;

    -- The request stage refuses a request that is not its warp's oldest unaccepted one, and
    -- the L1D never sees it.
    cover "request refused behind an older refusal" INFLIGHT < 2 | i != warp[dw].oldest;
    if ORDER_CHECK & i != warp[dw].oldest then
      outcome.valid := true;
      outcome.res := RES_BEHIND;
    else
      -- A second miss of a held line needs a fourth instruction that evicts or invalidates the
      -- line, or an errored read.
      cover "load miss refused behind a held line"
        TOTAL < 4 & ERRORS = 0
        | k = LD & !found.hit & line_held(old_ohold, l) & !found.mshr_hit
          & !(MERGE_INTO_SLOT & found.slot_hit);
      switch k
      case LD:
        assert !LOAD_NEEDS_TAG | exists p: prt_t do !old_prt[p].valid end
          "load decided with the pending-request table full";
        if found.hit then
          assert old_cache[l].valid "hit on a line that is no longer installed";
          assert !old_cache[l].bad "hit on a line installed from an errored read";
          snapshot(dw, i);
          capture(dw, i, old_cache[l].data);
        elsif ORDER_HOLD & line_held(old_ohold, l) & !found.mshr_hit
              & !(MERGE_INTO_SLOT & found.slot_hit) then
          outcome.valid := true;
          outcome.res := RES_ORDER;
        elsif found.queued then
          cover "load refused in the cycle its queued miss moves" moved & move_line = l;
          outcome.valid := true;
          outcome.res := RES_MSHR;
        elsif found.mshr_hit then
          if exists p: prt_t do !old_prt[p].valid end then
            snapshot(dw, i);
            add_prt(dw, i, l, at);
            if MERGE_ON_FREE & beat & found.mshr = m then
              cover "merge in the cycle its MSHR frees" true;
              prt[at].filled := true;
              prt[at].slot := slot_to;
            else
              prt[at].linked := true;
              prt[at].mshr := found.mshr;
            end;
          else
            outcome.valid := true;
            outcome.res := RES_MSHR;
          end;
        elsif MERGE_INTO_SLOT & found.slot_hit then
          if exists p: prt_t do !old_prt[p].valid end then
            cover "merge into a filled slot" true;
            snapshot(dw, i);
            add_prt(dw, i, l, at);
            prt[at].filled := true;
            prt[at].slot := found.slot;
          else
            outcome.valid := true;
            outcome.res := RES_MSHR;
          end;
        elsif !exists p: prt_t do !old_prt[p].valid end then
          outcome.valid := true;
          outcome.res := RES_MSHR;
        else
          -- A new MSHR or queue slot leaves the reserved units to the replays that hold them.
          room := units(old_mshr, old_queue, old_slot);
          cover "held replay takes its unit"
            TOTAL < 4 | MSHRS > 1 | matched & old_hold[dw].res = RES_MSHR;
          if matched & old_hold[dw].res = RES_MSHR then
            assert room > 0 "held unit taken by another request";
          end;
          blocked := HOLD_UNITS & !(matched & old_hold[dw].res = RES_MSHR)
                     & room <= holds_of(old_hold) + old_count[RES_MSHR];
          cover "miss refused for a held unit" LINES < 3 | MSHRS > 1 | blocked & room > 0;
          placed := false;
          if (!QUEUE_FIRST | !old_queue[0].valid) & !blocked & free_slots(old_slot) > 0 then
            for u: mshr_t do
              if !placed & !old_mshr[u].valid then
                target := u;
                placed := true;
              end;
            end;
          end;
          if placed then
            assert !(moved & move_to = target) "one MSHR given to two misses in a cycle";
            cover "miss in the cycle a write to its line is answered"
              (bresp & old_wtrack[0].line = l) | (aresp & old_atomq[0].line = l);
            holds := found.holds;
            if HOLD_SKIPS_ACKED & bresp & old_wtrack[0].line = l & holds > 0 then
              holds := holds - 1;
            end;
            if HOLD_SKIPS_ACKED & aresp & old_atomq[0].line = l & holds > 0 then
              holds := holds - 1;
            end;
            mshr_new := true;
            cover "MSHR allocated while a slot of its last line answers"
              exists s: slot_t do old_slot[s].valid & old_slot[s].filled end;
            take_slot(target, old_slot, l, false);
            mshr[target].valid := true;
            mshr[target].line := l;
            mshr[target].hold := holds;
            mshr[target].ar_sent := false;
            mshr[target].fence_wait := false;
            mshr[target].stale := false;
            mshr[target].behind := false;
            cover "second MSHR for a line" MSHRS < 2 | found.busy;
            snapshot(dw, i);
            add_prt(dw, i, l, at);
            prt[at].linked := true;
            prt[at].mshr := target;
          elsif !old_queue[QUEUE - 1].valid & !blocked then
            cover "miss queued" true;
            -- At two lines and no error every line with a busy slot is valid or merges.
            cover "miss queued for want of a slot"
              LINES < 3 & ERRORS = 0 | exists u: mshr_t do !old_mshr[u].valid end;
            cover "miss queued behind a stale MSHR of its line" TOTAL < 4 | MSHRS > 1 | found.busy;
            for q: queue_t do
              if !placed & !queue[q].valid then
                queue[q].valid := true;
                queue[q].line := l;
                queue[q].fence_wait := false;
                queued_now := true;
                queue_at := q;
                placed := true;
              end;
            end;
            snapshot(dw, i);
            add_prt(dw, i, l, at);
          else
            outcome.valid := true;
            outcome.res := RES_MSHR;
          end;
        end;

      case ST:
        if found.busy | found.queued | (REFUSE_WRITE_ON_SLOT & found.filling)
           | (REFUSE_WRITE_ON_INSTALLED & found.answering) then
          cover "store refused in the cycle its MSHR frees" beat & found.mshr_hit & found.mshr = m;
          cover "store refused for an installed slot that owes answers"
            !found.busy & !found.queued & !found.filling;
          outcome.valid := true;
          outcome.res := RES_ORDER;
          order_refused := true;
        elsif old_wtrack[WTRACK - 1].valid then
          outcome.valid := true;
          outcome.res := RES_WTRACK;
        else
          evict := true;
          evict_line := l;
          placed := false;
          for t: wtrack_t do
            if !placed & !wtrack[t].valid then
              wtrack[t].valid := true;
              wtrack[t].warp := dw;
              wtrack[t].op := i;
              wtrack[t].line := l;
              wtrack[t].done := false;
              wtrack[t].fence_wait := false;
              wt_new := true;
              wt_at := t;
              placed := true;
            end;
          end;
          warp[dw].wpend[l] := warp[dw].wpend[l] + 1;
        end;

      case AMO, AMO_AQ:
        -- A fresh atomic leaves the reserved queue entries to the replays that hold them.
        if matched & old_hold[dw].res = RES_PORT then
          assert free_atomq(old_atomq) > 0 "held atomic queue entry taken by another request";
        end;
        blocked := HOLD_PORT & !(matched & old_hold[dw].res = RES_PORT)
                   & free_atomq(old_atomq) <= port_holds(old_hold) + old_count[RES_PORT];
        if found.busy | found.queued | (REFUSE_WRITE_ON_SLOT & found.filling)
           | (REFUSE_WRITE_ON_INSTALLED & found.answering) then
          cover "atomic refused for a slot" !found.busy & !found.queued;
          outcome.valid := true;
          outcome.res := RES_ORDER;
          order_refused := true;
        elsif old_atomq[ATOMQ - 1].valid | blocked then
          cover "atomic refused for the atomic queue" true;
          cover "atomic refused for a held queue entry"
            TOTAL < 4 | blocked & !old_atomq[ATOMQ - 1].valid;
          outcome.valid := true;
          outcome.res := RES_PORT;
        else
          cover "held replay takes its queue entry" matched & old_hold[dw].res = RES_PORT;
          evict := true;
          evict_line := l;
          placed := false;
          for a: atomq_t do
            if !placed & !atomq[a].valid then
              atomq[a].valid := true;
              atomq[a].warp := dw;
              atomq[a].op := i;
              atomq[a].line := l;
              atomq[a].aq := (k = AMO_AQ);
              atomq[a].done := false;
              atomq[a].fence_wait := false;
              at_new := true;
              at_at := a;
              placed := true;
            end;
          end;
          snapshot(dw, i);
          warp[dw].wpend[l] := warp[dw].wpend[l] + 1;
        end;

      case FENCE:
        assert !in_flight(dw, ST) & !in_flight(dw, AMO) & !in_flight(dw, AMO_AQ)
          "FENCE reached the L1D with writes of its warp in flight";
      end;
    end;

    -- A held request is refused again only for the slots and queued miss its line had at its
    -- first refusal. The hold starts with the tables of this cycle's decision, with the queue
    -- head that moved in this cycle.
    if order_refused then
      if old_ohold[dw].valid & old_ohold[dw].line = l then
        cover "held store or atomic refused again" true;
        assert (exists s: slot_t do
                  old_ohold[dw].pre[s] & old_slot[s].valid & old_slot[s].line = l
                end)
               | (old_ohold[dw].queued & found.queued)
          "held store or atomic refused for a miss taken after its first refusal";
      else
        assert !old_ohold[dw].valid "line hold moved to another line";
        ohold[dw].valid := true;
        ohold[dw].op := i;
        ohold[dw].line := l;
        for s: slot_t do
          ohold[dw].pre[s] := old_slot[s].valid & old_slot[s].line = l;
        end;
        ohold[dw].queued := found.queued;
        if moved & move_line = l then
          ohold[dw].pre[mshr[move_to].slot] := true;
          ohold[dw].queued := false;
        end;
      end;
    end;
    if !outcome.valid & ohold[dw].valid then
      assert (k = ST | is_atomic(k)) & ohold[dw].op = i & ohold[dw].line = l
        "line hold left by another request";
      cover "held store or atomic accepted" true;
      clear_ohold(dw);
      ohold_end := true;
    end;

    if !outcome.valid then
      for x: op_t do
        if x < i then
          assert accepted(dw, x) "accepted while an older instruction of its warp is unaccepted";
        end;
      end;
      warp[dw].ops[i].st := OP_ACCEPTED;
      undefine warp[dw].ops[i].at;
      warp[dw].oldest := warp[dw].oldest + 1;
      if k = LD & found.hit then
        retire(dw, i);
      end;
    else
      outcome.warp := dw;
      outcome.op := i;
      report := outcome;
      warp[dw].ops[i].at := AT_REFUSED;

      -- The LSU records the warp as the youngest waiter on the resource.
      if outcome.res != RES_BEHIND then
        assert !exists x: rank_t do x < waiters & waitq[x] = dw end "two waiters of one warp";
        waitq[waiters] := dw;
        waiters := waiters + 1;
        wait_res[dw] := outcome.res;
        wait_op[dw] := i;
        joined := true;
      end;
    end;

    -- A hold ends when its request is decided, whatever the outcome. A replay that takes no
    -- entry of the resource it was woken for passes the wake to the next waiter.
    if matched then
      took := !outcome.valid
              & ((old_hold[dw].res = RES_MSHR & (mshr_new | queued_now))
                 | (old_hold[dw].res = RES_WTRACK & wt_new)
                 | (old_hold[dw].res = RES_PORT & at_new));
      cover "woken replay refused again" outcome.valid;
      cover "woken replay takes no entry of its resource" !outcome.valid & !took;
      if PASS_UNUSED_WAKE & !took then
        wake[old_hold[dw].res] := wake[old_hold[dw].res] + 1;
      end;
      hold[dw].valid := false;
      undefine hold[dw].op;
      undefine hold[dw].res;
    end;
  end;

  -- LINE VALID BITS
  -- A store's eviction, then this cycle's install, then a fence's invalidation.
  if evict then
    cache[evict_line].valid := false;
    undefine cache[evict_line].data;
  end;
  if install then
    assert !old_slot[install_at].behind "data read before an invalidation installed";
    cache[old_slot[install_at].line].valid := true;
    cache[old_slot[install_at].line].data := old_slot[install_at].data;
    cache[old_slot[install_at].line].bad := old_slot[install_at].err;
  end;
  if invalidate then
    cover "install in the cycle of an invalidation" install;
    for x: line_t do
      cache[x].valid := false;
      undefine cache[x].data;
      undefine cache[x].bad;
    end;
  end;

  -- The MSHRs open at the start of an invalidation cycle and still open at its end turn stale.
  -- One allocated in that cycle stays fresh, because its AR leaves after the invalidation.
  if invalidate then
    cover "MSHR open at an invalidation" exists x: mshr_t do old_mshr[x].valid & mshr[x].valid end;
    for x: mshr_t do
      if old_mshr[x].valid & mshr[x].valid then
        if STALE_ON_INVALIDATE then mshr[x].stale := true; end;
        if r[x].valid & r[x].data < mem[mshr[x].line] then mshr[x].behind := true; end;
      end;
    end;
    -- A slot filled in this cycle installs in the next, after the invalidation.
    for s: slot_t do
      if slot[s].valid & slot[s].filled & !slot[s].installed then
        cover "slot filled in the cycle of an invalidation" true;
        if STALE_SLOT_ON_INVALIDATE then slot[s].stale := true; end;
        if slot[s].data < mem[slot[s].line] then slot[s].behind := true; end;
      end;
    end;
  end;

  -- SLOT FREES
  -- A slot frees once it has installed and owes no answer. Order waiters wait for this.
  for s: slot_t do
    owed := exists p: prt_t do prt[p].valid & prt[p].filled & prt[p].slot = s end;
    if slot[s].valid & slot[s].filled & slot[s].installed & !owed then
      clear_slot(s);
      if ORDER_WAKES_ON_SLOT then
        wake[RES_ORDER] := wake[RES_ORDER] + 1;
      end;
    end;
  end;

  -- A starting fence waits for the MSHRs open at the end of its cycle, the queued misses that
  -- were there at its start, and the writes and atomics accepted before it.
  if fence_start then
    for x: mshr_t do
      if mshr[x].valid then mshr[x].fence_wait := true; end;
    end;
    for s: slot_t do
      if slot[s].valid then slot[s].fence_wait := true; end;
    end;
    for q: queue_t do
      if queue[q].valid & !(queued_now & q = queue_at) then queue[q].fence_wait := true; end;
    end;
    for t: wtrack_t do
      if wtrack[t].valid & !(wt_new & t = wt_at) then wtrack[t].fence_wait := true; end;
    end;
    for a: atomq_t do
      if atomq[a].valid & !(at_new & a = at_at) then atomq[a].fence_wait := true; end;
    end;
  end;

  -- A FENCE goes into the fence queue ahead of an aq fence of the same cycle.
  if old_decide.valid & k = FENCE & !outcome.valid then
    queue_fence(dw, i);
  end;
  if fence_now then
    queue_fence(fence_warp, fence_op);
  end;

  -- TAG STAGE
  if enter then
    e := collected(w);
    cover "two instructions of a warp in the tag and decide stages"
      INFLIGHT < 2 | old_decide.valid & old_decide.warp = w;
    decide.valid := true;
    decide.warp := w;
    decide.op := e;
    if FORWARD_TO_DECIDE | warp[w].ops[e].kind = FENCE then
      undefine decide.found;
    else
      look_up(warp[w].ops[e].line, old_cache, old_mshr, old_slot, old_queue, old_wtrack,
              old_atomq, found);
      decide.found := found;
    end;
    warp[w].ops[e].at := AT_PIPE;
  else
    decide.valid := false;
    undefine decide.warp;
    undefine decide.op;
    undefine decide.found;
  end;

  -- DROPS
  -- An aborting warp's entries and arriving refusals are dropped. The LSU hears of a drop in
  -- its cycle and clears the warp's waiter record before that cycle's wake-up.
  -- The covers stand outside the abort branch so that a run without aborts can pass them.
  for u: warp_t do
    for x: op_t do
      dropping := warp[u].abort
                  & (is_entry(u, x) | (old_report.valid & old_report.warp = u & old_report.op = x));
      cover "abort drops a replay entry" ABORTS = 0 | dropping & is_entry(u, x);
      cover "refusal dropped at its arrival" ABORTS = 0 | dropping & !is_entry(u, x);
      cover "younger instruction dropped behind a dropped one"
        ABORTS = 0 | dropping & exists y: op_t do y < x & warp[u].ops[y].st = OP_DROPPED end;
      cover "woken entry dropped" ABORTS = 0 | dropping & hold[u].valid & hold[u].op = x;
      cover "drop ends a line hold" ABORTS = 0 | dropping & ohold[u].valid & ohold[u].op = x;
      if dropping then
        drop(u, x);
        if hold[u].valid & hold[u].op = x then
          if PASS_UNUSED_WAKE then
            wake[hold[u].res] := wake[hold[u].res] + 1;
          end;
          hold[u].valid := false;
          undefine hold[u].op;
          undefine hold[u].res;
        end;
        if DROP_ENDS_WAIT then
          remove_waiter(u);
        end;
        if ohold[u].valid & ohold[u].op = x then
          clear_ohold(u);
          ohold_end := true;
        end;
      end;
    end;
  end;

  -- LSU WAKE-UP
  -- Last cycle's frees wake the oldest waiters of their resource, with a refusal decided in
  -- this cycle as the youngest. A woken MSHR waiter holds a unit from the next cycle.
  for res: res_t do
    count[res] := 0;
  end;
  for x: rank_t do
    if x < waiters then
      waiter := waitq[x];
      v := wait_res[waiter];
      if (REFUSAL_JOINS_WAKE | !(joined & waiter = dw))
         & ((ORDER_WAKES_ALL & v = RES_ORDER & old_count[RES_ORDER] > 0)
            | count[v] < old_count[v]) then
        cover "refusal woken in its decision cycle" joined & waiter = dw;
        wake_sig[waiter] := true;
        if !(ORDER_WAKES_ALL & v = RES_ORDER) then
          hold[waiter].valid := true;
          hold[waiter].op := wait_op[waiter];
          hold[waiter].res := v;
        end;
      end;
      count[v] := count[v] + 1;
    end;
  end;
  for u: warp_t do
    if wake_sig[u] then remove_waiter(u); end;
  end;
  -- The units gained in the cycle, not counting the one a miss took, wake MSHR waiters.
  gained := 0;
  if mshr_new | queued_now then gained := 1; end;
  assert units(mshr, queue, slot) + gained >= old_units "allocation units lost";
  gained := units(mshr, queue, slot) + gained - old_units;
  wake[RES_MSHR] := wake[RES_MSHR] + gained;
  -- The end of a line hold wakes the order waiters, the loads refused behind it among them.
  -- One order wake reaches them all.
  if ohold_end & wake[RES_ORDER] = 0 then wake[RES_ORDER] := 1; end;
  wake_count := wake;

  -- REPLAY ENTRIES
  -- wake[l] and a refusal reach the scheduler a cycle after the LSU's decision. A WAIT_BEHIND
  -- entry is woken once its number is the oldest unaccepted one at the start of a cycle.
  for u: warp_t do
    if old_wake_sig[u] & !warp[u].abort then
      assert exists x: op_t do
               warp[u].ops[x].st = OP_ISSUED
               & (warp[u].ops[x].at = AT_WAIT
                  | (warp[u].ops[x].at = AT_REFUSED & old_report.valid & old_report.warp = u
                     & old_report.res != RES_BEHIND))
             end
        "wake for a warp with no waiting entry";
    end;
    for x: op_t do
      cover "behind entry woken after the acceptance before it"
        INFLIGHT < 2
        | warp[u].ops[x].st = OP_ISSUED & warp[u].ops[x].at = AT_BEHIND & x = old_oldest[u];
      if warp[u].ops[x].st = OP_ISSUED then
        if warp[u].ops[x].at = AT_WAIT & old_wake_sig[u] then
          warp[u].ops[x].at := AT_WOKEN;
        elsif warp[u].ops[x].at = AT_BEHIND & x = old_oldest[u] then
          warp[u].ops[x].at := AT_WOKEN;
        end;
      end;
    end;
  end;

  if old_report.valid & !warp[old_report.warp].abort then
    waiter := old_report.warp;
    entry := old_report.op;
    alias o: warp[waiter].ops[entry] do
      assert o.st = OP_ISSUED & o.at = AT_REFUSED "refusal for an instruction that was not refused";
      if old_report.res = RES_BEHIND then
        if !BEHIND_WAITS_OLDEST | entry = old_oldest[waiter] then
            o.at := AT_WOKEN;
        else
          o.at := AT_BEHIND;
        end;
      elsif old_wake_sig[waiter] then
        cover "refusal woken at its arrival" true;
        o.at := AT_WOKEN;
      else
        o.at := AT_WAIT;
      end;
    end;
  end;
end;

-- Each input that is absent has its own rule, so that a cycle without it is explored once.
function can_clock(bresp: boolean; aresp: boolean; wb: boolean): boolean;
begin
  return !all_done() & (bresp -> bcount > 0) & (aresp -> rspcount > 0)
       & (wb -> exists p: prt_t do prt[p].valid & prt[p].filled end);
end;

-- A load takes a line tag in the tag stage. The table has one entry per tag, so a load never
-- meets a full table.
function may_enter(w: warp_t): boolean;
var n: 0..PRT + 1;
begin
  if collected(w) = OPS then return false; end;
  if !LOAD_NEEDS_TAG | warp[w].ops[collected(w)].kind != LD then return true; end;
  n := 0;
  for p: prt_t do
    if prt[p].valid then n := n + 1; end;
  end;
  if decide.valid then
    if warp[decide.warp].ops[decide.op].kind = LD then n := n + 1; end;
  end;
  return n < PRT;
end;

ruleset w: warp_t; m: mshr_t; bresp: boolean; aresp: boolean; wb: boolean do
  rule "cycle with request and R"
    can_clock(bresp, aresp, wb) & may_enter(w) & r[m].valid
  ==>
  begin
    clock(w, true, m, true, bresp, aresp, wb);
  end;
end;

ruleset w: warp_t; bresp: boolean; aresp: boolean; wb: boolean do
  rule "cycle with request"
    can_clock(bresp, aresp, wb) & may_enter(w)
  ==>
  var done: boolean;
  begin
    done := false;
    for m: mshr_t do
      if !done then clock(w, true, m, false, bresp, aresp, wb); done := true; end;
    end;
  end;
end;

ruleset m: mshr_t; bresp: boolean; aresp: boolean; wb: boolean do
  rule "cycle with R"
    can_clock(bresp, aresp, wb) & r[m].valid
  ==>
  var done: boolean;
  begin
    done := false;
    for w: warp_t do
      if !done then clock(w, false, m, true, bresp, aresp, wb); done := true; end;
    end;
  end;
end;

ruleset bresp: boolean; aresp: boolean; wb: boolean do
  rule "cycle"
    can_clock(bresp, aresp, wb)
  ==>
  var done: boolean;
  begin
    done := false;
    for w: warp_t do
      for m: mshr_t do
        if !done then clock(w, false, m, false, bresp, aresp, wb); done := true; end;
      end;
    end;
  end;
end;

-- L2 AND ANOTHER CORE
-- An errored read returns a value that is never the line's.
ruleset u: mshr_t; err: boolean do
  rule "L2 reads line"
    ar[u].valid & (err -> errors_left > 0)
  ==>
  begin
    r[u].valid := true;
    r[u].err := err;
    if err then
      r[u].data := 0;
      errors_left := errors_left - 1;
    else
      r[u].data := mem[ar[u].line];
    end;
    ar[u].valid := false;
    undefine ar[u].line;
  end;
end;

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

ruleset l: line_t do
  rule "other core writes"
    external_left > 0 & mem[l] < MAXV
  ==>
  begin
    mem[l] := mem[l] + 1;
    external_left := external_left - 1;
  end;
end;

-- The clock can always tick, so the checker runs with stuttering detection: a state whose
-- every successor is itself is a hang. The end state alternates so it is not taken for one.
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
  forall x: mshr_t do forall y: mshr_t do
    (x != y & mshr[x].valid & !mshr[x].stale & mshr[y].valid & !mshr[y].stale)
    -> mshr[x].line != mshr[y].line
  end end
  & forall q: queue_t do forall y: queue_t do
    (q != y & queue[q].valid & queue[y].valid) -> queue[q].line != queue[y].line
  end end
  & forall x: mshr_t do forall q: queue_t do
    (mshr[x].valid & !mshr[x].stale & queue[q].valid) -> mshr[x].line != queue[q].line
  end end;

invariant "no line is installed while it has a fresh miss"
  forall x: line_t do
    cache[x].valid -> !line_has_fresh_mshr(x) & !line_queued(x) & !line_fresh_fill(x)
  end;

-- A filled slot that has not installed takes the line's merges, as a fresh MSHR does. A stale
-- or errored slot takes none, so a new miss may open beside it.
invariant "a fresh slot before its install is the line's only fresh miss"
  forall x: line_t do
    line_fresh_fill(x) -> !line_has_fresh_mshr(x) & !line_queued(x)
  end
  & forall s: slot_t do forall t: slot_t do
    (s != t & slot[s].valid & slot[s].filled & !slot[s].installed & !slot[s].stale
     & !slot[s].err & slot[t].valid & slot[t].filled & !slot[t].installed
     & !slot[t].stale & !slot[t].err)
    -> slot[s].line != slot[t].line
  end end;

invariant "every open MSHR has its own empty slot"
  forall x: mshr_t do
    mshr[x].valid
    -> slot[mshr[x].slot].valid & !slot[mshr[x].slot].filled
       & slot[mshr[x].slot].line = mshr[x].line
       & forall y: mshr_t do (y != x & mshr[y].valid) -> mshr[y].slot != mshr[x].slot end
  end
  & forall s: slot_t do
    (slot[s].valid & !slot[s].filled) -> exists x: mshr_t do mshr[x].valid & mshr[x].slot = s end
  end;

invariant "no fresh slot holds data older than an invalidation"
  forall s: slot_t do
    (slot[s].valid & slot[s].filled & !slot[s].installed & !slot[s].stale) -> !slot[s].behind
  end;

-- A load merges only into a fresh MSHR, and only a fresh MSHR installs, so this and the
-- assertion at the install keep data read before an invalidation from every request accepted
-- after it.
invariant "no fresh MSHR holds data older than an invalidation"
  forall x: mshr_t do
    (mshr[x].valid & !mshr[x].stale) -> !mshr[x].behind
  end;

cover "stale MSHR with data older than its invalidation" EXTERNAL = 0 |
  exists x: mshr_t do mshr[x].valid & mshr[x].behind end;

-- The fence that marks an MSHR stale has waited for the older stale MSHRs, so the L1D keeps
-- one stale MSHR index per held AR.
invariant "at most one stale MSHR per line"
  forall x: mshr_t do forall y: mshr_t do
    (x != y & mshr[x].valid & mshr[x].stale & mshr[y].valid & mshr[y].stale)
    -> mshr[x].line != mshr[y].line
  end end;

cover "AR held behind a stale MSHR of its line"
  MSHRS < 2
  | exists x: mshr_t do exists y: mshr_t do
      x != y & mshr[x].valid & !mshr[x].ar_sent & mshr[y].valid & mshr[y].stale
      & mshr[y].line = mshr[x].line
    end end;

invariant "pending requests wait on the miss of their own line"
  forall p: prt_t do
    (prt[p].valid & !prt[p].filled)
    -> (prt[p].linked & mshr[prt[p].mshr].valid & mshr[prt[p].mshr].line = prt[p].line)
       | (!prt[p].linked & line_queued(prt[p].line))
  end
  & forall p: prt_t do
    (prt[p].valid & prt[p].filled)
    -> slot[prt[p].slot].valid & slot[prt[p].slot].filled & slot[prt[p].slot].line = prt[p].line
  end;

-- A held line takes no new miss, so its store or atomic waits only for the units it found.
invariant "no new miss to a held line"
  forall u: warp_t do
    ohold[u].valid
    -> (forall x: mshr_t do
          (mshr[x].valid & mshr[x].line = ohold[u].line) -> ohold[u].pre[mshr[x].slot]
        end)
       & (forall q: queue_t do
            (queue[q].valid & queue[q].line = ohold[u].line) -> ohold[u].queued
          end)
  end;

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
    (warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WAIT) -> i = warp[w].oldest
  end end;

invariant "a warp has at most one woken entry"
  forall w: warp_t do forall i: op_t do forall j: op_t do
    (i != j & warp[w].ops[i].st = OP_ISSUED & warp[w].ops[j].st = OP_ISSUED)
    -> !(warp[w].ops[i].at = AT_WOKEN & warp[w].ops[j].at = AT_WOKEN)
  end end end;

invariant "every waiter record is for a waiting instruction"
  forall y: rank_t do
    y < waiters
    -> warp[waitq[y]].ops[wait_op[waitq[y]]].st = OP_ISSUED
       & (warp[waitq[y]].ops[wait_op[waitq[y]]].at = AT_REFUSED
          | warp[waitq[y]].ops[wait_op[waitq[y]]].at = AT_WAIT)
  end;

invariant "every waiting entry has a waiter record or a wake on its way"
  forall w: warp_t do forall i: op_t do
    (warp[w].ops[i].st = OP_ISSUED & warp[w].ops[i].at = AT_WAIT)
    -> wake_sig[w] | exists y: rank_t do y < waiters & waitq[y] = w end
  end end;

-- HELD UNITS
invariant "every hold belongs to its warp's replay"
  forall w: warp_t do
    hold[w].valid
    -> hold[w].op = warp[w].oldest
       & warp[w].ops[hold[w].op].st = OP_ISSUED
       & (warp[w].ops[hold[w].op].at = AT_REFUSED | warp[w].ops[hold[w].op].at = AT_WOKEN
          | warp[w].ops[hold[w].op].at = AT_COLLECT | warp[w].ops[hold[w].op].at = AT_PIPE
          | (warp[w].ops[hold[w].op].at = AT_WAIT & wake_sig[w]))
  end;

invariant "a held unit is free for its replay"
  holds_of(hold) <= units(mshr, queue, slot);

invariant "held and reported queue entries are free"
  !HOLD_PORT | port_holds(hold) + wake_count[RES_PORT] <= free_atomq(atomq);
