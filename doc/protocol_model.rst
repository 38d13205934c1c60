Protocol models of the memory path
==================================

Two Murphi models check the ordering and replay rules of the L1D and the LSU before and
alongside the RTL. ``model/sct_mem_msg.m`` models the memory path as messages, so every
interleaving of requests, responses and wake-ups is explored. ``model/sct_l1d_pipe.m``
models the L1D cycle by cycle, with its tables read at the start of a cycle and written at its
end, so that a request meeting a free, an install or an invalidation in one cycle is explored.
Both are checked with rumur at the smallest sizes at which requests collide. Against the
rules as first written they found a deadlock in the wake-up of order waiters, a FENCE
guarantee stated more strongly than the design gives, a second fence per warp that the L1D
had no room for, and seven same-cycle cases that the L1D pipeline must handle. Each is listed
below with its fix and the test that should reproduce it. The models were then brought into
line with the L1D and LSU RTL, rule by rule, as the comparison below records. Last, the stale
MSHRs of the L1D were added to both models, and with them the FENCE rule that the L1D gives
(loads after a fence see the L2 as it was when the fence completed). Both models pass with
them at their default sizes. With two MSHRs the message model then found that a stale MSHR
could answer a load with a newer value than a later load of the same thread to the same word
got from a fresh refill of the line (trace M). The L1D now holds a fresh MSHR's AR while a
stale MSHR of its line lacks data, both models have that rule, and the two-MSHR
configurations pass.

The memory-instruction flow then changed. A warp may have up to four memory instructions
between issue and acceptance, numbered in issue order, and the LSU refuses a request that is
not its warp's oldest unaccepted one. The pipeline model now has that flow, with the replay
entries of each warp, the hold of a freed MSHR or queue slot for the replay it woke, and
aborts. It found that a wake given to an entry that an abort then drops is lost, so that a
waiter of another CTA can wait for good (traces N and O). The model passes with a rule that
hands such a wake to the next waiter, and the microarchitecture notes now have that rule.

The message model was then brought to the same flow. It found that a load refused for a full
pending-request table can wait for good, because the notes wake it only by MSHR frees and the
table can be full of filled requests that wait for the writeback while no MSHR is open (trace
P). The model passes with such a load waiting for a freed table entry instead
(``TABLE_WAITS_ENTRY``). The RTL does not reach the case, because the table has as many entries
as the LSU has line tags, which the model leaves out (see trace P). The pipeline model now
stalls a load that finds no free line tag, as the LSU does, so it cannot reach this case either.

Last, the L1D moved to fill slots, and both models now have them. An MSHR frees at its last beat
and hands its line, its data and the answers still owed to the fill slot it took at allocation.
The slot installs the line and answers the requests, and a load miss merges into it until it
installs. A store or atomic is refused while its line has a slot, installed or not, and a FENCE
waits for the slots present at its start. Both models pass with these rules. They found three
points that the plan left open and that the L1D must follow:

- An invalidation must also mark stale a slot that has its data but has not installed. In the
  pipeline that is the slot of an MSHR whose last beat falls in the invalidation cycle, because
  the slot installs in the next cycle, after the invalidation (trace R).
- Order waiters must be woken when a slot frees. A store refused for a slot whose MSHR has
  already freed otherwise waits for good (trace S).
- The allocation units of ``WAIT_MSHR`` must count slots. A unit is a free MSHR with a free
  slot, and ``wake_count[WAIT_MSHR]`` counts the units gained in a cycle rather than the MSHRs
  freed.

The refusal of a store in the cycle that its slot installs is the case of DR-80 of the design
review (trace Q).

The pipeline model then gained the line hold of a store or atomic refused for order (DR-97).
From its first ``WAIT_ORDER`` refusal to its acceptance or drop, the request holds its line, and
a load miss to that line that would take a new MSHR or queue slot is refused with
``WAIT_ORDER``. The end of the hold counts one order wake. The checker records, at the first
refusal, the slots and the queued miss of the line, and checks that no new miss of the line is
taken and that the held request is refused again only while one of them is busy. Without the
hold the default run fails on trace T. The message model does not have the hold.

An atomic that finds the L1D's atomic queue full is refused with ``WAIT_PORT``, and the
waiters woken by freed queue entries hold one entry each until their replay is decided, as the
notes give for the write tracker. Both models have this rule and pass with it.

Message model
-------------

Each warp has one thread, which issues a nondeterministic sequence of loads, stores,
atomics, atomics with aq and FENCEs to any line, numbered in issue order. The scheduler
applies the holds of the microarchitecture notes: a warp issues while fewer than four of its
memory instructions are unaccepted and it has no replay entry, a load or store waits for the
warp's atomics, an atomic waits until every instruction of the warp is accepted and its stores
and load misses are done, and a FENCE issues only into an empty warp. An atomic may issue
behind an aq atomic of its warp that is still waiting for its fence. An issued or replayed
instruction waits in its collector unit, and the LSU takes the warp's oldest one there. The
choice between warps is free.

The LSU's order check and the L1D decide a request in one step. A request whose instruction is
not its warp's oldest unaccepted one is refused with ``WAIT_BEHIND``. Any other is accepted
(hit, merge into an MSHR, new MSHR, new queued miss, write-tracker entry, atomic entry, FENCE)
or refused with its resource (MSHR, pending-request table, write tracker, order, atomic queue).
A load whose line has a queued miss is refused for the MSHR resource. An acceptance is seen by
the scheduler in the same step and raises the warp's oldest-unaccepted count.

A refusal joins the LSU's waiters as the youngest of its resource, unless it is ``WAIT_BEHIND``,
and travels to the scheduler as a message that carries its instruction's number. The scheduler
makes it a replay entry. A ``WAIT_BEHIND`` entry is woken once its number is the oldest
unaccepted one, and an entry on an L1D resource is woken by ``wake[l]``, which is a second
message and arrives with the refusal or after it. A woken entry replays into a collector unit.
The L1D's frees are counted per resource (the allocation units gained by an MSHR free, a slot
free or a queue move, one order wake per slot free, a B response one write-tracker wake, an
atomic response one port wake, a written-back pending request one table wake), and a later step
of the LSU applies the counts not yet applied to the oldest waiters and to every order waiter. A
woken waiter holds its resource until its replay is decided. For the MSHR resource that hold
reserves an allocation unit, and for the atomic queue it reserves a queue entry. A
replay that takes no entry of the resource it was woken for, or whose entry is dropped, gives
the wake back to the count. The abort of a warp may rise while it has an unaccepted instruction
(``ABORTS`` warps in all). The scheduler then drops its entries and every refusal of the warp
that arrives, and the LSU clears the warp's waiter record and gives back its hold in the same
step.

FENCEs and the fences of aq atomics enter one fence queue in order (four entries, as in the
LSU). The L1D runs the head alone. When it starts it marks the MSHRs, fill slots, queued
misses, writes and atomics present, and it completes, invalidates every line and retires its
instruction once all of them are gone. An aq atomic queues its fence when its response arrives
and retires at the fence's completion.

The completion also marks every open MSHR stale. A stale MSHR still sends its AR, answers the
requests that merged into it before and frees as any other, but it installs nothing and takes
no merges. A later load miss to its line therefore takes a second MSHR or, with every MSHR
busy, joins the miss queue. A store or atomic to a line with a stale MSHR is refused for order,
and a later fence waits for a stale MSHR as for any other. Pending requests record the MSHR
they wait on, so that the fill of a stale MSHR answers only its own requests. An MSHR sends
its AR only while no other MSHR of its line is stale. A stale MSHR frees at its last beat in
this model, so the hold ends when the stale MSHR has its data, as in the L1D.

An MSHR and a fill slot are taken together, by a new miss or by the miss-queue head, which
takes them as soon as both are free. The R last beat frees the MSHR and gives its data, its
stale bit and its pending requests to the slot. The slot installs its line at any later step,
unless it is stale or errored, and takes merges only until then. The fill buffer answers a
slot's requests at any later step after the install, one step each, and the slot frees with its
last answer. A completing fence marks stale every slot that has its data and has not installed.

The AXI read channel has one outstanding read per MSHR ID. The L2 reads the line when it
takes the AR, and the R data of different IDs return in any order. In the error runs one read
returns an error, with a value that is never the line's. Writes use one ID, so the
L2 performs them and answers them in order, and the write tracker frees in order. The atomic
port is in order. Another core may write any line at any time, which exercises the FENCE and
aq rules.

The fill buffer writes back its requests one at a time and at any later step, which stands
for its rate of one writeback a cycle and for a collector that takes the writeback late. The
counts are likewise applied at any later step, not in the next cycle, and refusals of one warp
may arrive in any order. These give the checker more orders than the design has. Trace P needs
a writeback that comes late, which the design allows. A ``WAIT_BEHIND`` entry can also be woken
at its arrival here, which the design reaches only through a check-stage hand-over.

Pipeline model
--------------

One firing of the clock rule is one core cycle. Its inputs are the warp whose oldest collected
instruction enters the tag stage, an R last beat, a B response, an atomic response and the
writeback grant of the fill engine. Issue, replay, an abort and the L2's work happen between
cycles. A load enters the tag stage only while the loads in the pending-request table and the
decide stage leave a line tag free, since the table has one entry per tag.

Each warp issues a nondeterministic sequence of loads, stores, atomics, atomics with aq and
FENCEs, numbered in issue order. A warp issues while fewer than four of its memory
instructions are unaccepted and it has no replay entry. A load or store waits for the warp's
atomics, an atomic waits until every instruction of the warp is accepted and its stores and
load misses are done, and a FENCE waits for an empty warp. An issued or replayed instruction
waits in its collector unit, and the warp's oldest one there enters the tag stage. The
instruction number is the index of the instruction in the warp's sequence, so it never wraps.

A refusal becomes a replay entry of its warp, which waits behind an older instruction or on an
L1D resource until it is woken, and a woken entry replays between cycles. The abort of a warp
may rise between cycles while the warp has an unaccepted instruction (``ABORTS`` warps in all),
and it stays high.

In each cycle the model does the following, reading every table as it stood at the start of the
cycle:

- an R last beat frees its MSHR and gives its data and pending requests to the MSHR's slot;
- a slot filled in the previous cycle installs its line, unless it is stale or errored, and
  takes no merge after this cycle;
- with the writeback granted, one request filled in an earlier cycle is answered;
- a B or atomic response frees its entry and lowers the AR hold count of the MSHR of its line;
- an MSHR whose hold count is zero and whose line has no other stale MSHR sends its AR (at
  the earliest the cycle after allocation);
- the miss-queue head takes a free MSHR and a free slot;
- the running fence completes and invalidates every line once every MSHR, slot, queued miss,
  write and atomic that it marked at its start has gone in an earlier cycle, or else the queue
  head starts if no fence is running;
- an invalidation marks stale the MSHRs that were open at the start of its cycle and are still
  open at its end (an MSHR allocated in that cycle stays fresh, because its AR leaves later),
  and the slot filled in its cycle;
- a slot that has installed and owes no answer frees, and counts one order wake;
- the decide stage takes the request that was in the tag stage in the previous cycle. A request
  whose instruction is not its warp's oldest unaccepted one is refused with ``WAIT_BEHIND`` and
  changes no table. Any other is accepted or refused by the L1D. An acceptance raises the warp's
  oldest-unaccepted count in its cycle, and a refusal reaches the scheduler in the next cycle;
- a load miss that needs a new MSHR or a queue slot takes one only if the allocation units
  exceed the reserved units, or if it is the replay that holds a unit;
- the scheduler drops the entries of an aborting warp and every refusal of that warp that
  arrives;
- the LSU wakes waiters with last cycle's free counts, and the wake reaches the scheduler in the
  next cycle;
- the scheduler wakes a ``WAIT_BEHIND`` entry whose number was the oldest unaccepted one at the
  start of the cycle.

The line valid bits take a store's eviction first, then the install, then the invalidation, so
an invalidation also removes a line installed in its cycle. The model contains every table of
the L1D (tags and valid bits, MSHRs, pending-request table, miss queue, fill slots, write
tracker, atomic queue), the fence queue, the LSU's waiter list and holds, and the replay entries
of the scheduler.

The allocation units, the atomic queue entries and their holds follow the microarchitecture
notes (Held resources). An atomic that finds the atomic queue full, or finds no free entry
beyond those reserved, is refused with ``WAIT_PORT``, after the order checks.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value in the model
   * - Allocation units
     - the lesser of the free MSHRs and the free fill slots while the miss queue is empty, plus
       free queue slots
   * - ``wake_count[WAIT_MSHR]``
     - units gained in the previous cycle, not counting the unit that a miss took in it
   * - Reserved units
     - holds, plus the count reported in the cycle
   * - ``wake_count[WAIT_PORT]``
     - atomic responses in the previous cycle, plus the port wakes given back in it
   * - Reserved atomic queue entries
     - port holds, plus the count reported in the cycle
   * - Hold
     - set in the cycle after its waiter is woken, ended when its request is decided or its
       entry is dropped

The switches at the top of the file name the same-cycle rules and the order and replay rules
below. Each is true in the design or in the rules settled below, and the removal runs below
show which of them the checker needs.

Properties
----------

Both models check the same properties of the memory path and the same order and replay
rules. A message or response that its receiver does not expect fails an assertion (R data for
an MSHR with no read out, a B or atomic response with nothing outstanding, a refusal for an
instruction that the scheduler has not sent, a wake for a warp with no waiting entry, an ARID
reused while its read is outstanding).

- Ownership: no line has two fresh MSHRs, two queued misses or one of each, no line is
  installed while it has a fresh MSHR or a queued miss, and every pending request waits on the
  miss of its own line. Stale MSHRs are left out, so a line may have any number of them. A fresh
  slot that has its data and has not installed is the only fresh miss of its line, every open
  MSHR has a slot of its own line that no other MSHR has, and every filled request is owed by
  a slot of its own line.
- Errors: no load hits a line installed from an errored read.
- Data: a load or atomic returns the value of the latest store or atomic of its thread to
  that word, or a later value. It returns no value from a later access of its thread, and a
  later load of the thread never returns an older value than an earlier one.
- Order: the writes of one thread to one word reach memory in program order.
- FENCE and aq: a load after a FENCE or an aq atomic sees at least what the L2 held when its
  fence completed and invalidated the cache. This is the L1D's rule. For a FENCE it is also the
  interface specification's, and for an aq atomic it implies the specification's (the L2 at
  the atomic's response).
- Stale data: at each invalidation the checker marks the open MSHRs and the filled slots not yet
  installed whose read data are older than the L2 (the line was written between the L2's read
  and the invalidation). No marked MSHR or slot is fresh, and none installs its line, so data
  read before an invalidation reach only the requests accepted before it. No line has two stale
  MSHRs, which lets the L1D record a single stale MSHR for each held AR.
- Atomics seen by other warps: a load accepted after an atomic's response has arrived
  returns that atomic's result or a later value (the row of the interface specification's
  table for an atomic and a load miss of other warps).
- Retirement: every instruction retires exactly once and never before its acceptance. An
  instruction of an aborting warp retires once, as accepted or as dropped, and only a refused
  instruction of an aborting warp is dropped.
- Order of acceptance: no instruction is accepted while an older memory
  instruction of its warp is unaccepted, checked at each acceptance and in every state, and a
  warp's accepted instructions are exactly those below its oldest-unaccepted count, so its
  acceptances follow its issue sequence.
- Replay entries: a warp's entries leave the replay queue in sequence order
  (checked at each replay), a warp has at most one woken entry, only its oldest unaccepted
  instruction waits on an L1D resource, every LSU waiter record belongs to a refused or
  waiting instruction, and every waiting entry has a waiter record or a wake on its way.
- Held units: a hold belongs to its warp's oldest unaccepted instruction while
  that instruction is refused, woken or being replayed, the held units never exceed the free
  units (in the message model, the held units and the MSHR count not yet applied), and a
  replay that holds a unit always finds one (checked at its decision). The same is checked for
  the atomic queue: the port holds and the port count reported (in the message model, not yet
  applied) never exceed the free queue entries, and a held replay always finds an entry.
- Line holds: while a store or atomic holds its line, no miss of the line takes a new MSHR or
  queue slot, and the request is refused for order only while a slot or the queued miss that
  its line had at its first refusal is busy (a queued miss hands its place to the slot it takes).
  A held request ends its hold only by its own acceptance or drop, and no hold is left when
  every instruction has retired.
- Deadlock: the checker finds no state in which work is left and nothing can happen. The
  message model reports a state in which no rule is enabled. Its graph has cycles, because a
  replay refused again gives its wake back and can be woken by it, so a warp caught in such a
  cycle for good would not be reported. The pipeline model ticks idle cycles, so a hang shows
  as a state whose every successor is itself, which rumur's stuttering detection reports.

Covers make sure that the interesting cases are reached. A cover that is never hit fails the
run. They include a refusal woken at its arrival and refused again (DR-07 of the design
review), a write by another core between a refill's read and its data (DR-09), a fence that
waits for a miss, a fence queued behind another, two fences of one warp queued, an aq fence
that waits for a later atomic of its own warp, an atomic refused for the atomic queue, a load
refused behind a queued miss of its line (in the pipeline, in the cycle that miss moves), a
merge in the cycle its MSHR frees, a miss in the cycle a write to its line is answered, a store
refused in the cycle its MSHR frees, a line request and an install in the cycle of an
invalidation, an MSHR open at an invalidation, a stale MSHR answering a request, a stale MSHR
whose data are older than the invalidation, a load miss beside a stale MSHR of its line
(queued at one MSHR, a second MSHR at two) and an AR held behind a stale MSHR of its line (hit
trivially at one MSHR).

The covers of the fill slots are a merge into a filled slot, an MSHR allocated while a slot of
its previous line still answers, a store refused for an installed slot that owes answers (the
case of DR-80), an atomic refused for a slot, a fence that waits for a filled slot, a filled
slot not installed at an invalidation, an errored line not installed, and a miss queued for
want of a slot while an MSHR is free (reached only with a third line or an error). The
pipeline model also covers an answer held after its slot installed.

The covers of the order and replay rules are a request refused behind an older refusal, two
instructions of one warp in the tag and decide stages, a ``WAIT_BEHIND`` entry woken in the
cycle after the acceptance before it, a refusal woken in its decision cycle and at its arrival,
a woken replay refused again and one that takes no entry of its resource, a replay taking its
held unit, a fresh miss refused because the free units are held, an atomic refused for a full
atomic queue, a fresh atomic refused because the free queue entry is held, a replay taking its
held queue entry, an entry dropped, a refusal dropped at its arrival, an instruction dropped
behind a dropped one and a woken entry dropped.
The message model has the same covers where its steps allow, and also a second instruction of
a warp sent before the first is accepted, a load refused for a table of filled requests and a
waiter on the table woken. Its abort covers are states from which a drop must follow (an
aborting warp with a replay entry, a woken entry, a refusal or a wake on its way, and a younger
instruction left behind a dropped one).
The covers of the line hold are a load miss refused behind a held line, a held store or atomic
refused again, a held store or atomic accepted, and a drop that ends a line hold (reached in the
abort configuration).
A cover that a configuration cannot reach by its sizes is written so that it is hit trivially
there (for example at ``ABORTS: 0`` or at two lines). The abort covers are reached in the abort
configuration, the held-unit covers in the three-line configuration (a replay taking its held
unit also at the default size), and the others at the default size. A ``WAIT_BEHIND`` entry
woken at its arrival needs an acceptance at the check stage in the cycle of the refusal, and
the model has no check-stage hand-over except the FENCE, which is never refused behind, so that
case is not reached.

Sizes and results
-----------------

Every configuration has two warps of one thread, one word per line, one fill slot more than
MSHRs, a write tracker of one entry, one atomic in flight and a fence queue of four entries.
Both models issue up to two instructions per warp, the second before the first is accepted,
four in all unless the table says otherwise. The default configuration is the one in the files,
with one write by another core, no abort and no errored read. ``make model`` runs every row of
the table except the pipeline model with two MSHRs.

.. list-table::
   :header-rows: 1

   * - Model and configuration
     - Lines
     - MSHRs, slots, queue, pending requests
     - Instructions
     - States
     - Time
   * - Message, default
     - 2
     - 1, 2, 1, 3
     - 2 per warp
     - 6,254,719
     - 292 s
   * - Message, two MSHRs (``MSHRS: 2``)
     - 2
     - 2, 3, 1, 3
     - 2 per warp
     - 6,610,370
     - 172 s
   * - Message, abort (``TOTAL: 3``, ``ABORTS: 1``)
     - 2
     - 1, 2, 1, 3
     - 3 in all
     - 1,056,714
     - 54 s
   * - Message, error (``ERRORS: 1``)
     - 2
     - 1, 2, 1, 3
     - 2 per warp
     - 10,563,325
     - 209 s
   * - Pipeline, default
     - 2
     - 1, 2, 1, 3
     - 2 per warp
     - 2,179,253
     - 191 s
   * - Pipeline, abort (``TOTAL: 3``, ``ABORTS: 1``)
     - 2
     - 1, 2, 1, 3
     - 3 in all
     - 536,882
     - 55 s
   * - Pipeline, three lines (``LINES: 3``, ``EXTERNAL: 0``)
     - 3
     - 1, 2, 1, 3
     - 2 per warp
     - 656,435
     - 60 s
   * - Pipeline, error (``ERRORS: 1``)
     - 2
     - 1, 2, 1, 3
     - 2 per warp
     - 3,269,413
     - 277 s

All rows of ``make model`` pass, with every cover hit. A cover that a configuration cannot
reach by its sizes is hit trivially there, as said above. The times are those of one ``make
model JOBS=2`` run, with two checker threads on an 8-thread machine shared with other jobs
(load average 2 to 6), so they vary between runs, except the two-MSHR and error rows of the
message model, which were run alone with four checker threads (750 MB and 1,060 MB). Separate
runs of the two defaults under ``/usr/bin/time`` used 623 MB (message, 275 s) and 236 MB
(pipeline, 189 s). ``make model`` gives each run as many threads as the machine has.

The refusal for a full atomic queue and the port holds added 18% to 28% to the states of the
pipeline runs and 51% to 67% to those of the message runs, because a refused atomic now goes
through a refusal, a wake and a replay where it was held before. With two checker threads the
two-MSHR and error rows of the message model took 424 s and 476 s, and with four 172 s and
209 s. Cut to three instructions in all, they explore 353,293 and 512,396 states, but the
two-MSHR run then leaves the covers of a queued miss and of a woken replay that takes no entry
unhit, so that cut is not used.

Fill slots made the message model larger. With every step of a slot (install, each answer, its
free and the queue move it allows) a rule of its own, the default explored 7,581,829 states in
390 s, past five minutes. The present model frees a slot in the step of its last answer or of
its install, moves the queue head in the step that frees the MSHR or slot it needs, and answers
a request only after its slot has installed, because in the L1D one row read serves the
install and the answers and the queue head takes the next MSHR in the next cycle. These only
remove orders that the design does not have. Both models passed the larger form too, the
message model as above (every cover hit, no error) and the pipeline model as it is.

The pipeline model with two MSHRs was last run before fill slots, with one instruction in flight
per warp (``INFLIGHT: 1``), three lines and four pending requests. It explored 2,252,041
states in 368 s, past five minutes, and found no error, so it is left out of ``make model``,
and it was not run with fill slots. The abort configurations have three instructions in all,
because at four the pipeline's abort run (before fill slots) had explored 3.3 million states in
more than five minutes when it stopped on trace O. The three-line configuration has no write
by another core, because with one it had explored 1.2 million states after three and a half
minutes (before fill slots) with its queue of unexplored states still growing. A fresh miss
refused because the free units are held needs three lines and four loads, and a miss queued for
want of a slot needs three lines or an errored read, so only the three-line and error runs
reach them.

Without the stale MSHR's AR hold (``HOLD_AR_FOR_STALE: false``) the message model with two
MSHRs stopped on trace M after 1,491,712 states (69 s with one checker thread, measured on the
message model of one instruction per warp at three lines), and that run was not repeated on
the present model.

Each run was made with these commands, from the repository root:

.. code-block:: sh

   mkdir -p build/model
   rumur --deadlock-detection stuttering --pack-state off --threads 2 \
       model/sct_mem_msg.m --output build/model/sct_mem_msg.c
   cc -std=c11 -O2 -mcx16 -o build/model/sct_mem_msg build/model/sct_mem_msg.c -lpthread
   /usr/bin/time -f "%e s %M KB" build/model/sct_mem_msg

The pipeline model is run the same way. ``make model JOBS=2`` makes the other configurations by
changing the constants with ``sed`` in a copy of the model in the build folder, checks that
each ``sed`` changed the expected number of lines, and then runs every configuration. It took
35 minutes 55 seconds in all, 1,829 s of it checking and the rest compiling.
Each check is stopped after 30 minutes. The verifier exits with 0 when it finds no error and
every cover is hit.

The earlier models, with one fence per warp and the other rules that the comparison below
replaced, also passed a deep message configuration with two lines, two pending requests and
five instructions in all. It has not been run on the present models.

Rules checked by removal
------------------------

Each rule below is a switch in a model. With the switch off, the checker should fail, so that
no rule is left unchecked and no property passes vacuously. The rules up to the stale MSHR's AR
hold were run on the models with stale MSHRs and one instruction per warp, at the default sizes
and with one checker thread, and each failure came within 90 seconds. On the present pipeline
model, with several instructions per warp, ``FORWARD_TO_DECIDE``, ``MERGE_ON_FREE``,
``HOLD_SKIPS_ACKED`` and ``STALE_ON_INVALIDATE`` were run again at the default size with one
checker thread and fail with the same symptoms within 65 seconds, while ``ORDER_WAKES_ALL`` no
longer fails (see below). The pipeline's ``HOLD_AR_FOR_STALE`` was not run again. The order and
replay rules, from ``ORDER_CHECK`` on, were run on the present pipeline model with one checker
thread, in the configuration named in the table, and each failed within 45 seconds. The first
failure found depends on the order in which the threads of the checker explore, so a run may
report another symptom of the same fault.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Model
     - Failure found
   * - A refill's AR waits for writes to its line
     - Message
     - A load returns a value before its thread's earlier store reached memory
   * - A refill's AR waits for atomics to its line
     - Message
     - A load returns a value older than its thread may see
   * - A store to a line with an MSHR or queued miss is refused
     - Message
     - A load returns a value newer than a later access of its thread
   * - An atomic to a line with an MSHR or queued miss is refused
     - Message
     - A load returns a value older than its thread may see
   * - Stores and atomics evict their line
     - Message
     - A load hits its line before its thread's store reached memory
   * - Order waiters are all woken by an MSHR free
     - Message, and the pipeline model with one instruction per warp
     - Deadlock (trace A)
   * - MSHRs open at an invalidation are stale
     - Both
     - A fresh MSHR holds data older than an invalidation (trace L)
   * - The decide stage sees the previous cycle's updates
     - Pipeline
     - Two misses for one line (trace E)
   * - A merge in the cycle its MSHR frees takes that fill
     - Pipeline
     - A request left on a freed MSHR (trace F)
   * - The AR hold count leaves out writes answered in its cycle
     - Pipeline
     - Deadlock, an AR never sent (trace I)
   * - A refusal arriving with a free of its resource is woken
     - Pipeline
     - Deadlock (trace J)
   * - An AR waits while a stale MSHR of its line lacks data
     - Message, two MSHRs
     - A load returns a value newer than a later load of its thread (trace M)
   * - A request goes to the L1D only as its warp's oldest unaccepted instruction
       (``ORDER_CHECK``)
     - Pipeline
     - An instruction accepted while an older one of its warp is unaccepted
   * - A ``WAIT_BEHIND`` entry waits until its number is the oldest unaccepted one
       (``BEHIND_WAITS_OLDEST``)
     - Pipeline
     - A replay entry leaves ahead of an older one
   * - A refusal takes part in the wake-up of its decision cycle (``REFUSAL_JOINS_WAKE``,
       which replaces the arrival rule above)
     - Pipeline, and three lines
     - Deadlock. A load decided in the cycle after its line's last beat finds the pending-request
       table full of filled requests and is refused, and the only count of that free is
       reported in its decision cycle
   * - A woken MSHR waiter holds a unit for its replay (``HOLD_UNITS``)
     - Pipeline, three lines
     - More units held than are free, because a fresh miss took a held unit
   * - A drop clears the waiter record before the wake-up of its cycle (``DROP_ENDS_WAIT``)
     - Pipeline, abort
     - A waiter record left for a dropped instruction
   * - A wake that its replay did not use goes to the next waiter (``PASS_UNUSED_WAKE``)
     - Pipeline, abort
     - Deadlock (trace N)
   * - ``ORDER_CHECK``
     - Message
     - An instruction accepted while an older one of its warp is unaccepted (917 states)
   * - ``BEHIND_WAITS_OLDEST``
     - Message
     - A replay entry leaves ahead of an older one (27,792 states)
   * - ``DROP_ENDS_WAIT``
     - Message, abort
     - A waiter record left for a dropped instruction (3,639 states)
   * - ``PASS_UNUSED_WAKE``
     - Message, abort
     - Deadlock, trace N with the refusal of the woken entry dropped at its arrival
       (149,221 states)
   * - A load refused for a full pending-request table waits for a freed entry
       (``TABLE_WAITS_ENTRY``)
     - Message
     - Deadlock (trace P, 75,615 states)
   * - A store or atomic to a line with a slot that has not installed is refused
       (``REFUSE_WRITE_ON_SLOT``)
     - Both
     - A load returns a value before its thread's earlier store reached memory (trace Q, 100,130
       states in the pipeline, 72,743 in the message model)
   * - An invalidation marks stale a filled slot that has not installed
       (``STALE_SLOT_ON_INVALIDATE``)
     - Both
     - A fresh slot holds data older than an invalidation (trace R, 677,846 states in the
       pipeline, 89,502 in the message model)
   * - A slot free wakes every order waiter (``ORDER_WAKES_ON_SLOT``)
     - Both
     - Deadlock (trace S, 576,452 states in the pipeline, 1,256,335 in the message model)
   * - A load merges into a filled slot until it installs (``MERGE_INTO_SLOT``)
     - Both
     - A line installed while it has a fresh MSHR (pipeline, 15,833 states), and a second fresh
       miss beside a filled slot (message, 7,200 states)
   * - A unit needs a free MSHR and a free slot (``UNITS_COUNT_SLOTS``)
     - Message
     - More units reserved than are free (1,782,174 states)
   * - A load enters the tag stage only with a free line tag (``LOAD_NEEDS_TAG``)
     - Pipeline
     - Deadlock, trace P in the pipeline, now that answers can be held (1,268,303 states)
   * - A store or atomic refused for order holds its line (``ORDER_HOLD``)
     - Pipeline
     - A new miss to a held line (trace T, 359,362 states, 43 s)
   * - A woken port waiter holds an atomic queue entry for its replay (``HOLD_PORT``)
     - Both
     - A fresh atomic takes the entry that a woken replay holds, and the replay finds the queue
       full (653,409 states in 79 s in the pipeline, 481,882 states in 33 s in the message
       model)
   * - An errored line is never installed (``SKIP_ERROR_INSTALL``, with ``ERRORS: 1``)
     - Both
     - A line installed while it has a fresh MSHR, because a load decided after the last beat
       took a new MSHR beside the errored slot, which takes no merge (16,597 states in the
       pipeline, 16,807 in the message model)

The fill-slot rows were run on the present models with one checker thread, at the default
size unless the row says otherwise, and each failure came within 160 seconds. The
``HOLD_PORT`` row was run at the default size with one checker thread. Two parts of the plan's
rules are not needed by the checker, and the design keeps them:

- ``REFUSE_WRITE_ON_INSTALLED``, the refusal of a store or atomic while an installed slot still
  owes answers. Without it both models pass every property (1,856,295 states in the pipeline,
  4,200,377 in the message model), and only the cover of such a refusal is not hit. The slot
  takes no merge after its install and the store evicts the line, so a later load of the
  thread misses and reads the L2 behind the store. The refusal costs a delay only.
- ``FENCE_WAITS_SLOTS``, the wait of a FENCE for the slots present at its start. Without it
  the message model passes (4,286,896 states), because the invalidation turns stale every slot
  that has not installed, and a slot that has installed is removed by the invalidation.
  The pipeline passes without it as well (1,690,456 states).

``UNITS_COUNT_SLOTS`` passes in the pipeline at the default size (1,619,885 states), where a
slot never binds. With one errored read (``ERRORS: 1``) a slot binds, and the pipeline then
fails on a unit count that falls without an allocation (737,066 states, 74 s).

The message-model rows above the order and replay rules were run on the message model of one
instruction per warp and have not been run again on the present one. The five rows of the
present message model were run with two checker threads at the default size or in the abort
configuration, each with the one switch off, and each failed within five seconds.
``HOLD_UNITS`` was not run on the message model, because a fresh miss meets a held unit only
with three lines, which the message model no longer has by default.

Four switches no longer fail when turned off at the default size, and are kept because the
RTL has all of these rules:

- ``ORDER_WAKES_ALL`` of the pipeline model (each MSHR free wakes every order waiter). With it
  off the present model passes (1,222,679 states), because an order waiter woken alone passes
  its wake on once its replay is decided (``PASS_UNUSED_WAKE``), so order waiters are woken one
  after another and trace A cannot arise. The message model now has the same rule, and its
  switch was not run again.

- ``QUEUE_FIRST`` (the queue head takes any free MSHR before a new miss). Its failure, trace H,
  needs a third line, and the default pipeline configuration has two. With three lines and the
  switch off, the checker fails within two seconds on one MSHR given to two misses.
- ``FENCE_DONE_AFTER_FREE`` (a fence completes after the cycle its last MSHR frees). With the
  RTL's order of valid-bit updates the invalidation also removes a line installed in its own
  cycle, so trace K cannot happen even when the fence completes in the cycle of the last
  beat. The run without the switch passes (942,822 states). The RTL keeps both protections.
- ``FENCE_WAITS_MISSES`` of the message model (a fence waits for the MSHRs and queued misses
  present at its start). It failed with trace C until stale MSHRs were added. Now a refill that
  the fence does not wait for turns stale at the invalidation and installs nothing, so the run
  without the switch passes (1,545,188 states).

Rules settled
-------------

These rules were settled while writing the models, and the models pass with them. The first
two belong in the interface specification (Memory ordering), the rest in the microarchitecture
notes (Memory instructions). The interface specification's row for an atomic and a load miss
of other warps holds as written.

- Loads after a FENCE see every value that was in the L2 when the FENCE was issued, which
  includes every write that the L2 performed before answering an earlier access of the warp.
  A write performed while the FENCE waits may or may not be seen. The L1D gives more: it
  marks the MSHRs still open at the invalidation stale, so they install nothing, and loads see
  the L2 as it was when the FENCE completed. The interface specification (Memory ordering)
  now states this stronger rule, and the models check it.
- After an LR or AMO with aq, the warp's later loads see the L2 as it was when the response
  of the instruction's last lane arrived.
- An invalidation marks stale every MSHR open at the start of its cycle and still open at its
  end. An MSHR allocated in that cycle, by a new miss or by the miss-queue head, stays fresh,
  because its AR leaves in a later cycle. A stale MSHR sends its AR if it has not, answers the
  requests merged into it before the invalidation, counts for the AR holds, frees and wakes
  waiters as any other. It installs nothing and takes no merges, so a load miss to its line
  allocates a second MSHR or joins the miss queue, and the ownership rule holds over fresh
  MSHRs only. A store or atomic to its line is refused for order, and a fence that starts
  while it is open waits for it. At two MSHRs or more this rule alone breaks the order of one
  thread's loads to one word (trace M), so a fresh MSHR holds its AR while a stale MSHR of its
  line has not received its last beat. A line has at most one stale MSHR, because the fence
  that could mark a second one stale first waits for the older one to free, so a stale MSHR
  never waits for another and the hold adds no cycle of waits.
- An aq atomic instruction queues its fence when the response of its last lane arrives, and
  retires only after the invalidation, so the warp's later loads wait for it.
- An atomic of a warp may issue while the warp has an aq atomic in flight. The fences of both
  queue in the LSU's fence queue, which the L1D serves one at a time in order. A fence waits
  for every write and atomic accepted before it starts and for the MSHRs and queued misses
  present at its start.
- Each MSHR free wakes every waiter on ``WAIT_ORDER``. Oldest-first wake-up is kept for the
  other resources, because a waiter that gets an entry of one of them always frees an entry
  of the same resource later, and the models find no deadlock there.
- In the message model, the counts of frees and of wakes given back are applied in a step of
  their own, to the waiters that have joined by then, and an unused count frees its units.
  An MSHR free counts one allocation unit and wakes every order waiter, a B response counts one
  write-tracker wake, and, with ``TABLE_WAITS_ENTRY``, a written-back pending request counts
  one wake of the table. A waiter on the table holds no unit, and its replay gives the wake back
  unless it takes a table entry.
- In the pipeline model, ``wake_count[WAIT_MSHR]`` counts the allocation units gained in the
  previous cycle (see Fill slots below). The LSU keeps the waiters, and a refusal
  joins them as the youngest in its decision cycle, in which the count of the frees of the
  previous cycle is applied. The wake and the refusal reach the scheduler one cycle later.
- The decide stage sees the tables as the previous cycle left them. The tag stage's compares
  are corrected with that cycle's allocation, install, eviction, invalidation, queue move,
  MSHR free and write or atomic free.
- A load that merges into an MSHR in the cycle of its last beat is owed by that MSHR's slot.
- A load whose line has a queued miss is refused for ``WAIT_MSHR`` rather than merged, so each
  line has at most one queued miss and a queued miss has exactly one pending request.
- The miss-queue head takes any free MSHR in every cycle, ahead of new misses, and a new miss
  joins the queue while the queue is not empty.
- An MSHR counts the writes and atomics to its line that are still unanswered when it is
  allocated or its queued miss moves, leaving out any answered in that cycle. Its AR leaves
  when the count reaches zero.
- A FENCE completes at the earliest in the cycle after its last MSHR or slot frees. The
  invalidation is applied after the install of its own cycle, so no line installed in that cycle
  survives it.
- The L1D keeps in-flight atomics in order, for their in-order responses and for the AR holds.
  When that queue is full the atomic is refused with ``WAIT_PORT``.
- A line request's acceptance reaches the scheduler no later than its first writeback. In the
  pipeline model it reaches it in its decision cycle.

The flow with several memory instructions per warp, as first written, left these points open,
and the pipeline model settles them as follows. The first was a fault of the microarchitecture
notes. It and the drop, hold count and allocation points below are now in the notes (Launch and
abort, Held resources), in the form the model has. The others are readings of the notes.

- A woken entry that is dropped, or whose replay is decided without taking an entry of the
  resource it was woken for, passes its wake on. The LSU keeps, per warp, the resource that
  woke its oldest instruction until that instruction's replay is decided or its entry is
  dropped, and then counts one free of that resource in the next cycle's wake-up unless the
  replay took an entry of it (a new MSHR or queue slot, a write-tracker entry, an atomic
  entry). For ``WAIT_MSHR`` this record is the hold, and its unit stays reserved through the
  cycle of the count. Without the rule the checker finds traces N and O
  (``PASS_UNUSED_WAKE``). ``WAIT_ORDER`` wakes every waiter, so it keeps no record.
- A drop clears the warp's LSU waiter record in its own cycle, ahead of that cycle's wake-up,
  so a count is never given to a dropped waiter (``DROP_ENDS_WAIT``). A hold ends at the drop
  of its entry.
- A drop names its instruction, as ``drop[l][m]`` does by its number modulo 4.
- The L1D sees the LSU's holds directly, where the notes send their number on ``held_count``.
- An MSHR or queue slot freed in a cycle can be allocated from the next cycle, the cycle in
  which it is reported and reserved. The decide stage reads the tables as the previous cycle
  left them, so this holds by construction.
- The order check is made at the decide stage, against the oldest-unaccepted count at the start
  of the cycle. The model decides one request per cycle, so the count already includes every
  earlier decision.
- The LSU stages between the staging register and the request stage are left out. An instruction
  enters the tag stage from its collector unit, the warp's oldest collected instruction first,
  which is the staging register's pick.
- A hold starts in the cycle after its waiter is woken, and the units reported in a cycle are
  reserved as a whole in that cycle. A woken waiter on ``WAIT_MSHR`` holds a unit even when its
  refusal was for a full pending-request table or a queued miss of its line, which need none.
- A warp may issue while a refusal of its own is on the way to the scheduler. The notes now
  also hold issue in the cycle in which such a refusal arrives, so the model explores more
  orders than the design allows there. The message model does the same.
- In the message model a wake for an aborting warp is dropped at the scheduler, whose entry is
  dropped with its hold given back, and only a warp that is not aborting must have a waiting
  entry for a wake or a wake for a waiting entry.

The depth of the atomic queue (16 in the RTL) is left to the RTL. A full queue refuses atomics
until a response frees an entry, which the models check at one entry.

Fill slots
~~~~~~~~~~

The plan gives the fill slots in outline (an MSHR freed at its last beat, a slot taken at
allocation that holds the data, the answers and the install, merges until the install, stores
and atomics refused on a line with a slot, FENCE waiting for slots, no install of an errored
line). Writing the models needed these rules besides. The first three are faults of the plan,
which the checker finds without them. The others are readings of the plan.

- An invalidation marks stale every MSHR open at the start of its cycle and still open at its
  end, as before, and every slot that has its data and has not installed at the end of its
  cycle. In the pipeline that is exactly the slot of an MSHR whose last beat falls in the
  invalidation cycle. A stale slot answers its requests and frees as any other, installs
  nothing and takes no merge. Without this rule a slot installs data read before the
  invalidation (trace R, ``STALE_SLOT_ON_INVALIDATE``).
- Order waiters are woken when a slot frees, with the count equal to the number of warps as
  before. An MSHR free no longer wakes them, because the line stays refused while its slot
  lives. Without this rule a store refused for a slot whose MSHR has freed waits for good
  (trace S, ``ORDER_WAKES_ON_SLOT``).
- An allocation unit of ``WAIT_MSHR`` is a free MSHR with a free slot while the miss queue is
  empty, or a free queue slot, so the units are the lesser of the free MSHRs and the free
  slots, plus the free queue slots. ``wake_count[WAIT_MSHR]`` is the number of units gained in
  the previous cycle, not counting the unit a miss took in it. An MSHR free gains a unit only
  if a slot is free, and a slot free gains one only if an MSHR is free. The design has eight
  more slots than MSHRs, so the slots bind only while answers are held. Without slots in the
  count, a held replay can find its MSHR free and no slot (``UNITS_COUNT_SLOTS``).
- A slot installs its line in the cycle after the last beat, from the one row read that also
  serves the answers, and from that cycle takes no merge. A stale or errored slot installs
  nothing and takes no merge at all, so a new miss of its line may open beside it. A load miss
  to the line after that cycle hits, or, if the line was invalidated or never installed, takes a
  new MSHR and slot beside the old slot.
- The fill engine answers one request a cycle, from the cycle of the install on, and may be
  held by the writeback port for any number of cycles. A slot frees at the end of the cycle in
  which it has installed and owes no answer, and is free for allocation from the next cycle.
- The miss-queue head needs a free MSHR and a free slot. A new miss joins the queue when either
  is lacking, even with an MSHR free.
- A store or atomic to a line whose slot has installed and still owes answers is refused, as the
  plan gives. The checker does not need this part of the rule, because the slot takes no
  merge after its install and the store evicts the line (see the removal runs), but it costs
  only a delay and keeps one line rule for stores and atomics.
- An errored answer carries no value, and an errored slot frees as any other. A load after it
  misses and reads the line again.

Comparison with the RTL
-----------------------

We read the L1D RTL (``sct_l1d``, ``sct_l1d_miss``, ``sct_l1d_write``, ``sct_l1d_atom``), the
fence queue, atomic slots and refusal path of the LSU (``sct_lsu``, ``sct_lsu_retire``,
``sct_lsu_atom``) and the replay queue and memory holds of the scheduler (``sct_sched``,
``sct_sched_replay``), and compared each rule of the models with them. The LSU input was
being changed at the same time, so the LSU rows describe it as it stood before that change.
Where the two differed, the model was changed to the RTL and run again, and both models pass
with the RTL's rules. No rule of the RTL made a model fail, so no fault was found. The stale
MSHRs, compared later, made the message model with two MSHRs fail (trace M), and the hold of
a fresh MSHR's AR behind a stale one was then added to the RTL and to both models.

The flow with several memory instructions per warp was modelled from the microarchitecture
notes alone (Memory instructions, LSU and L1D), and no RTL of it was read. The fill slots were
modelled from the plan of the core (its L1D section) and the design review's rows DR-80 to
DR-82, and no RTL of them was read. The rows below
describe the flow of one instruction per warp, and the scheduler rows no longer match either
model.

.. list-table::
   :header-rows: 1

   * - Rule (switch)
     - Where the RTL does it
     - Result
   * - Decide sees the tables as the previous cycle left them (``FORWARD_TO_DECIDE``)
     - ``sct_l1d`` decides in the cycle of the compare (``hit``, ``miss_line_busy``,
       ``miss_ok``), from the registered ``valid_q``, ``tag_q``, ``state_q``, ``mline_q``,
       ``mq_valid_q`` and ``prt_valid_q``
     - Agree. The RTL has no separate tag stage, so no stale compare can arise.
   * - A merge in the cycle its MSHR frees takes that fill (``MERGE_ON_FREE``)
     - ``sct_l1d_miss``: ``fe_done`` is held low by ``new_merge`` on ``fe_mshr_q``, and the
       new entry is answered from ``fill_line`` through ``ans_match``
     - Agree. The RTL keeps the MSHR a cycle longer instead of handing the request to the fill.
   * - A merge into a queued miss in the cycle it moves follows it
     - ``sct_l1d_miss``: ``miss_ok_o`` is low on ``mq_match``, so the load is refused with
       ``WAIT_MSHR``
     - Differed. The models now refuse such a load, and the switch is gone.
   * - The queue head takes any free MSHR before a new miss (``QUEUE_FIRST``)
     - ``sct_l1d_miss``: ``mq_pop`` on any free MSHR, ``new_alloc`` only when the queue is
       empty, one ``free_idx``
     - Agree.
   * - An AR hold count leaves out writes answered in its cycle (``HOLD_SKIPS_ACKED``), and a
       refill's AR waits for writes and atomics to its line (``HOLD_AR_FOR_WRITES``,
       ``HOLD_AR_FOR_ATOMICS``)
     - ``sct_l1d_miss``: ``hold_wr_q`` and ``hold_at_q`` are set from ``lookup_hit_o`` of
       ``sct_l1d_write`` and ``sct_l1d_atom`` on ``hold_line_o``, and clear when
       ``wr_done_count_i`` and ``at_done_count_i`` reach the targets taken at allocation
     - Agree. The RTL compares running counts, so an answer in the allocation cycle cannot be
       counted twice. It also waits for older writes and atomics to other lines, which only
       delays the AR.
   * - A refusal arriving with a free of its resource is woken (``ARRIVAL_SEES_WAKE``)
     - ``sct_lsu_order``: ``arrive_woken`` from ``freed``; ``sct_sched_replay``:
       ``arrive_woken``
     - Agree. ``wake_count`` is registered one cycle after the free, for both sums alike.
   * - A free wakes every order waiter (``ORDER_WAKES_ALL``)
     - ``sct_l1d``: ``wake_count[WAIT_ORDER]`` is the number of warps when ``mshr_freed``
     - Agree.
   * - MSHR waiters are woken per freed entry
     - ``sct_l1d``: ``wake_count[WAIT_MSHR]`` is ``prt_freed`` plus ``mq_popped``
     - Differed. The models counted MSHR frees and pending requests. They now count pending
       requests and dequeues.
   * - A full atomic queue
     - ``sct_l1d``: ``aq_ok`` compares the free entries with ``port_reserved`` (the held
       entries and the wake count), or with zero for a request with ``req_port_held``, and an
       atomic without it is refused with ``WAIT_PORT``
     - Agree.
   * - A store or atomic to a line with an MSHR or queued miss is refused
       (``REFUSE_STORE_ON_MISS``, ``REFUSE_ATOMIC_ON_MISS``)
     - ``sct_l1d``: ``miss_line_busy`` from ``line_busy_o`` (``mshr_match`` or ``mq_match``)
       gives ``WAIT_ORDER``
     - Agree.
   * - Stores and atomics evict their line (``EVICT_ON_WRITE``)
     - ``sct_l1d``: ``evict`` on ``wt_alloc`` or ``aq_alloc`` clears ``way_hit``
     - Agree.
   * - Line valid bits in one cycle
     - ``sct_l1d`` TAG STATE: eviction, then install, then ``fence_stale``
     - Differed. The pipeline model took the invalidation first. It now takes it last.
   * - Fences (``FENCE_WAITS_MISSES``, ``FENCE_DONE_AFTER_FREE``)
     - ``sct_lsu_retire``: fence queue ``fq_*`` of four entries, ``fence_valid``;
       ``sct_lsu_atom``: ``want_fence`` and ``aq_state_q``; ``sct_l1d``: ``fence_state_q``,
       ``fence_wr_q``, ``fence_at_q``, ``fence_ready_wait``; ``sct_l1d_miss``:
       ``fence_wait_q``, ``mq_fence_q``, cleared at ``fe_done``
     - Differed. The models ran one fence per warp at once and waited for misses only. They
       now queue fences in order, run one at a time, and wait for writes and atomics too.
   * - Scheduler holds on memory instructions
     - ``sct_sched``: ``mem_ok`` from ``atomics_q``, ``loads_q``, ``stores_q``,
       ``mem_pending_q`` and ``rq_pending``
     - Differed. The models held an atomic behind an aq atomic of its warp. The hold is gone.
   * - MSHRs open at an invalidation turn stale (``STALE_ON_INVALIDATE``)
     - ``sct_l1d_miss``: ``stale_q`` is set by ``fence_stale_i`` on every busy MSHR and cleared at
       ``alloc`` and ``fe_done``, which win in their cycle; ``mshr_merge`` leaves stale MSHRs
       out, ``line_busy_o`` does not; ``fe_install_q`` is low for a stale MSHR and in the cycle
       of ``fence_stale_i``; ``fence_wait_q`` is set on every busy MSHR at ``fence_start_i``;
       ``ans_match`` answers the requests linked to the MSHR whether stale or not
     - Added. The microarchitecture notes then said only that stale MSHRs install nothing and
       take no merges, so the other rules were read from this RTL. They are now in the notes
       (Stale MSHRs). The message model with two MSHRs failed (trace M).
   * - An AR waits while a stale MSHR of its line lacks data (``HOLD_AR_FOR_STALE``)
     - ``sct_l1d_miss``: ``hold_stale_q`` and ``stale_pred_q`` are set at ``alloc`` from
       ``stale_hit`` and ``stale_idx`` (the stale MSHR of the request line in ``MSHR_WAIT`` or
       ``MSHR_READ``), or from ``mq_hold_q`` and ``mq_pred_q`` of the queue head, which were
       taken the same way when the miss was queued. Both clear in the cycle after
       ``stale_nodata`` of the recorded MSHR falls. ``ar_cand`` leaves out held MSHRs
     - Added to both models for trace M. The models test at the AR whether any other MSHR of
       the line is stale, where the RTL records it at allocation. The two agree, because a
       stale MSHR frees at its last beat in the models and no other MSHR of the line can turn
       stale while a fresh one waits.

The RTL also has stalls that the models leave out, because they only delay a request and free
themselves: a store waiting for room in the write data buffer (``wt_room``), a hit waiting
for room in the load output queue (``read_ok``), and the LSU's check stage waiting for a line
tag of a load, for room in the fence queue or, for a store with misaligned lanes, for its
warp's write responses.

Counterexamples and their tests
-------------------------------

Each trace follows the shortest counterexample that rumur found when run with one thread,
which searches breadth first, and is written as steps.
Warp 0 and warp 1 are in one CTA of the Small build unless a test says otherwise. "Latency
sweep" means that the test is repeated with the memory model's read latency (or atomic
latency) stepped one cycle at a time over at least eight values, so that one run puts the
two events in the same cycle.

A. Order waiters woken one at a time deadlock.

   1. Warp 1 loads line L. It misses and takes the MSHR.
   2. Warp 0 and then warp 1 store to L. Both are refused for order, warp 0 being the older.
   3. The refill of L completes. The MSHR free wakes one order waiter, warp 0.
   4. Warp 0's store is accepted. Warp 1 waits for a free that never comes.

   Test: two warps, each loading a word of one line and storing to that line in the next
   instruction, then exiting. Read latency 128 cycles, no other traffic. The CTA must
   complete.

   Top-level test ``order_wake`` (read latency 128, at most one read of a line outstanding).

B. The FENCE guarantee was stated at the FENCE's completion, which the design does not give.

   1. Warp 1's FENCE reaches the L1D and waits.
   2. Warp 0 loads line L. Its refill reads the old value from the L2.
   3. Another core writes L.
   4. The FENCE completes and invalidates. The refill then installs the old value.
   5. Warp 1 loads L and hits the old value, although the new one was in the L2 when the
      FENCE completed.

   This is allowed by the rule settled above. Test: while a FENCE waits behind another
   warp's refill of line L, the harness writes L behind the core. The reference model must
   accept either value for the fencing warp's next load of L, and must require the new value
   when the write was made before the FENCE was issued.

   Top-level test ``fence_race``. The RTL gives the stronger rule (the FENCE also waits for
   the refill), so the model's acceptance of the old value is never exercised, and no test
   may require the stronger rule because it was not specified when the test was written. With
   stale MSHRs the refill of step 2 turns stale at step 4 and installs nothing, so the models
   now require the new value (trace L).

C. DR-09, with the FENCE not waiting for misses.

   1. Warp 1 loads line L. Its refill reads the old value.
   2. Another core writes L.
   3. Warp 0 runs FENCE, which completes at once and invalidates.
   4. The refill installs the old value, and warp 0's load of L hits it.

   Test: as in the design review, the harness writes L between the AR of a refill of L and
   the FENCE. Read latency 128 cycles.

   Top-level test ``fence_refill``. With stale MSHRs the refill of step 1 turns stale at
   step 3, so the models now pass without the fence's wait for misses (see the removal runs).

D. An atomic issued behind an aq atomic of its warp needs a second fence. The first model
   stopped on this with an assertion, with room for one fence per warp. The RTL queues both
   fences in the LSU's fence queue instead, and the models now do the same and pass.

   Test: a lock acquired with ``amoswap.w.aq`` followed at once by ``amoadd.w.aq`` on a
   counter in another line and a load of data guarded by the lock. The harness writes the
   data behind the core just before it answers the ``amoswap``. The load must see it, and
   must wait for both fences.

   Top-level test ``acquire_chain`` (atomic latency 40). The scheduler hold of the first
   model does not exist in the RTL, so no kernel reaches it.

E. Without forwarding to the decide stage, two loads of one line in consecutive cycles both
   miss.

   1. Cycle 1: warp 1's load of L is in the tag stage.
   2. Cycle 2: it takes the MSHR, while warp 0's load of L is compared in the tag stage and
      finds no MSHR.
   3. Cycle 3: warp 0's load is decided on that stale compare and queues a second miss for L.

   Test: two warps whose first instructions load the same line, so that the coalescer sends
   the two line requests in consecutive cycles. A monitor on the AR channel fails if two
   reads of one line are outstanding, and the values must match.

   Top-level test ``same_line`` (read latency 60, at most one read of a line outstanding).

F. A merge in the cycle of the last beat is left on a freed MSHR.

   1. Warps 1 and 0 load line L. Warp 1 takes the MSHR and warp 0 merges.
   2. Warp 1 loads L again, and that load is decided in the cycle of the refill's last beat.
   3. It merges into the MSHR, which frees at the end of the cycle after handing its requests
      to the fill buffer. The new request is never answered.

   Test: one warp loads a line and then loads it again in a loop of independent loads, while
   a second warp's load started the refill. Latency sweep. The CTA must complete and every
   value must be right.

   Top-level test ``merge_fill`` (latency sweep of 16).

G. A merge in the cycle its queued miss moves is left behind.

   1. Warp 1 loads line M and takes the only MSHR. Warp 0's load of L is queued.
   2. The refill of M completes. In the next cycle the queued miss of L moves into the MSHR,
      and in that cycle warp 1's load of L merges into the queued miss.
   3. The move relinks the requests it saw at the start of the cycle, so the new one is never
      answered.

   The RTL refuses a load whose line has a queued miss, so this case cannot arise there, and
   the models now refuse it too. The refused load is woken by the dequeue.

   Test: a gather kernel that keeps every MSHR busy and the miss queue non-empty, with two
   warps loading lines that are queued. Latency sweep. The CTA must complete.

   Top-level test ``queued_merge``, which reaches the refusal and its wake-up by the dequeue,
   because the merge itself cannot happen in the RTL.

H. The queue head and a new miss take one MSHR.

   1. Warp 1's load of M takes the MSHR. Warp 0's load of L is queued.
   2. The refill of M completes and frees the MSHR.
   3. In the next cycle the queue head takes the MSHR, and warp 1's load of a third line N,
      decided in the same cycle, sees the MSHR free and takes it too.

   Test: a copy kernel with a stride of one line per lane on the Small build, so that all 32
   MSHRs and the miss queue stay full, at 128-cycle latency. Every loaded value is checked.

   Top-level tests ``miss_copy`` and ``miss_copy_bp`` (with AXI backpressure and jitter).

I. An AR hold count that includes a write answered in its own cycle never reaches zero.

   1. Warp 1's ``amoswap.w.aq`` on line L is accepted.
   2. Warp 0's load of L is decided in the cycle in which the atomic's response arrives. It
      takes an MSHR with a hold count of one.
   3. The response lowers the counts of the MSHRs that existed at the start of the cycle
      only, so the new MSHR's AR is never sent.

   Test: one warp runs atomics on a word of line L while another loads from L in a loop.
   Atomic-port latency sweep. The same case with stores needs a write-response latency
   sweep.

   Top-level test ``amo_line_load`` (atomics and stores, latency sweep of 8).

J. A refusal that arrives in the cycle of the free it waits for is lost if that cycle's
   count is not applied to it.

   1. Warp 1's load of L takes the MSHR. Warp 0's store to L is refused for order.
   2. The refusal reaches the scheduler in the cycle of the refill's last beat. Its
      ``refuse_seq`` equals the sum, and the free of that cycle goes to no waiter.

   Test: a store refused behind a load miss of the same line, with a latency sweep so that
   the report and the last beat meet. The scheduler's replay queue already applies the rule.

   Top-level test ``store_refill`` (latency sweep of 64).

K. A FENCE that completes in the cycle of its last MSHR's install keeps a stale line.

   1. Warp 1's load of L takes the MSHR. Its refill reads the old value.
   2. Another core writes L. Warp 0's FENCE arrives and waits for the MSHR.
   3. In the cycle of the last beat the FENCE completes and invalidates, and the install of
      the old line in the same cycle survives.
   4. Warp 0's load of L hits the old value.

   Test: the DR-09 test with a latency sweep.

   Top-level test ``fence_refill_sweep`` (latency sweep of 17).

L. Without stale MSHRs, a refill allocated while a fence waits keeps data older than the
   fence's invalidation.

   1. Warp 1's FENCE starts in the L1D and waits.
   2. Warp 0 loads line L. Its miss takes an MSHR that the fence does not wait for, and the L2
      reads the old value.
   3. Another core writes L.
   4. The fence completes and invalidates while the MSHR of L is open. Left fresh, it would
      install the old value and take the merge of warp 1's next load of L, which must see the
      new value.

   The checker stops at step 4, on the fresh MSHR that holds data older than the invalidation.
   Test: a FENCE held by another warp's store with a long write latency, a refill of L
   allocated behind it with a longer read latency, and a write to L behind the core after that
   refill's AR. The fencing warp's next load of L must not merge into the stale MSHR, so the
   L1D sends a second read of L while the first is still out. Whether the write comes before
   the FENCE completes depends on the write response, so both warps may return either value,
   and the word is declared racy.

   Top-level test ``fence_stale`` (read latency 400, write latency 150, four rounds). Its trace
   shows the second read of L while the first is out in the last three rounds, on both builds.
   In the first round the warps wait for instruction refills, the FENCE and the refill meet in
   another order, and one read of L is made. The harness option that fails a second read of a
   line is left off, because that read is the case under test.

M. With two MSHRs, a stale MSHR answers a load with a newer value than a later load of the same
   thread to the same word returns.

   1. Warp 1's FENCE starts in the L1D.
   2. Warp 0 loads line L. Its miss takes MSHR 1, whose AR leaves.
   3. The FENCE completes before the L2 has read L for MSHR 1, which turns stale.
   4. Warp 1 loads L. The stale MSHR takes no merge, so the miss takes MSHR 0. The L2 reads the
      old value, and the fill installs L.
   5. Warp 0 loads L again and hits the old value.
   6. Another core writes L.
   7. The L2 reads L for MSHR 1, and its fill answers warp 0's first load with the new value.

   Warp 0's loads of one word return the new value and then the old one, which breaks the rule
   that a thread sees its accesses to one address in program order. The one-MSHR
   configurations cannot reach this, because there the second miss waits in the miss queue
   until the stale MSHR has freed. The AXI slave may serve reads of different IDs in any
   order, so the L1D cannot rely on the order of its ARs.

   Fixed: MSHR 0's AR now waits at step 4 until MSHR 1 has its last beat, so its read of L
   comes after the L2's read for MSHR 1. Both models have the rule (``HOLD_AR_FOR_STALE``),
   and the message model with two MSHRs passes with it and fails with trace M without it (see
   the table of sizes and the removal runs).

   Test: a FENCE that waits for another warp's store, an atomic to L that holds the ARs of L's
   refills, a refill of L in the second MSHR that turns stale while held, and a second load of
   L by the same warp after a third line has freed the first MSHR. When the atomic is answered
   both ARs leave, the first MSHR first, and the harness changes a word of L one cycle after the
   first AR. The kernel flags a lane whose first load returns the new word and whose second
   load returns the old one, and the flag must stay zero. The changed word is declared racy,
   because each load alone may return either value.

   Top-level test ``stale_reorder`` (read latency 100, write latency 300, atomic latency
   1200). Before the fix it failed on both builds: the ARs left in the order shown, and lane
   5's flag was set. With the fix it passes on both. Its trace on the Small build shows the
   stale MSHR's AR (ID 1) at cycle 1875, the harness's write at 1876, that MSHR's last beat at
   1978 and the fresh MSHR's AR (ID 0) at 1981.

N. A woken entry dropped by an abort takes its wake with it.

   1. Warp 1 stores to line A, and the store takes the only write-tracker entry.
   2. A store of warp 0, in another CTA, and then warp 1's next store are refused with
      ``WAIT_WTRACK``. Warp 0 is the older waiter.
   3. The B response frees the entry. In the next cycle the count of one wakes warp 0.
   4. Warp 0's CTA traps before the replay issues. Its abort rises, and the scheduler drops the
      woken entry.
   5. Warp 1 waits on ``WAIT_WTRACK`` with the write tracker empty and no write outstanding, so
      no count will wake it. The checker reports a deadlock.

   This was a fault of the microarchitecture notes (Abort and launch, Refusal, replay and
   wake-up), which let an abort drop a woken entry but gave its wake to no one. The same
   happens on ``WAIT_MSHR`` and ``WAIT_PORT``. The notes now give the wake back (Held
   resources). It was found first at four instructions with an abort and two checker threads,
   and the steps above are the shortest trace, from the abort configuration without
   ``PASS_UNUSED_WAKE`` and one thread.

O. A woken replay refused for another resource, then dropped, loses its wake.

   1. Warp 0 stores to line A, and the store takes the only write-tracker entry. Warp 1 loads
      line A, and the miss takes the MSHR.
   2. Warp 0's next store, to line A, and warp 1's store to line B are refused with
      ``WAIT_WTRACK``. Warp 0 is the older waiter.
   3. The B response frees the entry, and the count wakes warp 0. Its replay is refused with
      ``WAIT_ORDER``, because the load miss of line A is still open. It used the
      ``WAIT_WTRACK`` wake and took no write-tracker entry.
   4. Warp 0's abort rises, and the refusal is dropped at its arrival.
   5. Warp 1's store waits on ``WAIT_WTRACK`` with the tracker empty, as in trace N.

   Found at four instructions with an abort and two checker threads, with a rule that passed
   the wake on only when a woken entry was dropped, so passing it on at the drop alone is not
   enough. With the rule settled above (the wake is passed on at
   the decision of the replay too) the abort configuration passes. Without an abort the
   wake comes back when the replay is accepted later, so both traces need one.

   Test for N and O: two CTAs on the Small build whose warps store to one line each, with a
   write-response latency long enough that the write tracker fills and stores of both CTAs are
   refused with ``WAIT_WTRACK``. A trap in the first CTA is swept one cycle at a time over the
   cycles between the B response that wakes its warp and that warp's replay, and again up to
   the replay's refusal for a line made busy by a load miss of the second CTA. The second CTA
   must complete. Top-level test ``abort_wake``, which does not exist yet.

P. A load refused for a full table of filled requests is never woken.

   1. Warp 1 loads line A twice, and warp 0 loads line A and then line B. Warp 1's first load
      takes the MSHR, and the other two loads of A merge, so the pending-request table (three
      entries) is full.
   2. The refill of A completes. Its three requests move to the fill buffer and the MSHR frees.
      The LSU applies the count of that free while no warp waits.
   3. Warp 0's load of B is decided while the three filled requests still wait for their
      writeback. The table is full, so the load is refused with ``WAIT_MSHR``.
   4. The fill buffer writes the three requests back. No MSHR is open and none will free, so
      nothing wakes warp 0, and the checker reports a deadlock.

   This is a fault of the microarchitecture notes (Held resources), which wake a waiter refused
   for a full table only by MSHR frees. The table can stay full of filled requests after their
   last MSHR has freed, because the fill buffer writes back one request a cycle and the
   collector may take a writeback late. At full size 64 filled requests take at least 64 cycles
   to drain. If the other warps of the CTA then wait at a barrier for warp 0, the core hangs.
   The pipeline model, which answered every filled request in the cycle after its fill when
   this was found, could not reach this case. With fill slots its answers can be held, and it
   reaches the case unless a load waits for a free line tag (``LOAD_NEEDS_TAG``), as the LSU
   does. The message model passes with a waiter on the table woken by written-back requests
   (``TABLE_WAITS_ENTRY``). The RTL has no such rule and, as given below, does not need it.

   Found with two checker threads and three lines. The steps above are the shortest trace,
   from one checker thread at three lines (3,488,766 states, 263 s), and the two-line default
   with the switch off gives the same trace.

   Test: on the Large build, 32 warps each load one word of line A twice, so that the 64
   entries of the table fill with requests merged into one MSHR. Warp 0 then loads line B, and
   the other warps run ALU instructions, whose writebacks delay those of the fill, and exit.
   Read-latency sweep, so that warp 0's load of B is decided while the table is still full
   after the refill of A. The CTA must complete.

   The top-level test ``table_drain_large`` is this sketch, and ``table_drain`` is its Small
   variant, in which 8 warps each load a pair of lines four times (two MSHRs, 64 requests).
   Each runs 33 CTAs one at a time. The other warps write, from the ALU, the register bank of
   warp 0's first fill writeback, and the read latency is swept over 31 cycles, so that in the
   CTAs after the first warp 0's load of B issues from 15 cycles before the last beat of A to 14
   after it on Small, and from 18 before to 12 after on Large. Both pass, but neither reaches
   the state of the trace. REPLAY_MSHR reads zero at the end of both runs and the retire trace
   shows no replay of the load, so it is never refused. A load of B that issues well before the
   refill sends its AR one cycle after the first fill writeback (4 cycles after the last beat on
   Small, 7 on Large), and a later one is decided after that writeback. We think the LSU holds
   the load because the 64 filled requests hold its 64 line tags (the LSU stalls on busy line
   tags rather than raising a refusal, as the microarchitecture notes give under LSU and L1D),
   and a writeback frees a tag and a table entry together, so a load never meets a table that
   is full of loads. The tests cannot show that from the ports. The L1D checker now asserts it
   (``a_prt_room_for_load``: no load request while the table is full), and the notes give the
   bound under Held resources. The assertion held in every top-level test of ``make test`` on
   both builds. That is a check in simulation, not a proof, and a change that kept a table
   entry after its tag is freed would reach the trace, which the assertion would then report.

Q. A store accepted in the cycle its slot installs is overwritten by the install (DR-80).

   1. Warp 1 loads line L. The miss takes the MSHR and a slot, and the L2 reads L.
   2. The last beat frees the MSHR and fills the slot. In the same cycle warp 0's store to L
      enters the tag stage.
   3. The store is decided in the next cycle. L has no MSHR, and without the rule for slots that
      have not installed it is accepted and evicts L. The slot installs L in the same cycle,
      after the eviction, with the value read before the store.
   4. Warp 0's next instruction, a load of the same word, hits the installed line and returns
      the old value while its own store has not reached memory.

   This is the same-cycle form of DR-80, whose fix the models have. The store must be refused
   with ``WAIT_ORDER`` from the allocation of the MSHR until the slot frees
   (``REFUSE_WRITE_ON_SLOT``). Found at the default size of both models.

   Test at the L1D's ports: warp 1 loads line L and misses. With the read latency fixed, warp 0
   presents a store to L in the cycle of L's last beat, in the cycle after (the install cycle)
   and in the second cycle after, one run each, while the writeback port is held for ten
   cycles after the last beat so that the slot owes its answer. Each store must be refused
   with ``WAIT_ORDER``, its wake must follow the cycle in which the slot frees, its replay must
   then be accepted, and a load of L after the store's B response must return the stored value.
   The case with atomics is the same with an atomic in place of the store.

   L1D unit testbench phases ``slot order store +0`` to ``+2`` and ``slot order atomic +0`` to
   ``+2``. The load output queue is first filled with three held answers of hits to another
   line, so that the held port keeps the answer in the slot (Test plan, section Fill-slot
   counterexamples at the L1D ports).

R. A slot filled in the cycle of an invalidation installs data read before it.

   1. Warp 1 loads line A, which misses and takes the MSHR and slot 0. Warp 0 issues a FENCE,
      which enters the fence queue, and warp 1 then loads line B.
   2. The last beat of A fills slot 0. The fence starts in that cycle and waits for slot 0. The
      load of B finds the MSHR busy and joins the miss queue in the same cycle, so the fence
      does not wait for it.
   3. The queue head takes the MSHR and slot 1 for B. Slot 0 installs A, answers warp 1 and
      frees. The AR of B leaves, and the L2 reads B.
   4. Another core writes B.
   5. The last beat of B fills slot 1 in the cycle in which the fence completes, because the
      fence waited only for slot 0. The MSHR of B frees in that cycle, so it is not marked
      stale, and slot 1 installs B after the invalidation with the value read before the write.

   A later load of B after the FENCE would hit the old value. The pipeline model found this
   trace, and the message model found the same fault in a shorter form (the load of B
   allocated after the fence started and filled before it completed). The plan carries the
   stale bit on the MSHRs only, which was enough while the install came with the last beat.
   The L1D must mark stale every slot that has its data and has not installed at the end of
   the invalidation cycle (``STALE_SLOT_ON_INVALIDATE``).

   Test at the L1D's ports: a store to line C is accepted, then a FENCE, which waits for the
   store. A load miss to line B is accepted after the fence has started. The B response of the
   store is swept one cycle at a time from four cycles before B's last beat to four cycles
   after, so that the fence completes in the cycle of that last beat in one run. The harness
   changes B's word between the L2's read of B and the fence's completion. After
   ``fence_done``, a load of B must miss and return the new value.

   L1D unit testbench phases ``fence race -4`` to ``fence race 4``. The L1D invalidates one cycle
   after the B response, so the run at -1 is the one whose invalidation falls in the cycle of the
   last beat. The phases ``fence race, engine busy, 1`` to ``4`` hold the fill engine on the
   answers of another line, so that B's slot has its data and waits for the engine when the
   fence invalidates. A copy of the L1D that marks stale only the slots whose MSHR is still open
   passes the nine runs without the busy engine and fails these four.

S. A store refused for a slot whose MSHR has freed is never woken.

   1. Warp 1 loads line L twice. The first load takes the MSHR and a slot, and the second merges.
   2. The last beat frees the MSHR, whose order wake finds no waiter. The slot installs L in the
      next cycle, and warp 0's store to L enters the tag stage.
   3. The writeback port is held, so the slot still owes both answers when the store is decided,
      and the store is refused with ``WAIT_ORDER``.
   4. The slot answers both loads and frees. No MSHR frees again, so nothing wakes warp 0 and the
      checker reports a deadlock.

   The plan wakes order waiters on MSHR frees, and the RTL counts them so (``mshr_freed``). With
   slots, the line is refused until its slot frees, so the slot free must wake them
   (``ORDER_WAKES_ON_SLOT``). Found in both models.

   Test at the L1D's ports: warp 1 loads line L twice (one miss, one merge) and nothing else is
   in flight. The writeback port is held from L's last beat for eight cycles. Warp 0 presents a
   store to L in the second cycle after the last beat, after the MSHR free has been counted.
   The store must be refused with ``WAIT_ORDER``, ``wake`` for warp 0 must rise after the
   second answer is written back, and the replayed store must be accepted.

   L1D unit testbench phase ``slot order after the MSHR free``, with the output queue filled as
   for trace Q. At the L1D's ports the wake is ``wake_count[WAIT_ORDER]``, which must rise in the
   cycle after the slot frees, and the slot frees once it has handed its second answer to the
   output queue.

T. A woken store is refused again for a refill that a later load opened (DR-97).

   1. Warp 1 loads line L and then stores to it. The load misses and takes the MSHR and a slot.
   2. The store of warp 1 is refused with ``WAIT_ORDER``, because L has its MSHR.
   3. The last beat fills the slot, which installs L, answers the load and frees. The free
      counts an order wake for warp 1.
   4. Before warp 1's replay, warp 0 stores to L, which has no slot now, and is accepted and
      evicts L. Warp 0 then loads L, which misses and takes a new MSHR and slot.
   5. The replay of warp 1's store would be refused again for that new MSHR, and a stream of such
      loads could refuse it on every pass. The checker stops at step 4 on the new miss to the
      held line.

   A FENCE that invalidates L between steps 3 and 4 has the same effect as warp 0's store, which
   is the case of two warps spinning on a lock line with a load and a FENCE while a third
   releases it. With the hold the load of step 4 is refused with ``WAIT_ORDER``, the store is
   accepted at its replay, and the end of the hold wakes the load, whose AR then waits for the
   store's response (``ORDER_HOLD``). Found at the default size of the pipeline model.

   Test at the L1D's ports: warp 1 misses line L, and warp 0's store to L is refused with
   ``WAIT_ORDER``. A FENCE completes as L's slot frees, or warp 2 stores to L after the free,
   and warp 2 then loads L, which misses, while warp 0's woken store waits 40 cycles before its
   replay. The load must be refused with ``WAIT_ORDER``, the replayed store must be accepted, the
   order wake must come in the cycle after the acceptance, and the load must then be accepted
   and return the stored value. With warp 0's drop in place of its replay, the order wake must
   come in the cycle after the drop.

   L1D unit testbench phases ``line hold, store``, ``line hold, atomic``, ``line hold, dropped
   store`` and ``line hold, evicting store``. A copy of the L1D that never sets the hold fails
   ``line hold, store`` (the load after the fence is accepted and the woken store is refused
   again), and, with the L1D checkers bound, fails earlier in the random traffic on
   ``a_order_hold_no_miss``.

What the models leave out
-------------------------

- Each warp has one thread and each line one word, so coalescing, line splits, partial
  masks, byte strobes and lane errors are not modelled. Every instruction is one line
  request, so a refusal after part of an instruction was accepted is not reached.
- The message model decides a request at the LSU's request stage and in the L1D in one step,
  so the LSU stages before it and the staging register's pick are not modelled. It applies the
  counts of frees at any later step rather than in the next cycle, and lets a warp's refusals
  arrive in any order.
- The message model has no liveness check. With ``liveness`` on every instruction retiring,
  its default configuration at three lines explored 6,040,463 states in 356 s and the proof
  then ran past ten minutes, so it was stopped. A warp caught for good in a cycle of wakes given
  back and refusals would therefore not be reported.
- Shared memory, LR and SC, and instructions without lanes are not modelled, so the check stage
  hands over nothing but FENCEs, which issue only into an empty warp and are never refused
  behind. The acceptance of a check-stage hand-over, which the notes now report when the
  instruction passes the request stage, and a ``WAIT_BEHIND`` entry woken at its arrival are
  not reached.
- A warp has at most two instructions (``OPS: 2``), so the issue limit of four unaccepted
  instructions never binds, and the 3-bit instruction number and its wrap are not modelled.
- At most one warp aborts, only while it has an unaccepted instruction, and its slot is not
  launched again. The abort runs of both models have three instructions in all
  (``TOTAL: 3``), because four with an abort ran past five minutes (the message model had
  explored 7,370,000 states in 330 s with 670,000 still queued, and was stopped). At three
  instructions the pending-request table never fills, so trace P and the held-unit covers are
  not reached there.
- The L1D reads the LSU's holds directly, not through ``held_count`` and
  ``port_held_count``. The LSU's per-number records of load table entries, atomic slots and
  store error masks, the size of the load table and the 64 line tags, are not modelled.
- The write tracker entries are not held for woken waiters, so a fresh store can take the
  entry that woke a waiter on ``WAIT_WTRACK``, and the models check no bound on tracker holds.
  The notes hold them as they hold the atomic queue entries.
- The resources of the LSU itself are left out: shared memory, refused with ``WAIT_BANK``,
  and the four atomic slots, refused with ``WAIT_SLOT``. The LSU wakes and holds them without
  the L1D's counts, so a global atomic in the models never waits for a slot, and the only
  port resource they check is the L1D's atomic queue.
- R data come as one last beat per line. Beat interleaving, instruction refills on ARIDs 32
  to 35, the AR arbitration and AXI backpressure on AR, AW and W are left out.
- An errored read is checked only in the error runs, once per run, and for a whole line. Its
  answers carry no value, and the trap and the abort of the CTA that follow are not modelled.
  The abort runs have no errored read.
- The slots are one more than the MSHRs (two at one MSHR), where the design has eight more.
  The four beat banks of the fill data, the forwarding of the last beat and the row read are
  not modelled, and neither is the four-cycle bound on a line's answers. In the message model
  a slot installs and answers at any later step.
- One partition and one LSU input. The LSU's arbitration is a free choice of the checker.
- LR and SC reservations, the other scheduler holds (scoreboard, write-after-read) and reset
  are not modelled.
- Deadlock is checked, but starvation is not, so a waiter that could be passed over forever
  by others is not reported.
- The stalls that only delay a request are not modelled (see the comparison above).
- At one MSHR a load miss beside a stale MSHR of its line joins the miss queue, so two MSHRs of
  one line, one of them stale, are reached only in the two-MSHR runs.
- The models test at the AR whether a stale MSHR of the line is open. The L1D's record of
  that MSHR, taken at allocation or in the queue entry and dropped when the MSHR has its data,
  is not modelled, and neither are errored reads, which end the hold as good ones do.
- At most four fences exist at once at these sizes, so the fence queue never fills, and the
  stall of a FENCE or an aq fence on a full queue is not reached.
- Both models have two lines by default. The message model had three until it was brought to
  the new flow, and with three lines its default run explored 6,040,463 states in 356 s, past
  five minutes. A miss to a third line while an MSHR and the queue hold two others (trace H),
  and a fresh miss that meets a held unit, are reached only in the pipeline's three-line run,
  which has no write by another core, so the FENCE and stale-data checks there see only the
  warps' own writes. The message model's two-MSHR run, at two lines, queues no miss.
- The pipeline model's two-MSHR run has one instruction in flight per warp and is not part of
  ``make model``, so a fresh MSHR's AR held behind a stale one is not checked together with
  several instructions per warp.
- The wait for room in the miss queue is checked at one queue entry. The notes now give 16
  entries, which changes only the count of allocation units.
- The sizes are the ones in the table. Larger tables and more threads were not run, because
  their state spaces do not finish in five minutes.
