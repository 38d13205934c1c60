Design review
=============

The plan of the core was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported each fault with
the case that shows it. A second review of the plan followed later with the same rules, and
each later change of the architecture (the full-warp LSU input, the divide queue of the integer
pipe, the divide credit, the hold of a fresh MSHR's AR behind a stale one, the turn order of the
collector's bank reads and moves, several memory instructions per warp, the pipelined shared
memory on macros, packed FP16 and BF16, the registered launch fields and stage-1 operand
routing, the LSU's registered allocation counts and store line buffers, the fill slots of the L1D, the
matrix multiply-accumulate pipe, the bound on the replay wait, the trap report at retirement and
the collector's move from the bank outputs, the error correction of the register file and
shared memory, and the refusal of memory instructions for a busy shared memory, atomic slot or
atomic queue) was reviewed the same way, by a reviewer who had only
the requirements and the change. The table keeps every fault, its fix, and the test or run that covers it. A row whose test does
not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 6 30 8 30 26

   * - Id
     - Failing case
     - Severity
     - Fix or reason for none
     - Covered by
   * - DR-01
     - One thread loads a cached line, runs an AMO on a word of it and loads the word again.
       The second load hits the stale line, and a test-and-test-and-set spinner in another warp
       reads the old lock value forever.
     - high
     - Atomics evict their line like stores.
     - Top-level test ``dr01`` (load, AMO and load by one thread, then a TTAS lock over four warps).
   * - DR-02
     - A spin loop with a divergent branch inside it. Each divergence restarted the backward
       branch count, which never reached the limit, so the lock holder at a higher PC never ran.
     - high
     - The count restarts only when the warp yields.
     - Spin-lock variant ``spinlock_inner``; convergence unit test; formal progress check of
       sct_converge.
   * - DR-03
     - The lock holder branches backward into a long critical-section loop at a lower PC and
       yields. The spinners never yielded because no thread was ready, so the holder never
       returned.
     - high
     - The limit triggers when any thread outside the group is ready or yielded. Yielded threads
       return when a selection finds no ready thread.
     - Spin-lock variant ``spinlock_below``; convergence unit test.
   * - DR-04
     - The first write of a register is partial (divergent). The merge read the bank row and
       kept a previous CTA's data in the other lanes, which a later convergent store exposed.
     - high
     - A write to a register whose written bit is clear merges with zeros and skips the read.
     - Collector unit test (first partial write); top-level test ``back_to_back``.
   * - DR-05
     - A load split over lines L and L+1 was written back per line with a widened mask, so each
       line's writeback clobbered the other's lanes. Two merges into one row could also overlap.
     - high
     - Global-load writebacks write exactly their line's lanes, and a merge holds its bank for
       the read and the write.
     - Top-level test ``line_cross``; collector unit test of back-to-back merges.
   * - DR-06
     - Three warps spinning with amoswap keep an atomic in flight on the lock's line. The
       holder's load of a counter in that line was refused on every replay.
     - high
     - Atomic ordering is per warp, at issue. A warp's loads and stores wait for its own atomics,
       and its atomics wait for its own stores and load misses. No line-based refusal of loads
       for atomics.
     - Top-level test ``spinlock_warps``.
   * - DR-07
     - A refused request replays after an early wake-up and is refused again, and nothing wakes it
       afterwards.
     - high
     - Each refusal records its resource and the wake count it saw. It is woken when that resource
       frees, or at once if it freed since. Waiters are woken one per freed entry, oldest first.
     - Scheduler unit test (refusal after the free); top-level tests ``mshr_full``,
       ``store_behind_mshr``, ``order_wake`` (one MSHR free wakes two order waiters) and
       ``store_refill`` (a refusal reaching the scheduler in the cycle of its free); message-level
       protocol model.
   * - DR-08
     - A load partly accepted and partly in the replay queue when its CTA aborts. Dropping the
       entry left its scoreboard entry and memory hold set, so the drain never finished.
     - high
     - An instruction retires exactly once, also when its remaining lanes are dropped or end in
       an error. Launch resets the warp's scheduler state.
     - Scheduler unit test (abort of a partly accepted load); top-level tests ``gather_err`` and
       ``abort_store`` (partly accepted stores refused for order and for the write tracker when
       their CTA aborts).
   * - DR-09
     - Another core writes data and then a flag. This core reads the flag with an atomic, runs
       FENCE and loads the data, but merges into a refill read before the fence.
     - high
     - FENCE waits for the MSHRs and queued misses present at the fence before it invalidates.
     - Top-level tests ``fence_poke``, ``fence_refill`` and ``fence_refill_sweep`` (the FENCE of
       one warp waits for another warp's refill of a changed line) and ``fence_race`` (the line
       changes while the FENCE waits); message-level protocol model; L1D unit test.
   * - DR-10
     - Copy kernel with 32 MSHRs covering exactly 128 cycles. A refused miss came back through
       the replay path, so each MSHR was reused after about 142 cycles.
     - high
     - An eight-entry miss queue holds misses that find every MSHR busy, and a freed MSHR is
       reallocated in the next cycle.
     - Copy-kernel bandwidth test ``copy``;
       top-level tests ``miss_copy``, ``miss_copy_bp`` and ``queued_merge`` (MSHRs and miss queue
       full, every value checked).
   * - DR-11
     - Copy kernel on the Large build. One shared 16-lane LSU input needed up to 1.35 beats a
       cycle, and two LSU collector units capped each partition below the target.
     - high
     - One LSU input per partition, and up to three collector units may hold LSU instructions.
     - Copy-kernel bandwidth test ``copy_large``.
   * - DR-12
     - Copy-kernel stores. A 32-entry write tracker refilled through the replay path is reused
       after about 146 cycles.
     - high
     - A 48-entry write tracker.
     - Copy-kernel bandwidth test ``copy``.
   * - DR-13
     - Random-source FMA kernel. A collector unit held through both beats and the wait for the
       pipe needs about 3.5 of 4 units at the target rate.
     - medium
     - Each pipe has a staging register for one whole instruction, so a unit frees as soon as
       its operands are complete.
     - FMA throughput tests ``fma_random`` and ``fma_random_large``.
   * - DR-14
     - The L1D tags are 5,120 bits, over the macro threshold, and one macro port could not take
       the lookups, invalidates and fills of the copy kernel.
     - medium
     - Cache tags and valid bits are flops, a stated exception to the macro rule.
     - Synthesis report of the L1D (not yet run) and the copy-kernel test ``copy``.
   * - DR-15
     - Warp A misses on line L and the refill reads a word X as 0. Warp B then runs an AMO on X,
       which reaches the L2 first. B's next load of X merges into A's refill and reads 0, and the
       refill installs the stale line.
     - high
     - An atomic to a line with an MSHR or queued miss is refused, and a miss holds its read
       address while an atomic to its line is in flight.
     - Top-level tests ``amo_refill`` and ``amo_line_load`` (load misses to a line with atomics
       and writes in flight, with a response latency sweep); message-level protocol model; L1D
       unit test.
   * - DR-16
     - All lanes spin on ``amoswap; beqz crit; j loop``. The only backward transfer is a JAL, so a
       count of backward branches never reaches the limit and the lock holder never runs.
     - high
     - Every taken branch, JAL or JALR to a lower or equal PC counts toward the yield limit.
     - Spin-lock variant ``spinlock_jump``; convergence unit test.
   * - DR-17
     - Lanes 0-15 and 16-31 call one function with ``cb.add``, loop and ``cb.wait``. The second
       group's ``cb.add`` replaced participation and cleared the arrivals of the first group's
       waiting threads, which were never released.
     - high
     - ``cb.add`` ORs the group into participation and keeps arrivals. Both masks clear when the
       barrier is released.
     - Convergence unit test (add after waits); top-level test ``dr17``.
   * - DR-18
     - A second kernel is loaded at the address of a completed one. Fetch hits the old lines in
       the instruction cache and runs the old code.
     - high
     - An APB instruction-cache invalidation with a busy status. Launches wait for it, and
       refills in flight when it starts are not installed.
     - Top-level test ``icache_inval``.
   * - DR-19
     - Two cores share the L2. Core 1 holds a counter line in its L1D, core 0 updates the counter
       under a lock, and core 1 takes the lock with ``amoswap.w.aq`` and then hits the stale line.
     - high
     - After the response of an LR or AMO with aq set, the L1D performs the FENCE wait and
       invalidation before the warp's next memory access.
     - Top-level tests ``acquire`` (one core; the harness changes the line behind the core) and
       ``acquire_chain`` (the line changes just before the ``amoswap.w.aq`` is answered, with a
       second atomic right behind it); message-level protocol model.
   * - DR-20
     - Fifteen older warps poll a flag that the youngest warp must set. With greedy-then-oldest
       issue and a saturated ALU, the youngest warp never issues its store.
     - high
     - A warp that has been ready and passed over for a fixed number of cycles gets priority for
       the next issue and the next free collector unit.
     - Scheduler unit test (starvation); top-level test ``starvation``.
   * - DR-21
     - One warp issues four independent divides. The first runs in the divider and two fill the
       divide queue, so the fourth waits at the ALU input for about 32 cycles. ALU instructions
       finish collection behind it, the four collector units fill, and the partition issues
       nothing, FMA and memory work included.
     - medium
     - Fixed by a divide credit. The scheduler issues a divide only while fewer than two divides
       are between issue and the divider start, and grants credits in turn (DR-24).
     - Top-level tests ``div_alu`` and ``div_alu_large``; assertion ``a_divide_never_waits`` of
       the ALU checker in every run.
   * - DR-22
     - The divide queue holds about 4,200 bits of operands in flops, over the macro threshold,
       and was not among the arrays held in flops.
     - low
     - Listed among the flop arrays with its reason (each beat writes half an entry and the
       divider reads a whole entry in one cycle). Its operands are two arrays, each under 4,096
       bits.
     - ``make synth`` reads the design without a memory-size stop.
   * - DR-23
     - A load with lanes 0-15 in line L0, lanes 16-30 in L1 and lane 31 misaligned. L0 is accepted
       and L1 refused for an MSHR. If the refusal handed back lane 31, the replay would report
       its fault a second time and the instruction would never be accepted.
     - medium
     - A lane that fails the address checks is done at its first pass. It is reported once, is
       never in a refusal's lane mask, and counts as accepted.
     - Assertion ``a_replay_no_fault`` of the LSU checker (a replay never fails an address
       check) in every run; top-level tests ``mshr_misalign`` and ``abort_misalign`` (refusal before the
       abort), and ``abort_refusal`` (a load with a misaligned lane refused after the abort, see
       below).
   * - DR-24
     - Seven older warps spin on a lock word with a REMU in every iteration, and the youngest
       warp, which holds the lock, waits at issue on a DIV before the store that frees it. With
       credits taken by the usual pick, a returned credit goes to an older held warp whenever
       one is held, so the youngest warp can wait without bound. A run of independent divides in
       one old warp also takes every credit before a younger warp gets one.
     - high
     - Credits are granted in turn. A warp held on a divide is marked, and while any warp is
       marked only the first marked warp after the last divide issued can take a credit. A
       marked warp waits for at most 15 divides of other warps (7 in the Small build).
     - Assertions ``a_div_turn`` and ``a_div_from_waiting`` of the scheduler checker in every
       run; scheduler unit test (divide turns), which a copy of the scheduler without the turn
       fails. Top-level tests ``div_turn_starve`` and ``div_turn_starve_large``, which a copy
       without the turn fails at their cycle limit; ``div_turn_lock``, ``div_turn_lock_large``,
       ``div_turn_lock_shared`` and ``div_turn_lock_shared_large`` also build the lock case, and
       of these only the Large variants fail on that copy (test plan, Planted bugs).
   * - DR-25
     - A divide that is counted and never started takes a credit for good: a DIV to x0 retired
       from the main pipe, a trapping divide counted at issue, or an abort that cancels the issue
       register. After two such events no divide of the partition issues again.
     - high
     - The notes now state that every divide goes through the divider whatever its rd and
       divisor, that a divide trapping at issue is never counted, and that abort never cancels
       the issue register. The design already worked this way.
     - Assertions ``a_div_count``, ``a_div_start_counted`` and ``a_div_credit_idle`` of the
       scheduler checker in every run; top-level test ``div_credit`` (a DIV to x0, a trapping
       divide, an abort with divides in flight and a CTA that divides after it); scheduler unit
       tests (divide credits on abort, across reset).
   * - DR-26
     - A divide reaches the ALU input while the main pipe holds its join register. If divide
       beats shared the main pipe's ready, the divide would wait with a queue entry free, and an
       entry started after beat 0 alone would divide stale operands in lanes 16 to 31.
     - medium
     - The notes now state that divide beats go to the queue whether or not the main pipe is
       held, and that an entry is started only after beat 1 is written. The design already
       worked this way.
     - Assertion ``a_divide_never_waits`` of the ALU checker (a divide presented at the input
       is accepted in the same cycle) in every run; ``div_alu``, ``div_alu_large``, ``int_ops``.
   * - DR-27
     - The hold was described only as like the SFU cap, which the notes do not define, so the
       greedy claim of a held warp and its part in the starvation priority were open.
     - low
     - The notes describe the hold directly: a held divide is not a candidate, a greedy warp
       held on a divide loses its claim to the warp picked instead, and the held warp counts as
       passed over for the starvation priority.
     - Scheduler unit testbench, whose model holds divides by this rule and is compared with
       every issue and pop.
   * - DR-28
     - A partition whose warps all run divides reads an ALU_BUSY of about 6%, while the divider
       is busy every cycle. No counter shows the divider or the divide hold.
     - low
     - Not fixed. The counters are the specification's and this change does not alter them. A
       divide-bound partition shows as a low issue count together with a low ALU_BUSY.
     - None.
   * - DR-29
     - ``div_start`` was placed on ``sct_issue_if`` without naming the ALU's modport or saying
       whether it is registered, so the credit could come back a cycle late or more than once.
     - low
     - The notes name the modport (``alu``) and state that the strobe is not registered and
       comes exactly once per divide.
     - Assertions ``a_div_start_counted`` and ``a_div_count`` of the scheduler checker in every
       run.
   * - DR-30
     - The notes said that a warp's fourth divide waits at issue. Its third waits as well, until
       the first is started a few cycles after its issue, and the condition under which two
       credits keep the divider busy was not written.
     - low
     - The notes give both waits and the condition (a divide reaches the queue less than about
       36 cycles after its issue).
     - Scheduler unit tests (divide credits: two divides at once and the fourth after the first
       has finished; divide credits on abort: the third after the first start).
   * - DR-31
     - A miss to line L joins the queue with a record of stale MSHR 4. MSHR 4 takes its last
       beat and frees before the entry reaches the head. If a record were dropped only on the
       last-beat event and only in the MSHRs, the head would carry record 4 into its MSHR, whose
       AR would wait for a beat that never comes. A record written in the cycle of the last
       beat would be kept the same way.
     - high
     - Every MSHR and queue entry with a record checks in each cycle whether the recorded MSHR
       still lacks data, and the head passes its record only if it passes that check. The L1D
       notes (Stale MSHRs) now say so.
     - L1D unit testbench: ``c_queued_behind_stale`` hit in 630 cycles and
       ``c_ar_held_behind_stale`` in 3,415, with no watchdog stop.
   * - DR-32
     - The stale MSHR of L reads with SLVERR on its last beat and stays busy while it answers
       with errors. A miss to L in that time finds it stale and without good data. If that set a
       record and only a last beat dropped it, the fresh MSHR's AR would never leave.
     - high
     - An MSHR lacks data until its last beat is written, whatever the response, and the notes
       say so. The MSHR state changes on the last beat without looking at the response.
     - L1D unit testbench (read errors injected by address, random fences). No test aims at an
       errored stale read with a held MSHR behind it.
   * - DR-33
     - In the cycle of an invalidation, a miss to L whose fresh MSHR is being marked stale. If it
       were kept from merging while its record was taken from the registered stale bits, it would
       allocate an MSHR with no record, read and install before the stale MSHR's read, and bring
       back trace M.
     - high
     - A request in the invalidation cycle sees the stale bits as the previous cycle left them,
       for the merge and for the record alike, so it merges and is answered by the stale MSHR.
       The notes now say so.
     - Pipeline model (cover of a line request in the cycle of an invalidation, with the data
       properties). No top-level test aims at that cycle.
   * - DR-34
     - If a second fence were taken while the first waits, an MSHR allocated between them could
       be marked by both, and a line could have two stale MSHRs. A third miss would record only
       one of them and could read before the other.
     - high
     - The L1D takes a fence only while none is running, as the notes now say, so a line has at
       most one stale MSHR.
     - Assertions ``a_fence_one`` and ``a_one_stale_per_line`` of the L1D checker in every run;
       the invariant of one stale MSHR per line in both protocol models.
   * - DR-35
     - A copy kernel keeps every MSHR busy while another warp's FENCE completes. If ARs left in
       allocation order, an MSHR held behind a stale one would stop every later read and the
       instruction refills for a round trip.
     - low
     - Any MSHR whose holds are clear presents its AR, the lowest index first, and data and
       instruction refills take turns. A held MSHR is no candidate. The notes now say so.
     - Not measured. The copy kernels, which have no fence, keep their figures (78.3% Small,
       87.9% Large).
   * - DR-36
     - The stale-MSHR notes left out the miss-queue depth, the MSHR count of the Small build, the
       earliest cycle of the fresh AR, the gap between the end of the hold and the free, and
       the rule that an accepted write or atomic waits for no MSHR or fence, on which the
       deadlock argument rests. They also repeat that a fence waits for open MSHRs.
     - low
     - All are now stated. The repeat is kept, because it says that a stale MSHR is among the
       MSHRs that a fence waits for.
     - Top-level test ``stale_reorder``, whose trace shows the fresh AR three cycles after the
       stale MSHR's last beat on both builds.
   * - DR-37
     - A unit waits for a row of bank b while other warps issue instructions that read no
       register and write bank b (``lui`` on the integer pipe, ``fcvt.s.w`` from x0 on the FMA
       pipe). Writebacks take the bank first, so the read can wait as long as the stream lasts.
     - high
     - None in the RTL. Writeback first is the rule of the requirements, and the notes now say
       that a writeback stream to one bank holds off its reads while it lasts. The wait is
       bounded in reads of other rows, not in cycles.
     - Not covered in cycles. Listed as a known issue (collector-writeback-first).
   * - DR-38
     - The notes did not define when an operand waits, which operands never wait, or when the
       wait ends, so a slot could be read twice.
     - medium
     - An operand waits from the cycle after its issue until the cycle of its read. Sources
       read as zero never wait. Slot o is 0, 1 and 2 for rs1, rs2 and rs3.
     - Assertions ``a_grant_needed``, ``a_need_update`` and ``a_grant_lands`` of the collector
       checker; the collector testbench fails a move before every expected read.
   * - DR-39
     - If the turn moved to the last slot that a shared read serves, rather than to the slot
       picked, a waiting slot could be skipped on every pass.
     - medium
     - The notes now say that the turn moves to the picked slot only.
     - Assertion ``a_read_picks_turn`` on every pick, in the collector testbench and every top-
       level run. The directed pattern of the finding is not built.
   * - DR-40
     - The reset value of the turns was not given, so the grant order after reset was open.
     - low
     - After reset the first pick goes to the lowest waiting slot or unit.
     - Collector testbench phase with picks after reset; ``a_read_picks_turn`` and
       ``a_move_picks_turn``.
   * - DR-41
     - It was unclear which cycles a writeback takes from a bank, and whether each per-line LSU
       writeback takes it again.
     - low
     - A direct write takes one cycle, a merge two, and every per-line LSU writeback takes the
       bank again. The notes say so.
     - Collector testbench directed case of three sources in one bank with a writeback (at
       least four conflict cycles); no cycle-exact model of the collector exists.
   * - DR-42
     - Neither bound catches a bank or staging register left idle while work waits, because an
       idle cycle is neither a read nor a move.
     - medium
     - The notes now say that a bank that no writeback takes reads in every cycle in which a
       slot waits, and that an empty staging register takes a complete unit in that cycle.
     - Assertions ``a_read_not_idle`` and ``a_move_not_idle``, and the idle checks of the
       collector testbench. Not in the formal proof (listed, collector-turn-formal).
   * - DR-43
     - Moves in turn let a younger instruction of a warp reach its pipe before an older one,
       for example a load before an older store to the same address.
     - low
     - Not a fault. Only one memory instruction of a warp is between issue and acceptance,
       FENCE and CSR instructions issue alone, fetch stops a warp after a control instruction,
       and the scoreboard orders register use. The notes now say so.
     - Top-level memory tests against the reference model; no directed test of this case.
   * - DR-44
     - If a unit could move only after the staging register is empty, every two-beat
       instruction would leave an idle cycle and the FMA pipe would stay below its 95% target.
     - low
     - A unit can move in the cycle the last beat is taken. The notes now say so.
     - ``fma_peak`` (97.9% Small) and ``fma_random`` (98.6% Small).
   * - DR-45
     - The bound per bank holds for a unit that waits on several banks only if a unit takes
       data from every bank in one cycle.
     - low
     - The notes now say that a unit takes data from all four banks in the same cycle.
     - The collector testbench requires at least one unit read from three banks in one cycle.
       No bound from issue to ``collected`` beyond ``a_collected_in_time``.
   * - DR-46
     - The effect of an abort on units that still wait was not stated.
     - low
     - No change. Instructions past issue finish normally (notes, Launch and abort), and the
       collector takes no abort input.
     - Existing abort tests (``abort_store``, ``trap_mixed``) with the new assertions in every
       run.
   * - DR-47
     - The sentence on uncounted staging cycles hinted that some cycles were counted, and "in
       the same way" was not spelled out.
     - low
     - The pick rule of the staging register is written out, and the sentence says that the
       bound counts moves.
     - ``a_move_in_turn``.
   * - DR-48
     - The FMA targets should be measured again with the rule in place.
     - low
     - The RTL did not change, because the rule describes it.
     - ``fma_peak`` and ``fma_random`` on both builds, with the new assertions.
   * - DR-49
     - Load A of a warp is refused (miss queue full), store B to word x is refused behind it and
       load C of x by the same thread is still collecting. A replays and is accepted, then C
       is accepted before B replays and returns the old value of x.
     - high
     - Every memory instruction carries a per-warp sequence number from issue, and only the
       warp's oldest unaccepted instruction is accepted. Entries behind it wait in the replay
       queue and are woken in sequence order.
     - Top-level test ``mem_order_replay`` (store then load of one word by one thread behind a
       refused load, with the collector delayed by writebacks) and its variant
       ``mem_order_replay_behind``, which also requires a refusal behind the older one.
       Assertions ``a_accept_in_order`` and ``a_request_oldest`` of the LSU checker in every run.
   * - DR-50
     - Store A to a line that has another warp's MSHR passes the check stage, and load B of the
       same word passes it a cycle later. The L1D refuses A, then B merges into the MSHR and
       returns the old value. The mirror case is a refused load followed by a store to its
       word.
     - high
     - Order is enforced where acceptance is decided: at the request to the L1D and at the
       hand-over to shared memory and the fence queue, not at the check stage.
     - Top-level tests ``mem_order_store_mshr`` and ``mem_order_load_store``, with their
       ``_behind`` variants. Assertions ``a_request_oldest`` and ``a_local_oldest`` in every run.
   * - DR-51
     - Loads A and B of a warp are refused and C is still collecting when the CTA aborts. A and
       B are dropped, C is refused behind A for ever and the drain never ends. The next CTA on
       the slot is refused for ever as well.
     - high
     - A refusal of an aborting warp retires its instruction as dropped, and the LSU retires a
       dropped instruction that no table holds. Launch resets the warp's sequence numbers in
       the scheduler and the LSU.
     - Top-level test ``abort_replay_drain`` (an error response aborts a warp with refused and
       collecting memory instructions, then a new CTA takes the slots; no run shows that one
       was still collecting at the abort, see weakness abort-drain-collecting). The scheduler testbench phase ``abort drops a replay entry``.
   * - DR-52
     - On the Small build a load holds its register for about 143 cycles against an MSHR round
       of 134, so four loads per warp give at most 84%. Five per warp fill 32 MSHRs and an
       eight-entry miss queue, so the copy kernel refuses and replays lines, and each refusal
       now refuses up to three younger instructions too.
     - high
     - The miss queue has 16 entries in both builds, and an allocation that wakes a waiter is
       held for its replay.
     - ``copy`` and ``copy_large`` at 90%, with the refusal counters of the run in the
       microarchitecture notes. Assertion ``a_hold_for_its_replay`` of the L1D checker.
   * - DR-53
     - Loads A and B of a warp are refused, A for ``WAIT_MSHR`` and B behind it. A's replay is
       issued, then an abort drops B. A one-bit drop per warp cannot tell the LSU that B was
       dropped and A was not, so the LSU retires A while its replay is on its way, A writes its
       register a second time and B never retires.
     - high
     - ``drop[l][m]`` names each dropped entry by its number modulo 4, and the LSU keeps the
       destination of a dropped instruction that no table holds.
     - Assertion ``a_drop`` of the scheduler checker (a drop names an entry in the queue or
       arriving). The scheduler testbench retires dropped entries by number and fails on a drop
       of an entry it did not refuse.
   * - DR-54
     - Load A's last line is accepted and shared store B of the same warp is handed over in the
       same cycle. Two acceptances of one warp in one cycle reach the scheduler as one, so its
       count falls behind the LSU's and a later entry is never woken.
     - high
     - Acceptances are reported from the request stage, at most one a cycle. A hand-over at the
       check stage is reported when the instruction passes the request stage in the next cycle.
     - Assertions ``a_accept_in_order`` and ``a_local_oldest`` of the LSU checker and
       ``a_lsu_event`` of the scheduler checker, in every run.
   * - DR-55
     - Stores A and B of a warp both have a misaligned lane. B records its lane in the warp's
       store error mask while A is refused, and A's retirement reports B's lane at A's PC.
     - high
     - A store with misaligned lanes that is not its warp's oldest unaccepted instruction is
       refused behind before it records anything, and its replay is checked again.
     - Top-level test ``store_misaligned_behind_store`` (this case, with the first store refused
       for order) and ``store_misaligned_behind`` (a store behind a load refused for an MSHR).
       ``store_misaligned`` and ``trap_then_store`` cover the single store.
   * - DR-56
     - On the Large build 32 warps keep four loads each. Refused loads keep their load table
       entries, the 64 entries fill with refused loads, and a fresh load waiting for an entry
       at the address stage keeps the woken replays behind it from ever reaching the L1D.
     - high
     - The load table has an entry for every instruction that can be unaccepted (128 on Large,
       64 on Small), so a full table holds an accepted load, which drains.
     - ``copy_large`` and the Large memory tests. No test fills the table with refused loads.
   * - DR-57
     - The L1D reserves the units it reports, but only the LSU knows how many waiters a count
       woke and when a hold ends by a drop or a launch. A woken entry dropped in the cycle of
       its wake-up could start a hold after the drop and keep its unit until launch.
     - medium
     - The LSU sends the number of held units on ``held_count``. A drop clears the waiter in
       its own cycle before the wake-up, and no hold starts for a dropped warp.
     - Assertion ``a_hold_for_its_replay`` of the L1D checker. The L1D testbench plays the
       LSU's holds and needs at least one held miss taken.
   * - DR-58
     - Whether an MSHR that frees in a cycle can be allocated in that cycle was open. If it
       could, a unit counted and held in the next cycle would already be gone.
     - low
     - A freed MSHR or queue slot is allocated from the next cycle, the one in which it is
       counted. The RTL already worked so, and the notes now say it.
     - Assertion ``a_hold_for_its_replay``.
   * - DR-59
     - Warp 0 is the oldest of two waiters on the write tracker, is woken by the one free, and
       its CTA aborts before the replay. Warp 1 of another CTA waits with the tracker empty and
       hangs. The same happens when the woken replay is refused for another resource before the
       abort.
     - high
     - A woken replay that is dropped, or whose request is decided without taking the resource
       it was woken for, gives its wake back in the next cycle's count. Found by the
       cycle-by-cycle protocol model, whose rule this is.
     - Top-level test ``abort_wake`` (both builds): two CTAs whose stores wait for the write
       tracker, with a trap of one swept over the wake-ups, so that woken entries and woken
       replays refused for order are dropped. A lost wake cannot hang the other CTA at 48
       tracker entries, so the test finds a fault of the give-back only through the checkers
       and the model (weakness wake-give-back).
   * - DR-60
     - An atomic writes word V of bank 0 in the data stage while the next load has lane 0 on
       another word of bank 0 and lane 1 in bank 1, with a third instruction waiting. Judged from
       the round register alone the load has one round, so the waiting instruction could replace
       it while lane 0 is still deferred, and the load would write back a stale lane.
     - medium
     - The notes define the last round as the one that serves every lane still pending after the
       deferred lanes are taken out. The RTL already tests it that way, and ``a_smem_round_load``
       asserts that the round register is never loaded while it holds a pending lane.
     - Shared-memory unit testbench, directed case ``deferred lane`` (values and cycle counts) and
       the read-modify-write mix; ``a_smem_round_load`` in every top-level run.
   * - DR-61
     - Packed FP16 and BF16. An R4 encoding in custom-3 leaves two bits beside rs1, rs2, rs3, rd
       and rm, but four fused forms in two formats need three, and nothing is left for the
       other packed operations.
     - high
     - R type only. The fused forms accumulate into rd, which decode reads as the third source,
       so the scoreboard and the write-after-read check cover it.
     - Decode unit vectors of every packed encoding in both formats and of the illegal
       encodings around them.
   * - DR-62
     - An oracle that rounds the exact value once gives +0 for -0 x 5 + -0 and for 1 x 1 - 1 in
       round-down, has no answer for infinity x 0 + qNaN, and raises UF for a product that
       rounds up to the smallest normal number.
     - high
     - The oracle takes special cases by the RISC-V rules, zero signs by IEEE 754 and flags from
       one rounding with tininess after rounding, and is checked against softfloatpy at FP16's
       parameters before it is used for BF16.
     - FMA unit vectors for each of these cases in both formats and every rounding mode.
   * - DR-63
     - 32 lanes of two elements every two cycles is 32 element operations per cycle per
       partition, not 64.
     - medium
     - Figure corrected.
     - The FMA busy counter of the top-level tests ``packed_peak`` and ``packed_peak_large``.
   * - DR-64
     - SoftFloat built without the RISC-V specialization returns 0x7E01 for sNaN + 1 and 0xFE00
       for infinity x 0 in FP16, and it has no minimum, maximum or sign injection.
     - medium
     - Each run checks its oracle's NaN answers first and fails otherwise. Minimum, maximum and
       sign injection follow the RISC-V rules as written, with directed vectors on signed zeros
       and on quiet and signaling NaNs.
     - The oracle self-check at the start of the FMA unit testbench, and its directed vectors.
   * - DR-65
     - fcvt.s.h2 f1, f2, 0 with f2 = 0x7D00_3C00. If the datapath of element 1 received bits 31:16
       of rs1 as for the other packed operations, it would raise NV for its signaling NaN, and the
       lane ORs both elements' flags, so fflags would get NV for an exact conversion of 1.0.
     - medium
     - Both 16-bit datapaths receive element k for the widening conversions, so their flags are
       those of element k. The notes now say so.
     - FMA unit vectors of fcvt.s.h2 and fcvt.s.bf2 over pairs of special elements (signaling
       NaNs among them) with k = 0 and 1.
   * - DR-66
     - The widening conversions carry the element to stage 5 past the normalizer, and the stage
       table showed no normalizer there, but an FP16 subnormal (0x0001 is 2^-24, 0x33800000) is a
       normal binary32 number.
     - low
     - No change in the design, which widens in stage 5 with a 10-bit leading-zero count and
       shift of its own. The stage table now shows it.
     - FMA unit vectors widening the FP16 subnormals 0x0001, 0x0002 and 0x03FF and their
       negatives, with k = 0 and 1.
   * - DR-67
     - The overflow rule spoke of a result above the largest finite number without saying after
       rounding, so an oracle written from it gives 0x7C00 with OF for 65510.0 to FP16 in RNE,
       where the answer is 0x7BFF with NX, and 0x7F80 for 0x7F7F7FFF to BF16.
     - low
     - The specification now raises OF when the result rounded with an unbounded exponent is
       above the largest finite number. The datapath tests the rounded exponent, so it did not
       change.
     - FMA unit vectors of the narrowing conversions at the largest finite number, at the
       halfway point above it and beyond, in every rounding mode. A source just below the
       halfway point (65510.0) is not among them yet.
   * - DR-68
     - FMUL of a negative and a positive operand whose product is an exact zero in RDN. If the
       stage-1 operand routing that replaces the function decode also took the sum's sign from
       the addend path, the zero addend of FMUL would give +0 where RISC-V gives -0.
     - medium
     - The lane keeps the sum's sign equal to the product's sign for FMUL, and the routing only
       selects operands.
     - Top-level test ``fp_signed_zero`` on both builds, and the FMA unit vectors of signed
       zero sums and products.
   * - DR-69
     - A CTA whose warp traps in the cycles of the CTA's own launch, while later warps of that
       CTA are still being set up from the registered launch fields. If the later launch cleared
       the abort, those warps would issue after the trap.
     - high
     - A warp launched into a CTA that has trapped, or traps in that cycle, starts with its
       abort set. The harness fails a test in which a warp issues more than one cycle after its
       CTA's first abort.
     - Top-level tests ``launch_trap``, ``launch_trap_large``, ``launch_trap_warp`` and
       ``launch_trap_warp_large``, with the harness check of issue after an abort.
   * - DR-70
     - The collector's staging register takes a new instruction in the cycle its beat 1 leaves.
       If the shift of the upper lanes could fire in the same edge, the shifted lanes would
       overwrite the new beat 0.
     - medium
     - A load takes priority over the shift, and the register is free for a load only when it is
       empty or beat 1 leaves, while the shift fires only when beat 0 leaves. The LSU takes a
       whole warp register per transfer and does not use this path.
     - The top-level tests with back-to-back FMA issue (``fma_peak``, ``fma_random``,
       ``packed_peak`` and their Large variants).
   * - DR-71
     - The dispatcher commits a CTA while the last warp's launch fields are read a cycle ahead.
       If the look-ahead read the next CTA's fields before the commit, the last warp would start
       with the wrong mask or PC.
     - medium
     - The fields of the next step are read from the warp list a cycle ahead into registers.
       The dispatch checker asserts that the commit is followed by step 0, that the steps follow
       one another up to the last, that the last-warp flag is right and that the fields shown
       with each step are that step's.
     - Top-level test ``launch_stream`` (a gap-free stream of small CTAs) and the dispatch
       checker's consecutive-step assertions.
   * - DR-72
     - The stage-1 routing field names only operand sources, so a change that folded the
       product and addend negations into it would need new encodings.
     - low
     - The negations stay decoded from the function (``negate_product`` and
       ``negate_addend``). The field carries no sign control.
     - No separate test. The FMA unit vectors of FMSUB, FNMSUB and FNMADD cover the negations.
   * - DR-73
     - Trace P of the protocol models: a load refused for a full pending-request table after
       the last MSHR has freed is woken by no MSHR free, while the table stays full of filled
       requests waiting for the writeback.
     - high
     - The table has 64 entries, one per LSU line tag, and an entry keeps its tag until the
       answer, so the LSU holds a load while the table is full. The L1D checker asserts that no
       load meets a full table (``a_prt_room_for_load``). Not proved.
     - The assertion in every top-level test, and ``table_drain`` and ``table_drain_large``,
       which do not reach the state of the trace.
   * - DR-74
     - A retirement at the check stage is granted its writeback in cycle G and accepted in G+1.
       If it left the request stage at the grant, a load of another warp staged in G+1 could be
       accepted by the L1D in that cycle too, and one of the two acceptances would be lost, so
       the scheduler's count for that warp would never drain.
     - high
     - No change in the design, which keeps the retirement in the request stage through G+1
       and presents no request to the L1D in that cycle. The notes now say so, and that the
       instruction behind counts the acceptance when its order is checked.
     - Top-level tests ``retire_check`` and ``retire_check_refused`` and their Large variants,
       in which load, store and shared accesses fail on every lane next to load writebacks of
       their own warp and of others, and a store and a load of the same word follow.
   * - DR-75
     - A held replay is decided in the cycle its CTA's abort drops the hold. If the drop and the
       decision both lowered the registered held count, it would wrap, and every fresh load miss
       would then be refused with nothing to wake it.
     - high
     - The decision moves the count only for a hold that is not dropped or relaunched in that
       cycle, so a hold ending for two reasons is counted once. The LSU checker asserts that the
       count equals the number of holds in every cycle (``a_held_count``).
     - The assertion in every top-level test, among them ``abort_wake``, ``abort_replay_drain``
       and ``mem_order_replay``.
   * - DR-76
     - A woken replay hits, takes no unit and gives its wake back. If its held unit left the
       reserved count in the next cycle, a fresh miss could take it before the next waiter.
     - medium
     - No change. The LSU adds the units given back to the held count it sends, so such a unit
       stays reserved for one more cycle, as the notes give under Held resources.
     - The LSU checker's ``a_held_count`` and the held-allocation checks of the L1D checker in
       every top-level test.
   * - DR-77
     - A shared store of the same warp waits at the check stage behind a retirement that waits
       for its writeback grant. If its order were decided when it arrived, it would be refused
       behind although the retirement is accepted first.
     - low
     - No change. The check stage decides a move, and its order, in the cycle the request
       stage takes it, and it counts an acceptance of that cycle.
     - No directed test that times the shared access. ``retire_check`` follows each failing
       instruction with a store and a load of the same word, which must not be lost or
       reordered.
   * - DR-78
     - A waiting retirement holds the request stage for every warp until its writeback grant.
     - low
     - Accepted. The LSU's writeback sources take the port round-robin, so the wait is bounded
       by one writeback of each other source. A retirement costs one cycle more than before.
     - Not measured apart. The copy, shared-memory and FMA figures of ``make test`` did not
       change.
   * - DR-79
     - The notes did not say which count a load miss moves in the registered L1D counts, nor
       that the counts must agree with the MSHR states and the queue.
     - low
     - The notes now say that a new MSHR lowers the free MSHRs, a queue slot the free slots and
       a merge neither. The L1D checker asserts in every cycle that both registered counts
       equal those taken from the MSHR states and the queue (``a_free_count``,
       ``a_unit_count``).
     - The assertions in every top-level test and the L1D unit testbench, and the top-level
       tests ``mshr_churn`` and ``mshr_churn_large``, which keep every MSHR busy with refusals
       and replays.
   * - DR-80
     - Warp V's miss on line L takes an MSHR and a fill slot. At the last beat the MSHR frees and
       the slot installs L while V's answer still waits for the writeback port. A thread of warp
       W stores to word 0 of L (no MSHR, so accepted, and write-evict drops L), then loads word
       0, misses, merges into the slot and reads the old value.
     - high
     - A miss merges into a fill slot only until the slot installs. A store or atomic to a line
       with a fill slot, installed or not, is refused until the slot frees.
     - Top-level kernels ``fill_store_reload``, ``fill_store_reload_slow`` and their Large
       forms (one warp's answer held off by other pipes while another warp stores and reloads the
       word). L1D unit phase "store against a slot owing answers" and the checker's
       ``a_write_clear_of_slots`` and ``a_no_install_after_write``.
   * - DR-81
     - Warp W's amoadd on word 0 of line L is accepted while warp V's refill of L is in flight.
       The slot then installs the line read before the atomic, and W's later load hits it.
     - high
     - Stores and atomics are both refused on a line with an MSHR, a queued miss or a fill slot,
       and a load miss to a line with an atomic in flight holds its AR until the response.
     - Top-level kernels ``atomic_after_miss``, ``atomic_after_miss_mid``,
       ``atomic_after_miss_slow``, ``atomic_after_miss_held`` and the Large forms, each with the
       miss first and with the atomic first, at several latencies.
   * - DR-82
     - Fill data for 40 slots on single-port macros needs four beat writes and four row reads
       per line, eight port cycles against four, which caps the copy at 50%.
     - medium
     - Four beat banks as deep as the slots. A bank takes one write and one read per line, and
       the last beat is forwarded so that the whole line is read once.
     - L1D unit phase "fills at the full R rate with answers held" (every answer and install
       intact, the next AR of an MSHR within two cycles of its last beat while a miss waits),
       and ``copy``, ``copy_large``, ``copy_pipelined`` and ``copy_pipelined_large`` at 90% or
       more.
   * - DR-83
     - The softfloat cross-check of the matrix oracle with A00 = B00 = 1.0 and C = 2^-24 + 2^-30
       in RNE: the defined truncation gives 0x3F800000 and a fused multiply-add 0x3F800001, so a
       correct oracle fails the check.
     - medium
     - Both cross-checks (exact rational sum, softfloat fused multiply-add) run only on vectors
       in which no truncation drops a bit.
     - The cross-checks at the start of the matrix unit testbench (``unit-mma``), and the
       worked example of the specification as a directed vector.
   * - DR-84
     - BF16 with A00 = 2^-100, B00 = 2^-30, A01 = 2^-126, B10 = 2^-40 and C = +0: the second
       product is truncated and the sum 2^-130 is an exact subnormal, so "tininess after rounding
       as for binary32" left UF undefined. Mixed-sign zero addends outside round-down had no
       sign.
     - medium
     - UF is raised when the result is tiny and NX is raised. All-zero addends give -0 only if
       all are negative, or in round-down if any is, and +0 otherwise.
     - Worked examples in the specification and directed vectors of both cases in both formats
       in ``unit-mma``.
   * - DR-85
     - With no free fill slot and a warp waiting on ``WAIT_MSHR``, a load merges into a slot in
       the cycle its last answer leaves. If the merge moved no count, the slot's free would wake
       the waiter for a unit that does not exist.
     - medium
     - No change. A merge into the answering slot keeps that slot's free out of the next
       cycle's count, so no wake is sent for it. The notes now say so.
     - L1D unit phase "merge in the install cycle while slots are short" and the checker's
       ``a_reserved_within_units``.
   * - DR-86
     - A slot waits while its answer is held. Then lines with three merged loads arrive every
       four cycles, and each time the fill engine frees, a last beat is taken directly from R,
       so the waiting slot is never taken and a fence behind it never ends.
     - medium
     - Completed slots wait in a queue of slot numbers and are taken in completion order. The
       direct take from R is used only when no slot waits, so a waiting slot is taken within 40
       takes.
     - L1D unit phase "waiting slots under a stream of four-answer lines", which fails on the
       RTL before the fix, and the checker's ``a_waiting_slot_bound`` and
       ``a_engine_takes_waiting``.
   * - DR-87
     - A fence invalidates in the cycle in which a slot allocated after the fence started
       installs its line. If the install won, the line would keep data read before the fence
       ended.
     - medium
     - No change. The install is decided a cycle ahead and checks the stale bit and the
       invalidation, and in the install cycle the invalidation is applied after the install.
       The notes now say that the invalidation wins.
     - L1D unit phases "installs in the invalidation cycle" and "fence race" (traces R of the
       protocol model), and the checker's ``a_inval_clears_lines`` and
       ``a_no_install_from_before_inval``.
   * - DR-88
     - The copy bandwidth notes gave figures of the L1D before the fill slots beside the text
       of the new one.
     - low
     - The notes give the figures of the final RTL.
     - ``copy``, ``copy_large``, ``copy_pipelined`` and ``copy_pipelined_large`` with
       ``--axi-stats``.
   * - DR-89
     - While allocation waits for a fill slot, ``MSHR_FULL`` stays low, so the counters do not
       show that limit.
     - low
     - No new counter. The notes say that ``MISS_QUEUED`` still counts the wait and that the
       cover point ``c_slots_all_busy`` records the case in simulation.
     - The cover point in the L1D unit testbench and the top-level tests.
   * - DR-90
     - A diverged matrix instruction reports its trap when its writeback is first offered, but
       retires when the collector takes it, two cycles later. A misaligned load of another warp
       of the CTA retires in between, so dispatch sees the later trap first.
     - medium
     - The matrix pipe reports its trap in the cycle the collector takes the writeback, as the
       LSU does.
     - The matrix checker's ``a_trap_at_take`` and the trap timing check of ``unit-mma``, and
       ``mma_illegal`` with the harness check that no trap report comes before its retirement.
   * - DR-91
     - The matrix pipe's busy strobe fed no counter.
     - low
     - ``MMA_BUSY0`` and ``MMA_BUSY1`` in the register map.
     - ``mma_peak`` and ``mma_peak_large``, where the harness checks each counter against two
       cycles per matrix instruction issued.
   * - DR-92
     - The interface specification named illegal instructions among the traps found at issue,
       while the warp-wide rule of the matrix instruction is found in the pipe.
     - low
     - The specification lists the warp-wide rule among the traps reported at retirement.
     - ``mma_illegal`` (a partial-warp matrix instruction followed by other instructions of
       the warp, compared with the reference model).
   * - DR-93
     - Large build: both partitions grant a trapping LSU writeback in one cycle, because neither
       writeback register holds one yet, and the collectors take both in the next cycle. The
       single LSU trap port would carry two reports and lose one.
     - high
     - No change to the logic. The LSU already grants at most one source with trapping lanes
       per cycle over both partitions, and none while another one waits. The notes now say so,
       and the LSU checker asserts one trapping grant at a time, one taken trapping writeback a
       cycle and a report for every granted trap (``a_trap_one_grant``,
       ``a_trap_one_retire``, ``a_trap_report_owed``, ``a_trap_reported``).
     - ``trap_sources`` and ``trap_sources_sweep`` on the Large build, which hit
       ``c_trap_both_asks`` and ``c_trap_held_second``.
   * - DR-94
     - "The lower warp wins" did not say which index is compared. A CTA with warp 0 in slot 3
       and warp 1 in slot 0 gets the wrong report if slots are compared.
     - low
     - Dispatch already ranked by the warp index in the CTA. The specification and the notes now
       name that index, and the dispatch checker asserts it (``a_trap_lowest_warp``). Only the
       Large build can place a CTA's warps in reversed slots.
     - ``trap_slot_order_load_large``, with a tie in one of its 16 CTAs (cover
       ``c_trap_tie_reversed``). A dispatch that ranks by slot fails it.
   * - DR-95
     - The ALU reported a misaligned jump when its writeback was first offered, not when the
       collector took it.
     - medium
     - The ALU now reports in the cycle the collector takes that writeback, and its checker
       asserts it (``a_trap_at_retire``). The jump writes no register, so the collector takes it
       in the cycle it is offered, and the two cycles were the same before the change.
     - The ALU assertions in every top-level test, with misaligned jumps in ``misaligned``,
       ``launch_trap`` and the slot order tests.
   * - DR-96
     - The write tracker fills, one warp is woken and the frees that follow wake nobody. The
       LSU refused every other warp's fresh store while that warp held its wake, although the
       tracker had free entries, so stores could fall to one burst a write latency.
     - high
     - The LSU no longer refuses stores itself. A woken store holds a tracker entry as a miss
       waiter holds an allocation, and the L1D refuses a fresh store only when its free entries
       do not exceed the held and just freed ones. The L1D checker counts busy entries on its
       own and asserts each tracker refusal against that count (``a_wt_fresh_room``).
     - Top-level test ``store_track_fill`` (192 one-beat store lines at write latency 600,
       bounded at 3,900 cycles on CYCLES), ``store_burst_slow_long`` and
       ``store_burst_wide_large``. The case did not show on the Small build with the earlier
       rule either (3,428 against 3,426 cycles on CYCLES in ``store_track_fill``).
   * - DR-97
     - Two warps spin on lock line X with a load and a FENCE on every pass. Each fence ends as
       the fill slot of X frees, and the next load misses X again before the woken release
       store replays, so the store is refused for ``WAIT_ORDER`` on every pass.
     - medium
     - A store or atomic refused for ``WAIT_ORDER`` holds its line until it is accepted or
       dropped, and a load miss to a held line that would open a new refill is refused with
       ``WAIT_ORDER`` and woken when the hold ends. The notes bound the wait by the fill slots
       and queued miss of the line at the first refusal.
     - Pipeline model, trace T (``ORDER_HOLD``). L1D unit phases ``line hold, store``, ``line
       hold, atomic``, ``line hold, evicting store`` and ``line hold, dropped store``. Assertions
       ``a_order_hold_no_miss`` and ``a_order_hold_bound`` of the L1D checker and
       ``a_order_hold_line`` of the LSU checker.
   * - DR-98
     - Read literally, the tracker exemption of the woken instruction covered every line of a
       two-line woken store, so its second line could take an entry freed for another waiter.
     - low
     - A tracker hold ends with the decision on the first request of the replay, so the
       second line is a fresh request.
     - Assertion ``a_wt_hold_first_line`` of the LSU checker, which fired in ``store_burst`` and
       ``store_burst_slow`` on a copy of the RTL whose tracker hold lasted to the last line.
   * - DR-99
     - The notes counted the miss-queue wait in MSHR frees and said that MSHR frees wake
       ordering waiters, while the L1D wakes them only when a fill slot frees.
     - low
     - The notes now count the wait in allocations and name the fill slot free as the only
       ordering wake.
     - Not a change of the RTL.
   * - DR-100
     - Units 1 and 2 hold shared loads of one warp that read the same row in cycle t. In t+1
       unit 1 moves from the bank outputs while unit 2 is held behind it by the order of its
       warp, and in t+2 the bank outputs carry another unit's row. A collector that wrote the
       row only into the staging register would move unit 2 with the wrong addresses. A lost
       move pick or a full staging register fails the same way.
     - medium
     - No change to the logic. A unit writes every row it is served into its operand registers
       in the cycle the row leaves the bank, whether or not it moves, and the notes now say so.
     - The no-lost-operand proof of ``make formal`` (collector), the collector checker's
       ``a_move_complete`` and the operand checks of the collector unit testbench, which
       fail when the bank bypass is removed.
   * - DR-101
     - Read literally, "complete once every operand read has been granted" never completes a
       unit whose row was read for another unit, so it would never strobe ``collected`` and the
       partition would lose the unit.
     - low
     - The notes define a complete unit by the bank read of the row of its last waiting
       operand, by its own read or by one that serves the same row.
     - The collector unit testbench, whose units read the same registers, and the
       ``a_issue_into_free_cu`` assertion of the scheduler checker in every top-level test.
   * - DR-102
     - The notes kept figures measured before the earlier move (the dependent-issue spacing and
       the copy table).
     - low
     - The copy table and the FMA figures were measured again on the final RTL.
     - ``copy``, ``copy_pipelined``, ``copy_large``, ``copy_pipelined_large`` with
       ``--axi-stats``, and ``fma_peak`` and ``fma_random`` on both builds.
   * - DR-103
     - The stage budget of the error-correction notes gives the decode about 250 ps after the
       bank macro's read and concludes that the decoder (372 ps to its data and 422 ps to its
       flags in ``make synth-ecc``) misses it, so a collection may need a cycle more. A synthesis
       of the Small collector alone with the core constraints, reporting the worst paths through
       the read pins of its bank macros, gives 2,296.7 ps of slack on the worst of them (218 ps
       macro read, then into the write data of a bank). Every path from a bank read into a
       collector unit or the staging register has at least that slack, so the decode and the
       poison marking fit with about 1.8 ns to spare, and the 250 ps has no path behind it. The
       same run gives 741.9 ps on the worst path into the banks' write data, which holds the
       encoder's 161 ps.
     - medium
     - The budget should be the measured slack of the read path with the codec in the collector,
       and the warning of a decode stage of its own, with the known weakness
       ``ecc-decode-budget``, should go. Not changed here, because the figure must come from a
       make target. The runs were scratch runs outside the repository, and the Large build's two
       macro rows per bank were not timed.
     - Synthesis of the collector with the codec integrated (planned).
   * - DR-104
     - The notes place decode, merge or atomic, and encode in series in stage D of shared memory,
       with the bank's write enable held off by the uncorrectable flag of the same cycle, and
       budget none of it. In a synthesis of the Small LSU alone with the core constraints, the
       worst path through the shared-memory macros' read pins is an atomic's read-modify-write
       into a bank's write data, with 395.5 ps of slack (a 32-bit ripple adder of about 1.9 ns,
       chosen for area). The codec adds 372 + 161 = 533 ps to that path, 137.5 ps more than its
       slack. The path into the forward register (439.4 ps) keeps 67 ps after a decode.
     - medium
     - Give stage D a budget in the notes and time the LSU with the codec. A faster adder can
       recover the time (synthesis estimates about 1,060 ps to spare on the LSU in a build for
       speed). Otherwise the modified word is written a cycle later, and the forward register must
       then cover two rounds. Not fixed here.
     - Synthesis and layout of the LSU with the codec (planned).
   * - DR-105
     - x5 holds a double-bit error in lane 3 (injected). ``add x6, x5, x1`` is poisoned, the
       register-file log holds the row of x5, lane 3 and its syndrome, and x6 gets the poison
       codeword in all 32 lanes. A dependent of x6 that issues before the abort reaches the
       scheduler, which the specification allows and its poison rule foresees, reads the row of
       x6. Its 32 lanes decode as uncorrectable with syndrome 0x03, RF_UNCORRECTABLE rises by 32,
       and the uncorrectable event replaces the held one, so the log names a row with no fault
       and the faulty row is lost. A shared load from a bad word does the same to the
       register-file log and counts, though the fault was in shared memory.
     - medium
     - Proposed: a lane read as exactly the poison codeword poisons the instruction as an
       uncorrectable one does, but is neither counted nor logged (a 39-bit compare per lane
       beside the decoder, off the data path). A true double error that lands on the poison
       codeword is then not counted, and the specification must say so. Another choice is a log
       that keeps its first uncorrectable event until software clears it. Not fixed here, because
       it adds a decoder output.
     - Top-level kernel ``ecc_poison_log`` (planned): a double injection, the poisoned
       instruction and its dependent, with counts and log read after the report.
   * - DR-106
     - The poison codeword (data 0 with c0 and c1 set, syndrome 0x03) decoded with each single
       further flip by a script of this review: 30 of the 39 flips (all but d23 to d31) decode as
       corrected, with data 0 (c0, c1), a one-hot word from 0x1 to 0x10 (d0 to d4 and c2 to c6),
       or a two-bit word (d5 to d22, whose syndrome names another data bit). ECC_INJECT injects into poison writes, so a
       single injection on bit 5 of a poisoned lane makes a dependent ``sw`` store 0x4020 without
       a trap, against "a value computed from a bad register never reaches memory".
     - medium
     - The interface now states the limit. Proposed: a poison codeword of data 0 with all seven
       check bits set (syndrome 0x7F). Every single further flip then gives a syndrome of weight
       4 or 6, which stays uncorrectable (0 of 39 in the same script), at the cost of 414 of the
       741 double flips escaping (15 with the present poison). This changes ``ECC_POISON`` in the
       package and the poison paragraph of the interface.
     - A property of the ``ecc`` formal job and unit testbench that every single flip of the
       poison codeword stays uncorrectable (planned), and top-level kernel ``ecc_poison_flip``
       (planned).
   * - DR-107
     - CTA A (32 KB of shared memory) aborts while CTA C runs 32 lanes of ``amos.add`` on one
       word, 32 rounds in consecutive cycles that each write bank b in D. The window clear
       writes one row of all 32 banks a cycle (8 cycles per KB), but the notes do not say how
       its engine shares the single-ported banks with rounds. A clear cycle that meets C's write
       in D collides on bank b, and an engine that yields to rounds waits as long as any CTA
       streams shared accesses, so A's resources and report wait without bound rather than 256
       cycles. The notes also give no order for the clears of two CTAs that abort together, nor
       how dispatch learns that a clear has finished.
     - medium
     - Proposed: the engine writes a row only in a cycle in which no round writes in D, and the
       round register starts no round in a cycle in which the engine writes (it is stopped a
       cycle ahead). A clear of w KB then takes 8w cycles plus one and holds the other CTAs'
       shared rounds for that time, which the interface should say. Clears run one CTA at a time
       in the order dispatch asks for them, and dispatch frees the granules and sends the report
       on the engine's done strobe. Not fixed here.
     - Top-level kernel ``ecc_clear_busy`` (planned): an abort while another CTA streams shared
       atomics, with an assertion that no bank takes two accesses in a cycle.
   * - DR-108
     - ``fmma.lo`` reads A in rs1 with an uncorrectable lane 20 (row 5 of A, outside the low
       half). The interface says that the instruction does not use that lane, so it is only
       counted and logged. The notes marked an operand poisoned from every lane of the unit's
       group, all 32 for a matrix instruction, so the instruction would trap with cause 15 and
       write poison into D.
     - low
     - The notes now mark rs1 of a matrix instruction from the lanes of its selected half only.
     - Top-level kernel ``ecc_mma`` (planned): a double injection in a lane of each half of A,
       under both halves.
   * - DR-109
     - A matrix instruction of a diverged group reads a B register with an uncorrectable lane in
       the group. Cause 1 of the warp-wide rule and cause 15 both applied, with different masks
       (the group, the bad lane) and different destinations (nothing written, poison written),
       and the order of causes did not place the matrix cause.
     - low
     - A matrix instruction whose group is not a whole warp uses none of its sources, so it traps
       with cause 1 and is never poisoned (interface and notes).
     - ``ecc_mma`` (planned), with a diverged group beside the cases of ``mma_illegal``.
   * - DR-110
     - ``lds.w`` with lane 3 misaligned (cause 5) and lane 5 reading an uncorrectable word. The
       interface wrote poison into lane 5 of the destination, while the notes report one cause per
       instruction, misaligned first, and write no lane with a later cause, so lane 5 kept its old
       value. The order of the notes also had no cause 15.
     - low
     - The interface now says that the lanes that read a bad word are not written when the
       instruction reports an earlier cause. The notes' order now starts with an uncorrectable
       source and places an uncorrectable shared word with the access fault.
     - Top-level kernel ``ecc_smem_trap`` (planned): a misaligned lane and a shared-range lane,
       each beside a lane on a double-injected word.
   * - DR-111
     - 32 lanes of ``amos.add`` on a shared word that holds a single-bit error. The first round
       corrects, counts once and writes the word anew, and the 31 later rounds read it from the
       forward register, so the interface counts one corrected word. A forward register that
       keeps the flags of the read in D, one reading of "the corrected word with its
       uncorrectable bit and syndrome", counts 32. With a double injection on the first write,
       the later rounds must see an uncorrectable word that no bank read delivered.
     - low
     - The notes now say that the forward register holds the word as its round left it, with the
       flags of the word written (an injection's flips included), or those of the read when the
       round did not write.
     - Top-level kernel ``ecc_smem_forward`` (planned): single and double injection on the first
       round of a 32-lane atomic, checking SM_CORRECTED, SM_UNCORRECTABLE and the trapped lanes.
   * - DR-112
     - ECC_INJECT is armed for partition 0, lane 0. In one cycle the FMA pipe writes a register
       in bank 1 and the ALU one in bank 2, both with lane 0. "The next write" did not say which
       one takes the flip, so a test could not know which register to expect it in.
     - low
     - The interface now gives the injection to the write to the lowest bank.
     - Top-level kernel ``ecc_inject`` (planned), with the injection armed while two pipes write
       back in one cycle.
   * - DR-113
     - A CTA of 40 threads, so warp 1 is launched with lanes 0 to 7, and ECC_INJECT armed for lane
       20. The notes let a whole writeback widen its mask over lanes not launched, so warp 1's
       first write may or may not take the flip into lane 20, where every later read of the row
       counts it. The interface also said that lanes outside the write mask keep their codewords,
       which a widened write does not.
     - low
     - The interface now injects only a lane of the instruction's group, and says that a write may
       also cover an exited or unlaunched lane with a codeword as written.
     - ``ecc_inject`` (planned), with a partial last warp.
   * - DR-114
     - A load over line L0 (lanes 0 to 15) and line L1 (lanes 16 to 31). L0 is accepted and L1
       refused for an MSHR, and before the replay lane 3 of the address register takes a second
       error. The interface said that an instruction uses the lanes of its group, so the replay
       would trap for lane 3, while the notes replay lanes 16 to 31 only and would not see it.
       Which destination lanes get data and which poison was not given either. ECC_INJECT cannot
       make the case, because it flips bits only as a register is written and the
       write-after-read check keeps the source unwritten until acceptance.
     - low
     - The interface now says that a replay uses only the lanes it still has to do, that the
       accepted lines write their lanes and that the lanes still to do get poison.
     - Top-level kernel ``ecc_replay`` (planned), with a testbench flip in the bank model between
       the refusal and the replay.
   * - DR-115
     - The reset value of ECC_INJECT was not given, so a reset that left it armed would flip a bit
       of the first register or shared write after reset.
     - low
     - The interface now says that ECC_INJECT reads zero after reset.
     - ``reset_mid_traffic`` with ECC_INJECT armed before the reset and read after it (planned).
   * - DR-116
     - Cause 15 was described as a double-bit error, though the poison codeword and patterns of
       three or more flipped bits with an uncorrectable syndrome raise it too. The section on
       launches named the enable bit and the invalidation, but not the sweep, among the holds of
       the launch port.
     - low
     - Both corrected in the interface.
     - Not a change of the design.
   * - DR-117
     - Software writes ECC_INJECT with armed set in the cycle in which the injection armed before
       is made. Whether the new fields stay armed or are consumed by that injection was not given,
       so a test that re-arms while writes run could not predict the second flip.
     - low
     - The interface now says that the write takes effect after the injection of its cycle.
     - ``ecc_inject`` (planned), re-arming while a stream of register writes runs.
   * - DR-118
     - The test plan and the last mutant row (M49, the line hold never set) named the top-level
       tests ``order_wait_lock`` and ``order_wait_lock_large`` before they were in the test list.
       ``run_top.py --only order_wait_lock`` then selected nothing and exited with success ("0
       passed, 0 failed"), so the unmutated check of ``make mutants`` would pass without running
       it and M49 would survive. The row was also written by hand, where the table takes only
       lines drawn by its script.
     - medium
     - The kernels are in the list (two spinners, and a crowd of spinners whose rows ask for a
       spinning load refused behind the hold). The planted bug left the mutant table and is
       kept in the test plan as a deliberate test bug run on a copy. ``run_top.py`` fails a name
       given to ``--only`` that the list does not hold.
     - ``order_wait_lock_crowd``, ``order_wait_lock_crowd_slow`` and
       ``order_wait_lock_crowd_large`` pass on the RTL and fail on the copy without the hold
       (test plan, planted bugs).
   * - DR-119
     - The bound of a held store or atomic says that its replay is passed by at most
       4 x (W - 1) replays of other warps. Warp 0 issues a store and three loads, the store is
       refused for ``WAIT_ORDER`` and woken, and the loads, delayed in the collector, reach
       the LSU after the wake and are refused behind it. Each of these refusals makes warp 0
       the youngest again, so up to 16 x (W - 1) replays pass the store, as the general bound
       above it says. The same text names only the write tracker after the wake, while a
       woken atomic waits in the decide stage for a full atomic queue.
     - low
     - The notes give 16 x (W - 1) and name the atomic queue. The count of 41 fill slot frees
       is unchanged, because no new refill of the line can open while the request waits.
     - Not a change of the RTL. ``a_replay_passed`` of the scheduler checker already counts
       the replays that pass a woken entry.
   * - DR-120
     - The interface specification states the hold and its bound per store or atomic, while
       the L1D holds one line per line request. A store over lines A and B refused on A holds
       A only until A's request is accepted, which is before the store is accepted, and a load
       may open a refill of B while A is held, so B is then refused afresh and the store waits
       for up to 41 frees of each line. An atomic whose lanes fall in several lines waits for
       each line in turn in the same way.
       The ordering table also says the store reaches the L2 before later load misses to its
       line, but a later miss that merges into a refill open at the refusal returns the data
       from before the store.
     - low
     - The interface specification states the hold, its end and the bound of 41 frees per
       line request, and limits the table row to load misses refused behind the hold. Merged
       misses are ordered before the store, because it has not been accepted. The RTL is
       unchanged.
     - Not yet covered. An L1D unit phase with a two-line store refused on its first line,
       with a load to the second line while the first is held, would check the per-line
       hold at the ports.
   * - DR-121
     - The change said that an atomic keeps its slot until its last lane is written back or it
       is dropped. Read literally, an atomic of an aborting CTA with lanes still at the atomic
       port frees its slot at the drop, a fresh atomic of another CTA takes it, and the late
       answers land in the new atomic's results.
     - high (wording)
     - The RTL already keeps a dropped atomic's slot until every accepted lane is answered and
       only then retires it without a result, because a drop marks the slot as fully accepted.
       The notes now say so.
     - The ``abort_*`` kernels with atomics and the reference model's per-lane check. Not
       covered by an assertion that no slot is allocated while it waits for answers.
   * - DR-122
     - Only a fresh instruction was barred from a held unit. A shared load refused behind an
       older store of its warp replays after the store is accepted, finds shared memory free
       while the unit is held for another warp's woken replay, and takes it. The woken replay
       is refused for ``WAIT_BANK`` again, and this can repeat without a bound.
     - medium
     - Every instruction other than the holder's own replay needs a free unit beyond the held
       ones, first pass or replay. For shared memory the unit is a spare register behind the
       waiting register, and the waiting register itself is never held.
     - LSU checker assertions that a replay woken for ``WAIT_BANK`` or ``WAIT_SLOT`` is not
       refused again for its resource (``g_unit[*].a_wake_kept``) and that the held count never
       exceeds the free units, in every top-level run, with ``smem_bank_busy`` and
       ``smem_bank_busy_large`` reaching the bank refusal.
   * - DR-123
     - An atomic lane refused for ``WAIT_PORT`` leaves a gap in the atomic's lanes. The line
       hold of an earlier order refusal ended with the first accepted lane, so a load of
       another warp can open a refill of the line in the gap, and the replay is refused for
       ``WAIT_ORDER`` again. An atomic can wait for 41 fill slot frees once per lane.
     - medium
     - Not changed. The bound of 41 frees holds per line request, which for an atomic is one
       lane, as the interface specification states it, and every wait is bounded, so no hang
       follows. The notes give the bound per instruction as 41 frees for each of its lanes.
     - Listed as weakness atomic-split-hold. No kernel forces the gap.
   * - DR-124
     - An atomic that writes no register, or has no lane left to access, would never free a
       slot if the slot waited for a written result.
     - low
     - An atomic with no lane left takes no slot. Every other one frees its slot when its
       writeback is taken, whether or not it writes a register.
     - ``atomic_slow_line_and`` (``amoand.w`` to ``x0``), in which every atomic completes.
   * - DR-125
     - The change did not say how a count of free LSU units is shared between the waiters of
       the two partitions.
     - low
     - The LSU wakes the waiters of both partitions from one age order, as for the L1D's
       resources, so each unit goes to one warp.
     - ``smem_bank_busy_large`` (both partitions) and the LSU checker's count of holds against
       free units.
   * - DR-126
     - Several atomic lanes decided in one cycle would need the held and free counts updated
       lane by lane.
     - low
     - Not a fault. The LSU sends at most one line request, so one atomic lane, a cycle.
     - None needed.
   * - DR-127
     - The change gave no bound on the wait for ``WAIT_BANK`` and ``WAIT_SLOT``.
     - low
     - The general bound applies: one waiter per warp, woken oldest first, so a waiter is woken
       within N units of its resource freed beyond the held ones. The notes say so.
     - ``a_wake_within_units`` of the LSU checker covers the two resources.
   * - DR-128
     - The list of what the LSU still waits for left out the load table at the address stage.
     - low
     - The notes name it. A full table holds an accepted load, which drains.
     - Not a change of the RTL.
   * - DR-129
     - The spare register of shared memory was said to move up when the waiting register moves
       on. If the waiting register moves into the round register in the cycle of a hand-over
       into the spare, the spare could be left full behind an empty waiting register, and its
       instruction would wait for a move that never comes, or a later hand-over into the empty
       waiting register would pass it.
     - high (wording)
     - Not a fault of the RTL, which takes a hand-over in that cycle into the waiting register
       when the spare is empty and moves the spare up otherwise, so the spare is full only
       while the waiting register is. The notes now say so.
     - ``smem_bank_busy`` and ``smem_bank_busy_large`` against the reference model. Not covered
       by an assertion of the invariant, and the ``lsu_smem`` unit testbench never hands over
       into the spare register.
   * - DR-130
     - ``a_atomic_no_wait`` and ``a_shared_no_wait`` would fire when the address stage waits
       behind a load held for a line tag, or the check stage behind a request held by the L1D.
     - medium
     - Not a fault. The assertions already require that the next stage can take the
       instruction (the check stage free, or the request stage free).
     - The assertions themselves, in every top-level run.
   * - DR-131
     - A shared instruction replayed after a refusal behind is neither a first pass nor the held
       replay, and could take the spare register held for a woken replay.
     - low
     - The RTL applies the room check to every instruction but the held one, as DR-122 asks.
       The notes say so.
     - ``g_unit[*].a_wake_kept`` of the LSU checker.
   * - DR-132
     - The port table of shared memory kept the spare register for a woken replay, while the LSU
       resources let any instruction with room take it.
     - low
     - The notes give the rule once, under LSU resources.
     - Not a change of the RTL.

In ``abort_misalign`` the split load has 30 lanes in cached lines and lane 30 in a line that
misses while the MSHRs and the miss queue are full. Because the LSU reports a misaligned lane
when its instruction retires, the refused line is replayed before the abort. The order with the
abort first is reached by ``abort_refusal``, where a load with a misaligned lane issues as
another warp's ECALL aborts the CTA and is refused for an MSHR after the abort. The test plan
gives the CTAs in which the retire trace shows it.
