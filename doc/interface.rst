Scoter-SM interface specification
=================================

Scoter-SM is one SIMT core. A command processor launches cooperative thread arrays (CTAs) on
the launch port, and the core runs their threads in warps of 32 over the RV32IMAF instruction
set with the SIMT extension described below. It reports the completion or trap of every CTA
on the completion port. Instruction and data traffic use one 256-bit AXI4 master, global
atomics use the atomic port, and an APB slave holds control, status and counters.

This document gives everything that can be seen at the ports and registers. The reference
model and the tests are written from it alone. The reference article on SIMT pipelines ("Le
pipeline d'un coeur SIMT") describes the mechanisms by name; section numbers below refer to it.

Builds
------

Both builds have the same ports and instruction set. They differ in size only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Large
     - Small
   * - Scheduler partitions
     - 2
     - 1
   * - Warp slots
     - 32 (16 per partition)
     - 8
   * - Register granules per partition (8 registers of one warp)
     - 64
     - 32
   * - Shared memory
     - 64 KB
     - 16 KB
   * - L1 data cache
     - 32 KB, 4-way, 128-byte lines
     - 8 KB, 4-way
   * - Instruction cache
     - 16 KB, 4-way, 128-byte lines
     - 8 KB, 4-way
   * - CTA slots and CTA barriers
     - 16
     - 16

Warp slot ``w`` of the Large build belongs to partition ``w mod 2``. The register granules of
a warp are taken from its own partition.

Clock and reset
---------------

The core has one clock, ``clk_i`` (target 320 MHz), and one active-low reset input,
``rst_ni``. The reset must be driven synchronously to ``clk_i``, with the input timing of the
other ports, because ``launch_ready_o`` and ``done_valid_o`` follow its fall at once. The
internal reset follows ``rst_ni`` low at once and is released synchronously, two clock edges
after ``rst_ni`` rises. Every flop of the core resets synchronously from it.

The handshake outputs enter reset in two ways:

- ``launch_ready_o`` and ``done_valid_o`` are gated by the internal reset and fall with
  ``rst_ni``, so no descriptor or report passes at the first clock edge with ``rst_ni`` low.
- Every AXI valid and ready output, ``atom_req_valid_o``, ``atom_rsp_ready_o`` and
  ``apb_pready_o`` keep their values until that edge, so a transfer on these ports can complete
  at it as the last one before the reset. An APB write that completes there is lost with the
  reset.

From that edge until the internal reset ends, all of these outputs are low, so no port
accepts or offers a transfer and an APB access waits. The AXI and atomic outputs stay low for
one more cycle, so ``m_axi_rready_o``, ``m_axi_bready_o`` and ``atom_rsp_ready_o`` rise one
cycle after the internal reset ends.

A reset ends every CTA without a completion report, and loses every outstanding AXI or
atomic transaction. The AXI slave and the responder of the atomic port must be reset with the
core. A reset can cut a write burst between its accepted address and its last data beat, and
because AXI4 write data carries no ID, a slave that stays up would pair the next burst's data
with the stale address. The instruction and data caches are empty after reset, the control
register returns to its reset value and every counter reads zero.

Ports
-----

.. list-table:: Launch port (valid-ready, from the command processor)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``launch_valid_i``
     - 1
     - A launch descriptor is offered
   * - ``launch_ready_o``
     - 1
     - The core takes the descriptor in this cycle
   * - ``launch_pc_i``
     - 32
     - Entry PC, a multiple of 4
   * - ``launch_cta_i``
     - 32
     - CTA index, returned by the ID read and in the report
   * - ``launch_threads_i``
     - 11
     - Threads in the CTA, 1 to 1024
   * - ``launch_regs_i``
     - 7
     - Registers per thread R, 8 to 64 in steps of 8
   * - ``launch_smem_i``
     - 17
     - Shared-memory bytes of the CTA, 0 to 65536
   * - ``launch_param_i``
     - 32
     - Parameter pointer, returned by the ID read

.. list-table:: Completion port (valid-ready, to the command processor)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``done_valid_o``
     - 1
     - A report is offered and held until taken
   * - ``done_ready_i``
     - 1
     - The command processor takes the report
   * - ``done_cta_o``
     - 32
     - CTA index of the launch
   * - ``done_status_o``
     - 2
     - 0 completed, 1 trapped, 2 rejected
   * - ``done_warp_o``
     - 5
     - Warp index within the CTA of the trapping instruction
   * - ``done_mask_o``
     - 32
     - Lanes of that warp that trapped
   * - ``done_pc_o``
     - 32
     - PC of the trapping instruction
   * - ``done_cause_o``
     - 4
     - Cause code (table below)

For status 0 the warp, mask, PC and cause fields are zero. For status 2 the warp, mask and PC
are zero and the cause is 13 or 14.

The AXI4 master has the usual channels with these widths: ID 6 bits, address 32 bits, data
256 bits, strobe 32 bits, length 8 bits, size 3 bits, burst 2 bits. There are no lock, cache,
protection, QoS, region or user signals, which the slave must treat as normal, non-secure,
unprivileged data accesses.

.. list-table:: Atomic port
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``atom_req_valid_o``, ``atom_req_ready_i``
     - 1, 1
     - Request handshake
   * - ``atom_req_op_o``
     - 4
     - Operation (table below)
   * - ``atom_req_addr_o``
     - 32
     - Word address, a multiple of 4
   * - ``atom_req_data_o``
     - 32
     - Source operand (store value of SC, operand of an AMO, zero for LR)
   * - ``atom_req_id_o``
     - 10
     - Thread that owns an LR/SC reservation: warp slot in bits 9:5, lane in bits 4:0
   * - ``atom_rsp_valid_i``, ``atom_rsp_ready_o``
     - 1, 1
     - Response handshake
   * - ``atom_rsp_data_i``
     - 32
     - Old memory value (LR and AMOs), or 0 for a successful SC and 1 for a failed one
   * - ``atom_rsp_err_i``
     - 1
     - The operation failed and memory is unchanged

.. list-table:: APB slave (APB3, 32-bit data, 12-bit address)
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``apb_psel_i``, ``apb_penable_i``, ``apb_pwrite_i``
     - 1 each
     - APB control
   * - ``apb_paddr_i``
     - 12
     - Byte address; bits 1:0 are ignored
   * - ``apb_pwdata_i``, ``apb_prdata_o``
     - 32 each
     - Data
   * - ``apb_pready_o``, ``apb_pslverr_o``
     - 1 each
     - Ready (one wait state at most) and error

Launches
--------

A descriptor is checked in the cycle it is offered. It is invalid when the entry PC is not a
multiple of 4, the thread count is 0 or above 1024, R is not one of 8, 16, ..., 64, or the
shared-memory size is above 65536. It never fits when it needs more shared memory than the
build has, more warps than the build has, or more register granules in one partition than the
partition has (its warps are spread evenly over the partitions, so a partition takes
ceil(warps / partitions) x R/8 granules). Either case is taken (``launch_ready_o`` high) as
soon as its report can be queued, at once unless four reports wait or a completion report
enters the queue in that cycle, and is answered with a report of status 2, cause 13 (invalid)
or 14 (never fits). Nothing runs. An invalid descriptor is reported as 13 even if it would
also never fit.

A valid descriptor that fits the build is held (``launch_ready_o`` low) until allocation has
found all of these free at once, and is then taken:

- one CTA slot of 16, which also gives the CTA its barrier;
- ceil(threads / 32) warp slots;
- R / 8 register granules for each warp, contiguous within the warp's partition;
- ceil(shared bytes / 1024) shared-memory granules of 1 KB, contiguous.

Launches are taken in order. A held descriptor blocks the ones behind it. On an idle core, a
valid descriptor is taken 3 cycles plus one per warp after it is first offered (4 cycles for one
warp, 19 for sixteen), counted from the first cycle after the internal reset ends when it is
offered through a reset. Its W warps are then launched one per cycle in the next W cycles, and
the descriptor behind it is handled from the cycle after as if first offered then. The time
from a warp's launch to its first instruction is not specified. While the control register's
enable bit is clear, an instruction-cache invalidation is in progress or the shared-memory sweep
after reset runs (see Error correction), no descriptor is taken (the validity check of an
offered descriptor still waits).

Each warp starts with every thread at the entry PC and every register reading zero. Warp ``k``
of the CTA holds threads ``32k`` to ``32k+31``; in the last warp only the threads below the
CTA size exist (the launch mask). The warp's fcsr is zero.

Completion and traps
--------------------

A CTA completes when every thread has exited and every load, store and atomic of its
threads has retired (a store retires at its write response). Its resources are then freed and
a report of status 0 is sent. Reports are sent in the order in which CTAs finish and may
differ from launch order. Up to four reports wait in the core, and a report that is not taken
holds the next one, but the core keeps running until the queue is full. Then completions wait.

The first trap in a CTA aborts it. Its warps stop issuing, its in-flight instructions and
memory requests are allowed to finish, and then its resources are freed and a report of
status 1 is sent with the warp, lanes, PC and cause of that first trap. If several lanes of
one instruction trap with the same cause, all of them are in the mask. A lane has one cause, in
this order: an uncorrectable source register, misaligned, shared range, and then an access fault
or an uncorrectable shared word. Lanes of one instruction with different
causes may give two reports, and the first one counts. An illegal encoding is reported as cause
1 even if it also names a register out of range. When two traps of one
CTA are seen in the same cycle, the trap of the warp with the lower index within the CTA (the
warp field of the report) wins, whichever warp slots the two warps occupy. Other CTAs are not disturbed.
Traps found before issue (illegal instruction or register, ECALL, EBREAK, fetch fault) are
precise: nothing after the trapping instruction issues. Traps found later (misaligned jumps and
accesses, shared range, access and atomic faults, a matrix instruction of a partial warp, and
uncorrectable errors) are reported when the instruction retires, and
instructions of the same warp issued in the meantime may still execute. Within one warp too,
the first trap is the one whose instruction retires first, which need not be the oldest
trapping instruction. Stores and atomics of
the aborted CTA that issued before its abort reached the scheduler may or may not reach memory. The last trap is also held in the
APB registers.

.. list-table:: Cause codes
   :header-rows: 1

   * - Code
     - Name
     - Raised by
   * - 1
     - Illegal instruction
     - An encoding not listed in this document, a CSR number other than fflags, frm or fcsr,
       an invalid static rounding mode, or an FP instruction executed with frm above 4
       when its rounding mode is dynamic,
       or a matrix instruction executed by a group that is not a whole warp of 32 threads
   * - 2
     - Illegal register
     - A register number at or above R/2 in any register field the instruction uses
   * - 3
     - Misaligned fetch
     - A taken branch or jump whose target is not a multiple of 4 (lanes with that target); the
       link register of such a JAL or JALR is not written in any lane
   * - 4
     - Instruction access fault
     - An AXI error response on the instruction-cache refill of the line being fetched
   * - 5
     - Misaligned load
     - A load whose address is not a multiple of its size (global or shared)
   * - 6
     - Misaligned store or atomic
     - A store, AMO, LR or SC whose address is not a multiple of its size
   * - 7
     - Load access fault
     - An AXI error response on a beat that carried the lane's bytes
   * - 8
     - Store access fault
     - An AXI error response to the write burst that carried the lane's bytes
   * - 9
     - Atomic fault
     - ``atom_rsp_err_i`` on the lane's request
   * - 10
     - Shared range
     - A shared-memory access that is not wholly inside the CTA's shared bytes
   * - 11
     - ECALL
     - ``ecall``
   * - 12
     - EBREAK
     - ``ebreak``
   * - 13
     - Launch invalid
     - The launch check above
   * - 14
     - Launch never fits
     - The launch check above
   * - 15
     - Uncorrectable ECC error
     - An uncorrectable codeword (a double-bit error, or the poison codeword) in a register lane
       that the instruction uses, or in a shared-memory word that the lane reads (see Error
       correction)

Thread instruction set
----------------------

Each thread executes RV32I, M, A and F, with Zicsr for the three floating-point CSRs only.
This is a subset of the RISC-V F extension, because fcsr is one register per warp:

- An FP instruction ORs the exception flags raised by its active lanes into the warp's fflags.
- A CSR instruction reads and writes the warp's fcsr, fflags or frm. If its lanes write different
  values, the value of the highest active lane is written. Every active lane reads the value
  before the write.
- FENCE.I, the counters (``cycle``, ``time``, ``instret``) and every other CSR are absent and
  raise cause 1.

FP results follow IEEE 754 binary32 as RISC-V F requires: subnormals are kept, a NaN result is
the canonical NaN 0x7FC00000, and the five rounding modes are supported statically and
through frm. FMIN and FMAX follow the 2019 minimumNumber and maximumNumber rules of the F
extension (version 2.2).

ECALL and EBREAK trap (causes 11 and 12). WFI, MRET and the other privileged instructions
raise cause 1.

Registers
~~~~~~~~~

A CTA declares R registers per thread, counted over both register files. Integer register
``xn`` and float register ``fn`` are separate registers with one number ``n``, so a CTA with R
registers may use ``x0`` to ``x(R/2-1)`` and ``f0`` to ``f(R/2-1)``. An instruction that names
any other register in a field it uses traps with cause 2 when it reaches issue. ``x0`` reads zero
and writes to it are dropped, and ``f0`` is an ordinary register. Every register reads zero
until its first write in the CTA, whatever ran before on the same warp slot.

Control transfer and convergence
--------------------------------

Each thread has its own PC and state: ready, blocked (at a convergence barrier or the CTA
barrier), yielded, or exited. A warp runs one group at a time: the threads that are at one PC
and are executing together. The rules below decide the order in which the groups of a warp
run, and the reference model follows them exactly.

- A branch, JAL or JALR moves each thread of the group to its own next PC. If every thread
  goes to the same PC, the group continues there. Otherwise the group splits and a selection
  is made.
- A selection takes the lowest PC among ready threads, and the new group is every ready thread
  at that PC. If no thread is ready and some are yielded, every yielded thread becomes ready
  first. If no thread is ready or yielded, the warp waits (its threads are blocked or exited).
- Each warp counts taken backward transfers: every branch, JAL or JALR of the running group
  where at least one thread's next PC is lower than or equal to the instruction's PC. The count
  is kept across divergence and reconvergence and restarts only when the warp yields. The
  limit is checked at each counted backward transfer, after the count is raised. When the count
  is then at or above the yield limit (APB, default 64) and some thread outside the group is
  ready or yielded, the group's threads become yielded (at their next PCs), the count restarts,
  and a selection is made. Other transfers never yield, whatever the count. ``yield`` does the
  same at once, whatever the count.
- ``exit`` marks the group's threads exited. A warp is finished when every thread of its launch
  mask has exited.

Every ready thread therefore runs before any yielded thread runs again, which releases a lock
held by one thread of a warp while the others spin (section 4 of the reference article).

Convergence barriers
~~~~~~~~~~~~~~~~~~~~

Each warp has 16 convergence barriers, each a participation mask and an arrival mask, both
empty at launch.

- ``cb.add b`` ORs the group into participation[b] and leaves arrival[b] unchanged.
- ``cb.wait b`` ORs the group into arrival[b]. If every participant that has not exited has
  arrived, the barrier is released: both masks are cleared and the arrived threads that are
  not exited continue together at the instruction after ``cb.wait`` as the next group (they
  are at one PC). Otherwise the group's threads become blocked and a selection is made.
- When threads exit, each barrier is checked again in the same way. A barrier whose
  participants have all exited or arrived is released, and its arrived threads become ready
  at the PC after their ``cb.wait``.

A ``cb.wait`` by threads that are not participants of the barrier counts them as arrived; it
releases the barrier only under the same rule. If the threads of one barrier waited at different
``cb.wait`` instructions, a release by ``cb.wait`` sends all of them to the instruction after the
``cb.wait`` that released it. ``yield`` when no other thread is ready or yielded still yields,
and the same group continues after the selection.

CTA barrier
~~~~~~~~~~~

``bar.sync`` blocks the group at the CTA barrier. The CTA's barrier counts arrived threads and
is released when the count equals the CTA's live threads (its size less the threads that have
exited). Exits are counted too, so threads that exit early never hold the barrier. On release
every blocked thread of the CTA becomes ready at the PC after its ``bar.sync``. The threads of
one warp may reach the barrier from different paths. The shared-memory stores and atomics that
threads make before ``bar.sync`` are performed before any thread leaves the barrier, so shared
accesses after it see them.

SIMT extension
--------------

The extension uses the custom-0 (0001011), custom-1 (0101011) and custom-2 (1011011) major
opcodes. Fields are placed as in the base formats: rd in bits 11:7, funct3 in 14:12, rs1 in
19:15, rs2 in 24:20, funct7 in 31:25, and the I-type immediate in 31:20. A field that the table
marks 0 must be zero, and any encoding not in the table raises cause 1.

.. list-table:: custom-0: IDs, control, warp operations and SFU
   :header-rows: 1

   * - Instruction
     - funct3
     - Other fields
     - Operation
   * - ``sct.id rd, sel``
     - 000
     - rs1 = 0, imm = sel
     - rd = ID selected by sel (table below)
   * - ``cb.add b``
     - 001
     - rd = 0, rs1 = 0, imm = 0x000 + b
     - convergence barrier add, b in 0..15
   * - ``cb.wait b``
     - 001
     - rd = 0, rs1 = 0, imm = 0x100 + b
     - convergence barrier wait
   * - ``yield``
     - 001
     - rd = 0, rs1 = 0, imm = 0x200
     - yield the group
   * - ``exit``
     - 001
     - rd = 0, rs1 = 0, imm = 0x300
     - exit the group
   * - ``bar.sync``
     - 001
     - rd = 0, rs1 = 0, imm = 0x400
     - CTA barrier
   * - ``vote.all rd, rs1``
     - 010
     - imm = 0
     - rd = 1 if rs1 is non-zero in every active lane, else 0
   * - ``vote.any rd, rs1``
     - 010
     - imm = 1
     - rd = 1 if rs1 is non-zero in some active lane, else 0
   * - ``vote.uni rd, rs1``
     - 010
     - imm = 2
     - rd = 1 if rs1 has the same value in every active lane, else 0
   * - ``ballot rd, rs1``
     - 010
     - imm = 3
     - rd = mask of the active lanes whose rs1 is non-zero
   * - ``shfl.idx rd, rs1, rs2``
     - 011
     - funct7 = 0
     - source lane s = rs2
   * - ``shfl.up rd, rs1, rs2``
     - 011
     - funct7 = 1
     - s = lane - rs2
   * - ``shfl.down rd, rs1, rs2``
     - 011
     - funct7 = 2
     - s = lane + rs2
   * - ``shfl.xor rd, rs1, rs2``
     - 011
     - funct7 = 3
     - s = lane xor rs2
   * - ``sfu.op fd, fs1``
     - 100
     - imm = op (0 rcp, 1 rsqrt, 2 exp2, 3 log2, 4 sin, 5 cos); rd and rs1 name float registers
     - fd = approximation of the function of fs1

For a shuffle, rd receives lane s's value of rs1, where rs2 is the lane's own value and is
read as an unsigned number. If s is below 0 or above 31 (or rs2 is above 31 for shfl.idx
and shfl.xor), or lane s is not in the active group, rd receives the lane's own rs1. Votes,
ballot and shuffles see only the active lanes, and every active lane receives the result.

.. list-table:: ID selectors of ``sct.id``
   :header-rows: 1

   * - sel
     - Value
   * - 0
     - lane index within the warp, 0..31
   * - 1
     - thread index within the CTA, 32 x warp index + lane
   * - 2
     - warp index within the CTA
   * - 3
     - CTA index from the launch
   * - 4
     - CTA size in threads
   * - 5
     - parameter pointer from the launch
   * - 6
     - number of warps in the CTA

Any other selector raises cause 1.

.. list-table:: custom-1 and custom-2: shared memory
   :header-rows: 1

   * - Instruction
     - Opcode
     - funct3
     - Operation
   * - ``lds.b``, ``lds.h``, ``lds.w``, ``lds.bu``, ``lds.hu`` ``rd, imm(rs1)``
     - custom-1, I-type
     - 000, 001, 010, 100, 101
     - load from shared address rs1 + imm, extended as LB, LH, LW, LBU, LHU
   * - ``sts.b``, ``sts.h``, ``sts.w`` ``rs2, imm(rs1)``
     - custom-2, S-type
     - 000, 001, 010
     - store to shared address rs1 + imm
   * - ``amos.<op> rd, rs2, (rs1)``
     - custom-2, R-type
     - 011
     - shared atomic at address rs1; bits 31:27 select the operation with the RV32A AMO codes
       (add, swap, xor, and, or, min, max, minu, maxu); bits 26:25 are ignored, and the LR and
       SC codes are illegal

A shared address is a byte offset within the CTA's shared memory. An access that is not wholly
below the CTA's shared-memory size raises cause 10; one that is not aligned to its size raises
cause 5 (loads) or 6 (stores and atomics). Shared memory is not initialized at launch. A CTA
must write a location before reading it; what it reads before that is undefined.

The approximate SFU functions raise no exception flags and ignore frm. Their accuracy:
reciprocal and reciprocal square root within 1 ulp, exp2 and log2 within 2 ulp, sine and cosine
within 2^-22 absolute for inputs in [-pi, pi]. Sine and cosine take their argument in radians.
Special inputs give: rcp(+-0) = +-inf, rcp(+-inf) = +-0, rsqrt(+0) = +inf, rsqrt(-0) = -inf,
rsqrt(x < 0) = NaN, exp2(-inf) = +0, exp2(+inf) = +inf, log2(0) = -inf, log2(x < 0) = NaN,
log2(+inf) = +inf, sin and cos of an infinity = NaN; a NaN input gives the canonical NaN.

Shared-memory conflicts
~~~~~~~~~~~~~~~~~~~~~~~

Shared memory has 32 banks of 4 bytes; byte address a is in bank (a / 4) mod 32. Lanes that
read the same word are served together. Lanes that access different words of one bank are
served one word per cycle. Several lanes that store to one byte in one instruction leave the
value of the highest such lane. The shared loads, stores and atomics of one thread to one
address take effect in program order. Several lanes of one shared atomic on one word are
performed one at a time in increasing lane order, and each lane receives the value before its
own operation. Shared stores and atomics of different warps to one word are performed one
instruction at a time, each exactly once, in an order that is free.

Packed FP16 and BF16
--------------------

An f register can hold two 16-bit elements, element 0 in bits 15:0 and element 1 in bits 31:16.
The elements are either IEEE 754 binary16 (FP16: 5-bit exponent, 10-bit fraction) or bfloat16
(BF16: 8-bit exponent, 7-bit fraction, the upper half of a binary32). Each packed instruction
operates on both elements of every active lane, and element e of the result depends only on
element e of the sources.

The packed instructions use the custom-3 major opcode (1111011), in R type only. Bits 31:27 hold
the function, bit 26 must be 0, and bit 25 selects the format (0 for FP16, mnemonic suffix
``.h2``, and 1 for BF16, suffix ``.bf2``). The other fields are placed as in the base formats:
rs2 in bits 24:20, rs1 in 19:15, rm or a function field in 14:12 and rd in 11:7.

.. list-table:: custom-3: packed FP16 and BF16
   :header-rows: 1

   * - Instruction
     - Bits 31:27
     - Bits 14:12
     - Operation on element e
   * - ``fadd.h2 fd, fs1, fs2, rm``
     - 00000
     - rm
     - fd = fs1 + fs2
   * - ``fsub.h2 fd, fs1, fs2, rm``
     - 00001
     - rm
     - fd = fs1 - fs2
   * - ``fmul.h2 fd, fs1, fs2, rm``
     - 00010
     - rm
     - fd = fs1 x fs2
   * - ``fsgnj.h2``, ``fsgnjn.h2``, ``fsgnjx.h2`` ``fd, fs1, fs2``
     - 00100
     - 000, 001, 010
     - sign injection as FSGNJ.S, FSGNJN.S and FSGNJX.S
   * - ``fmin.h2``, ``fmax.h2`` ``fd, fs1, fs2``
     - 00101
     - 000, 001
     - minimum and maximum as FMIN.S and FMAX.S
   * - ``fcvt.h2.s fd, fs1, fs2, rm``
     - 01000
     - rm
     - element 0 = fs1 (binary32) rounded, element 1 = fs2 (binary32) rounded
   * - ``fcvt.s.h2 fd, fs1, k``
     - 01001
     - 000
     - fd (binary32) = element k of fs1, widened exactly; k is the rs2 field, 0 or 1
   * - ``fle.h2``, ``flt.h2``, ``feq.h2`` ``rd, fs1, fs2``
     - 10100
     - 000, 001, 010
     - bit e of x register rd = fs1 <= fs2, fs1 < fs2, fs1 == fs2; bits 31:2 are 0
   * - ``fmadd.h2 fd, fs1, fs2, rm``
     - 11000
     - rm
     - fd = (fs1 x fs2) + fd
   * - ``fmsub.h2 fd, fs1, fs2, rm``
     - 11001
     - rm
     - fd = (fs1 x fs2) - fd
   * - ``fnmsub.h2 fd, fs1, fs2, rm``
     - 11010
     - rm
     - fd = -(fs1 x fs2) + fd
   * - ``fnmadd.h2 fd, fs1, fs2, rm``
     - 11011
     - rm
     - fd = -(fs1 x fs2) - fd

The BF16 forms (``fadd.bf2``, ``fcvt.bf2.s``, ``fcvt.s.bf2`` and so on) have bit 25 set and are
otherwise the same. Every register is an f register except the x destination of the compares.
The fused forms read fd as their third source, so the scoreboard and the write-after-read check
treat it as a source as well as the destination. fcvt.s.h2 and fcvt.s.bf2 do not read a
register through the rs2 field.

Arithmetic
~~~~~~~~~~

The rules are those of binary32 in the F extension, applied to each element in its own format:

- The fused forms round once. fadd, fsub, fmul and the fused forms round the exact result to the
  format's precision (11 bits for FP16, 8 for BF16) with the rounding mode of bits 14:12, or frm
  when they hold 111. All five modes are supported.
- Subnormal inputs are used as they are, and subnormal results are produced. Tininess is
  detected after rounding, so UF is raised when the result is inexact and, rounded to the
  format's precision with an unbounded exponent, is below the smallest normal number (2^-14 for
  FP16, 2^-126 for BF16).
- OF is raised when the result, rounded to the format's precision with an unbounded exponent,
  is above the largest finite number (0x7BFF for FP16, 0x7F7F for BF16). The result is then
  infinity or the largest finite number as the rounding mode directs, with OF and NX. A value
  that rounds down to the largest finite number (65510.0 in FP16 with RNE) raises NX only.
- A NaN result is the canonical NaN of the format: 0x7E00 for FP16 and 0x7FC0 for BF16. NaN
  payloads are not passed on.
- NV is raised for a signaling NaN input, for infinity times zero (also when the addend of a
  fused form is a quiet NaN) and for the addition of infinities of opposite signs (including
  the subtraction of infinities of one sign). The result is then the canonical NaN.
- The sign of a product is the XOR of the signs of its operands, and fmul of a zero gives a zero
  of that sign. An exact zero sum of two operands of opposite signs is +0, or -0 in round-down
  (RDN). A sum of two zeros of one sign keeps that sign.

Sign injection, minimum, maximum and compares
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Sign injection takes bits 14:0 of the element of fs1 and the sign from the element of fs2
  (plain, negated or XORed with the sign of fs1). It raises no flag, and NaN payloads pass
  unchanged.
- fmin and fmax order -0 below +0. If one element is a NaN the result is the other; if both are
  NaNs it is the canonical NaN of the format. NV is raised when either element is a signaling
  NaN.
- A compare writes 0 for its element when either element is a NaN. feq raises NV only for a
  signaling NaN, and flt and fle raise NV for any NaN. -0 and +0 are equal.

Conversions
~~~~~~~~~~~

- fcvt.h2.s and fcvt.bf2.s round each binary32 source to the format with the rounding mode, as
  the arithmetic rules above, including overflow, subnormal results and UF. A NaN source gives
  the canonical NaN of the format, with NV when it is a signaling NaN. Infinities and zeros keep
  their sign.
- fcvt.s.h2 and fcvt.s.bf2 are exact and raise no flag for numbers. A NaN element gives the
  binary32 canonical NaN 0x7FC00000, and a signaling NaN element (for example 0x7D00 in FP16 or
  0x7F81 in BF16) also raises NV. Only element k is converted, and only its flags count.

Flags and illegal encodings
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The flags raised by both elements of every active lane are ORed into the warp's fflags, as for
binary32.

These encodings raise cause 1:

- custom-3 with bit 26 clear and a function value in bits 31:27 not in the table (bit 26 set
  is the matrix multiply-accumulate below);
- sign injection with bits 14:12 above 010, fmin and fmax above 001, and the compares above 010;
- a static rounding mode of 101 or 110, for every instruction that takes rm;
- fcvt.s.h2 and fcvt.s.bf2 with bits 14:12 other than 000, or an rs2 field above 1.

An instruction that takes rm with the dynamic mode (111) raises cause 1 when it reaches issue
with frm above 4. A register number at or above R/2 in rd, rs1 or rs2 raises cause 2 as for
binary32 (for fcvt.s.h2 and fcvt.s.bf2 in rd and rs1 only), and an illegal encoding is reported
as cause 1 even if it also names a register out of range.

Matrix multiply-accumulate
--------------------------

One matrix instruction computes D = A x B + C on tiles held across the 32 threads of a warp.
A and B are 8 x 8 tiles of FP16 or BF16 elements, each in one f register of the 32 threads (two
elements per thread). C and D are a 4 x 8 tile of binary32 values in the destination register,
one per thread. The instruction uses one half of A, rows 0-3 or rows 4-7, so two instructions
with two destinations give the whole 8 x 8 x 8 product:

  D[i][j] = A[4h+i][0] x B[0][j] + ... + A[4h+i][7] x B[7][j] + C[i][j], for i in 0..3 and
  j in 0..7, where h is the half bit.

Every register is an f register. rs1 names A, rs2 names B, and rd names C and D, so rd is read
as a third source, as for the fused packed forms.

.. list-table:: custom-3: matrix multiply-accumulate
   :header-rows: 1

   * - Instruction
     - Bits 31:28
     - Bit 27
     - Bit 26
     - Bit 25
     - Bits 14:12
     - Rows of A
     - Elements
   * - ``fmma.lo.h2 fd, fs1, fs2, rm``
     - 0000
     - 0
     - 1
     - 0
     - rm
     - 0-3
     - FP16
   * - ``fmma.hi.h2 fd, fs1, fs2, rm``
     - 0000
     - 1
     - 1
     - 0
     - rm
     - 4-7
     - FP16
   * - ``fmma.lo.bf2 fd, fs1, fs2, rm``
     - 0000
     - 0
     - 1
     - 1
     - rm
     - 0-3
     - BF16
   * - ``fmma.hi.bf2 fd, fs1, fs2, rm``
     - 0000
     - 1
     - 1
     - 1
     - rm
     - 4-7
     - BF16

The other fields are placed as in R type: rs2 in bits 24:20, rs1 in 19:15 and rd in 11:7. The
rounding mode in bits 14:12 applies to the single rounding of each output, and 111 takes frm.

Tile layouts
~~~~~~~~~~~~

Each tile is laid out so that one 128-byte line holds it and one coalesced word load (thread t
loads word t of the line) puts it in a register. Element 0 of a thread is in bits 15:0 and
element 1 in bits 31:16, as for the packed instructions.

.. list-table:: Tiles across the threads of a warp
   :header-rows: 1

   * - Tile
     - Register
     - Thread t holds
     - Memory layout of the line
   * - A, 8 x 8
     - rs1
     - element 0 = A[t/4][2(t mod 4)], element 1 = A[t/4][2(t mod 4)+1]
     - row-major, A[r][k] at byte 2(8r + k)
   * - B, 8 x 8
     - rs2
     - element 0 = B[2(t mod 4)][t/4], element 1 = B[2(t mod 4)+1][t/4]
     - column by column, B[k][j] at byte 2(8j + k)
   * - C and D, 4 x 8
     - rd
     - C[t/8][t mod 8] and D[t/8][t mod 8] (binary32)
     - row-major, C[i][j] at byte 4(8i + j)

Thread t therefore receives D of output (t/8, t mod 8), which reads the four words of A held
by threads 4(4h + t/8) to 4(4h + t/8) + 3, the four words of B held by threads 4(t mod 8) to
4(t mod 8) + 3, and its own C. Rows of A outside the selected half are not read. They raise no
flag, even when they hold signaling NaNs.

Warp-wide rule and traps
~~~~~~~~~~~~~~~~~~~~~~~~

A matrix instruction is executed only by a group that holds all 32 threads of a warp launched
with 32 threads. The pipe checks this as an active mask of all ones. Any other group (a diverged group, a warp with an
exited thread or a warp launched with fewer threads) raises cause 1 with the group's mask and
PC. It writes no register and changes no flag. This trap is found after issue and is reported
when the instruction retires, like a misaligned access, so later instructions of the same
warp may already have issued.

These encodings raise cause 1 at issue:

- custom-3 with bit 26 set and bits 31:28 other than 0000;
- a static rounding mode of 101 or 110;
- the dynamic mode (111) when frm is above 4 as the instruction reaches issue.

A register number at or above R/2 in rd, rs1 or rs2 raises cause 2 (rd counts as a source
too). An illegal encoding is reported as cause 1 even if a register is also out of range.

Arithmetic
~~~~~~~~~~

Each output is a dot product of eight products and the accumulator, computed as one fused
operation with a defined alignment, so that results are exact to the bit. For a finite
nonzero input x, its exponent e(x) and significand m(x) are defined by
x = m(x) x 2^(e(x) - f), where f is the fraction width of the format (10 for FP16, 7 for BF16,
23 for binary32). A normal input has its unbiased exponent and the hidden bit in m(x). A
subnormal input has the minimum exponent of its format (-14 for FP16, -126 for BF16 and
binary32) and no hidden bit.

Special cases are decided first, over the 17 inputs of the output (eight elements of A, eight
of B and C):

- If any input is a NaN, or a product is infinity times zero, or the infinite products and an
  infinite C do not all have one sign, the result is the canonical NaN 0x7FC00000.
- NV is raised when an input is a signaling NaN, when a product is infinity times zero, or
  when the infinite products and an infinite C have both signs. Each condition counts on its
  own, so infinity times zero raises NV beside a quiet NaN input. A product with a NaN input
  is neither infinite nor a zero.
- Otherwise, if a product or C is infinite, the result is that infinity, with no flag. The
  finite addends then take no part and cannot overflow.

Without special cases the nine addends are the eight products and C:

- Each product is exact. Its sign is the XOR of its input signs, its significand is
  m(a) x m(b) (22 bits for FP16, 16 for BF16) and its alignment exponent is e(a) + e(b) + 1.
- The alignment exponent of C is e(C).
- A product with a zero input, and a zero C, is a zero addend. It takes no part in E and
  counts only for the sign of an all-zero sum.
- E is the largest alignment exponent among the nonzero addends. A subnormal input takes part
  with its minimum exponent, so E can be above the addend's true magnitude.
- The magnitude of each nonzero addend is truncated toward zero to a multiple of 2^(E-27), and
  its sign is then applied. A negative addend is therefore not rounded toward minus infinity.
  An addend below 2^(E-27) becomes zero. The addends with alignment exponent E are never cut.
- The truncated addends are summed exactly, and the sum is rounded once to binary32 with the
  rounding mode. Subnormal results are produced, and a result past the largest finite number
  gives infinity or 0x7F7FFFFF (with its sign) as the mode directs, as for binary32.

The flags of a result without special cases are these:

.. list-table:: Flags of an output
   :header-rows: 1

   * - Flag
     - Raised when
   * - NX
     - the rounding is inexact, or a truncation dropped a nonzero bit (also from an addend cut
       entirely to zero, and also when the sum is zero)
   * - UF
     - the sum is nonzero, its value rounded to 24 bits with an unbounded exponent is below
       2^-126, and NX is raised
   * - OF
     - the sum rounded to 24 bits with an unbounded exponent is above 0x7F7FFFFF, always with NX
   * - NV, DZ
     - never, outside the special cases above (DZ is never raised)

Zero results take their sign by these rules:

- A sum that cancels to zero when at least one addend is nonzero is +0, or -0 in round-down
  (RDN). A truncation may have dropped bits, in which case NX is raised with it.
- When every addend is zero, the result is -0 if all nine zeros are negative, or in RDN if any
  of them is negative, and +0 otherwise.
- A nonzero sum keeps its sign when it rounds to zero.

The flags of the 32 outputs are ORed into the warp's fflags.

Examples
~~~~~~~~

Elements not listed are +0 and C is a single binary32 value. Products are listed as
A[i][k] x B[k][j] of one output. The results are those of the integer model of the unit
testbench.

.. list-table:: Outputs of single dot products
   :header-rows: 1

   * - Format and inputs
     - Mode
     - D
     - Flags
   * - FP16, 1.0 x 1.0, C = 2^-24 + 2^-30 (0x33820000). E is 1, so C is cut to 2^-24 and the
       tie rounds to even, where an exact rounding of the sum gives 0x3F800001
     - RNE
     - 0x3F800000
     - NX
   * - As above
     - RUP
     - 0x3F800001
     - NX
   * - FP16, -1.0 x 1.0, C = -(2^-24 + 2^-30) (0xB3820000). The magnitude of C is cut to 2^-24
     - RNE
     - 0xBF800000
     - NX
   * - As above
     - RDN
     - 0xBF800001
     - NX
   * - FP16, 2^-24 x 1.0 (0x0001, 0x3C00), C = 2^-41 (0x2B000000). The subnormal input counts
       with exponent -14, so E is -13 and C is cut to zero
     - RNE
     - 0x33800000
     - NX
   * - BF16, 2^-100 x 2^-30 (0x0D80, 0x3080) and 2^-126 x 2^-40 (0x0080, 0x2B80), C = +0. E is
       -129, the second product is cut to zero and the sum 2^-130 is an exact subnormal
     - RNE
     - 0x00080000
     - NX, UF
   * - BF16, 2^-100 x 2^-30 alone, C = +0. Exact and tiny
     - RNE
     - 0x00080000
     - none
   * - FP16, 1.0 x 1.0 and 2^-14 x 2^-14, C = -1.0. The cancellation leaves zero after the
       second product is cut
     - RNE, RDN
     - 0x00000000, 0x80000000
     - NX
   * - FP16, -0 x 1.0 and +0 x 1.0, C = -0 (mixed-sign zero addends)
     - RNE, RDN
     - 0x00000000, 0x80000000
     - none
   * - FP16, -0 x 1.0 in all eight products, C = -0
     - any
     - 0x80000000
     - none
   * - BF16, 2^127 x 1.0 (0x7F00, 0x3F80), C = 0x7F7FFFFF
     - RNE, RTZ
     - 0x7F800000, 0x7F7FFFFF
     - OF, NX
   * - FP16, infinity x 1.0 and 1.0 x infinity, C = 1.0
     - any
     - 0x7F800000
     - none
   * - FP16, infinity x 1.0, C = minus infinity
     - any
     - 0x7FC00000
     - NV
   * - FP16, infinity x 0 and 1.0 x 1.0, C = 0
     - any
     - 0x7FC00000
     - NV
   * - FP16, quiet NaN 0x7E00 x 1.0, C = 1.0
     - any
     - 0x7FC00000
     - none
   * - FP16, signaling NaN 0x7D00 x 0, C = 0
     - any
     - 0x7FC00000
     - NV

Memory ordering
---------------

Global memory is reached through the L1 data cache, which is write-through and does not
allocate on writes. A store or atomic removes its line from the L1D.

- Each thread sees its own loads, stores and atomics to one address in program order: a load
  returns the value of the latest store or atomic of the same thread to that address, or a
  value written later by another thread.
- Between different threads, and between different addresses of one thread, the order in which
  accesses reach the L2 is free, except that FENCE orders them as below.
- Lanes of one store instruction that write the same byte leave the value of the highest
  such lane. Lanes of one global atomic instruction are sent to the atomic port in increasing
  lane order, and the L2 performs them in the order received.
- FENCE (any predecessor and successor sets) waits until the warp's stores and atomics have
  been acknowledged and every load miss of the core outstanding at that moment has returned,
  and then invalidates the whole L1D. Loads after the FENCE therefore see every value that was
  in the L2 when the FENCE completed. FENCE is the only way to see another core's writes to a
  line that is already cached.
- An LR or AMO with aq set behaves as if a FENCE followed it: the warp's later loads see the L2
  as it was when the response of the instruction's last lane arrived.
- A store or atomic is not held back without limit by load misses of other warps to its line.
  When the L1D refuses a line request of it because a refill of the line is in progress
  (counted in REPLAY_ORDER), the request holds the line: load misses of other warps to the line
  that would start a new refill are refused until that request is accepted. Each line request
  is therefore accepted after at most 41 fill slot frees of its line (the refills in progress at
  its first refusal, 40 fill slots and one queued miss at most), and a load miss refused behind
  it reads the line after it. A store or atomic over several lines holds them one at a time, in
  the order of its requests.
- LR/SC reservations are kept by the L2 and named by the thread on the atomic port. An SC
  succeeds only if the same thread's reservation on that address is still valid. The L2 must
  clear a thread's reservation on any store or atomic by another thread to the reserved word.
  An SC without an earlier LR of its own thread may succeed or fail, because a thread of a later
  CTA on the same warp slot and lane has the ID of an exited thread whose reservation the L2 may
  still hold.
- Instruction fetch reads memory through the instruction cache, which is not coherent with
  stores. Code written to memory is seen only after the APB instruction-cache invalidation.

Wherever two operations meet, the outcome is as follows:

.. list-table::
   :header-rows: 1

   * - Operations
     - Outcome
   * - Loads by different warps to one line
     - All return the line's value; one refill serves them
   * - A load and a store of different threads to one word, in one cycle
     - Either order; the load returns the old or the new value
   * - A store and an atomic of different threads to one word
     - Order free; both are performed exactly once
   * - Two global atomics to one word
     - Performed one at a time in the order the L2 received them
   * - An atomic and a load miss of other warps to one line
     - The load returns a value at least as new as the atomic's result if the atomic was
       acknowledged before the load was issued
   * - A store or atomic refused for a refill of its line, and later load misses of other warps
       to that line
     - A load miss that would start a new refill is refused until the line request is
       accepted, and its refill then waits for that access's response. A load miss that merges
       into a refill already open at the refusal returns the data from before the store or
       atomic
   * - A launch and an APB instruction-cache invalidation
     - The launch waits until the invalidation has finished
   * - Two stores of one thread to one word
     - The later one's value remains

AXI4 master
-----------

- Reads are INCR bursts of four 32-byte beats (ARLEN 3, ARSIZE 5) of one aligned 128-byte
  line. Data-cache refills use ARID 0 to 31 (the MSHR index) and instruction-cache refills ARID
  32 to 35. Read data of different IDs may interleave.
- Writes are INCR bursts of one to four beats within one 128-byte line (AWSIZE 5), always on
  AWID 0 with byte strobes for the written bytes. AWADDR is the 32-byte aligned address of the
  first written beat, and a store instruction writes each line it touches in one burst. The slave must answer writes on one ID in
  order, as AXI requires. The core sends write data after its address.
- A read response of SLVERR or DECERR on a beat marks the lanes whose bytes that beat carried.
  A data-cache line with any errored beat is never installed. A load lane marked so traps with
  cause 7; an instruction refill with an error traps the warp that fetches from it with cause 4
  and the line is not installed.
- A write response of SLVERR or DECERR traps every lane of the store instruction that wrote
  into that burst with cause 8. EXOKAY is treated as OKAY.
- The core accepts every R and B beat without backpressure. ``rready`` and ``bready`` are low
  only around a reset, as given under Clock and reset. The core never withdraws a valid.

Atomic port
-----------

Global atomics, LR and SC leave on the atomic port, one lane per request. The L2 performs
requests in the order it accepts them and returns one response per request in the same order.
Requests are accepted whenever ``atom_req_ready_i`` is high. The core keeps ``atom_rsp_ready_o``
high except around a reset, as given under Clock and reset.

.. list-table:: Atomic operations
   :header-rows: 1

   * - op
     - Name
     - Memory after
     - Response data
   * - 0
     - LR
     - unchanged, reservation set for the thread
     - old value
   * - 1
     - SC
     - data, if the reservation is valid
     - 0 on success, 1 on failure
   * - 2..10
     - SWAP, ADD, XOR, AND, OR, MIN, MAX, MINU, MAXU
     - the RV32A result
     - old value

An error response leaves memory unchanged and traps the lane with cause 9. An SC that fails
because of the reservation is not an error.

Control registers
-----------------

The APB slave answers in the second cycle of the access phase (one wait state). An address
that is not in the table answers with ``apb_pslverr_o`` set: reads return zero and writes are
dropped. Writes to read-only registers are ignored without an error. Counters are 32 bits,
wrap around, reset to zero and are cleared together by writing 1 to CTRL.clear. A counter
takes each event one cycle after the event. A clear drops every event up to the cycle after the
last cycle of the write's access (the cycle with ``apb_pready_o`` high), and every later event is
counted.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x000
     - ID
     - RO
     - [31:16] 0x5C7A, [15:12] major and [11:8] minor release (1 and 0 for release 1.0),
       [7:4] build (0 Small, 1 Large), [3:0] partitions
   * - 0x004
     - CTRL
     - RW
     - [0] enable (reset 1), [1] scheduling mode (0 greedy-then-oldest, 1 loose round-robin,
       reset 0), [2] icache_inval (write 1 to start, reads 0), [3] clear (write 1 to clear
       every counter, reads 0), [31:16] yield limit (reset 64; 0 acts as 1)
   * - 0x008
     - STATUS
     - RO
     - [0] idle (no resident CTA and no report waiting), [1] instruction-cache invalidation in progress,
       [2] shared-memory sweep in progress (see Error correction), [12:8] resident CTAs, [21:16] resident warps
   * - 0x010
     - TRAP_CTA
     - RO
     - CTA index of the last trap report, updated when the report is taken
   * - 0x014
     - TRAP_INFO
     - RO
     - [31] valid (a trap has been reported since reset), [11:8] cause, [4:0] warp in CTA
   * - 0x018
     - TRAP_MASK
     - RO
     - lanes of the last trap
   * - 0x01C
     - TRAP_PC
     - RO
     - PC of the last trap
   * - 0x100
     - CYCLES
     - RO
     - cycles since reset or clear
   * - 0x104, 0x108
     - ISSUED0, ISSUED1
     - RO
     - instructions issued by partition 0 and 1, replays included
   * - 0x10C, 0x110
     - FMA_BUSY0, FMA_BUSY1
     - RO
     - cycles in which the partition's FMA pipe accepts a beat; every binary32 and packed FP16 or
       BF16 instruction other than FDIV, FSQRT, FLW and FSW runs on the FMA pipe, two beats each
   * - 0x114, 0x118
     - ALU_BUSY0, ALU_BUSY1
     - RO
     - cycles in which the partition's ALU accepts a beat; integer, multiply, divide, control,
       CSR, ID, vote, ballot and shuffle instructions run on the ALU, two beats each
   * - 0x11C, 0x120
     - SFU_BUSY0, SFU_BUSY1
     - RO
     - cycles in which the partition's SFU holds at least one instruction
   * - 0x124
     - REPLAY_MSHR
     - RO
     - memory instructions refused for MSHRs, miss queue or pending-request table
   * - 0x128
     - REPLAY_WTRACK
     - RO
     - refused for the write tracker
   * - 0x12C
     - REPLAY_ORDER
     - RO
     - refused by a same-line ordering rule, load misses refused behind a held store or atomic
       included
   * - 0x130
     - REPLAY_BANK
     - RO
     - shared-memory instructions refused because shared memory cannot take them (an earlier
       shared instruction is already waiting for its rounds)
   * - 0x134
     - REPLAY_PORT
     - RO
     - global atomic, LR and SC instructions, or lanes of them, refused because the atomic
       request queue of the core (16 lanes) is full or all four atomic instruction slots of the
       LSU are busy
   * - 0x138, 0x13C
     - BANK_CONFLICT0, BANK_CONFLICT1
     - RO
     - cycles in which a collector unit of the partition could not read an operand because its
       register bank was busy
   * - 0x140
     - ICACHE_HIT
     - RO
     - instruction packets read from the instruction cache
   * - 0x144
     - ICACHE_MISS
     - RO
     - fetches that missed the instruction cache
   * - 0x148
     - DCACHE_HIT
     - RO
     - load line requests that hit the L1D
   * - 0x14C
     - DCACHE_MISS
     - RO
     - load line requests that missed the L1D
   * - 0x150
     - AXI_RD_BEATS
     - RO
     - R beats accepted
   * - 0x154
     - AXI_WR_BEATS
     - RO
     - W beats accepted
   * - 0x158
     - ATOMICS
     - RO
     - requests accepted by the atomic port
   * - 0x15C
     - REPLAY_BEHIND
     - RO
     - memory instructions refused because an older memory instruction of the warp was not
       yet accepted
   * - 0x160
     - SMEM_ROUNDS
     - RO
     - shared-memory rounds: cycles in which shared memory serves at least one lane of a shared
       load, store or atomic
   * - 0x164
     - SMEM_BUSY
     - RO
     - cycles in which shared memory holds at least one shared instruction, from the cycle after
       its hand-over by the LSU to the cycle its writeback is granted
   * - 0x168
     - MSHR_FULL
     - RO
     - cycles in which every MSHR is busy
   * - 0x16C
     - MISS_QUEUED
     - RO
     - cycles in which a load miss waits in the miss queue
   * - 0x170, 0x174
     - STALL_SB0, STALL_SB1
     - RO
     - cycles in which the partition issues nothing and every warp with a buffered instruction
       waits on its scoreboard
   * - 0x178, 0x17C
     - STALL_EMPTY0, STALL_EMPTY1
     - RO
     - cycles in which the partition issues nothing, has instructions in flight and has no
       buffered instruction
   * - 0x180, 0x184
     - MMA_BUSY0, MMA_BUSY1
     - RO
     - cycles in which the partition's matrix pipe holds a beat of an accepted instruction, two
       for each instruction

Partition 1 counters read zero in the Small build. The error-correction registers from 0x200
are given under Error correction. The C header ``sw/sct_regs.h`` gives the same map.

The instruction-cache invalidation started by CTRL.icache_inval clears every line and makes
refills in flight at that moment complete without installing their lines. It finishes within
8 cycles of the write when no refill is in flight, and otherwise when the last of them returns.
Warps that fetch during it miss and refill again.

Error correction
----------------

Every 32-bit word of the register banks and of shared memory is stored as a 39-bit codeword of
one Hsiao (39,32) single-error-correcting, double-error-detecting code. A read corrects a
single-bit error in the value it delivers and counts it. A double-bit error is detected and
counted, and an instruction that would use the value traps with cause 15. Every other storage
of the core has no check bits: the L1D and the instruction cache (data and tags), the
per-thread PC RAM of convergence, and the tables and queues held in flops.

The code below is built, with its encoder and decoder. Its use in the register banks and shared
memory, the poison codeword, the sweep and window clear of shared memory, cause 15 and the
registers of this section are specified but not yet built. The current RTL stores no check bits,
never raises cause 15, keeps STATUS bit 2 at zero and answers the addresses 0x200 to 0x220 with
``apb_pslverr_o`` as unmapped addresses.

Code
~~~~

Bits 0 to 31 of a codeword are the data bits d0 to d31 (bit i of the word is di), and bits 32
to 38 are the check bits c0 to c6 (codeword bit 32 + j is cj). Each codeword bit has a 7-bit
column in the check matrix, in which bit j belongs to row j:

- The column of data bit di has three ones. The 32 columns are the 3-of-7 patterns in
  increasing order of their three row numbers, taken as a sorted triple, leaving out the
  triples {0, 5, 6}, {1, 5, 6} and {2, 3, 4} (columns 0x61, 0x62 and 0x1C).
- The column of check bit cj is the unit column with only bit j set.

Rows 0 to 4 therefore cover 14 data bits each, and rows 5 and 6 cover 13.

.. list-table:: Data columns (hex, bit j = row j)
   :header-rows: 1

   * - Data bits
     - Columns, in bit order
   * - d0 to d7
     - 07, 0B, 13, 23, 43, 0D, 15, 25
   * - d8 to d15
     - 45, 19, 29, 49, 31, 51, 0E, 16
   * - d16 to d23
     - 26, 46, 1A, 2A, 4A, 32, 52, 2C
   * - d24 to d31
     - 4C, 34, 54, 64, 38, 58, 68, 70

.. list-table:: Check matrix rows
   :header-rows: 1

   * - Row
     - Data bits covered
     - Data mask (hex)
     - Weight
   * - 0
     - d0 to d13
     - 0000_3FFF
     - 14
   * - 1
     - d0 to d4, d14 to d22
     - 007F_C01F
     - 14
   * - 2
     - d0, d5 to d8, d14 to d17, d23 to d27
     - 0F83_C1E1
     - 14
   * - 3
     - d1, d5, d9 to d11, d14, d18 to d20, d23, d24, d28 to d30
     - 719C_4E22
     - 14
   * - 4
     - d2, d6, d9, d12, d13, d15, d18, d21, d22, d25, d26, d28, d29, d31
     - B664_B244
     - 14
   * - 5
     - d3, d7, d10, d12, d16, d19, d21, d23, d25, d27, d28, d30, d31
     - DAA9_1488
     - 13
   * - 6
     - d4, d8, d11, d13, d17, d20, d22, d24, d26, d27, d29, d30, d31
     - ED52_2910
     - 13

Encoding a word sets each check bit cj to the XOR of the data bits that row j covers (the
parity of the word ANDed with the row's data mask). The syndrome of a codeword as read is the
7-bit value s whose bit j is cj XOR the parity of the read data bits of row j. It is the XOR of
the columns of the codeword bits in error, so a codeword as written has syndrome 0.

A decode gives the data, a corrected flag and an uncorrectable flag:

.. list-table:: Decode outcomes
   :header-rows: 1

   * - Syndrome
     - Outcome
     - Data delivered
     - Flags
   * - 0
     - clean
     - the read data bits
     - neither
   * - equal to the column of codeword bit k (one of the 32 data columns or the 7 unit columns)
     - single-bit error in bit k, corrected
     - the read data bits with dk inverted when k < 32, unchanged when k is a check bit
     - corrected
   * - any other value, which includes every nonzero syndrome of even weight, the three
       weight-3 patterns 0x61, 0x62 and 0x1C, the 21 patterns of weight 5, and 0x7F
     - uncorrectable
     - the read data bits, unchanged
     - uncorrectable

Every single-bit error is thus corrected and every double-bit error is flagged uncorrectable.

The poison codeword is data 0 with check bits c0 and c1 set (codeword 0x03_0000_0000, bits 32
and 33). It is two bits away from the codeword of 0, and its syndrome 0x03 decodes as
uncorrectable. It is written in place of a result that was computed from a bad value.

Register file
~~~~~~~~~~~~~

- A register write encodes every lane it writes. Lanes outside its write mask keep their stored
  codeword bits, with no decode and no re-encoding, so an error in them is neither corrected nor
  spread. The exception is a lane that is exited or was never launched, which a write may also
  cover with a codeword as written, so an error in such a lane may be replaced. A register reads
  zero until its first write in the CTA.
- Every read of a register decodes all 32 lanes. A corrected value is delivered, and the stored
  codeword is left as it is, so each later read corrects and counts it again until the register
  is written.
- An uncorrectable lane poisons the instruction if the instruction uses that lane's value. An
  instruction uses the lanes of its group in every source it reads, except that a matrix
  instruction does not use rows of A outside its selected half (see Tile layouts). A matrix
  instruction whose group is not a whole warp uses none of its sources, so it traps with cause 1
  as given under Warp-wide rule and traps and is never poisoned. An uncorrectable lane that the
  instruction does not use is counted and logged, and has no other effect.
- A poisoned instruction sends no memory request for any lane, transfers no control (its warp
  issues nothing more before the abort drops it), and writes the poison codeword into every
  lane of its destination that it would have written. Its fflags are undefined. It traps with
  cause 15, and the trap mask holds the lanes in which a source it uses was uncorrectable. It is
  reported when the instruction retires, like the other traps found after issue.
- A dependent instruction that reads a poisoned destination is poisoned in turn, so a value
  computed from a bad register does not reach memory or a branch while the poison codeword
  holds. One more flipped bit in a poison codeword, at any codeword bit other than d23 to d31,
  makes it decode as a corrected value (0 for bits 32 and 33, and otherwise a nonzero word such
  as 0x1 or 0x4020), which poisons nothing.
- A memory instruction reads its registers again at each replay, and a replay uses only the
  lanes it still has to do. A replay that finds one of them uncorrectable sends no further
  request. The lines already accepted are performed and write their lanes, the lanes still to do
  are written with the poison codeword, and the instruction retires once, with the trap of those
  lanes, after the accepted lines have retired.

Shared memory
~~~~~~~~~~~~~

- A word store encodes the word it writes, without reading it, so it replaces a bad word with a
  good one. A sub-word store or an atomic reads the word, corrects it, merges its bytes and
  writes the word encoded anew, so it also repairs a single-bit error in that word. A load
  corrects the value it returns and writes nothing back.
- A lane whose load, sub-word store or atomic reads an uncorrectable word traps with cause 15.
  The word is not written, so it stays detectable. Lanes of the same instruction that read good
  words complete. The destination lanes of a load or atomic that read the bad word are written
  with the poison codeword, and its other lanes with their values. When other lanes of the
  instruction trap with an earlier cause (misaligned or shared range), the instruction reports
  that cause and the lanes that read the bad word are not written.
- A read sees the word as the last write before it in the order of shared accesses left it,
  bad or good, even while that write is still in flight, and it is counted and logged as a
  read of the bank.

Sweep and window clear
~~~~~~~~~~~~~~~~~~~~~~

A RAM powers up with random contents, and a read of a word never written would report false
errors. After every reset, shared memory therefore writes the codeword of zero into every row of
every bank, one row of all 32 banks per cycle. The sweep takes 512 cycles on the Large build and
128 on the Small build, starting in the first cycle after the internal reset ends. STATUS bit 2
reads 1 until it is done, and ``launch_ready_o`` stays low until it is done, for valid and
invalid descriptors alike. A reset during the sweep starts it again. The register banks need
no sweep, because a register's lanes are written before they are read (a register reads zero
until its first write in the CTA).

An aborted CTA may leave a bad word in its window. Before its shared-memory granules are freed,
its whole window is written with the codeword of zero at one row of all banks per cycle (8
cycles per KB), and only then is its report sent. A CTA that completes without a trap leaves its
window as it is. Shared memory is still not initialized at launch. A later CTA on the same
granules must write a location before reading it, but a sub-word store into a cleared window
never traps.

Registers
~~~~~~~~~

The register file and shared memory have one block of registers each. The counts are 32 bits,
reset to zero, are cleared with the other counters by CTRL.clear, and saturate at 0xFFFF_FFFF
instead of wrapping. Each word that a read decodes as corrected or as uncorrectable adds one to
its count (several words in one cycle add their number):

- In the register file, a bank read counts every lane of the row it reads, used by the
  instruction or not. One bank read serves every operand waiting for the same row, so a register
  read by n operands of instructions in flight together counts between 1 and n times. The read
  that a partial write makes to merge its row decodes nothing and counts nothing.
- In shared memory, a word counts once for every round that reads it, however many lanes it
  serves. Word stores read nothing and count nothing.

The event log holds one event: the place, syndrome and outcome of one word. When several words
give events in one cycle, the uncorrectable ones go first, then the lower partition, bank, lane
and row. The log takes the chosen event when its valid bit is clear or it holds a corrected
event, and an uncorrectable event replaces any held event. A corrected event therefore never
hides an uncorrectable one that software has not cleared. Writing 1 to the valid bit clears it. An event in the same cycle wins,
and the bit stays set. Counts and log include an event at the latest when the instruction that
read the word retires.

.. list-table:: Error-correction registers
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Fields
   * - 0x200
     - RF_CORRECTED
     - RO
     - register-file words read with a corrected error, saturating
   * - 0x204
     - RF_UNCORRECTABLE
     - RO
     - register-file words read with an uncorrectable error, saturating
   * - 0x208
     - RF_LOG_PLACE
     - RW
     - [31] valid (write 1 to clear), [28] structure (0), [24] partition, [17:16] bank,
       [6:0] row (bank row of the register, 0 to 127 Large, 0 to 63 Small)
   * - 0x20C
     - RF_LOG_CODE
     - RO
     - [31] uncorrectable (0 corrected), [20:16] lane, [14:8] syndrome, [5:0] corrected
       codeword bit (0 to 38, and 63 for an uncorrectable event)
   * - 0x210
     - SM_CORRECTED
     - RO
     - shared-memory words read with a corrected error, saturating
   * - 0x214
     - SM_UNCORRECTABLE
     - RO
     - shared-memory words read with an uncorrectable error, saturating
   * - 0x218
     - SM_LOG_PLACE
     - RW
     - [31] valid (write 1 to clear), [28] structure (1), [24] partition of the reading warp,
       [20:16] bank, [8:0] row (the word at byte 128 x row + 4 x bank of the whole shared memory,
       not of the CTA's window)
   * - 0x21C
     - SM_LOG_CODE
     - RO
     - as RF_LOG_CODE, with the lowest lane of the instruction that the round served with the
       word
   * - 0x220
     - ECC_INJECT
     - RW
     - [31] armed, [29] double, [28] structure (0 register file, 1 shared memory),
       [24] partition, [20:16] lane (register file) or bank (shared memory), [13:8] second bit,
       [5:0] first bit

The fields of a log are meaningful while its valid bit is set, and read zero after reset.
Partition fields read zero on the Small build. A register-file bank and row are those of the
register's place in the banks, which the microarchitecture notes give (section Issue and register
access) and which depend on the warp slot and granules that dispatch chose.

An injection flips codeword bits of one word as it is written, so that software and a test can
exercise both outcomes. Writing ECC_INJECT with armed set arms it, and writing it with armed
clear disarms it. While armed, the next word written to the chosen place gets its first bit
flipped, and also its second bit when double is set, and armed then reads 0:

- in the register file, the next write in the given partition that writes the given lane for
  the lanes of its group, to the codeword of that lane (a poison codeword included). A lane
  outside the group is never injected, even when the write also covers it. When several such
  writes land in one cycle, the one to the lowest bank takes the injection;
- in shared memory, the next word that a store or atomic round writes into the given bank,
  whatever the partition field holds. The sweep and the window clear are never injected.

A bit number above 38 flips nothing, and two equal bit numbers cancel. A write to ECC_INJECT
while it is armed replaces its fields. A write in the cycle in which an injection is made takes
effect after it, so a write with armed set arms its fields for the next word. ECC_INJECT reads
zero after reset, so nothing is armed.
