Test plan
=========

We check the core at three levels. Unit testbenches cover the hardest units against models
written in the testbenches. The top-level tests run kernels on both builds under the C++
harness and compare every issued instruction, every register result and the final memory
with the transaction-level reference model. Bound checkers carry the invariants as concurrent
assertions in every run, and SymbiYosys proves the convergence and collector properties at
small sizes and the SECDED code for every word.

Invariants
----------

.. list-table::
   :header-rows: 1

   * - Invariant
     - Where it is checked
   * - Group masks and the ready, blocked, yielded and exited sets are disjoint and cover the
       launch mask
     - sct_converge_chk (every run); formal task ``conserve`` of sct_converge
   * - No issued instruction reads a pending register
     - sct_sched_chk; scheduler unit testbench
   * - No write lands before an older read of the same warp
     - sct_sched_chk (write-after-read); scheduler unit testbench
   * - Every memory request retires exactly once
     - sct_sched_chk (one retirement per instruction), sct_lsu_chk and sct_l1d_chk (no entry
       allocated or freed twice); L1D unit testbench; harness retire checks
   * - One access per register bank per cycle, no operand lost or duplicated
     - sct_opc_chk; formal proof of sct_opc
   * - Collector bank reads and moves in turn (at most 11 reads of other rows, 3 moves of other
       units), no idle bank or staging register while work waits
     - sct_opc_chk (``a_read_picks_turn``, ``a_read_in_turn``, ``a_read_not_idle``,
       ``a_move_picks_turn``, ``a_move_in_turn``, ``a_move_not_idle``); collector unit testbench
       (pipe pressure, full bank turn, picks after reset)
   * - No issue of a warp after its precise trap
     - Top-level harness (issue trace), every run; ``trap_behind``, ``trap_behind_fault``

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - 32 threads of one warp contend for one global lock word, each entering once
     - ``spinlock`` at the default yield limit; ``spinlock_jump``, ``spinlock_inner`` and
       ``spinlock_below`` at a limit of 8; ``spinlock_warps``. Every spin-lock kernel and
       ``dr01`` states the least number of yields at the limit that its hand-overs need (one per
       holder with spinners left, two below the retry loop), and the harness fails the run when
       the reference model, in step with the core, counts fewer
   * - A CTA barrier reached from different divergent paths while some threads exit early
     - ``bar_diverge``
   * - Three sources in one bank while a writeback targets that bank
     - collector unit testbench (directed case)
   * - A 32-way shared bank conflict, a broadcast, 32 lanes adding to one shared word
     - ``smem``, ``smem_add32``; shared-memory unit testbench (values and cycle counts)
   * - An AXI error on one lane of a coalesced load aborts its CTA with misses in flight while
       other warps run on
     - ``axi_err_load``, ``gather_err``
   * - Reset in mid-traffic and an access on each port in the first cycle after reset
     - ``reset_mid_traffic``, ``reset_atomics``, ``reset_traffic_large``, ``reset_early``,
       ``reset_alloc``; every unit testbench resets under traffic

Memory order and shared memory
------------------------------

These kernels make the refusal, abort or trap timing they are written for and check that it
happened: a kernel that expects a refusal fails unless the retire trace shows a replay of the
instruction and the APB replay counter of its resource is non-zero. The ``_behind`` variants
issue the second instruction right behind the refused one and also expect REPLAY_BEHIND to be
non-zero, with no other warp able to raise it.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - A load refused for a full miss queue, then a store and a load of the same word by the same
       thread, the second load's collection delayed by writebacks to its bank
     - ``mem_order_replay``, ``mem_order_replay_behind``
   * - A store refused behind another warp's MSHR of its line, then a load of the same word by the
       same thread
     - ``mem_order_store_mshr``, ``mem_order_store_mshr_behind``
   * - A load refused with lanes left, then a store to the same words; the load returns the old
       values and memory ends with the store
     - ``mem_order_load_store``, ``mem_order_load_store_behind``
   * - An AXI error aborts a CTA while its warps have refused loads waiting for replay, then a new
       CTA runs on the same warp slots to completion
     - ``abort_replay_drain``
   * - Two traps of one CTA retire in consecutive cycles, with whole and split refills
     - ``trap_pair``, ``trap_pair_sweep``, ``trap_pair_split``
   * - Trapping writebacks of the load and shared-memory sources in both partitions, in 16 CTAs
       of two warps with random and swept read latency. Every trapping writeback merges, so it
       waits a cycle for the collector while the other partition asks for a trapping grant. The
       LSU checker asserts one trapping grant and one report at a time, and the harness fails a
       trapping retirement without its report
     - ``trap_sources``, ``trap_sources_sweep``, ``trap_sources_jitter_a``,
       ``trap_sources_jitter_b``
   * - Warps of one CTA in slots of reversed order (warp 0 in slot 3, warp 1 in slot 0), which
       the placement rules allow on the Large build only, trapping together in 16 CTAs. The
       dispatch checker asserts that the lower warp index in the CTA wins
     - ``trap_slot_order_large``, ``trap_slot_order_load_large``
   * - A store with misaligned lanes right behind a load refused for an MSHR. The store is
       refused behind with every lane, and its replay traps on the misaligned lanes alone and
       writes the others
     - ``store_misaligned_behind``
   * - A store with a misaligned lane refused for order behind another warp's miss, and a store
       with another misaligned lane right behind it. The report carries the first store's lane
       alone
     - ``store_misaligned_behind_store``
   * - A split load with a misaligned lane, whose last writeback merges into a partly written row,
       and an ECALL of a lower warp (``trap_early_ecall``) or a higher warp
       (``trap_early_ecall_above``) of the CTA, swept over the cycles around them in 36 CTAs.
       The first trap is decided by retirement
     - ``trap_early_ecall``, ``trap_early_ecall_above``
   * - Loads of a warp, the first with a misaligned lane, issued as another warp's ECALL aborts
       the CTA, refused after the abort and dropped on arrival, in 32 CTAs with the read latency
       varied, then a CTA that completes on the same slots
     - ``abort_refusal`` (Small), ``abort_refusal_large``
   * - Conflict-free shared loads and word stores from every resident warp; the round counter
       equals the model's count of rounds and the busy counter lies between the rounds and the
       cycles
     - ``smem_stream``, ``smem_stream_large``
   * - Shared loads and word stores with the writeback grant held for single cycles, as the
       Small LSU's one writeback register holds it, every seventh cycle and at random, without
       conflicts and with two- and three-way conflicts. Hand-over, writeback, round and busy
       cycles are compared with a model of the result register's rules, and the span with two
       cycles per isolated hold
     - shared-memory unit testbench (``isolated grant holds``, ``random grant holds``,
       ``conflicts with grant holds``)
   * - Shared stores and atomics of different warps to one word, in any order the specification
       allows
     - ``smem_race``, ``smem_race_large``, and every kernel with shared accesses
       (``div_turn_lock_shared``, ``mix_all``, ``smem``); the harness performs shared accesses in
       the order shared memory takes them and fails if a warp's accesses are taken out of issue
       order, a lane twice, or an access never

The harness times a retirement by the cycle in which the collector takes the final writeback.
That is the cycle of the bank write, which the collector checker asserts (``a_write_at_take``),
and the harness fails a trap report that comes before a retirement it can time to the cycle.
The ALU checker asserts that a misaligned jump is reported exactly in the cycle its writeback is
taken (``a_trap_at_retire``) and that the writeback writes no register. The collector therefore
takes it in the cycle it is first offered, and no kernel can hold it off with other writebacks. On
both builds, CTA 15 of both sweeps retires the ECALL and the split load in one cycle, and
CTAs 17 and 18 retire the ECALL a cycle before the load. The report names warp 1 in all three
CTAs of ``trap_early_ecall``, and warp 2, then warp 3 twice in ``trap_early_ecall_above``. The
sweeps do not check that they reach these cycles, which the retire trace shows.

``abort_refusal`` does not check that a refusal arrived after the abort, because refusals are not
probed. Its retire trace shows it. On the Small build (seed 605), in CTAs 4 and 20 the first of
warp 0's loads issues in the cycle in which the abort is seen, is never replayed, and retires ten
cycles later with no lane written and its misaligned lane reported once. In CTAs 3 and 19 it issues
a cycle before the abort and the second load issues in that cycle. On the Large build
(``abort_refusal_large``, seed 606), CTAs 4, 13 and 25 show the second pattern.

Cover points
------------

Every bound checker declares named cover points for the cases below. ``make coverage`` collects
them from the coverage data of the unit and top-level runs of both builds and fails if any point
is not hit. The tests named are the ones seen to hit each group when it was written.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Checker
     - Points
     - Hit by
   * - sct_dispatch_chk
     - launch held for a CTA slot, warp slots, register granules or shared memory
       (``c_refuse_*``); all 16 CTA barriers in use; an aborted CTA still draining misses; two
       traps of one CTA in one cycle from warps in slots of reversed order
       (``c_trap_tie_reversed``)
     - ``cta_slots`` (Large), ``reg_granules``, ``back_to_back``, ``launch_nofit``,
       ``launch_wait``, ``gather_err``, ``trap_slot_order_load_large``
   * - sct_fetch_chk
     - four refills in flight; an invalidation while a refill is out; both instruction-buffer
       entries full
     - ``four_refills``, ``inval_refill``, most kernels
   * - sct_converge_chk
     - divergent branch; yielded threads; threads at ``cb.wait`` and at ``bar.sync``; an exit
       while threads wait
     - convergence unit testbench, ``gen_branch``, ``bar_diverge``
   * - sct_sched_chk
     - replayed issue; replay entry dropped by an abort; refusal with lanes left; both divide
       credits taken; a divide issued while another warp waits for its turn
     - scheduler unit testbench, ``coalesced``, ``div_alu``, ``div_credit``
   * - sct_opc_chk
     - three sources in one bank while a writeback targets it; all four collector units busy;
       staging register full
     - collector unit testbench, ``fma_random``, ``fma_peak``
   * - sct_alu_chk
     - every vote, ballot and shuffle form; divide by zero; divide overflow; three divides
       outstanding
     - ``warp_ops``, ``int_ops``, ``div_alu``, ``div_credit``
   * - sct_fma_chk
     - each rounding mode and dynamic rounding; subnormal in and out; quiet and signaling NaN;
       infinity; zero times infinity; infinity cancel; conversion out of range; exact zero sum;
       the NV, OF, UF and NX flags; for FP16 and BF16 each packed operation, and the same
       mode, input, NaN, zero-sum and flag cases (``c_h2_*``, ``c_bf2_*``)
     - FMA unit testbench, ``fp_ops``
   * - sct_sfu_chk
     - each rounding mode; subnormal in (exact and approximate) and out; NaN and infinity in;
       1/0, 0/0, inf/inf; square root of a negative and of -0; approximate functions of zero,
       negative and infinite inputs; the NV, DZ, OF, UF and NX flags
     - SFU unit testbench, ``fp_ops``
   * - sct_lsu_chk
     - 32-way shared bank conflict; broadcast; 32 lanes adding to one shared word; a line
       crossing; a misaligned trap; trapping sources of both partitions in one cycle
       (``c_trap_both_asks``); a trapping source held while another trapping writeback waits
       (``c_trap_held_second``)
     - ``smem``, ``smem_add32``, ``line_cross``, ``misaligned``, ``trap_sources_jitter_a`` and
       ``trap_sources_jitter_b`` (Large)
   * - sct_l1d_chk
     - 32 MSHRs busy; miss queue full; merge into a live MSHR; 48 write-tracker entries; SLVERR
       and DECERR on loads and stores; a fence behind misses
     - L1D unit testbench, ``mshr_full``, ``wtrack_full``, ``gather_err``, ``load_decerr``,
       ``store_slverr``, ``store_err``, ``dr01``

Packed FP16 and BF16
--------------------

Expected FP16 values come from SoftFloat and expected BF16 values from a rounding routine over
(precision, minimum exponent, maximum exponent), written once in Python for the FMA unit
testbench and once in C++ for the reference model. Both versions must agree with SoftFloat at
FP16's parameters on every FP16 vector they are given. At BF16's parameters, the arithmetic
and compares must agree with SoftFloat wherever SoftFloat's binary32 operation on the widened
elements is exact, because its BF16 conversion then rounds only once, and the BF16 conversions
must agree with SoftFloat's. Every run first asks SoftFloat for sNaN + 1 and infinity x 0 in
FP16 and stops unless both give 0x7E00 with NV, because only its RISC-V build answers so.
Minimum, maximum and sign injection follow the F extension's rules directly.

.. list-table::
   :header-rows: 1

   * - Check
     - Test
   * - Python and C++ routines against SoftFloat (FP16 and exact binary32 paths of BF16) and
       against each other (BF16), every packed operation and rounding mode, random and
       cancelling operands
     - ``fp_crosscheck``
   * - -0 x 5 + -0 and 1 x 1 - 1 in every mode, infinity x 0 + qNaN, infinities that cancel,
       products that round up to the smallest normal with and without UF, overflow by mode,
       subnormal inputs and results, products beyond either end of the range, fused sums
       with the addend at every alignment, in both formats
     - FMA unit testbench, directed packed vectors in every static and dynamic mode
   * - fmin and fmax of signed zeros and NaNs, compares with quiet and signaling NaNs, sign
       injection passing NaN payloads
     - FMA unit testbench, directed packed vectors
   * - Conversions both ways with NaNs, overflow, ties and subnormals, each widened element
     - FMA unit testbench; ``packed_ops``
   * - Random packed vectors in every mode and format with partial lane masks
     - FMA unit testbench
   * - Packed arithmetic on both sides of a divergent branch and in a nested group, static
       and dynamic modes, fflags read back after each group
     - ``packed_ops`` (both builds)
   * - Every packed operation on pseudo-random operands from a generator in each thread,
       FP16 or BF16 by a random bit of each lane, dynamic mode changing every iteration and
       each static mode, exact cancellations and fused rounding errors
     - ``packed_random`` (both builds)
   * - Illegal encodings around custom-3 (unused functions, bit 26, function fields, rm 101
       and 110, frm above 4, widening with rs2 above 1 or bits 14:12 not 000, registers out
       of range) trap with the right cause and PC, and the legal edges complete
     - ``packed_illegal`` (both builds)
   * - FMA pipe busy at least 95% of cycles per partition on dependency-free packed FMAs
       with all warps resident
     - ``packed_peak``, ``packed_peak_large``

Matrix multiply-accumulate
--------------------------

Expected values come from an integer model of the arithmetic rules of the interface
specification (section Matrix multiply-accumulate), written in Python for the unit testbench.
The model is trusted only after two cross-checks in the same run, on every output of the
vectors in which no truncation drops a bit and every input is finite: the exact rational sum
rounded once must give the same result and flags, and where one product is nonzero, so must
SoftFloat's binary32 fused multiply-add of the widened inputs. A run fails if either check
disagrees, if fewer than 2,000 and 300 outputs took part, or if SoftFloat does not give
0x7FC00000 with NV for a signaling NaN times one and for infinity times zero plus a quiet NaN.
The worked examples of the specification are checked against the model in each run as well.

.. list-table::
   :header-rows: 1

   * - Check
     - Test
   * - One dot product repeated over the tile, with the unread rows of A full of NaNs and
       infinities: truncation at and below 2^(E-27), negative addends cut toward zero, subnormal
       inputs aligned at the minimum exponent, a cut that changes the result against exact rounding,
       an exact subnormal sum with UF after a product cut to zero, ties and carries
       into the next binade, cancellation with and without dropped bits, every rule for the
       sign of zero, subnormal C, overflow by mode, subnormal results with and without UF, each
       NaN and infinity rule, in both formats, both halves and every static and dynamic mode
     - MMA unit testbench, directed vectors
   * - Random tiles with clustered exponents (half of them with C set to cancel the products),
       wide exponents with specials, one product per output, tiny and huge values, and C
       just below a power of two
     - MMA unit testbench, random vectors
   * - Groups with a mask other than all ones between good instructions: one trap report with
       cause 1, the group's mask, PC and core-wide warp, in the cycle the collector takes the
       final writeback, and a writeback with no register write and no flags
     - MMA unit testbench
   * - Writeback order, fields held under random backpressure, nothing lost, one instruction
       every two cycles for 200 instructions back to back, the busy strobe every cycle of that
       stream and two cycles per instruction, a reset in mid-traffic and an instruction in the
       first cycle after it
     - MMA unit testbench

   * - The reference model's dot products against the integer model: the directed dot products
       above in every mode and every output of 150 random tiles per format
     - ``fp_crosscheck``
   * - Worked examples, signaling NaNs in rows that only the upper half reads, random tiles in
       both halves, every static mode and two dynamic ones, one product per output, and
       accumulation through the destination across both formats, with fflags read back
     - ``mma_ops``
   * - A diverged group, a warp with an exited thread, the short second warp of a CTA of 48
       threads, a group split inside a convergence barrier, each register field out of range,
       bits 31:28 other than 0000 with bit 26 set, rm 101 and 110, frm 5 and 7 in the dynamic
       mode, an illegal encoding with a register out of range, and the legal edges
     - ``mma_illegal``
   * - Dependency-free matrix instructions from every resident warp, FP16 and BF16 and both
       halves in turn: MMA_BUSY of each partition at least 95% of the window
     - ``mma_peak``, ``mma_peak_large``
   * - MMA_BUSY of each partition equal to two cycles per matrix instruction issued, trapping
       ones included, read at the end of a run whose counters were not cleared
     - ``mma_ops``, ``mma_illegal``
   * - GEMM on FP16 and BF16 tiles copied from global memory into shared memory by four warps a
       CTA, accumulated over eight tiles of K, results against the reference model and
       multiply-adds per cycle reported
     - ``mma_gemm``, ``mma_gemm_large``
   * - The matrix encodings (both formats and halves, every rm), their range checks with rd
       counted as a source, and the illegal encodings around them
     - decode unit testbench
   * - Matrix instructions in the collector's random traffic and pressure runs: whole rows of
       a, b and c checked against the register model in one transfer, staging held until taken
     - collector unit testbench, collector checker, ``make formal`` (the staging register holds
       its head and rows while it is not taken)

The testbench declares a cover point for each format, rounding mode and the dynamic mode, a
truncation that drops a bit, cancellation to zero, overflow, a subnormal output, UF, quiet and
signaling NaNs, infinity times zero, infinities of opposite signs, an infinite result, all
addends zero, the upper half of A, the warp-wide trap and a held writeback with an instruction
waiting. It fails if the vectors it checked missed any of them.

The MMA unit testbench runs twice, on the Large build in partition 1 (``unit-mma``) and on the
Small build in partition 0 (``unit-mma_small``), on the same vectors.

Divide turn
-----------

These kernels put a lock holder that needs divides behind older warps that keep divides waiting
at issue, so that a holder starved of divide credits stops the run at the cycle limit of its
test line (``--max-cycles``).

.. list-table::
   :header-rows: 1
   :widths: 60 25 15

   * - Case
     - Test
     - Cycle limit
   * - Every warp takes one global lock four times, with a REMU and a DIV in every spin
       iteration and three divides in the critical section
     - ``div_turn_lock``, ``div_turn_lock_large``
     - 150,000 and 700,000
   * - The same with the lock in shared memory
     - ``div_turn_lock_shared``, ``div_turn_lock_shared_large``
     - 150,000 and 700,000
   * - The youngest warp of each partition frees its lock word after a chain of eight dependent
       divides. The four oldest warps of the partition spin with sixteen divides into x0
       between loads of the word, and the warps between them issue ALU and FMA work, so that
       an older spinner has again been passed over by 32 issues whenever a credit returns
     - ``div_turn_starve`` (Small), ``div_turn_starve_large`` (Large)
     - 60,000

The filler warps of ``div_turn_starve`` are needed because a warp held on a divide counts as
passed over for the starvation priority. With divides alone issuing, the holder soon becomes
the only starving warp when a credit returns and takes it without the turn. A variant with
seven spinners and no fillers, run once outside the test list, passed on the copy without the
turn described below (12,414 cycles, against 4,797 with the turn).

Planted bugs
------------

The faults below are deliberate test bugs. Each is applied to a copy of the tree outside the
repository, never to the RTL that ships, and the named test is run on the copy to see whether
it catches the fault. A build error or a wall-clock time-out would not count as a catch; the
testbench's cycle watchdog or cycle limit does.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Test and build
     - Result
   * - The scheduler's divide turn is removed, so any warp may take a free divide credit
       (``div_ok`` is ``div_free`` alone). The checker's turn assertions (``a_div_turn``,
       ``a_div_from_waiting``) are removed from the copy as well, so that only the kernel can
       catch the fault.
     - ``div_turn_starve``, Small
     - Caught: the cycle limit of 60,000 ends the run with the holder at its first divide and
       two of the four spinners at theirs (3,187 cycles to completion without the fault)
   * - The same fault
     - ``div_turn_starve_large``, Large
     - Caught: the cycle limit of 60,000 ends the run with both holders at their first divide
       (3,570 cycles without the fault)
   * - The same fault
     - ``div_turn_lock_large``, Large
     - Caught: the cycle limit of 700,000 ends the run with warp 31 held at the first divide
       of its critical section (168,657 cycles without the fault)
   * - The same fault
     - ``div_turn_lock_shared_large``, Large
     - Caught: the cycle limit of 700,000 ends the run with warp 31 held at the second divide
       of its critical section (170,756 cycles without the fault)
   * - The same fault
     - ``div_turn_lock``, Small
     - Not caught: the test passes in 27,257 cycles (33,130 without the fault), far below its
       limit of 150,000
   * - The same fault
     - ``div_turn_lock_shared``, Small
     - Not caught: the test passes in 25,672 cycles (33,360 without the fault), against the
       same limit

The cycle counts are from the top-level test runner (``make top``) on the named test lines,
run alone. ``div_turn_starve`` also failed on the copy with three other seeds and read
latencies of 110, 120 and 130 cycles, which the design passed in 3,347 to 3,390 cycles.
``div_turn_lock`` and ``div_turn_lock_shared`` also run on the Large build, where they pass on
the copy in 19,220 and 18,363 cycles (17,444 and 17,611 without the fault). We think their
spinners leave gaps while they wait for the lock's atomic, so that at times no older warp
waiting for a credit has been passed over by 32 issues, and the holder then takes the credit
by the starvation priority. The Large variants have 15 spinners in the holder's partition, and
there the holder did starve.

The second planted bug removes the line hold of a store or atomic refused for order. It is not
a row of the mutant table, whose rows are drawn by its script, and was run once on a copy of
the tree against the seven lock kernels.

.. list-table::
   :header-rows: 1

   * - Fault in the copy
     - Test and build
     - Result
   * - The L1D never sets a line hold (``order_hold_q`` stays clear on a refusal for order), so
       a load that misses a lock line after a FENCE can refuse the releasing store again on
       every pass
     - The seven ``order_wait_lock`` rows, Small and Large
     - ``order_wait_lock_crowd`` and ``order_wait_lock_crowd_slow`` (Small) and
       ``order_wait_lock_crowd_large`` (Large) fail on
       ``a_order_hold_no_miss`` of the line-hold checker (a load miss took a new MSHR for a held
       line). The two-spinner rows pass, as they do on the design, because there the release
       store's replay comes before the next miss of the line. The copy also fails the L1D unit
       testbench (see Fill-slot counterexamples at the L1D ports)

Aborts and wake-ups
-------------------

A store or load refused for an L1D resource waits in the replay queue and is woken by a count of
freed entries. These kernels abort a CTA while waiters of another CTA are queued with its own,
and expect the other CTA to complete with the model's memory. Each kernel fails unless the APB
replay counters, and where named the retire trace, show the refusals it is written for.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Stores of two CTAs refused for a full write tracker (write latency 1000), and one CTA
       aborted by an ECALL at eight points of its wake-ups, while a woken store of it to a line
       with a load miss in flight is refused for order
     - ``abort_wake`` (REPLAY_WTRACK, REPLAY_ORDER and a replay of the store to the missing
       line), ``abort_wake_large`` (REPLAY_WTRACK only, because its store to the missing line is
       accepted at its first pass)

The kernels do not check which entries the aborts drop. We printed the LSU's wake and drop
strobes in a few runs to see it:

- ``abort_wake``, seed 501: three entries woken by a write response and dropped before their
  replay, and five woken stores refused for order and then dropped;
- ``abort_wake`` with a latency jitter of 30 cycles, seeds 601 and 602: three and one entries
  dropped before their replay, four and four woken stores refused for order and then dropped;
- ``abort_wake_large``, seed 502, partition 0 only: one entry dropped before its replay.

Traps during launch and launch streams
--------------------------------------

Dispatch launches a CTA's warps one per cycle, so a 32-warp CTA on the Large build takes 32
cycles to launch and an 8-warp CTA on the Small build takes 8. These kernels put a trap of the
CTA, or the completion of an earlier CTA, into those cycles. The harness checks the report of
every CTA against the model's first trap, and fails a warp that issues more than a cycle after
its CTA's first abort, also when its slot was launched after the abort.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - CTAs of 32 warps (Large) or 8 warps (Small) run one at a time on a warm instruction cache.
       All warps run into a trap of their first fetch packet (illegal instruction, ECALL,
       misaligned jump and branch behind ALU, multiply, FMA, ID and ballot results, misaligned
       and shared-range loads and stores, a load miss and a divide), then an illegal
       instruction k no-ops behind the entry for k from 0 to 40, then a CTA that completes
     - ``launch_trap`` (Small), ``launch_trap_large``
   * - The same CTAs declare T bytes of shared memory and every warp loads the byte at its warp
       index, so warp T traps first, for every T from 1 to the last warp
     - ``launch_trap_warp`` (Small), ``launch_trap_warp_large``
   * - 72 CTAs of one, two and three warps in every ordered pair of sizes, offered with no gap,
       with full and partial last warps, 16 or 32 registers, with and without shared memory and
       with a varying number of no-ops before each thread stores its CTA and thread index
     - ``launch_stream`` (both builds)

The sweeps do not check that they reach the launch window, and the retire trace (``--trace``)
shows where they land. With the trace of ``make top`` on the current RTL, the first trap report
of warp 0 comes 8 cycles after its launch at the earliest. A warp's second fetch packet waits
behind the first fetches of the warps launched after it, so no-ops move the trap in steps of 10
to 40 cycles, and on the Large build only the first packet traps inside the window. There the
first trap is reported 8, 14, 15, 16, 18, 28 and 29 cycles after warp 0's launch, and up to 21
later warps are launched after the abort (277 launches in all, none of which issues). ``launch_trap_warp_large`` reports warps 1 to 9 at 27
to 35 cycles, one cycle apart, so its aborts fall on the last three launch cycles and on each of
the six cycles after them. On the Small build the window ends 7 cycles after warp 0's launch,
and the earliest trap, at 8 cycles, lands just after it.

In ``launch_stream`` the core takes the next descriptor 5 cycles after the previous CTA's last
warp launch at the earliest (18 times on the Small build and 13 on the Large build), and never
in that cycle. One completion report per build comes in the cycle in which another CTA's last
warp is launched.

Signed zeros
------------

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - FMUL of +0 and -0 by zeros, normals, subnormals, infinities and NaNs both ways round,
       FADD and FSUB of the same pairs, x - x and x + (-x), and the four fused forms with a zero
       addend or an addend that cancels the product exactly, in every static and dynamic
       rounding mode, with fflags read back per mode
     - ``fp_signed_zero`` (both builds); FMA unit testbench, the same cases with every lane
       active

The expected values of ``fp_signed_zero`` come from the reference model. Its final memory for the
kernel (6,400 results, 3,120 of them zeros, and 640 flag words) was also compared once with
SoftFloat outside the test list and matched.

Full pending-request table
--------------------------

Trace P of the protocol models of the memory path is a load refused for a full pending-request
table after the last MSHR has freed, which no MSHR free then wakes. These kernels aim at it and
expect every CTA to complete with the model's registers and memory, so a load left waiting fails
at the watchdog.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Every warp loads the same lines until the 64 table entries hold requests merged into one
       or two MSHRs, and warp 0 then loads line B while the others write the bank of the first
       fill writeback. 33 CTAs with the read latency swept over 31 cycles, so that warp 0's load
       issues around the last beat of the refill
     - ``table_drain`` (Small, 8 warps, two lines), ``table_drain_large`` (32 warps, one line)

Neither kernel checks that it reaches the state, because a refusal of one instruction is not
probed. Both pass with REPLAY_MSHR at zero and no replay of warp 0's load in the retire trace, so
they do not reach it. The timing seen is given with trace P in the protocol models of the memory
path. The L1D checker asserts that no load request meets a full table (``a_prt_room_for_load``),
in these and every other top-level test, because the LSU's 64 line tags bound the table.

Check-stage retirements, store bursts and MSHR churn
----------------------------------------------------

An instruction with no lane left to access retires at the LSU's check stage and waits in the
request stage until its writeback is granted. Store line images pass through two buffers of the
request stage, and the free MSHR and unit counts and the held-allocation counts are registers on
both sides of the L1D decision. These kernels keep those paths busy and compare every load
result and the final memory with the model.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - One-warp CTAs, every third of which splits off its even lanes to issue three loads and
       then a load, store or shared access that fails on every lane (causes 5, 6 and 10),
       followed by a store and a load of the same word. The trap is taken next to load
       writebacks of its own warp and of others. The other CTAs keep four loads in flight under
       divergence and load back each partial store
     - ``retire_check`` (Small, 24 CTAs), ``retire_check_large`` (64 CTAs)
   * - The same with the three loads gathering 48 lines, so that the failing instruction is
       refused behind a load refused for MSHRs; each of the three failing instructions must
       show a replay and REPLAY_BEHIND must be non-zero
     - ``retire_check_refused``, ``retire_check_refused_large``
   * - Two CTAs store back to back from every warp: words, halves and bytes to eight lines of
       the warp's own, four stores to one word, stores across a line and under a divergent
       mask, and three stores per warp to 32 lines shared by the CTA's warps. After a fence and
       a barrier, every stored byte is loaded by another warp. REPLAY_WTRACK and REPLAY_BEHIND
       must be non-zero
     - ``store_burst`` (Small, 4 warps a CTA), ``store_burst_large`` (8 warps a CTA), both with
       all channels ready half the time; ``store_burst_slow`` (both builds, AW and W ready at
       0.3 and 0.6)
   * - Every resident warp keeps four loads in flight, two of them gathers, one over the
       neighbour warp's lines, then a second round on fresh and evicted lines, with the read
       latency swept from 150 to 178 cycles with jitter and one read per line enforced.
       REPLAY_MSHR and MSHR_FULL must be non-zero and the first gather must be replayed
     - ``mshr_churn`` (Small, 8 warps), ``mshr_churn_large`` (32 warps, four lanes a line)

The kernels do not check the cycle in which a trap is taken. In the retire trace of their test
lines, the LSU writes back another instruction within two cycles of the trap for 6 of the 8
traps of ``retire_check`` and 7 of the 8 of ``retire_check_refused`` on the Small build, and for
22 and 20 of the 22 on the Large build.

Longer latencies are run as ``mshr_churn_long`` and ``mshr_churn_long_large`` (read latency
300), ``store_burst_wide_large`` (16 storing warps a CTA, write latency 300) and
``store_burst_slow_long`` (Large, write latency 600). A warp then keeps replay entries for
several thousand cycles, because a gather or a scattered store moves on by one line a wake and
every waiter gets one wake in turn. The checkers hold these runs to the bound of the
microarchitecture notes (Refusal, replay and wake-up, Bound on the wait), which counts units
freed and replays rather than cycles (``a_wake_within_units``, ``a_wt_wake_kept``,
``a_replay_wake_order`` and ``a_replay_passed``). The L1D checker asserts that no store is
refused for the write tracker while it has free entries beyond the held and just freed ones
(``a_wt_fresh_room``).

``store_track_fill`` (Small) stores one byte a lane to 24 lines of each of the 8 warps, one beat
a line, at write latency 600. The 192 lines fill the 48-entry tracker four times over, and the
kernel bounds CYCLES at 3,900, four tracker turns of about 650 cycles with one more for the
launch and the first fill and one spare. A tracker that lost its free entries to the waiters
would take a write latency for each line after the first fill.

The LSU first refused fresh stores itself behind the write tracker's waiters. That rule
lengthened the store kernels slightly against the RTL before it, with the cycle bound of the
scheduler checker left out. The first two columns were taken on the RTL before the LSU was split
and the L1D had fill slots. The third is the current RTL, where a woken store holds a tracker
entry instead and the L1D keeps the entries beyond the held ones open to fresh stores.

.. list-table::
   :header-rows: 1

   * - Test
     - Cycles before
     - Cycles with the LSU rule
     - Cycles with held entries
   * - ``store_burst``
     - 12,396
     - 12,635
     - 12,670
   * - ``store_burst_slow`` (Small)
     - 7,791
     - 8,036
     - 7,895
   * - ``store_burst_large``
     - 14,476
     - 14,968
     - 14,905
   * - ``store_burst_wide_large``
     - 31,901
     - 33,619
     - 33,767
   * - ``store_burst_slow_long``
     - 15,974
     - 16,072
     - 15,925

Every column gives the cycle counts of the test summaries printed by the top-level runner
(``make top``).

On copies of the RTL with one fault each, run on the Small build, ``a_wt_wake_kept`` fired in
``store_burst``, ``store_burst_slow``, ``abort_wake`` and ``store_track_fill`` when the L1D let a
fresh store take a tracker entry held for a woken store, ``a_wt_fresh_room`` fired in the same
four when the L1D refused a fresh store while one entry beyond the held ones was free,
``a_wt_hold_first_line`` fired in ``store_burst`` and ``store_burst_slow`` when a tracker hold
lasted to the last line of its replay,
``a_replay_wake_order`` fired in ``mshr_churn`` and
``store_burst`` when the LSU woke the youngest waiter first, and ``a_wake_within_units`` fired in
both when the LSU woke one waiter fewer than the units freed. A replay pick by lowest warp index
passed ``mshr_churn``, ``mshr_churn_long``, ``store_burst`` and ``retire_check_refused``, so
``a_replay_passed`` was not seen to fire, and that fault is caught by the scheduler's unit
testbench alone.

Each kernel was seen to fail when a copy of the harness's AXI slave flipped one byte of a write
burst into its checked words (``retire_check``, ``store_burst``) or of a read beat of a gathered
line (``mshr_churn``), and when one of its own expectations (a trap cause, REPLAY_WTRACK or a
replay count) was changed.

Copy bandwidth
--------------

The copy kernels move at least 1 MB per build at a read latency of 128 cycles: one CTA of 256
threads on the Small build and four such CTAs on the Large build. The warps take chunks of lines
from a counter of their CTA with a global atomic. ``copy`` rotates eight registers over chunks of
32 lines and moves 1 MB, and ``copy_pipelined`` rotates six registers over chunks of 24 lines and
moves 342 chunks (1,050,624 bytes) on Small and four times 86 chunks on Large. The harness
counts the R beats accepted at the AXI port (instruction refills included) from the first beat to
the last. The target of 90% of 32 bytes per cycle applies to that whole window, and the
test fails below it. Beside it the harness gives the rate over the middle 80% of the window: the
beats accepted in the cycles from F + S/10 to L - S/10, where F and L are the cycles of the first
and last beat, S = L - F + 1 and S/10 is rounded down, divided by the cycles of that range.

With ``--axi-stats``, which the copy test lines set, the harness also prints what it sees on the
read channel:

- the MSHR round, from an AR to the next AR on the same ARID (mean, minimum, maximum);
- the cycles from the last beat of a read to the next AR on the same ARID, as a histogram of 1 to
  16 cycles and more, and per ARID;
- the cycles from each AR to its last beat;
- the share of cycles with an R beat, over the window and in each tenth of it.

These figures cover ARID 0 to 31 (the data-cache refills). The refusal and replay counters of
every run are read over APB at the end and printed on the ``counters`` lines of the log.

.. list-table::
   :header-rows: 1

   * - Test
     - Whole window
     - Middle 80%
     - Mean MSHR round
   * - ``copy`` (Small)
     - 92.8%
     - 95.3%
     - 135.7 cycles
   * - ``copy_pipelined`` (Small)
     - 92.5%
     - 95.3%
     - 135.6 cycles
   * - ``copy_large`` (Large)
     - 92.9%
     - 95.5%
     - 135.2 cycles
   * - ``copy_pipelined_large`` (Large)
     - 93.5%
     - 95.8%
     - 134.6 cycles

The figures come from one ``make test`` run of the final RTL. Every read took at least 131
cycles from AR to its last beat, and the next AR on the same ARID came at least 2 cycles after
the last beat, so no round was shorter than 133 cycles. A mean round of 142.2 cycles is the
longest that keeps the 32 MSHRs at 90%. All four runs lose most at the ends of the window, 73.7%
to 84.9% in the first tenth and 80.7% to 88.1% in the last.

Fill slots and line order
-------------------------

With fill slots, a load miss frees its MSHR at the last beat and leaves its line in a fill slot
until every answer it owes is written back (design review DR-80 and DR-81). These kernels put a
store or an atomic of one thread on a line while another warp's refill of that line is in flight or
still owes answers, and the same thread then loads the word back. Every load result is compared
with the reference model, and the kernel also checks each reloaded word and the final value of word
0 of every line against the value it wrote. The filler warps load the line three times each (in
``atomic_after_miss`` only when the miss comes first) and run FMAs, multiplies and cached loads
into registers of every bank between the refill and its answers, so that the refill owes up to
about twenty answers.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - DR-80, a store meets a line whose fill slot has installed it and still owes answers.
       Warp 0 and the fillers load words 1 to 31 of line L, and lane 0 of warp 2 stores to word 0
       of L and loads it back, in 48 rounds of three kinds: after 0 to 3 loop turns, right behind
       its own load of word 1 of L (refused for order and replayed at the MSHR free), and as soon
       as that load is answered
     - ``fill_store_reload`` (read latency 128 and 300, Small), ``fill_store_reload_large``
       (16 warps, the same latencies)
   * - DR-81, an atomic and a refill of one line. Warp 0 misses on L and lane 0 of warp 2 runs
       an amoadd.w on word 0 of L and reloads it, or the amoadd.w comes first and the miss
       follows while it is in flight. The reload issues right behind the atomic or waits for its
       response. 48 rounds, the second side delayed by one loop turn more every fourth round
     - ``atomic_after_miss`` (read and atomic latency 60 and 100), ``atomic_after_miss_mid``
       (128 and 40, atomic port ready half the time), ``atomic_after_miss_slow`` (300 and 200,
       ready half the time), ``atomic_after_miss_held`` (100 and 60, ready 3% of the time), on
       the Small build; ``atomic_after_miss_large``, ``atomic_after_miss_slow_large`` and
       ``atomic_after_miss_held_large`` (16 warps)

Neither kernel can check that it reaches the window, because fill slots are not probed. Besides the
retire trace, ``--trace`` prints the AR and last beat of every read, the AW of every write burst,
and the requests and responses of the atomic port. The figures below were taken on the RTL before
the fill slots. In the retire trace of ``fill_store_reload`` on the Small build (read latency 128),
the answers of each refill are written back from 7 to 33 cycles after its last beat. In 27 of the
48 rounds the store that is finally accepted issues between the first and the last of those answers
(5, 11 and 11 rounds of the three kinds). The stores of the second kind issue before the last beat,
are refused for order and are replayed 29 to 32 cycles after it (REPLAY_ORDER reads 24). In every
round the AW of the store's burst came 0 to 58 cycles after the last answer, so no store left the
core while the refill still owed answers. No reload returned an old value.

In the harness the L2 performs an atomic when it accepts the request. In the rounds of
``atomic_after_miss`` with the miss first, the amoadd.w issues between the AR of the refill and
its last beat in 2 rounds at read latency 60 and 16 at 300, and its request reaches the atomic
port only after the last beat. In the rounds with the atomic first, warp 0's load issues before
the atomic's response in 6, 10 and 5 rounds (``atomic_after_miss``, ``atomic_after_miss_slow``
and ``atomic_after_miss_held``), and the AR of its line follows the response by 2 to 6 cycles.
Only ``atomic_after_miss_held`` keeps the request waiting at the port long enough for the L2 to
accept the atomic after the load has issued (4 to 97 cycles after, in 3 rounds), which is the
order in which an AR sent at once would read the old word.

Both kernels were seen to fail on scratch copies outside the repository: with the expected
reloaded words changed, and with the reload moved ahead of the store or the atomic, so that it
returns the old value. Each copy failed in all 48 rounds (``fill_store_reload`` at read latency
128, ``atomic_after_miss`` at read latency 60).

Lock release behind spinning fences
-----------------------------------

A store refused for order is woken at every fill slot free and is refused again if its line has
a fill slot or a queued miss by the time it replays. A warp that spins on a lock word with a load
and a FENCE on every pass misses the lock line on every pass, because each FENCE invalidates the
L1D, so the store that releases the lock meets the line with a miss in flight. If a spinner's
next miss reaches the line between a slot free and the replay, the store is refused again, and
no rule of the L1D limits how often that can happen (microarchitecture notes, fill slots). These
kernels aim at that case.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - Two warps spin on a lock word with ``lw`` and ``fence`` until it reads zero. The third
       warp runs an ALU loop and then releases the lock with a ``sw`` of zero. The spinners then
       store their pass counts, and every thread adds 1 to a counter with ``amoadd.w``. Sixteen
       CTAs run one after another, each on its own lock line, with the releaser's loop and a
       delay that the spinners other than warp 0 add to every pass set by the CTA index. Results
       are compared with the reference model, which follows the spin through the racy loads of
       the lock word, and the lock words and counters are also checked against their final
       values. The kernel fails unless REPLAY_ORDER is non-zero and the release store was
       replayed. Only the release store writes a line that is ever loaded, so REPLAY_ORDER counts
       its refusals and those of spinning loads refused behind its line hold. The releaser is warp 2 (both spinners in partition 0 of the Small
       build, one in each partition of the Large build) or warp 1 in the Large variant (both
       spinners in partition 0, the releaser alone in partition 1)
     - ``order_wait_lock``, ``order_wait_lock_slow`` (read latency 128, and 300 with a jitter
       of 8, Small), ``order_wait_lock_large``, ``order_wait_lock_slow_large`` (the same
       latencies, Large)
   * - As above with every other warp spinning: seven spinners and the releaser in warp 7 on
       the Small build, fifteen spinners and the releaser in warp 15 on the Large build. The
       kernel also fails unless the spinning load was replayed at least once. Its line is never
       written before the release, so only the line hold of the refused release store can
       refuse it: a spinner missed the line while the store held it
     - ``order_wait_lock_crowd``, ``order_wait_lock_crowd_slow`` (read latency 128, and 200
       with interleaved read beats, Small), ``order_wait_lock_crowd_large`` (read latency 128)

With the line hold all seven pass. With two spinners the release store is refused for order in
11 to 14 of the 16 CTAs (REPLAY_ORDER reads 12 and 14 on the Small build, 11 and 13 on the
Large build), and each refusal is followed by one replay, which is accepted: the replay issues
6 or 7 cycles after the last beat of the lock line's refill, and the next read of the line
leaves on AR at least 15 cycles after a last beat. With the crowd of spinners a spinner misses
the line while the release store holds it, and that load is refused and replayed once in each
run (REPLAY_ORDER 12 with 11 release replays on the Small build, 10 with 9 on the Large build).
Before the hold, the same crowd runs refused one release store twice (three times on the Large
build), because a spinner had missed the line anew between the slot free and the replay. The
runs take 42,508 to 70,304 cycles against limits of 200,000 (two spinners) and 300,000 (crowd).

A scratch copy with the lock words initialized to zero, so that the spinners leave at once,
fails on the Small build with REPLAY_ORDER at 0 and no replay of the release store.

Fill-slot counterexamples at the L1D ports
------------------------------------------

The protocol models found three faults of the fill-slot rules (traces Q, R and S of the protocol
model notes), and the pipeline model found a fourth case, a woken release refused again for a
refill that a later load opened (trace T). The L1D unit testbench runs each of them at the L1D's ports, with the read slave in
its fixed-latency mode. The testbench times a request or a B response from the last beat of a
refill and fails the phase if the event did not land in the intended cycle, so a change of the
L1D's timing shows as a failure rather than a case silently left unreached. Data are checked
against the testbench's versioned memory, and the load after each write must also return exactly
the word that was written.

The load output queue of the L1D holds three answers. A held writeback port alone would let up
to three answers leave the slot, so the two slot-order phases first fill the queue with three held
answers of hits to another line. The slot then keeps its answers until the port is released.

.. list-table::
   :header-rows: 1

   * - Case
     - Phase
     - Checks
   * - Trace Q. Warp 1 misses on line L and the writeback port is held for 10 cycles after L's
       last beat. Warp 0 presents a store to L in the cycle of the last beat, in the cycle after
       and in the one after that, one run each. The same three runs with an ``amoswap.w`` in
       place of the store
     - ``slot order store +0`` to ``+2``, ``slot order atomic +0`` to ``+2``
     - The request is presented at the intended offset from the last beat and refused with
       ``WAIT_ORDER``. The slot frees after the port is released, ``wake_count[WAIT_ORDER]``
       is raised in the cycle after the slot free, the replay comes after that wake and is
       accepted, and a load of L after the write's completion returns the written word
   * - Trace S. Warp 1 loads L twice (a miss and a merge) with no other request in flight. The
       port is held for 8 cycles from the last beat, and warp 0 presents a store to L in the
       second cycle after it
     - ``slot order after the MSHR free``
     - As for trace Q, and the wake comes after the slot has handed its second answer to the
       output queue
   * - Trace R. A store to line C is accepted, then a FENCE, which waits for it. A load miss to
       line B is accepted after the fence has started. Word 0 of B is changed behind the cache
       in the cycle of B's AR, after the slave has read the line. The store's B response is
       placed from 4 cycles before B's last beat to 4 after, one run each
     - ``fence race -4`` to ``fence race 4``
     - The miss is accepted after the fence started, and the B response lands at the intended
       offset. At least one run must invalidate in the cycle of B's last beat. After
       ``fence_done`` a load of B must miss and return the new word
   * - Trace R with the fill engine busy. As above, but the output queue is filled with held
       hit answers and a second line D is loaded twice after the fence starts, so the engine
       stays on D's answers. The miss to B is presented after D's last beat, and the B response
       is placed 1 to 4 cycles after B's last beat. The port is released once the fence is done
     - ``fence race, engine busy, 1`` to ``4``
     - As above, except that at least one run must invalidate while B's slot has every beat and
       waits for the fill engine (probed on the slot state)
   * - Trace T. Warp 1 misses on lock line L and warp 0's release (a store, or an ``amoswap.w``)
       is refused for L's MSHR. A FENCE completes as L's slot frees, or warp 2 stores to L after
       the free and evicts it, and warp 2 then loads L. The testbench holds the woken release
       for 40 cycles after its wake, so the load reaches the L1D first. A third run drops
       warp 0 (``order_drop``) instead of replaying its release
     - ``line hold, store``, ``line hold, atomic``, ``line hold, evicting store``, ``line hold,
       dropped store``
     - The release is refused once, for ``WAIT_ORDER``, and the load, which would miss, is
       refused with ``WAIT_ORDER`` behind the held line. The replayed release is accepted and
       ``wake_count[WAIT_ORDER]`` is raised in the cycle after its acceptance (after the drop
       in the third run) with no slot freed then. The load then replays, is accepted after the
       release, and it and a later load return the released word

On the present RTL every phase passes in the unit run (``python3 dv/run_unit.py --unit l1d``) and
under the second simulator (``make poppy-unit-l1d``). In the slot-order runs the slot frees 11 or
12 cycles after the last beat and the order wake follows in the next cycle. In the fence runs the
L1D invalidates one cycle after the B response, so the run at offset -1 is the one that
invalidates in the cycle of the last beat, and the load after the fence misses. With the engine
busy, all four runs invalidate while B's slot waits for the engine.

Each phase was seen to fail on a scratch copy outside the repository, with one rule of the L1D
removed. The copies left out the random and streaming phases, switched the bound checker's
assertions off and reported every failure rather than stopping at the first. The checker stops
the full testbench earlier on three of these faults (``a_write_clear_of_slots`` for the first,
``a_no_install_from_before_inval`` for the last two).

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Result
   * - Stores and atomics refused only while the slot of their line waits for its last beat
       (``line_busy_o`` of the fill slots limited to slots in the fill state)
     - ``slot order store +2``, ``slot order atomic +2`` and ``slot order after the MSHR free``
       fail. The write is accepted at its first presentation while its line still owes held
       answers, and after the store the load returns the old word. The runs at +0 and +1 are
       still refused
   * - Order waiters woken by the MSHR free instead of the slot free
     - ``slot order store +0`` to ``+2`` and ``slot order atomic +0`` fail, and the copy then
       stops at its limit of 20 errors. The wake comes one cycle after the last beat (or not at
       all at +2), the replay is refused again, and the write is never woken, so each drain gives
       up after 20,000 cycles
   * - The invalidation left out of the install decision that is made in the cycle of the last
       beat
     - ``fence race 0`` fails, where the L1D invalidates in the cycle after the last beat. The
       slot installs the old word, and the load after the fence hits it
   * - Stale marks given only to slots whose MSHR is still open
     - ``fence race, engine busy, 1`` to ``4`` fail, because the waiting slot installs the old
       word and the load after the fence hits it. The nine runs without the busy engine pass on
       this copy
   * - The line hold never set (``order_hold_q`` not written on a refusal for order), with the
       random and streaming phases kept and the line-hold checker left out of the build
     - ``line hold, store`` fails: the load after the fence misses and is accepted, and the
       woken release is refused a second time. With the line-hold checker bound, the full
       testbench stops earlier, in its random traffic, on ``a_order_hold_no_miss``

Refusals at a slow refill, a busy atomic port and busy shared memory
--------------------------------------------------------------------

An atomic that meets a refill of one of its lines is refused for order and must be accepted once
that refill is done. These kernels hold one refill back while several atomics wait on its line.
The harness answers AXI reads of an address range after a latency of their own, drawn at random
between a least and a greatest number of cycles for each AR (record ``sct_slow_read lo, hi, min,
max`` of the kernel). Other reads keep the latency of the run options.

The last two groups check the refusals for a busy resource. A kernel that expects them fails
unless REPLAY_PORT or REPLAY_BANK reads at least 1 at the end. REPLAY_PORT counts atomic, LR and
SC instructions (or lanes of them) refused because the atomic request queue of 16 lanes is full
or all four atomic instruction slots of the LSU are busy. REPLAY_BANK counts shared instructions
refused because an earlier one is still waiting for its rounds. Every result is compared with
the reference model, and the kernels also check their final words.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
   * - One CTA of eight warps (R = 32). Thread (w, l) owns word 8 l + w of a 1 KB region, so
       each line holds four lanes of every warp. Warp 0 loads its words after a barrier and
       misses on all eight lines. The refill of line 5 is answered 300 to 2,300 cycles after its
       AR and every other read 5 to 12 cycles after it. Warps 1 to 7 wait 2 to 17 loop turns and
       run one ``amoadd.w`` each, which is refused at line 5. The atomic port is always ready
       and answers in 1 to 8 cycles. Final words and old values are checked, and REPLAY_ORDER
       must be non-zero
     - ``atomic_slow_line``
   * - As above with ``amoand.w x0``, with ``lr.w``, and with the atomic port ready 30% of
       cycles and reads answered in 5 to 30 cycles
     - ``atomic_slow_line_and``, ``atomic_slow_line_lr``, ``atomic_slow_line_held``
   * - As above with four atomic warps (five warps, slow line 3)
     - ``atomic_slow_line_four``
   * - Warp w owns line w, warp 0 loads four words of every line and every refill of the region
       is slow. The words that warp 0 shares with the atomics are racy for its load
     - ``atomic_slow_lines``
   * - 32 warps, so each of the 32 lines holds one lane of every warp, 31 atomic warps and line
       21 slow (Large)
     - ``atomic_slow_line_wide``
   * - Every thread of eight (or five) warps runs three ``amoadd.w`` on its lane's word of one
       shared line and one LR/SC increment of a word of its own. The atomic port is ready 8% of
       cycles and answers 20 cycles after a request. Every SC must succeed
     - ``atomic_port_busy``, ``atomic_port_busy_five``
   * - Eight warps (14 on the Large build, both partitions) store and load shared words back to
       back, lane l of warp w on word 32 l + w of two arrays, so every instruction is a 32-way
       conflict on bank w. After a barrier each thread reads the next warp's words
     - ``smem_bank_busy``, ``smem_bank_busy_large``

All of them pass on both builds. On an LSU that holds a fresh atomic in the address stage until
an atomic slot frees, and a shared instruction in the check stage until shared memory has room,
every slow-line kernel except ``atomic_slow_line_four`` hangs, and the port and bank kernels
fail their counter checks.

Error correction
----------------

The SECDED code is checked on its own, ahead of its use in the register file and shared memory.

.. list-table::
   :header-rows: 1

   * - Check
     - Where
   * - For every 32-bit word, decoding with no error is clean and returns the word; with one
       flipped codeword bit it corrects the word and names that bit; with two distinct flipped
       bits it flags the word uncorrectable and delivers the bits as read; the syndrome is the
       XOR of the flipped bits' columns; the two flags are never set together; the poison
       codeword decodes as uncorrectable
     - sct_ecc_chk, proved by ``make formal`` (job ``ecc``, prove mode, engine ``abc pdr``). The
       engine proves the properties in every reachable state, so the proof is complete and not
       bounded by a depth
   * - The same assertions in simulation, on every single and double flip of 94 words (zero,
       all ones, the 32 one-hot words and 60 random words)
     - unit testbench ``ecc_props`` (sct_ecc_chk bound into the testbench)
   * - The row and column tables of the package describe one matrix, every data column has
       weight 3, and no two are equal
     - sct_ecc_chk (``a_transpose``, ``a_weight``, ``a_distinct``), in both of the above
   * - Encoder and decoder outputs against an independent model of the code written from the
       matrix of the interface specification: 4,068 encodes (zero, all ones, alternating bits,
       the one-hot and one-cold words and 4,000 random words), and 26,011 decodes with data,
       both flags and syndrome compared. These are 2,002 clean words, all 39 single-bit errors
       on 66 words each, all 741 double-bit errors on 18 words each, the poison codeword, all
       128 syndromes through the check bits on 32 words each, and 4,000 random patterns of 3 to
       39 flipped bits. The model first checks the tables of the specification against each
       other and against its stated properties, and the testbench fails when a single or double
       pattern met fewer than 8 words
     - unit testbench ``ecc``

We saw the proof fail on scratch copies of the decoder outside the repository, one with the
correction of data bit 0 removed (``a_single``) and one that flags only syndromes of odd weight
(``a_double``). The testbench ``ecc_props`` failed on the second copy and on one without any
correction (``a_single``). The testbench ``ecc`` failed on two copies with one bit of a row mask
flipped in the package (d1 left out of row 3, d0 added to row 6), under both simulators.

The top-level kernels for errors in running kernels (correction, uncorrectable registers and
shared words, poison, merge writes over bad lanes, the sweep after reset and the injection
register) wait for the integration of the code and are not written yet.
