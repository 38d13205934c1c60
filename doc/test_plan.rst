Test plan
=========

We check the core at three levels. Unit testbenches cover the hardest units against models
written in the testbenches. The top-level tests run kernels on both builds under the C++
harness and compare every issued instruction, every register result and the final memory
with the transaction-level reference model. Bound checkers carry the invariants as concurrent
assertions in every run, and SymbiYosys proves the convergence and collector properties at
small sizes.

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
     - ``spinlock``, ``spinlock_jump``, ``spinlock_inner``, ``spinlock_below``,
       ``spinlock_warps``
   * - A CTA barrier reached from different divergent paths while some threads exit early
     - ``bar_diverge``
   * - Three sources in one bank while a writeback targets that bank
     - collector unit testbench (directed case)
   * - A 32-way shared bank conflict, a broadcast, 32 lanes adding to one shared word
     - ``smem``
   * - An AXI error on one lane of a coalesced load aborts its CTA with misses in flight while
       other warps run on
     - ``axi_err_load``, ``gather_err``
   * - Reset in mid-traffic and an access on each port in the first cycle after reset
     - ``reset_mid_traffic``, ``reset_atomics``, ``reset_traffic_large``, ``reset_early``,
       ``reset_alloc``; every unit testbench resets under traffic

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
       (``c_refuse_*``); all 16 CTA barriers in use; an aborted CTA still draining misses
     - ``cta_slots`` (Large), ``reg_granules``, ``back_to_back``, ``launch_nofit``,
       ``launch_wait``, ``gather_err``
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
       the NV, OF, UF and NX flags
     - FMA unit testbench, ``fp_ops``
   * - sct_sfu_chk
     - each rounding mode; subnormal in (exact and approximate) and out; NaN and infinity in;
       1/0, 0/0, inf/inf; square root of a negative and of -0; approximate functions of zero,
       negative and infinite inputs; the NV, DZ, OF, UF and NX flags
     - SFU unit testbench, ``fp_ops``
   * - sct_lsu_chk
     - 32-way shared bank conflict; broadcast; 32 lanes adding to one shared word; a line
       crossing; a misaligned trap
     - ``smem``, ``smem_add32``, ``line_cross``, ``misaligned``
   * - sct_l1d_chk
     - 32 MSHRs busy; miss queue full; merge into a live MSHR; 48 write-tracker entries; SLVERR
       and DECERR on loads and stores; a fence behind misses
     - L1D unit testbench, ``mshr_full``, ``wtrack_full``, ``gather_err``, ``load_decerr``,
       ``store_slverr``, ``store_err``, ``dr01``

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
