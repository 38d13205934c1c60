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

The bound checkers of sct_converge and sct_sched declare cover points for divergent
branches, yielded threads, threads waiting at a convergence barrier or at ``bar.sync``, an exit
while threads wait at a barrier, a replayed issue, a replay entry dropped by an abort and a
refusal with lanes left. ``make coverage`` reports each one as hit or missed. Cover points for
the other units are not written yet.
